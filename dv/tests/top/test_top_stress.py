"""Seeded random stress of mdo_coe_top on both variants."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

# Seeds run by make test. Seed modulo 4 picks the fault: none, AXI read error,
# transport error, host abort.
SEEDS = {0: [1, 2, 3, 4, 5, 6, 7, 8], 1: [1, 2, 3, 4, 5, 6, 7, 8]}

# make soak sets MDO_STRESS_SOAK to a count and runs that many further seeds per variant
SOAK = int(os.environ.get("MDO_STRESS_SOAK", "0"))
SOAK_FIRST = 1000

# Seeds that fail on the design, by variant, each with its reason
KNOWN = {0: {}, 1: {}}


def _params():
    for variant, seeds in SEEDS.items():
        if SOAK:
            seeds = range(SOAK_FIRST, SOAK_FIRST + SOAK)
        for seed in seeds:
            reason = KNOWN[variant].get(seed)
            marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
            yield pytest.param(variant, seed, marks=marks, id=f"{'ah'[variant]}-{seed}")


@pytest.mark.parametrize("variant,seed", list(_params()))
def test_top_stress(variant, seed):
    label = f"stress_{'ah'[variant]}/seed_{seed}"
    run_top(variant, "stress_bench", BUILD / f"stress_{'ah'[variant]}" / f"seed_{seed}", "random_traffic", extra_env={"MDO_STRESS_SEED": str(seed)}, label=label)
