"""Register block unit tests."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(["mdo_ram_sp", "mdo_csr"]) + [ROOT / "dv" / "sva" / "csr_checker.sv", ROOT / "dv" / "sva" / "csr_cover.sv"]


def test_csr():
    run("hostq/csr", "mdo_csr", SOURCES, "csr_tests", HERE)


def test_csr_variant_h():
    run("hostq/csr_h", "mdo_csr", SOURCES, "csr_tests", HERE, parameters={"VARIANT": 1})
