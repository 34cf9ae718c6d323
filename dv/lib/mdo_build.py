"""Build and run one cocotb test bench on Verilator with the project's flags."""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
# MDO_RTL_DIR and MDO_BUILD_DIR let the mutation runner test a changed copy
RTL = Path(os.environ.get("MDO_RTL_DIR", ROOT / "rtl")).resolve()
INCLUDE = RTL / "include"
BUILD = Path(os.environ.get("MDO_BUILD_DIR", ROOT / "build")).resolve()

# Assertions on, unknown values randomized at start and on X assignments.
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
    "-CFLAGS",
    "-O1",
]


def rtl_files(names):
    """Return paths of rtl/<name>.v for each module name."""
    return [RTL / f"{name}.v" for name in names]


def file_list(variant="a"):
    """Return the RTL sources named by rtl/coe_<variant>.f."""
    sources = []
    for line in (RTL / f"coe_{variant}.f").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("//", "#", "+incdir")):
            sources.append(RTL / line)
    return sources


def run(
    name,
    toplevel,
    sources,
    test_module,
    test_dir,
    parameters=None,
    seed=1,
    testcase=None,
    extra_build_args=(),
    extra_env=None,
):
    """Build `toplevel` from `sources` into build/<name> and run `test_module`.

    Fails unless at least one test ran and none failed.
    """
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in sources],
        includes=[str(INCLUDE)],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=BUILD_ARGS + list(extra_build_args),
        build_dir=str(build_dir),
        always=True,
    )
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "lib"), str(ROOT / "dv"), str(test_dir)])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        build_dir=str(build_dir),
        test_dir=str(test_dir),
        # one results file per build, so benches sharing a test folder can run at once
        results_xml=str(build_dir / "results.xml"),
        extra_env=env,
    )
    total, failed = get_results(Path(results))
    assert total > 0, f"{name}: no test ran"
    assert failed == 0, f"{name}: {failed} of {total} tests failed"
