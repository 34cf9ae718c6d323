"""Receive data gate benches of mdo_coe_top."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

# The held cases do not depend on the variant's formats, so COE-A runs them
CASES = ["held_operand_slverr", "held_wr_timeout", "held_host_abort"]

# Completions one cycle after the last beat run on both variants
PROMPT_CASES = ["prompt_completion_one_beat", "prompt_completion_two_beats"]

# Cases that fail on the design, each with its reason
KNOWN = {}


def _params():
    for case in CASES:
        marks = [pytest.mark.xfail(strict=True, reason=KNOWN[case])] if case in KNOWN else []
        yield pytest.param(0, case, marks=marks, id=case)
    for variant in (0, 1):
        for case in PROMPT_CASES:
            name = f"{case}_{'ah'[variant]}"
            marks = [pytest.mark.xfail(strict=True, reason=KNOWN[name])] if name in KNOWN else []
            yield pytest.param(variant, case, marks=marks, id=name)


@pytest.mark.parametrize("variant, case", list(_params()))
def test_top_gate(variant, case):
    name = case if case in CASES else f"{case}_{'ah'[variant]}"
    run_top(variant, "gate_bench", BUILD / "verify_gate" / name, case, label=f"verify_gate/{name}")
