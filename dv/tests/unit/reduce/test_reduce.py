"""Reduce datapath testbenches, one per variant."""

from pathlib import Path

from mdo_build import ROOT, run, rtl_files

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(["mdo_fp_add", "mdo_reduce_lane_a", "mdo_reduce_lane_h", "mdo_reduce"]) + [
    ROOT / "dv" / "sva" / "reduce_checker.sv"
]


def test_reduce_a():
    run("reduce/a", "mdo_reduce", SOURCES, "reduce_tb", HERE, parameters={"VARIANT": 0},
        extra_env={"MDO_VARIANT": "0"})


def test_reduce_h():
    run("reduce/h", "mdo_reduce", SOURCES, "reduce_tb", HERE, parameters={"VARIANT": 1},
        extra_env={"MDO_VARIANT": "1"})
