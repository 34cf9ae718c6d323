"""Dispatcher unit testbench."""

from pathlib import Path

from mdo_build import ROOT, run, rtl_files

HERE = Path(__file__).resolve().parent


def test_dispatch():
    sources = rtl_files(
        ["mdo_ram_sp", "mdo_ram_1r1w", "mdo_fifo", "mdo_dispatch_ram", "mdo_dispatch_back", "mdo_dispatch_cand", "mdo_dispatch_limit", "mdo_dispatch"]
    ) + [ROOT / "dv" / "sva" / "dispatch_checker.sv"]
    run("dispatch/unit", "mdo_dispatch", sources, "dispatch_tb", HERE)
