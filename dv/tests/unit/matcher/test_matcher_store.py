"""Tag matcher ordered store: wildcards, overflow, capacity, wrap, rate and churn."""

from pathlib import Path

import pytest

import mdo_build
from test_matcher import SOURCES

HERE = Path(__file__).resolve().parent

FULL_WIDTH_CASES = [
    "wildcard_before_and_after_specific",
    "oldest_store_entry_wins",
    "store_removal_positions",
    "store_hazards_back_to_back",
    "meet_beside_wildcard",
    "exact_overflow_keeps_order",
    "full_store_handed_back",
    "rate_at_capacity_with_wildcards",
    "any_source_hot_tag_rate",
    "churn_with_wildcards",
    "reset_with_store_entries",
]
NARROW_CASES = ["store_sequence_wrap", "churn_narrow_with_wildcards"]


@pytest.mark.parametrize("case", FULL_WIDTH_CASES)
def test_matcher_store(case):
    build_dir = mdo_build.build("matcher/unit", "mdo_matcher", SOURCES)
    mdo_build.test(build_dir, "mdo_matcher", "store_tests", HERE, testcase=case, extra_env={"MATCHER_SEQ_W": "24"},
                   label=f"matcher/store_{case}")


@pytest.mark.parametrize("case", NARROW_CASES)
def test_matcher_store_narrow_sequence(case):
    build_dir = mdo_build.build("matcher/narrow", "mdo_matcher", SOURCES, parameters={"SEQ_W": 8})
    mdo_build.test(build_dir, "mdo_matcher", "store_tests", HERE, testcase=case, extra_env={"MATCHER_SEQ_W": "8"},
                   label=f"matcher/store_{case}")
