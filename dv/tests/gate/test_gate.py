"""Gate-level runs of the synthesized netlist."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from gate_build import ModelError, icarus_run, verilator_build  # noqa: E402
import mdo_build  # noqa: E402

TESTS = HERE.parent
BLOCK = os.environ.get("MDO_GATE_BLOCK", "mdo_coe_top")
VARIANTS = [int(variant) for variant in os.environ.get("MDO_GATE_VARIANTS", "0 1").split()]

# Bench, its folder and its cases per variant, for each block that has one.
# A unit bench runs every case that reads ports only.
BENCHES = {
    "mdo_coe_top": ("recv_data_bench", TESTS / "top", {0: ["reduce_bf16_8k"], 1: ["reduce_fp64_8k"]}),
    "mdo_csr": ("csr_tests", TESTS / "unit" / "csr", None),
    "mdo_abort": ("abort_tb", TESTS / "unit" / "abort", None),
    "mdo_hostq": ("hostq_tests", TESTS / "unit" / "hostq", None),
    "mdo_reduce": ("reduce_tb", TESTS / "unit" / "reduce", {0: ["mixed", "reset_in_traffic"], 1: ["mixed", "reset_in_traffic"]}),
}

# Unit cases that read a signal inside the block, which the netlist does not keep
INTERNAL = {
    "csr_tests": {"counter_snapshot": "count_lo_q"},
    "hostq_tests": {
        "run_ends_after_sq_read_error": "handle_running",
        "run_ends_after_cq_write_error": "handle_running",
        "run_ends_after_irq_write_error": "handle_running",
    },
}

# Runs that fail on the netlist, each with its reason and the error it raises
PLATFORM_MACROS = (
    "the platform has only black-box stubs of fakeram7_64x256 and fakeram7_128x64, and its "
    "fakeregfile_64x64 and fakeregfile_128x64 models have the single-port pins of a fakeram7, "
    "not the read and write ports of the macros"
)
ICARUS_FAKERAM = "Icarus 13 rejects the platform's fakeram7 models at their edge-sensitive path (posedge clk *> rd_out)"
KNOWN = {
    "bench_mdo_coe_top_a": {"reason": PLATFORM_MACROS, "raises": ModelError},
    "bench_mdo_coe_top_h": {"reason": PLATFORM_MACROS, "raises": ModelError},
    "reset_mdo_coe_top_a": {"reason": PLATFORM_MACROS, "raises": ModelError},
    "reset_mdo_coe_top_h": {"reason": PLATFORM_MACROS, "raises": ModelError},
    "bench_mdo_csr_a": {
        "reason": "the platform's fakeram7_2048x39 model ORs the write data into the old word, so rank_map "
        "reads back wrong peers",
        "raises": AssertionError,
    },
    "reset_mdo_csr_a": {"reason": ICARUS_FAKERAM, "raises": ModelError},
}


def _params(kind):
    for variant in VARIANTS:
        name = f"{kind}_{BLOCK}_{'ah'[variant]}"
        marks = [pytest.mark.xfail(strict=True, **KNOWN[name])] if name in KNOWN else []
        yield pytest.param(variant, marks=marks, id=f"{BLOCK}_{'ah'[variant]}")


@pytest.mark.parametrize("variant", list(_params("bench")))
def test_gate_bench(variant):
    """The block's bench on its netlist in Verilator."""
    if BLOCK not in BENCHES:
        raise ValueError(f"no gate-level bench for {BLOCK}; benches exist for {', '.join(BENCHES)}")
    module, folder, cases = BENCHES[BLOCK]
    if cases is None:
        internal = INTERNAL.get(module, {})
        for case, signal in internal.items():
            print(f"gate: {case} left out, it reads {signal}", flush=True)
        cases = [case for case in mdo_build.cocotb_cases(folder / f"{module}.py") if case not in internal]
    else:
        cases = cases[variant]
    build_dir = verilator_build(BLOCK, variant)
    mdo_build.test(build_dir, BLOCK, module, folder, cases, extra_env={"MDO_VARIANT": str(variant)},
                   label=f"gate/{BLOCK}_{'ah'[variant]}")


@pytest.mark.parametrize("variant", list(_params("reset")))
def test_gate_reset(variant):
    """Every control output of the netlist known after a reset from unknown state, in Icarus."""
    icarus_run(BLOCK, variant, "gate_reset_bench", mdo_build.BUILD / "gate" / f"reset_{BLOCK}_{'ah'[variant]}")
