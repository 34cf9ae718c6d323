"""Protocol model counterexamples and same-cycle races at the top level."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from mdo_build import BUILD, run_top  # noqa: E402

CASES = [
    "wildcard_posted_while_announced",
    "rcv_rdy_after_fin_cancelled",
    "sender_missed_match_reanswered",
    "wildcard_answer_restarted_on_fin",
    "posted_receive_aborted_after_rcv_rdy",
    "any_source_copy_answered_by_second_rank",
    "receive_timeout_after_peer_send_freed",
    "send_aborted_before_peer_fin",
    "fin_ack_after_generation_wrap",
    "duplicate_snd_rdy_gap_sweep",
    "snd_rdy_meets_receive_post",
    "snd_rdy_meets_wildcard_post",
    "rcv_rdy_meets_send_post",
    "rcv_rdy_any_tag_meets_send_post",
]

# Cases that fail on the current send engine, each with the rule it breaks
ORDER = ("sender rule 2: the engine puts a send restarted by RCV_CANCEL or FIN at the back of its list, "
         "so a later post answers the next RCV_RDY")
KEY = ("Hashed indexes, send matched: the engine keys a send taken for another peer's RCV_RDY by the send's "
       "own peer, so a RCV_CANCEL of the requesting peer misses it and one of the send's peer restarts it")
EXPECTED_FAILURES = {
    "restart_by_cancel_keeps_posting_order": ORDER,
    "restart_by_fin_keeps_posting_order": ORDER,
    "rcv_cancel_keyed_by_request_peer": KEY,
    "reanswer_keyed_by_request_peer": KEY,
    "request_right_behind_cross_peer_restart": (
        KEY + ". An engine that keys it by the requesting peer still lets a RCV_RDY of the send's own peer, taken right "
        "behind the requesting peer's RCV_CANCEL, pass the restart, against arrival order"),
}
PARAMETERS = CASES + [pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=reason))
                      for case, reason in EXPECTED_FAILURES.items()]


@pytest.mark.parametrize("case", PARAMETERS)
def test_top_races(case):
    run_top(0, "races_bench", BUILD / "top_races" / case, case, label=f"top_races/{case}")
