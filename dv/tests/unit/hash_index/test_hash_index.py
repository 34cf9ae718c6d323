"""Hashed index unit testbench."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(["mdo_ram_sp", "mdo_hash_index"]) + [ROOT / "dv" / "sva" / "hash_index_checker.sv"]
PARAMETERS = {"KEY_W": 40, "VALUE_W": 24, "TAG_W": 8}
ENV = {"HIX_KEY_W": "40", "HIX_VALUE_W": "24", "HIX_TAG_W": "8"}


def test_hash_index():
    run("hashidx/unit", "mdo_hash_index", SOURCES, "hash_index_tb", HERE, parameters=PARAMETERS, extra_env=ENV)


def test_hash_index_duplicate():
    run(
        "hashidx/duplicate",
        "mdo_hash_index",
        SOURCES,
        "duplicate_tb",
        HERE,
        parameters=PARAMETERS,
        extra_build_args=["+define+HASH_INDEX_DUPLICATES_EXPECTED"],
        extra_env=ENV,
    )
