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

from gate_build import icarus_run, verilator_build  # noqa: E402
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

def _params(kind):
    for variant in VARIANTS:
        yield pytest.param(variant, id=f"{BLOCK}_{'ah'[variant]}")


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
