"""Rendezvous protocol at the top level, with an emulated peer."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from mdo_build import BUILD, run_top  # noqa: E402

NAME = "verify4/top_protocol"

PASSING_CASES = [
    "send_peer_receive_first",
    "send_peer_receive_later",
    "receive_peer_send_first",
    "receive_peer_send_later",
    "many_transfers_backpressure",
    "many_transfers_heavy_backpressure",
    "duplicate_snd_rdy",
    "duplicate_ack_and_snd_rdy",
    "dr02_ack_order",
    "stale_fin_and_fin_ack",
    "control_credit_one",
    "truncated_receive",
]


def test_top_protocol():
    run_top(0, "protocol_bench", BUILD / "verify4" / "top_protocol", PASSING_CASES, label=NAME)
