"""Receive data gate benches of mdo_coe_top."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

# The gate does not depend on the variant's formats, so COE-A runs it
CASES = ["held_operand_slverr", "held_wr_timeout", "held_host_abort"]

# Cases that fail on the design, each with its reason
KNOWN = {}


def _params():
    for case in CASES:
        marks = [pytest.mark.xfail(strict=True, reason=KNOWN[case])] if case in KNOWN else []
        yield pytest.param(case, marks=marks, id=case)


@pytest.mark.parametrize("case", list(_params()))
def test_top_gate(case):
    run_top(0, "gate_bench", BUILD / "verify_gate" / case, case, label=f"verify_gate/{case}")
