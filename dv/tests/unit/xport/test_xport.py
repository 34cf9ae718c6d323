"""Transport interface unit testbench."""

from pathlib import Path

import mdo_build
from mdo_build import ROOT, rtl_files

HERE = Path(__file__).resolve().parent

SOURCES = rtl_files([
    "mdo_ram_sp",
    "mdo_fifo",
    "mdo_xport_lvt",
    "mdo_xport_issue",
    "mdo_xport_table",
    "mdo_xport_rxd",
    "mdo_xport_inbox",
    "mdo_xport_rdma",
    "mdo_xport",
]) + [ROOT / "dv" / "sva" / "xport_checker.sv", ROOT / "dv" / "sva" / "xport_cover.sv"]


# Both benches share one build, and each names its own results and coverage files
def run_bench(module, label):
    build_dir = mdo_build.build("xport", "mdo_xport", SOURCES)
    mdo_build.test(build_dir, "mdo_xport", module, HERE, label=label)


def test_xport():
    run_bench("xport_tests", "xport")


def test_xport_gate():
    run_bench("xport_gate_tests", "xport_gate")


def test_xport_fault():
    run_bench("xport_fault_tests", "xport_fault")
