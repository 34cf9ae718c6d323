"""Top-level benches of mdo_coe_top on both variants."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

from mdo_build import BUILD, run_top  # noqa: E402

# The large cases, kept apart so they can be listed or skipped by name
CAPACITY_CASES = [
    "space_exhaustion",
    "no_free_handle",
    "capacity_64_schedules",
    "capacity_uneven",
]
BASIC_CASES = [
    "register_reset_values",
    "register_write_behind_response",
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


def _run(name, variant, cases):
    env = {}
    if "MDO_TOP_SCALE" in os.environ:
        env["MDO_TOP_SCALE"] = os.environ["MDO_TOP_SCALE"]
    run_top(variant, "top_bench", BUILD / "verify" / name, cases, extra_env=env, label=f"verify/{name}")


# One pytest item per case, so that the cases run side by side on the shared build
@pytest.mark.parametrize("case", BASIC_CASES)
def test_top_a(case):
    _run(f"top_a/{case}", 0, [case])


@pytest.mark.parametrize("case", CAPACITY_CASES)
def test_top_a_capacity(case):
    _run(f"top_a_capacity/{case}", 0, [case])


@pytest.mark.parametrize("case", VARIANT_H_CASES)
def test_top_h(case):
    _run(f"top_h/{case}", 1, [case])
