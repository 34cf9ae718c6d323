"""Receive data benches of mdo_coe_top on the shared build of each variant."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

SHORT_LATENCY_MISS = pytest.mark.xfail(
    strict=True,
    reason="known issue: 0.770 beats per cycle with a short transport latency, under the 0.9 target",
)


def _run(variant, folder, cases):
    """Run `cases` on the shared build of the variant in build/verify5/<folder>."""
    run_top(variant, "recv_data_bench", BUILD / "verify5" / folder, cases, label=f"verify5/{folder}")


def test_recv_data_a():
    _run(
        0,
        "data_a",
        [
            "reduce_bf16_8k",
            "reduce_fp32_reverse_pieces",
            "reduce_fp32_unaligned_operand",
            "plain_receives_several_peers",
            "reduce_operand_slverr_first_piece",
        ],
    )


def test_recv_slverr_a():
    _run(0, "slverr_a", ["reduce_operand_slverr"])


def test_recv_throughput_long_a():
    _run(0, "throughput_long_a", ["throughput_bf16_long"])


@SHORT_LATENCY_MISS
def test_recv_throughput_short_a():
    _run(0, "throughput_short_a", ["throughput_bf16_short"])


def test_recv_data_h():
    _run(1, "data_h", ["reduce_fp64_8k", "reduce_operand_slverr_first_piece"])


def test_recv_slverr_h():
    _run(1, "slverr_h", ["reduce_operand_slverr"])


def test_recv_throughput_long_h():
    _run(1, "throughput_long_h", ["throughput_fp64_long"])


@SHORT_LATENCY_MISS
def test_recv_throughput_short_h():
    _run(1, "throughput_short_h", ["throughput_fp64_short"])
