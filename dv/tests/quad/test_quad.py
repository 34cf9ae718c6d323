"""Collectives on the four-rank top, one shared build per variant."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
# The runner passes sys.path to the simulator as PYTHONPATH
for path in (HERE.parents[1] / "lib", HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import pytest  # noqa: E402

import mdo_build  # noqa: E402
from quad_build import TOPLEVEL, quad_build  # noqa: E402


def _run(variant, folder, cases):
    """Run `cases` of quad_bench on the shared quad build of the variant in build/quad/<folder>."""
    mdo_build.test(
        quad_build(variant),
        TOPLEVEL,
        "quad_bench",
        mdo_build.BUILD / "quad" / folder,
        cases,
        seed=1,
        extra_env={"MDO_VARIANT": str(variant)},
        label=f"quad/{folder}",
    )


# One pytest item per case, so that the cases of a variant run side by side
# on the shared build
CASES_A = [
    "ring_allreduce_bf16",
    "ring_allreduce_fp32",
    "doubling_allreduce_fp32",
    "doubling_allreduce_two_ranks",
    "ring_allreduce_int_three_ranks",
    "binomial_broadcast",
    "ring_allgather",
    "sparse_neighbor_exchange",
    "ring_allreduce_bf16_rerun",
    "ring_allreduce_tight_credits",
    "two_collectives_at_once",
    "ring_allreduce_bf16_large",
]
ABORT_CASES_A = ["read_error_without_data", "read_error_with_data"]
CASES_H = [
    "ring_allreduce_fp64",
    "doubling_allreduce_fp64",
    "doubling_allreduce_two_ranks",
    "binomial_broadcast",
    "ring_allreduce_tight_credits",
    "ring_allreduce_int_three_ranks",
]


@pytest.mark.parametrize("case", CASES_A)
def test_quad_a(case):
    _run(0, f"a_{case}", [case])


@pytest.mark.parametrize("case", ABORT_CASES_A)
def test_quad_abort_a(case):
    _run(0, f"a_{case}", [case])


@pytest.mark.parametrize("case", CASES_H)
def test_quad_h(case):
    _run(1, f"h_{case}", [case])
