"""Resolver smoke bench: load small graphs, run them and check every release."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "lib"))

from mdo_build import ROOT, rtl_files, run  # noqa: E402

SOURCES = rtl_files(
    [
        "mdo_ram_sp",
        "mdo_resolver_bank",
        "mdo_resolver_count",
        "mdo_resolver_walk",
        "mdo_resolver_cplq",
        "mdo_resolver",
    ]
) + [ROOT / "dv" / "sva" / "resolver_checker.sv", ROOT / "dv" / "sva" / "resolver_cover.sv"]


def test_resolver_smoke():
    run(
        name="resolver",
        toplevel="mdo_resolver",
        sources=SOURCES,
        test_module="resolver_smoke_tb",
        test_dir=Path(__file__).resolve().parent,
    )
