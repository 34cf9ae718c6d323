"""Unit bench of the operand mover."""

from pathlib import Path

import pytest

import mdo_build
from mdo_build import ROOT, rtl_files

HERE = Path(__file__).resolve().parent

SOURCES = rtl_files([
    "mdo_ram_sp",
    "mdo_ram_1r1w",
    "mdo_fifo",
    "mdo_fifo_ram",
    "mdo_mover_slice",
    "mdo_mover_rob",
    "mdo_mover_stream",
    "mdo_mover_read",
    "mdo_mover_copy",
    "mdo_mover_rxd",
    "mdo_mover_write",
    "mdo_mover",
]) + [ROOT / "dv" / "sva" / "mover_checker.sv", ROOT / "dv" / "sva" / "mover_cover.sv"]

# One item per case on the shared build. The short cases that reach the most
# of the unit come first, so that a run stopped at its first failure ends early.
CASES = mdo_build.ordered_cases(HERE / "mover_tests.py", [
    "receive_abort_and_operand_error",
    "reset_mid_traffic",
    "copy_read_slverr",
    "receive_reduce_reverse",
    "stream_read_errors",
    "hq_write_bursts",
    "axiram_stream_and_write",
    "read_clients_take_turns",
    "receive_plain_backpressure",
    "local_copies",
    "stream_reads_interleaved",
    "writes_in_flight_64",
    "reads_in_flight_64",
    "reduce_rate",
    "write_tags_reused",
    "read_latency_backpressure",
    "read_rate_640",
    "chunk_leak_after_errors",
])


@pytest.mark.parametrize("case", CASES)
def test_mover(case):
    folder = mdo_build.build("mover", "mdo_mover", SOURCES)
    mdo_build.test(folder, "mdo_mover", "mover_tests", HERE, testcase=[case], label=f"mover_{case}")
