"""Shared build of the four-rank top, one per variant."""

import time

from mdo_build import MAKE_ARGS, ROOT, build, build_library, file_list

TOPLEVEL = "mdo_quad_top"

# The engine is verilated once, as a library whose wrapper module
# mdo_quad_engine the four ranks instantiate. Verilated as one design, the top
# took four times the single-threaded verilation of one engine.
ENGINE = "mdo_quad_engine"


def quad_build(variant):
    """Build mdo_quad_top on the engine library of the variant; return its folder."""
    letter = "ah"[variant]
    start = time.monotonic()

    # Build the engine with its port checker bound
    engine = build_library(
        name=f"quad/{letter}_engine",
        toplevel="mdo_coe_top",
        library=ENGINE,
        sources=file_list(letter) + [ROOT / "dv" / "sva" / "top_checker.sv"],
        parameters={"VARIANT": variant},
        make_args=MAKE_ARGS,
    )
    archive = engine / f"lib{ENGINE}.a"

    # Build the four-rank top around it, without coverage counters
    folder = build(
        name=f"quad/{letter}",
        toplevel=TOPLEVEL,
        sources=[engine / f"{ENGINE}.sv", ROOT / "dv" / "tb" / "mdo_quad_top.v"],
        extra_build_args=[str(archive)],
        public_depth=1,
        coverage=False,
        depends=[archive],
    )
    print(f"quad build {letter}: ready after {time.monotonic() - start:.0f} s", flush=True)
    return folder
