"""Receive protocol engine unit testbench."""

from pathlib import Path

import pytest

import mdo_build
from mdo_build import ROOT, rtl_files

HERE = Path(__file__).resolve().parent

SOURCES = rtl_files([
    "mdo_ram_sp",
    "mdo_fifo",
    "mdo_hash_index",
    "mdo_recv_table",
    "mdo_recv_queue",
    "mdo_recv_stack",
    "mdo_recv_front",
    "mdo_recv_issue",
    "mdo_recv_prefetch",
    "mdo_recv_update",
    "mdo_recv_list",
    "mdo_recv_xfer",
    "mdo_recv_out",
    "mdo_recv",
]) + [ROOT / "dv" / "sva" / "recv_checker.sv"]


# One item per case on the shared build, the long abort walk last
CASES = mdo_build.ordered_cases(HERE / "recv_tests.py", last=["test_abort_walks_own_slots"])


@pytest.mark.parametrize("case", CASES)
def test_recv(case):
    build_dir = mdo_build.build("recv/unit", "mdo_recv", SOURCES)
    mdo_build.test(build_dir, "mdo_recv", "recv_tests", HERE, testcase=[case], label=f"recv_{case}")
