"""Top-level cases written for the cover points of the test plan, on both variants."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

CASES = [
    "weighted_copies",
    "limit_held_receives",
    "rcv_cancel_from_peer",
    "bulk_tags_all_out",
    "limit_held_sends",
    "weighted_transfers",
    "incarnation_written_mid_run",
]

# Cases that fail on the design, each with its reason
KNOWN = {}


def _params():
    for variant in (0, 1):
        for case in CASES:
            name = f"{case}_{'ah'[variant]}"
            marks = [pytest.mark.xfail(strict=True, reason=KNOWN[name])] if name in KNOWN else []
            yield pytest.param(variant, case, marks=marks, id=name)


@pytest.mark.parametrize("variant, case", list(_params()))
def test_top_cover(variant, case):
    name = f"{case}_{'ah'[variant]}"
    run_top(variant, "cover_bench", BUILD / "verify_cover" / name, case, label=f"verify_cover/{name}")
