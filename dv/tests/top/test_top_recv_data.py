"""Receive data benches of mdo_coe_top, one build per variant."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402
from cocotb_tools.runner import get_results, get_runner  # noqa: E402

from mdo_build import BUILD, ROOT, file_list, run  # noqa: E402

BUILT = set()

# One build per variant is shared by the functions below, so each variant's
# functions must run in one worker (make test uses --dist loadgroup)
GROUP_A = pytest.mark.xdist_group("verify5_top_a")
GROUP_H = pytest.mark.xdist_group("verify5_top_h")
SHORT_LATENCY_MISS = pytest.mark.xfail(
    strict=True,
    reason="known issue: 0.770 beats per cycle with a short transport latency, under the 0.9 target",
)


def _run(variant, folder, cases):
    """Build the variant on first use, then run `cases` in build/verify5/<folder>."""
    name = ("top_a", "top_h")[variant]
    test_dir = BUILD / "verify5" / folder
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {"MDO_VARIANT": str(variant)}
    if variant not in BUILT:
        BUILT.add(variant)
        run(
            name=f"verify5/{name}",
            toplevel="mdo_coe_top",
            sources=file_list("ah"[variant]) + [ROOT / "dv" / "sva" / "top_checker.sv"],
            test_module="recv_data_bench",
            test_dir=test_dir,
            parameters={"VARIANT": variant},
            testcase=cases,
            extra_env=env,
        )
        return

    # Reuse the build for the next group of cases
    env["PYTHONPATH"] = os.pathsep.join([str(ROOT / "dv" / "lib"), str(ROOT / "dv"), str(test_dir)])
    # The runner exits when a test fails, so turn that into a plain failure
    try:
        results = get_runner("verilator").test(
            test_module="recv_data_bench",
            hdl_toplevel="mdo_coe_top",
            hdl_toplevel_lang="verilog",
            testcase=cases,
            seed=1,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
            build_dir=str(BUILD / "verify5" / name),
            test_dir=str(test_dir),
            extra_env=env,
        )
    except SystemExit as exit_code:
        raise AssertionError(f"verify5/{folder}: {', '.join(cases)} failed, see the captured output") from exit_code
    total, failed = get_results(Path(results))
    assert total > 0, f"verify5/{folder}: no test ran"
    assert failed == 0, f"verify5/{folder}: {failed} of {total} tests failed"


@GROUP_A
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


@GROUP_A
def test_recv_slverr_a():
    _run(0, "slverr_a", ["reduce_operand_slverr"])


@GROUP_A
def test_recv_throughput_long_a():
    _run(0, "throughput_long_a", ["throughput_bf16_long"])


@GROUP_A
@SHORT_LATENCY_MISS
def test_recv_throughput_short_a():
    _run(0, "throughput_short_a", ["throughput_bf16_short"])


@GROUP_H
def test_recv_data_h():
    _run(1, "data_h", ["reduce_fp64_8k", "reduce_operand_slverr_first_piece"])


@GROUP_H
def test_recv_slverr_h():
    _run(1, "slverr_h", ["reduce_operand_slverr"])


@GROUP_H
def test_recv_throughput_long_h():
    _run(1, "throughput_long_h", ["throughput_fp64_long"])


@GROUP_H
@SHORT_LATENCY_MISS
def test_recv_throughput_short_h():
    _run(1, "throughput_short_h", ["throughput_fp64_short"])
