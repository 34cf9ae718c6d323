"""COE-A top-level cases run again on COE-H for the cover points that the COE-H benches do not reach."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

# Each group runs in one simulation, and each case checks its results against
# the reference model as it does on COE-A. The cover points each group reaches
# are listed in doc/verification.rst.
GROUPS = {
    "protocol": ("protocol_bench", [
        "stale_fin_and_fin_ack",
        "truncated_receive",
        "wildcard_first_sends_later",
        "any_tag_one_peer",
        "wildcard_abort_after_copies_left",
        "late_ack_after_receive_slot_reused",
    ]),
    "host": ("host_bench", [
        "irq_by_timer",
        "fatal_sq_read",
        "fatal_cq_write",
        "irq_write_error",
        "abort_64_reads",
        "counters_wr_timeouts",
    ]),
    "rings": ("top_bench", ["fetch_error", "rerun_epoch_wrap", "completion_ring_wrap", "run_timeout"]),
    "enable": ("ring_bench", ["enable_cleared_with_fetched_commands"]),
    "walk": ("errors_bench", ["dr06_abort_rerun_during_long_walk"]),
    "stale": ("reset_bench", ["stale_after_reset", "stale_with_new_traffic"]),
    "index": ("closure_bench", ["index_full_send"]),
}


@pytest.mark.parametrize("group", list(GROUPS))
def test_top_cover_h(group):
    module, cases = GROUPS[group]
    run_top(1, module, BUILD / "verify_cover_h" / group, cases, label=f"verify_cover_h/{group}")
