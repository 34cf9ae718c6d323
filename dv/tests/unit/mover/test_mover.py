"""Unit bench of the operand mover."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent

SOURCES = rtl_files([
    "mdo_ram_sp",
    "mdo_fifo",
    "mdo_mover_slice",
    "mdo_mover_rob",
    "mdo_mover_stream",
    "mdo_mover_read",
    "mdo_mover_copy",
    "mdo_mover_rxd",
    "mdo_mover_write",
    "mdo_mover",
]) + [ROOT / "dv" / "sva" / "mover_checker.sv"]


def test_mover():
    run("mover", "mdo_mover", SOURCES, "mover_tests", HERE)
