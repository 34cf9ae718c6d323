"""Build and run cocotb benches on Verilator with the project's flags."""

import ast
import fcntl
import hashlib
import os
import re
import resource
import shutil
import subprocess
import time
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_results

ROOT = Path(__file__).resolve().parents[2]
# MDO_RTL_DIR and MDO_BUILD_DIR let the mutation runner test a changed copy
RTL = Path(os.environ.get("MDO_RTL_DIR", ROOT / "rtl")).resolve()
INCLUDE = RTL / "include"
BUILD = Path(os.environ.get("MDO_BUILD_DIR", ROOT / "build")).resolve()

# Parallel C++ jobs of one build
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("MDO_BUILD_JOBS", "4"))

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
]

# Compiler optimization of the model, passed to make as Verilator's own
# variables. The code that runs once (construction and initialization) is most
# of the C++ of a large design and is left unoptimized to keep builds short.
# The code that runs every cycle must be optimized: unoptimized, every
# wide-word operation is an out-of-line call and the benches run four to eight
# times slower. -CFLAGS cannot set either, because it follows them on the
# compiler's command line and would apply to both.
MAKE_ARGS = ["OPT_SLOW=-O0", "OPT_FAST=-O1"]

# The four-rank top around the engine library holds only the four instances
# and keeps its per-cycle code unoptimized. The engine library itself is
# compiled with MAKE_ARGS, because its unoptimized per-cycle code took three
# quarters of the processor time of the collectives.
UNOPTIMIZED_TOPLEVELS = {"mdo_quad_top"}
UNOPTIMIZED_MAKE_ARGS = ["OPT_SLOW=-O0", "OPT_FAST=-O0"]

# Compile through ccache where it is installed. Builds of one run share the
# Verilator runtime and cocotb's main, and a mutant shares every C++ file that
# its one-line change leaves alone. The cache lives in the main build folder,
# so a fresh clone starts cold and mutant builds elsewhere still find it.
CACHE_ARGS = ["OBJCACHE=ccache"] if shutil.which("ccache") else []
os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros")

PLUSARGS = ["+verilator+rand+reset+2"]

# make test sets MDO_COVERAGE_DIR, and then every build counts line, branch and
# cover-point coverage and every run writes its own .dat file there, under the
# variant it belongs to (a, h, or common for units that have no VARIANT)
COVERAGE_DIR = os.environ.get("MDO_COVERAGE_DIR")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


class VerilatorRunner(cocotb_runner.Verilator):
    """The cocotb Verilator runner with VPI access limited to the upper levels.

    The stock runner makes every signal public and writable, which keeps
    Verilator from optimizing and doubles the C++ that the compiler must build.
    The benches drive and read the top level's ports, and a few read a bound
    checker one level down, so public_depth levels are enough.
    """

    public_depth = 1
    make_args = MAKE_ARGS
    label = ""

    def _build_command(self):
        commands = super()._build_command()
        verilate = []
        for argument in commands[0]:
            if argument == "--public-flat-rw":
                verilate += ["--public-depth", str(self.public_depth)]
            else:
                verilate.append(argument)
        commands[0] = verilate
        commands[1] = commands[1] + self.make_args + CACHE_ARGS
        return commands

    def _execute_cmds(self, cmds, cwd, stdout=None):
        for cmd in cmds:
            run_timed(self.label, cmd, cwd, self.env, stdout)


def run_timed(label, cmd, cwd, env=None, stdout=None):
    """Run one build command, recording its time when it verilates or compiles."""
    step = {"verilator": "verilate", "make": "compile"}.get(Path(cmd[0]).name)
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    start = time.monotonic()
    result = subprocess.run(cmd, cwd=cwd, env=env, check=False, stdout=stdout,
                            stderr=None if stdout is None else subprocess.STDOUT)
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    processor = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)
    if step:
        record_time(label, step, time.monotonic() - start, processor)
    if result.returncode != 0:
        raise RuntimeError(f"Command failed with return code: {result.returncode}")


def record_time(label, step, wall, processor):
    """Print the time of one build step and add it to build/times.txt."""
    line = f"{label} {step} {wall:.1f} s wall {processor:.1f} s processor"
    print(f"build: {line}", flush=True)
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "times.txt", "a") as times:
        times.write(line + "\n")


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


