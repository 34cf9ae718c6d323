"""Transport interface unit testbench."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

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


def test_xport():
    run("xport", "mdo_xport", SOURCES, "xport_tests", HERE)


def test_xport_gate():
    run("xport", "mdo_xport", SOURCES, "xport_gate_tests", HERE)
