"""Dispatcher, abort, wildcard, ordered store and transport error cases of mdo_coe_top."""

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
    "ready_queue_append_while_popped",
    "abort_sweep_last_pick",
    "wildcard_copies_queued_start_by_other",
    "wildcard_copies_queued_start_by_copy_rank",
    "store_full_hand_back",
    "send_inline_transport_errors",
    "put_transport_error",
    "earlier_run_errors_dropped",
    "index_full_send",
    "index_full_receive",
    "index_full_send_peer",
    "index_full_send_matched",
]

# Cases that fail on the design, each with its reason
KNOWN = {}


def _params():
    for case in CASES:
        marks = [pytest.mark.xfail(strict=True, reason=KNOWN[case])] if case in KNOWN else []
        yield pytest.param(case, marks=marks, id=case)


@pytest.mark.parametrize("case", list(_params()))
def test_top_closure(case):
    run_top(0, "closure_bench", BUILD / "verify_closure" / case, case, label=f"verify_closure/{case}")
