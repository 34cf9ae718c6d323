"""Top checker self-test on a port stub of the engine top."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[2] / "lib"))

import mdo_build  # noqa: E402
from mdo_build import ROOT  # noqa: E402

SOURCES = [ROOT / "dv" / "tb" / "top_checker_stub.v", ROOT / "dv" / "sva" / "top_checker.sv"]


def _run(name, testcase=None, counting=True):
    build_dir = mdo_build.build(
        f"verify2/top_checker_{'count' if counting else 'stop'}",
        "mdo_coe_top",
        SOURCES,
        extra_build_args=["+define+MDO_TOP_CHECKER_COUNT"] if counting else [],
        # the bench reads the checker's failure counts one level down
        public_depth=2,
    )
    mdo_build.test(build_dir, "mdo_coe_top", "top_checker_tb", HERE, testcase, label=f"verify2/{name}")


def test_top_checker_counts():
    """Legal traffic and every illegal sequence, with failures counted."""
    _run("top_checker_count")


def test_top_checker_legal_stops_clean():
    """Legal traffic in the normal build, where a failure stops the simulation."""
    _run("top_checker_legal", testcase="legal_traffic", counting=False)


def test_top_checker_illegal_stops(capfd):
    """An illegal sequence in the normal build must stop the run on the expected assertion."""
    # The simulator stops on the assertion, so the runner raises instead of
    # returning results. The output tells a real assertion from a broken build.
    with pytest.raises((AssertionError, RuntimeError)):
        _run("top_checker_illegal", testcase="duplicate_arid", counting=False)
    output = capfd.readouterr()
    text = output.out + output.err
    assert "Assertion failed" in text and "m_axi ARID already outstanding failed" in text
