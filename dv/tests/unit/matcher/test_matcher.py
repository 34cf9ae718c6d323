"""Tag matcher unit testbench."""

from pathlib import Path

import pytest

import mdo_build
from mdo_build import ROOT, rtl_files

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(["mdo_ram_sp", "mdo_matcher_bins", "mdo_matcher_slots", "mdo_matcher_store",
                     "mdo_matcher"]) + [
    ROOT / "dv" / "sva" / "matcher_checker.sv",
    ROOT / "dv" / "sva" / "matcher_cover.sv",
]
# Short cases first, so that a run stopped at its first failure ends early
FULL_WIDTH_TESTS = [
    "fifo_order",
    "unpost_positions",
    "full_sets_use_store",
    "emptier_set_choice",
    "meet_on_one_set",
    "meet_on_one_bin",
    "back_to_back_rate",
    "wildcards_in_posting_order",
    "reset_in_traffic",
    "full_capacity",
    "churn_mixed",
]
NARROW_TESTS = ["quarter_handback", "unpost_before_any_post", "churn_narrow_sequence"]


# One item per case on the shared build of each sequence width
@pytest.mark.parametrize("case", FULL_WIDTH_TESTS)
def test_matcher(case):
    build_dir = mdo_build.build("matcher/unit", "mdo_matcher", SOURCES)
    mdo_build.test(build_dir, "mdo_matcher", "matcher_tests", HERE, testcase=[case],
                   extra_env={"MATCHER_SEQ_W": "24"}, label=f"matcher/unit_{case}")


@pytest.mark.parametrize("case", NARROW_TESTS)
def test_matcher_narrow_sequence(case):
    build_dir = mdo_build.build("matcher/narrow", "mdo_matcher", SOURCES, parameters={"SEQ_W": 8})
    mdo_build.test(build_dir, "mdo_matcher", "matcher_tests", HERE, testcase=[case],
                   extra_env={"MATCHER_SEQ_W": "8"}, label=f"matcher/narrow_{case}")
