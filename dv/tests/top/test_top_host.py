"""Host queue benches of mdo_coe_top: interrupts, abort, counters, fatal errors and reset."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

# Copies, rings and registers look the same on both variants, so COE-A runs them
CASES = [
    "irq_by_count",
    "irq_by_timer",
    "irq_timer_edge",
    "fatal_sq_read",
    "fatal_cq_write",
    "irq_write_error",
    "irq_write_decerr",
    "irq_write_run_end",
    "fatal_ring_run_end",
    "abort_handle_states",
    "abort_race_sweep",
    "abort_64_reads",
    "abort_run_same_doorbell",
    "abort_run_sweep",
    "abort_run_drain_edge",
    "copy_read_errors",
    "copy_write_errors",
    "counters_host_events",
    "counters_message_drops",
    "counters_wr_timeouts",
    "reset_during_fetch",
    "reset_during_copies",
    "reset_first_cycle_write",
]

# Cases that fail on the design, each with its reason
KNOWN = {}


def _params():
    for case in CASES:
        marks = [pytest.mark.xfail(strict=True, reason=KNOWN[case])] if case in KNOWN else []
        yield pytest.param(case, marks=marks, id=case)


@pytest.mark.parametrize("case", list(_params()))
def test_top_host(case):
    run_top(0, "host_bench", BUILD / "verify_host" / case, case, label=f"verify_host/{case}")


# Coalescing again with reads and writes of host memory taking 640 cycles, on both variants
SLOW_MEMORY = {"MDO_READ_LATENCY": "640", "MDO_WRITE_LATENCY": "640"}
SLOW_CASES = [("irq_by_count", 0), ("irq_by_count", 1), ("irq_by_timer", 0), ("irq_by_timer", 1)]

# Cases that fail on the design with the slow memory, each with its reason
SLOW_KNOWN = {}


def _slow_params():
    for case, variant in SLOW_CASES:
        name = f"{case}_{'ah'[variant]}"
        marks = [pytest.mark.xfail(strict=True, reason=SLOW_KNOWN[name])] if name in SLOW_KNOWN else []
        yield pytest.param(case, variant, marks=marks, id=name)


@pytest.mark.parametrize("case, variant", list(_slow_params()))
def test_top_host_slow_memory(case, variant):
    name = f"{case}_{'ah'[variant]}"
    run_top(variant, "host_bench", BUILD / "verify_host_slow" / name, case, extra_env=SLOW_MEMORY, label=f"verify_host_slow/{name}")
