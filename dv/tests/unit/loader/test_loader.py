"""Schedule loader unit tests."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(
    [
        "mdo_ram_sp",
        "mdo_fifo",
        "mdo_loader_blocks",
        "mdo_loader_fetch",
        "mdo_loader_vertex",
        "mdo_loader_edge",
        "mdo_loader_header",
        "mdo_loader_items",
        "mdo_loader_sched",
        "mdo_loader",
    ]
) + [ROOT / "dv" / "sva" / "loader_checker.sv"]


def test_loader():
    run("loader/a", "mdo_loader", SOURCES, "loader_tests", HERE, extra_env={"LOADER_VARIANT": "0"})


def test_loader_variant_h():
    run(
        "loader/h",
        "mdo_loader",
        SOURCES,
        "loader_tests",
        HERE,
        parameters={"VARIANT": 1},
        seed=2,
        testcase=["good_loads", "rejections"],
        extra_env={"LOADER_VARIANT": "1"},
    )
