"""Reduce-on-receive rate benches of mdo_coe_top."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

# BF16 SUM on COE-A and FP64 SUM on COE-H
CASES = ["ahead_1000_short", "ahead_1000_long", "ahead_0_short", "ahead_0_long", "allreduce_step"]

# Cases that miss on the design, with the figure measured
KNOWN = {}


def _params():
    for variant in (0, 1):
        for case in CASES:
            name = f"{case}_{'ah'[variant]}"
            marks = [pytest.mark.xfail(strict=True, reason=KNOWN[name])] if name in KNOWN else []
            yield pytest.param(variant, case, marks=marks, id=name)


@pytest.mark.parametrize("variant, case", list(_params()))
def test_top_rate(variant, case):
    label = f"verify_rate/{case}_{'ah'[variant]}"
    run_top(variant, "rate_bench", BUILD / "verify_rate" / f"{case}_{'ah'[variant]}", case, label=label)
