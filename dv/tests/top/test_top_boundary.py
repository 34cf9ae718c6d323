"""Errors of control messages queued across the end of their run, on mdo_coe_top."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

CASES = [
    "fin_ack_next_run_transport",
    "fin_ack_next_run_timeout",
    "rcv_cancel_next_run_transport",
    "rcv_cancel_next_run_timeout",
]

# Cases that fail on the design, each with its reason
KNOWN = {}


def _params():
    for case in CASES:
        marks = [pytest.mark.xfail(strict=True, reason=KNOWN[case])] if case in KNOWN else []
        yield pytest.param(case, marks=marks, id=case)


@pytest.mark.parametrize("case", list(_params()))
def test_top_boundary(case):
    run_top(0, "boundary_bench", BUILD / "verify_boundary" / case, case, label=f"verify_boundary/{case}")
