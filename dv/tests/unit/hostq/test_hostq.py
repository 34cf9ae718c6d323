"""Host queue interface unit tests."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(["mdo_fifo", "mdo_hostq_fetch", "mdo_hostq_cpl", "mdo_hostq"]) + [
    ROOT / "dv" / "sva" / "hostq_checker.sv"
]


def test_hostq():
    run("hostq/hostq", "mdo_hostq", SOURCES, "hostq_tests", HERE)
