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
    "restart_by_cancel_keeps_posting_order",
    "restart_by_fin_keeps_posting_order",
    "rcv_cancel_keyed_by_request_peer",
    "reanswer_keyed_by_request_peer",
    "request_right_behind_cross_peer_restart",
]


@pytest.mark.parametrize("case", CASES)
def test_top_races(case):
    run_top(0, "races_bench", BUILD / "top_races" / case, case, label=f"top_races/{case}")
