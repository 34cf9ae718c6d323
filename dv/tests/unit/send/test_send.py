"""Send protocol engine unit testbench."""

from pathlib import Path

from mdo_build import ROOT, rtl_files, run

HERE = Path(__file__).resolve().parent
SOURCES = rtl_files(["mdo_ram_sp", "mdo_fifo", "mdo_hash_index", "mdo_send_list", "mdo_send_order", "mdo_send_issue",
                     "mdo_send_commit", "mdo_send_drain", "mdo_send_stack", "mdo_send"]) + [
    ROOT / "dv" / "sva" / "hash_index_checker.sv",
    ROOT / "dv" / "sva" / "hash_index_cover.sv",
    ROOT / "dv" / "sva" / "send_checker.sv",
]


# The lists insert a key to find it or place it in one request, so an insert
# that finds its key present is expected.
BUILD_ARGS = ["+define+HASH_INDEX_DUPLICATES_EXPECTED"]


def test_send():
    run("send/unit", "mdo_send", SOURCES, "send_tests", HERE, extra_build_args=BUILD_ARGS)
