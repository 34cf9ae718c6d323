"""Top-level benches of mdo_coe_top, one per variant."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from mdo_build import ROOT, file_list, run  # noqa: E402

# The large cases, kept apart so they can be listed or skipped by name
CAPACITY_CASES = [
    "space_exhaustion",
    "no_free_handle",
    "capacity_64_schedules",
    "capacity_uneven",
]
BASIC_CASES = [
    "register_reset_values",
    "reset_in_mid_traffic",
    "load_run_rerun_unload",
    "rerun_epoch_wrap",
    "copy_dag_latency",
    "handle_states",
    "run_timeout",
    "loader_rejections",
    "fetch_error",
    "completion_ring_wrap",
    "doorbells_during_fetch",
    "collective_images_load",
]

# Cases where the variant changes what is seen at the ports
VARIANT_H_CASES = [
    "register_reset_values",
    "load_run_rerun_unload",
    "loader_rejections",
    "collective_images_load",
]


def _run(name, variant, testcase=None):
    env = {"MDO_VARIANT": str(variant)}
    if "MDO_TOP_SCALE" in os.environ:
        env["MDO_TOP_SCALE"] = os.environ["MDO_TOP_SCALE"]
    run(
        name=f"verify/{name}",
        toplevel="mdo_coe_top",
        sources=file_list("a" if variant == 0 else "h") + [ROOT / "dv" / "sva" / "top_checker.sv"],
        test_module="top_bench",
        # Each bench runs in its own directory, so two can run at once
        test_dir=HERE.parents[2] / "build" / "verify" / name,
        parameters={"VARIANT": variant},
        testcase=testcase,
        extra_env=env,
    )


def test_top_a():
    _run("top_a", 0, BASIC_CASES + CAPACITY_CASES)


def test_top_h():
    _run("top_h", 1, VARIANT_H_CASES)
