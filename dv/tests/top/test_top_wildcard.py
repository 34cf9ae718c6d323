"""Wildcard receives, several peers, protocol counterexamples and timeouts at the top level."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from mdo_build import BUILD, run_top  # noqa: E402

WILDCARD_CASES = [
    "wildcard_first_sends_later",
    "specific_first_sends_later",
    "wildcard_first_sends_earlier",
    "specific_first_sends_earlier",
    "wildcard_crossing_send",
    "any_source_three_peers_at_once",
    "any_tag_one_peer",
    "wildcard_abort_after_copies_left",
    "wildcard_random_backpressure",
    "wildcard_single_control_credit",
]
PROTOCOL_CASES = [
    "ack_after_fin_ack_cancelled",
    "rcv_rdy_held_at_start",
    "late_ack_after_receive_slot_reused",
    "read_timeout_late_completion",
]


def _run(case):
    run_top(0, "protocol_bench", BUILD / "top_wildcard" / case, case, label=f"top_wildcard/{case}")


@pytest.mark.parametrize("case", WILDCARD_CASES)
def test_top_wildcard(case):
    _run(case)


@pytest.mark.parametrize("case", PROTOCOL_CASES)
def test_top_protocol_races(case):
    _run(case)
