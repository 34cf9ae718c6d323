"""Tag matcher unit testbench."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(["mdo_ram_sp", "mdo_matcher_bins", "mdo_matcher_slots", "mdo_matcher_store",
                     "mdo_matcher"]) + [
    ROOT / "dv" / "sva" / "matcher_checker.sv"
]
FULL_WIDTH_TESTS = [
    "fifo_order",
    "back_to_back_rate",
    "full_capacity",
    "churn_mixed",
    "unpost_positions",
    "full_sets_use_store",
    "emptier_set_choice",
    "wildcards_in_posting_order",
    "reset_in_traffic",
]
NARROW_TESTS = ["quarter_handback", "churn_narrow_sequence", "unpost_before_any_post"]


def test_matcher():
    run("matcher/unit", "mdo_matcher", SOURCES, "matcher_tests", HERE, testcase=FULL_WIDTH_TESTS,
        extra_env={"MATCHER_SEQ_W": "24"})


def test_matcher_narrow_sequence():
    run("matcher/narrow", "mdo_matcher", SOURCES, "matcher_tests", HERE, parameters={"SEQ_W": 8},
        testcase=NARROW_TESTS, extra_env={"MATCHER_SEQ_W": "8"})