def _fingerprint(toplevel, sources, parameters, build_args, make_args, public_depth, depends=()):
    """Hash of everything a build depends on: sources, includes, libraries, options."""
    digest = hashlib.sha256()
    digest.update(repr((toplevel, sorted(parameters.items()), build_args, make_args, public_depth)).encode())
    includes = sorted(INCLUDE.glob("*.vh")) if INCLUDE.exists() else []
    for path in [Path(s) for s in list(sources) + list(depends)] + includes:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def _coverage_group(toplevel, sources, parameters):
    """The variant whose coverage a build adds to: a, h, or common."""
    declaration = re.compile(r"\bmodule\s+" + re.escape(toplevel) + r"\b")
    for source in sources:
        text = Path(source).read_text(errors="replace")
        if declaration.search(text):
            if re.search(r"\bparameter\s+(?:integer\s+)?VARIANT\b", text):
                return "ah"[int(parameters.get("VARIANT", 0))]
            return "common"
    return "common"


def build(name, toplevel, sources, parameters=None, extra_build_args=(), public_depth=1, coverage=True,
          depends=()):
    """Build `toplevel` into build/<name> unless an identical build is there; return its folder.

    A lock file makes concurrent callers wait for one build and then share it.
    `depends` names further files, such as linked libraries, whose change forces
    a rebuild.
    """
    build_dir = BUILD / name
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    parameters = dict(parameters or {})
    coverage = coverage and bool(COVERAGE_DIR)
    build_args = BUILD_ARGS + list(extra_build_args) + (COVERAGE_ARGS if coverage else [])
    stamp = build_dir / "mdo_build.stamp"
    make_args = UNOPTIMIZED_MAKE_ARGS if toplevel in UNOPTIMIZED_TOPLEVELS else MAKE_ARGS
    key = _fingerprint(toplevel, sources, parameters, build_args, make_args, public_depth, depends)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == key and (build_dir / toplevel).exists():
            print(f"build: {name} is up to date", flush=True)
            return build_dir
        print(f"build: verilating {toplevel} into {build_dir}", flush=True)
        stamp.unlink(missing_ok=True)
        runner = VerilatorRunner()
        runner.public_depth = public_depth
        runner.make_args = make_args
        runner.label = name
        runner.build(
            sources=[str(s) for s in sources],
            includes=[str(INCLUDE)],
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_args=build_args,
            build_dir=str(build_dir),
            always=True,
        )
        # Name the coverage group before the stamp, so that a run waiting on the
        # lock never finds the build without it and writes its data elsewhere
        group = build_dir / "mdo_coverage_group"
        if coverage:
            group.write_text(_coverage_group(toplevel, sources, parameters))
        else:
            group.unlink(missing_ok=True)
        stamp.write_text(key)
    return build_dir


def build_library(name, toplevel, library, sources, parameters=None, make_args=MAKE_ARGS):
    """Build `toplevel` as the Verilator library `library` into build/<name>; return the folder.

    The folder holds lib<library>.a and the wrapper module <library>.sv that
    instantiates it. The model is built without coverage counters.
    """
    build_dir = BUILD / name
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    parameters = dict(parameters or {})
    build_args = BUILD_ARGS + ["--lib-create", library]
    archive = build_dir / f"lib{library}.a"
    stamp = build_dir / "mdo_build.stamp"
    key = _fingerprint(toplevel, sources, parameters, build_args, make_args, 0)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == key and archive.exists():
            print(f"build: {name} is up to date", flush=True)
            return build_dir
        print(f"build: verilating {toplevel} as library {library} into {build_dir}", flush=True)
        stamp.unlink(missing_ok=True)
        build_dir.mkdir(parents=True, exist_ok=True)
        verilate_command = (
            [shutil.which("verilator") or "verilator", "--cc", "-Mdir", str(build_dir), "--top-module", toplevel]
            + build_args
            + [f"-I{INCLUDE}"]
            + [f"-G{parameter}={value}" for parameter, value in parameters.items()]
            + [str(s) for s in sources]
        )
        compile_command = ["make", "-j", str(cocotb_runner.MAX_PARALLEL_BUILD_JOBS), "-C", str(build_dir),
                    "-f", f"V{toplevel}.mk"] + list(make_args) + CACHE_ARGS
        for command in (verilate_command, compile_command):
            run_timed(name, command, build_dir)
        stamp.write_text(key)
    return build_dir


