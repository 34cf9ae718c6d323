"""Hashed index unit testbench."""

from pathlib import Path

import pytest

import mdo_build
from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(["mdo_ram_sp", "mdo_hash_index"]) + [
    ROOT / "dv" / "sva" / "hash_index_checker.sv",
    ROOT / "dv" / "sva" / "hash_index_cover.sv",
]
PARAMETERS = {"KEY_W": 40, "VALUE_W": 24, "TAG_W": 8}
ENV = {"HIX_KEY_W": "40", "HIX_VALUE_W": "24", "HIX_TAG_W": "8"}


# One item per case on the shared build, short cases first
CASES = mdo_build.ordered_cases(HERE / "hash_index_tb.py", [
    "init_random_ram",
    "reset_mid_traffic",
    "throughput",
    "first_full_random",
    "back_to_back",
    "adversarial_full",
    "churn_at_capacity",
])


@pytest.mark.parametrize("case", CASES)
def test_hash_index(case):
    build_dir = mdo_build.build("hashidx/unit", "mdo_hash_index", SOURCES, PARAMETERS)
    mdo_build.test(build_dir, "mdo_hash_index", "hash_index_tb", HERE, testcase=[case], extra_env=ENV,
                   label=f"hashidx/unit_{case}")


def test_hash_index_duplicate():
    run(
        "hashidx/duplicate",
        "mdo_hash_index",
        SOURCES,
        "duplicate_tb",
        HERE,
        parameters=PARAMETERS,
        extra_build_args=["+define+HASH_INDEX_DUPLICATES_EXPECTED"],
        extra_env=ENV,
    )
