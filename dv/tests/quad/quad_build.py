"""Shared build of the four-rank top, one per variant."""

import time

from mdo_build import ROOT, build, file_list

TOPLEVEL = "mdo_quad_top"


def quad_build(variant):
    """Build mdo_quad_top with the port checker and cover points bound on every engine; return its folder."""
    letter = "ah"[variant]
    start = time.monotonic()
    folder = build(
        name=f"quad/{letter}",
        toplevel=TOPLEVEL,
        sources=file_list(letter)
        + [
            ROOT / "dv" / "sva" / "top_checker.sv",
            ROOT / "dv" / "sva" / "top_cover.sv",
            ROOT / "dv" / "tb" / "mdo_quad_top.v",
            ROOT / "dv" / "tb" / "mdo_quad_top.vlt",
        ],
        parameters={"VARIANT": variant},
        public_depth=1,
    )
    print(f"quad build {letter}: ready after {time.monotonic() - start:.0f} s", flush=True)
    return folder