def test(build_dir, toplevel, test_module, test_dir, testcase=None, seed=1, extra_env=None, label=None):
    """Run `test_module` from `test_dir` on a finished build; fail unless a test ran and none failed."""
    label = label or Path(test_dir).name
    test_dir = Path(test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)
    results_dir = Path(build_dir) / "results"
    results_dir.mkdir(exist_ok=True)
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "lib"), str(ROOT / "dv"), str(test_dir)])}
    # NumPy's BLAS threads only spin in a simulation, which makes no matrix products
    env["OPENBLAS_NUM_THREADS"] = "1"
    env.update(extra_env or {})
    plusargs = PLUSARGS + [f"+verilator+seed+{seed}"]
    group = Path(build_dir) / "mdo_coverage_group"
    if COVERAGE_DIR and group.exists():
        folder = Path(COVERAGE_DIR) / group.read_text().strip()
        folder.mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{folder / label.replace('/', '_')}.dat")
    try:
        results = VerilatorRunner().test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=plusargs,
            build_dir=str(build_dir),
            test_dir=str(test_dir),
            # one results file per run, so runs sharing a build or a folder can go at once
            results_xml=str(results_dir / f"{label.replace('/', '_')}.xml"),
            extra_env=env,
        )
    except SystemExit as error:
        raise AssertionError(f"{label}: the simulator exited with {error.code}") from error
    total, failed = get_results(Path(results))
    assert total > 0, f"{label}: no test ran"
    if testcase:
        cases = [testcase] if isinstance(testcase, str) else list(testcase)
        assert total == len(cases), f"{label}: {total} of {len(cases)} cases ran"
    assert failed == 0, f"{label}: {failed} of {total} tests failed"


def cocotb_cases(module_path):
    """Names of the cocotb tests of a bench module, in file order."""
    names = []
    for node in ast.parse(Path(module_path).read_text()).body:
        if not isinstance(node, ast.AsyncFunctionDef):
            continue
        for decorator in node.decorator_list:
            target = decorator.func if isinstance(decorator, ast.Call) else decorator
            if isinstance(target, ast.Attribute) and target.attr == "test" and getattr(target.value, "id", "") == "cocotb":
                names.append(node.name)
    return names


def ordered_cases(module_path, first=(), last=()):
    """The bench's cocotb tests, the names in `first` leading and those in `last` trailing.

    A listed name that the module does not define is an error, and the cases
    that are not listed keep their file order in the middle.
    """
    cases = cocotb_cases(module_path)
    unknown = [name for name in list(first) + list(last) if name not in cases]
    if unknown:
        raise ValueError(f"{Path(module_path).name} defines no test {', '.join(unknown)}")
    middle = [name for name in cases if name not in first and name not in last]
    return list(first) + middle + list(last)


def top_build(variant):
    """The shared build of mdo_coe_top with its port checker and cover points, one per variant."""
    letter = "ah"[variant]
    return build(
        name=f"top/{letter}",
        toplevel="mdo_coe_top",
        sources=file_list(letter) + [ROOT / "dv" / "sva" / name for name in ("top_checker.sv", "top_cover.sv", "engine_cover.sv")],
        parameters={"VARIANT": variant},
    )


def run_top(variant, test_module, test_dir, testcase=None, seed=1, extra_env=None, label=None):
    """Run a top-level bench on the shared build of its variant."""
    env = {"MDO_VARIANT": str(variant)}
    env.update(extra_env or {})
    test(top_build(variant), "mdo_coe_top", test_module, test_dir, testcase, seed, env, label)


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
    public_depth=1,
):
    """Build `toplevel` from `sources` into build/<name> and run `test_module` in `test_dir`."""
    build_dir = build(name, toplevel, sources, parameters, extra_build_args, public_depth)
    test(build_dir, toplevel, test_module, test_dir, testcase, seed, extra_env, name)
