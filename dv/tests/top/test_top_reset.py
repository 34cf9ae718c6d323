"""Resets under traffic and stale messages after a reset, on mdo_coe_top."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

# (case, variant); only the reduction shows the variant at the ports
CASES = [
    ("stale_after_reset", 0),
    ("stale_with_new_traffic", 0),
    ("reset_mid_reduction", 0),
    ("reset_mid_reduction", 1),
    ("reset_control_both_ways", 0),
    ("abort_lost_then_rerun", 0),
    ("abort_lost_then_unload", 0),
    ("register_access_at_release", 0),
    ("reset_during_clear", 0),
    ("status_during_clear", 0),
]

# Cases that fail on the design, each with its reason
KNOWN = {}


def _params():
    for case, variant in CASES:
        name = f"{case}_{'ah'[variant]}"
        marks = [pytest.mark.xfail(strict=True, reason=KNOWN[name])] if name in KNOWN else []
        yield pytest.param(case, variant, marks=marks, id=name)


@pytest.mark.parametrize("case, variant", list(_params()))
def test_top_reset(case, variant):
    name = f"{case}_{'ah'[variant]}"
    run_top(variant, "reset_bench", BUILD / "verify_reset" / name, case, label=f"verify_reset/{name}")


# ABORT against the run's end again with reads and writes of host memory taking 64 and 640 cycles
SLOW_CASES = [(case, variant, latency) for latency in (64, 640) for case in ("abort_lost_then_rerun",) for variant in (0, 1)]

# Cases that fail on the design with the slow memory, each with its reason
SLOW_KNOWN = {}


def _slow_params():
    for case, variant, latency in SLOW_CASES:
        name = f"{case}_{'ah'[variant]}_{latency}"
        marks = [pytest.mark.xfail(strict=True, reason=SLOW_KNOWN[name])] if name in SLOW_KNOWN else []
        yield pytest.param(case, variant, latency, marks=marks, id=name)


@pytest.mark.parametrize("case, variant, latency", list(_slow_params()))
def test_top_reset_slow_memory(case, variant, latency):
    name = f"{case}_{'ah'[variant]}_{latency}"
    memory = {"MDO_READ_LATENCY": str(latency), "MDO_WRITE_LATENCY": str(latency)}
    run_top(variant, "reset_bench", BUILD / "verify_reset_slow" / name, case, extra_env=memory, label=f"verify_reset_slow/{name}")
