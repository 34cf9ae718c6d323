"""Receive protocol engine unit testbench."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent

SOURCES = rtl_files([
    "mdo_ram_sp",
    "mdo_fifo",
    "mdo_hash_index",
    "mdo_xport_lvt",
    "mdo_recv_bitmap",
    "mdo_recv_front",
    "mdo_recv_issue",
    "mdo_recv_prefetch",
    "mdo_recv_update",
    "mdo_recv_list",
    "mdo_recv_xfer",
    "mdo_recv_out",
    "mdo_recv",
]) + [ROOT / "dv" / "sva" / "recv_checker.sv"]


def test_recv():
    run("recv/unit", "mdo_recv", SOURCES, "recv_tests", HERE)
