"""Receive error and abort benches of mdo_coe_top."""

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
    "dr08_operand_error_waiting_pieces",
    "plain_write_errors",
    "reduce_read_errors",
    "reduce_write_errors",
    "reduce_transport_errors",
    "plain_transport_errors",
    "first_error_kept_past_run_timeout",
    "transport_error_last_piece",
    "abort_reverse_pieces_rerun",
    "dr06_abort_rerun_during_long_walk",
    "abort_posted_prefetch_repeated",
    "late_errors_after_run_end",
]

# The receive error cases that also run on COE-H, whose datapath and loader checks differ
VARIANT_H_CASES = [
    "plain_write_errors",
    "reduce_read_errors",
    "reduce_write_errors",
    "reduce_transport_errors",
    "plain_transport_errors",
]

# Cases that fail on the design, each with its reason
KNOWN = {}


def _params(cases):
    for case in cases:
        marks = [pytest.mark.xfail(strict=True, reason=KNOWN[case])] if case in KNOWN else []
        yield pytest.param(case, marks=marks, id=case)


@pytest.mark.parametrize("case", list(_params(CASES)))
def test_top_errors(case):
    run_top(0, "errors_bench", BUILD / "verify_errors" / case, case, label=f"verify_errors/{case}")


@pytest.mark.parametrize("case", list(_params(VARIANT_H_CASES)))
def test_top_errors_h(case):
    run_top(1, "errors_bench", BUILD / "verify_errors_h" / case, case, label=f"verify_errors_h/{case}")
