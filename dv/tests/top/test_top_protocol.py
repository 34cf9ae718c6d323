"""Rendezvous protocol at the top level, with an emulated peer."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from cocotb_tools.runner import get_results, get_runner  # noqa: E402
from mdo_build import BUILD, BUILD_ARGS, INCLUDE, ROOT, file_list  # noqa: E402

NAME = "verify4/top_protocol"
BUILD_DIR = BUILD / NAME
TEST_DIR = HERE.parents[2] / "build" / "verify4" / "top_protocol"

PASSING_CASES = [
    "send_peer_receive_first",
    "send_peer_receive_later",
    "receive_peer_send_first",
    "receive_peer_send_later",
    "many_transfers_backpressure",
    "many_transfers_heavy_backpressure",
    "duplicate_snd_rdy",
    "duplicate_ack_and_snd_rdy",
    "dr02_ack_order",
    "stale_fin_and_fin_ack",
    "control_credit_one",
    "truncated_receive",
]

_runner = get_runner("verilator")
_built = []


def _build():
    # One build serves every group of cases in a session
    if _built:
        return
    _runner.build(
        sources=[str(s) for s in file_list("a") + [ROOT / "dv" / "sva" / "top_checker.sv"]],
        includes=[str(INCLUDE)],
        hdl_toplevel="mdo_coe_top",
        parameters={"VARIANT": 0},
        build_args=BUILD_ARGS,
        build_dir=str(BUILD_DIR),
        always=not os.environ.get("MDO_REUSE_BUILD"),
    )
    _built.append(True)


def _run(cases, results_name):
    _build()
    TEST_DIR.mkdir(parents=True, exist_ok=True)
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "lib"), str(ROOT / "dv"), str(HERE)]), "MDO_VARIANT": "0"}
    results = _runner.test(
        test_module="protocol_bench",
        hdl_toplevel="mdo_coe_top",
        testcase=cases,
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        build_dir=str(BUILD_DIR),
        test_dir=str(TEST_DIR),
        results_xml=str(TEST_DIR / results_name),
        extra_env=env,
    )
    total, failed = get_results(Path(results))
    assert total == len(cases), f"{NAME}: {total} of {len(cases)} cases ran"
    assert failed == 0, f"{NAME}: {failed} of {total} cases failed"


def test_top_protocol():
    _run(PASSING_CASES, "results.xml")
