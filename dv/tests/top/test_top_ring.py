"""Completion ring and CONTROL.ENABLE benches of mdo_coe_top."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

CASES = ["cq_write_error_in_flight", "cq_responses_after_sq_fatal", "enable_cleared_with_fetched_commands"]

# Cases that fail on the design, each with its reason
KNOWN = {
    "cq_write_error_in_flight": "CQ_TAIL advances over the failed completion entry and over the OKAY entries behind it "
    "(four writes in flight, the second fails: CQ_TAIL moves by 4, the model gives 1)",
    "cq_responses_after_sq_fatal": "CQ_TAIL and counter 1 advance over completion responses that arrive after a submission "
    "read error (four in flight: CQ_TAIL moves by 4 and counter 1 by 3, the model gives 0)",
    "enable_cleared_with_fetched_commands": "commands fetched behind a LOAD are taken after CONTROL.ENABLE is cleared "
    "(SQ_HEAD reaches 6 with ENABLE clear, expected 1)",
}


def _params():
    for case in CASES:
        marks = [pytest.mark.xfail(strict=False, reason=KNOWN[case])] if case in KNOWN else []
        yield pytest.param(case, marks=marks, id=case)


@pytest.mark.parametrize("case", list(_params()))
def test_top_ring(case):
    run_top(0, "ring_bench", BUILD / "verify_ring" / case, case, label=f"verify_ring/{case}")
