"""Error and abort unit testbench."""

from pathlib import Path

from mdo_build import ROOT, run, rtl_files

HERE = Path(__file__).resolve().parent


def test_abort():
    sources = rtl_files(["mdo_abort"]) + [ROOT / "dv" / "sva" / "abort_checker.sv"]
    run("dispatch/abort", "mdo_abort", sources, "abort_tb", HERE)
