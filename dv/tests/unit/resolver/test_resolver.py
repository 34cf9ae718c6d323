"""Dependency resolver unit bench, one simulation per test so that a stop on one
assertion does not hide the others."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[2] / "lib"))

import mdo_build  # noqa: E402
from mdo_build import ROOT, file_list  # noqa: E402

SOURCES = [
    path for path in file_list("a") if path.name.startswith("mdo_resolver") or path.name == "mdo_ram_sp.v"
] + [ROOT / "dv" / "sva" / "resolver_checker.sv", ROOT / "dv" / "sva" / "resolver_cover.sv"]

TESTS = [
    "small_graphs",
    "completion_beside_run_start",
    "random_graphs",
    "epoch_wrap",
    "abort_during_wide_walk",
    "abort_and_rerun_beside_wide_walk",
    "load_beside_runs",
    "release_latency",
    "update_rate",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_resolver(testcase):
    build_dir = mdo_build.build("verify2/resolver", "mdo_resolver", SOURCES)
    mdo_build.test(build_dir, "mdo_resolver", "resolver_tb", HERE, testcase, label=f"verify2/resolver_{testcase}")
