"""Schedule loader unit tests."""

from pathlib import Path

import pytest

import mdo_build
from mdo_build import ROOT, rtl_files

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(
    [
        "mdo_ram_sp",
        "mdo_fifo",
        "mdo_loader_blocks",
        "mdo_loader_fetch",
        "mdo_loader_vertex",
        "mdo_loader_edge",
        "mdo_loader_header",
        "mdo_loader_items",
        "mdo_loader_sched",
        "mdo_loader",
    ]
) + [ROOT / "dv" / "sva" / "loader_checker.sv"]


# One item per case on the shared build of each variant. The short cases that
# reach the most of the unit come first, so that a run stopped at its first
# failure ends early.
CASES = mdo_build.ordered_cases(HERE / "loader_tests.py", [
    "good_loads",
    "rejections",
    "reset_mid_load",
    "uneven_capacity",
    "uniform_capacity",
    "rollback",
])
CASES_H = ["good_loads", "rejections"]


@pytest.mark.parametrize("case", CASES)
def test_loader(case):
    folder = mdo_build.build("loader/a", "mdo_loader", SOURCES)
    mdo_build.test(folder, "mdo_loader", "loader_tests", HERE, testcase=[case],
                   extra_env={"LOADER_VARIANT": "0"}, label=f"loader_a_{case}")


@pytest.mark.parametrize("case", CASES_H)
def test_loader_variant_h(case):
    folder = mdo_build.build("loader/h", "mdo_loader", SOURCES, parameters={"VARIANT": 1})
    mdo_build.test(folder, "mdo_loader", "loader_tests", HERE, testcase=[case], seed=2,
                   extra_env={"LOADER_VARIANT": "1"}, label=f"loader_h_{case}")
