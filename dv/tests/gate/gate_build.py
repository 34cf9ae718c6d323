"""Gate-level builds of a synthesized netlist on the platform's cell and macro models."""

import json
import os
import re
import subprocess
import tempfile
import time
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_results

from mdo_build import BUILD, ROOT, build

FLOW = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
MODELS = FLOW / "platforms" / "asap7" / "verilog"
SYNTH = Path(os.environ.get("MDO_SYNTH_DIR", ROOT / "build" / "synth")).resolve()

# The cells carry specify blocks and their own timescale, which the netlist lacks
VERILATOR_ARGS = ["-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD", "--timescale", "1ns/1ps"]
TIMESCALE = ("1ns", "1ps")

MACRO_INSTANCE = re.compile(r"^\s*((?:fakeram|fakeregfile)\w*)\s+\S+\s*\(\s*$")
PORT_CONNECTION = re.compile(r"^\s*\.(\w+)\(")
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;")


class ModelError(RuntimeError):
    """A cell or macro of the netlist has no usable model on the platform."""


def netlist(block, variant):
    """The flow's netlist of `block` that make synth wrote; an error when there is none."""
    path = SYNTH / "results" / "asap7" / f"{block}_v{variant}" / "base" / "1_2_yosys.v"
    if not path.exists():
        raise FileNotFoundError(f"no netlist {path}: run make synth first, or point MDO_SYNTH_DIR at its folder")
    return path


def scan(path, top):
    """The macros that `path` instantiates, with the ports it connects, and the ports of `top`."""
    macros = {}
    ports = []
    current = None
    in_top = False
    with open(path) as text:
        for line in text:
            if line.startswith("module "):
                in_top = re.match(r"module\s+\\?" + re.escape(top) + r"\s*\(", line) is not None
                continue
            if in_top:
                declaration = PORT_DECLARATION.match(line)
                if declaration:
                    direction, high, low, name = declaration.groups()
                    width = int(high) - int(low) + 1 if high is not None else 1
                    ports.append({"name": name, "direction": direction, "width": width})
                    continue
            instance = MACRO_INSTANCE.match(line)
            if instance:
                current = macros.setdefault(instance.group(1), set())
                continue
            if current is not None:
                connection = PORT_CONNECTION.match(line)
                if connection:
                    current.add(connection.group(1))
                elif line.strip() == ");":
                    current = None
    if not ports:
        raise ValueError(f"{path} declares no ports of {top}")
    return macros, ports


def model_ports(path):
    """The port names of the one module that `path` defines."""
    text = re.sub(r"//[^\n]*", "", path.read_text())
    header = re.search(r"\bmodule\s+\w+\s*(?:#\s*\(.*?\)\s*)?\((.*?)\)\s*;", text, re.S)
    if header is None:
        return set()
    return set(re.findall(r"(\w+)\s*(?:,|$)", header.group(1).strip()))


def cell_models():
    """The platform's standard cell models, typical corner and regular threshold, and its empty cells."""
    cells = sorted((MODELS / "stdcell").glob("asap7sc7p5t_*_RVT_*.v"))
    empty = MODELS / "stdcell" / "empty.v"
    if not cells or not empty.exists():
        raise ModelError(f"no standard cell models in {MODELS / 'stdcell'}")
    return cells + [empty]


def macro_models(macros):
    """The platform's model of every macro in `macros`; a ModelError names each one that is unusable."""
    files = []
    problems = []
    for name, connected in sorted(macros.items()):
        path = MODELS / f"{name}.v"
        if not path.exists():
            stub = MODELS / f"{name}.sv"
            kind = "only a black-box stub" if stub.exists() else "no model"
            problems.append(f"{name}: the platform has {kind}")
            continue
        missing = sorted(connected - model_ports(path))
        if missing:
            problems.append(f"{name}: the model has no port {', '.join(missing)}")
            continue
        files.append(path)
    if problems:
        raise ModelError("unusable macro models: " + "; ".join(problems))
    return files


def icarus_check(files):
    """Compile each macro model alone in Icarus; a ModelError names each one that it rejects."""
    problems = []
    for path in files:
        with tempfile.TemporaryDirectory() as folder:
            result = subprocess.run(["iverilog", "-g2012", "-o", str(Path(folder) / "model.vvp"), str(path)],
                                    capture_output=True, text=True, check=False)
        if result.returncode != 0:
            errors = [line for line in result.stderr.splitlines() if "error" in line.lower()]
            problems.append(f"{path.name}: {errors[0] if errors else result.stderr.strip()}")
    if problems:
        raise ModelError("Icarus rejects the macro models: " + "; ".join(problems))


def sources(block, variant):
    """The netlist, its models and its top-level ports."""
    start = time.monotonic()
    path = netlist(block, variant)
    print(f"gate: reading {path}", flush=True)
    macros, ports = scan(path, block)
    print(f"gate: {len(ports)} ports, macros {', '.join(sorted(macros)) or 'none'}, "
          f"read in {time.monotonic() - start:.0f} s", flush=True)
    return path, cell_models(), macro_models(macros), ports


def verilator_build(block, variant):
    """Build the netlist of `block` on Verilator into build/gate/<block>_v<variant>; return its folder."""
    path, cells, macros, _ = sources(block, variant)
    return build(name=f"gate/{block}_v{variant}", toplevel=block, sources=[path] + cells + macros,
                 extra_build_args=VERILATOR_ARGS, public_depth=1, coverage=False)


def icarus_run(block, variant, test_module, test_dir):
    """Build the netlist of `block` on Icarus and run `test_module`; fail unless a test ran and none failed."""
    path, cells, macros, ports = sources(block, variant)
    icarus_check(macros)
    build_dir = BUILD / "gate" / f"{block}_v{variant}_icarus"
    test_dir = Path(test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)
    port_file = test_dir / "ports.json"
    port_file.write_text(json.dumps(ports, indent=1))
    runner = cocotb_runner.get_runner("icarus")

    # Compile, then simulate
    start = time.monotonic()
    runner.build(sources=[str(f) for f in [path] + cells + macros], hdl_toplevel=block, build_dir=str(build_dir),
                 timescale=TIMESCALE, always=True)
    print(f"gate: Icarus compiled {block} in {time.monotonic() - start:.0f} s", flush=True)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=block,
        hdl_toplevel_lang="verilog",
        build_dir=str(build_dir),
        test_dir=str(test_dir),
        results_xml=str(test_dir / "results.xml"),
        extra_env={"MDO_GATE_PORTS": str(port_file)},
    )
    total, failed = get_results(Path(results))
    assert total > 0, f"{block}: no test ran"
    assert failed == 0, f"{block}: {failed} of {total} tests failed"
