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

FORMATS = {0: ["FP32", "BF16", "FP16", "E4M3", "E5M2", "INT32"], 1: ["FP64", "FP32", "INT64", "INT32"]}


def _run(variant, folder, cases, extra_env=None):
    """Run `cases` on the shared build of the variant in build/verify5/<folder>."""
    run_top(variant, "recv_data_bench", BUILD / "verify5" / folder, cases, extra_env=extra_env, label=f"verify5/{folder}")


def _sweep_cases():
    return [pytest.param(variant, fmt, id=f"{'ah'[variant]}-{fmt}") for variant in (0, 1) for fmt in FORMATS[variant]]


DATA_CASES_A = [
    "reduce_bf16_8k",
    "reduce_fp32_reverse_pieces",
    "reduce_fp32_unaligned_operand",
    "plain_receives_several_peers",
    "reduce_operand_slverr_first_piece",
]


@pytest.mark.parametrize("case", DATA_CASES_A)
def test_recv_data_a(case):
    _run(0, f"data_a/{case}", [case])


@pytest.mark.parametrize("variant, fmt", _sweep_cases())
def test_recv_reduce_sweep(variant, fmt):
    """Every operator of one format as concurrent receives, bit-exact against the model."""
    _run(variant, f"sweep_{'ah'[variant]}_{fmt}", ["reduce_sweep"], {"MDO_RECV_FORMAT": fmt})


def test_recv_slverr_a():
    _run(0, "slverr_a", ["reduce_operand_slverr"])


def test_recv_slverr_other_a():
    _run(0, "slverr_other_a", ["reduce_operand_slverr_other"])


def test_recv_result_slverr_a():
    _run(0, "result_slverr_a", ["reduce_result_slverr"])


def test_recv_throughput_long_a():
    _run(0, "throughput_long_a", ["throughput_bf16_long"])


def test_recv_throughput_short_a():
    _run(0, "throughput_short_a", ["throughput_bf16_short"])


def test_recv_throughput_e4m3_long_a():
    _run(0, "throughput_e4m3_long_a", ["throughput_e4m3_long"])


def test_recv_throughput_e4m3_short_a():
    _run(0, "throughput_e4m3_short_a", ["throughput_e4m3_short"])


def test_recv_data_h():
    _run(1, "data_h", ["reduce_fp64_8k", "reduce_operand_slverr_first_piece"])


def test_recv_slverr_h():
    _run(1, "slverr_h", ["reduce_operand_slverr"])


def test_recv_slverr_other_h():
    _run(1, "slverr_other_h", ["reduce_operand_slverr_other"])


def test_recv_result_slverr_h():
    _run(1, "result_slverr_h", ["reduce_result_slverr"])


def test_recv_throughput_long_h():
    _run(1, "throughput_long_h", ["throughput_fp64_long"])


def test_recv_throughput_short_h():
    _run(1, "throughput_short_h", ["throughput_fp64_short"])


def test_recv_throughput_prod_long_h():
    _run(1, "throughput_prod_long_h", ["throughput_fp64_prod_long"])


def test_recv_throughput_prod_short_h():
    _run(1, "throughput_prod_short_h", ["throughput_fp64_prod_short"])


# The receive is posted 1,000 cycles before its send, so its first pieces find their operands prefetched


def test_recv_throughput_short_early_a():
    _run(0, "throughput_short_early_a", ["throughput_bf16_short_early"])


def test_recv_throughput_long_early_a():
    _run(0, "throughput_long_early_a", ["throughput_bf16_long_early"])


def test_recv_throughput_e4m3_short_early_a():
    _run(0, "throughput_e4m3_short_early_a", ["throughput_e4m3_short_early"])


def test_recv_throughput_e4m3_long_early_a():
    _run(0, "throughput_e4m3_long_early_a", ["throughput_e4m3_long_early"])


def test_recv_throughput_short_early_h():
    _run(1, "throughput_short_early_h", ["throughput_fp64_short_early"])


def test_recv_throughput_long_early_h():
    _run(1, "throughput_long_early_h", ["throughput_fp64_long_early"])


def test_recv_throughput_prod_short_early_h():
    _run(1, "throughput_prod_short_early_h", ["throughput_fp64_prod_short_early"])


def test_recv_throughput_prod_long_early_h():
    _run(1, "throughput_prod_long_early_h", ["throughput_fp64_prod_long_early"])


@pytest.mark.parametrize("variant", [0, 1], ids=["a", "h"])
def test_recv_allreduce_step(variant):
    """Receive rate of two schedules' reduce receives sharing the reorder buffer (reported, not a target)."""
    _run(variant, f"allreduce_step_{'ah'[variant]}", ["allreduce_step"])
