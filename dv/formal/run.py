#!/usr/bin/env python3
"""SymbiYosys proofs at reduced sizes"""

import argparse
import os
import re
import signal
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "formal"

# Proofs that fail on the current RTL. Each has a line in the README's
# Known issues table; a counterexample is then expected, anything else fails.
KNOWN_FAILURES = set()


def read_settings(sby_text):
    """Return the mode, the depth and the size overrides of one .sby file."""
    mode = re.search(r"^mode\s+(\w+)", sby_text, re.M).group(1)
    depth = int(re.search(r"^depth\s+(\d+)", sby_text, re.M).group(1))
    sizes = re.findall(r"^#\s*size\s+(\S+)\s+(\w+)\s+(\S+)\s*$", sby_text, re.M)
    return mode, depth, sizes


def stage_sources(work, sizes):
    """Copy the RTL and harnesses and set the reduced sizes in the copy."""
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for harness in list(HERE.glob("*.sv")) + list(HERE.glob("*.v")):
        shutil.copy(harness, work / harness.name)
    for rel_path, name, value in sizes:
        path = work / rel_path
        text = path.read_text()
        pattern = re.compile(r"^(\s*(?:localparam|parameter)\s+(?:\[[^\]]*\]\s*)?%s\s*=\s*)[^;,)\n]+" % name, re.M)
        text, count = pattern.subn(lambda match: match.group(1) + value, text)
        if count != 1:
            raise RuntimeError("%s: %d definitions of %s" % (rel_path, count, name))
        path.write_text(text)


def run_proof(sby_path, out_dir, limit):
    name = sby_path.stem
    sby_text = sby_path.read_text()
    mode, depth, sizes = read_settings(sby_text)
    engine = re.search(r"^\[engines\]\s*\n(.+)$", sby_text, re.M).group(1).strip()
    if mode == "prove":
        kind = "unbounded, %s" % ("PDR" if "pdr" in engine else "k-induction with " + engine.split()[-1])
    else:
        kind = "bounded"
    sizes_text = ", ".join("%s=%s" % (key, value) for _, key, value in sizes) or "full size"
    print("formal %s: mode %s (%s), depth %d, %s" % (name, mode, kind, depth, sizes_text), flush=True)

    # stage the sources
    work = out_dir / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    stage_sources(work, sizes)
    shutil.copy(sby_path, work / sby_path.name)

    # run sby and take its verdict
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    start = time.time()
    # sby runs in a session of its own so that a time-out stops its solvers too
    process = subprocess.Popen(["sby", "-f", sby_path.name], cwd=work, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        log = "time-out after %d s" % limit
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    wall = time.time() - start
    cpu = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)
    (work / "run.txt").write_text(log)

    found = re.findall(r"DONE \((\w+), rc=\d+\)", log)
    status = found[-1] if found else ("TIMEOUT" if log.startswith("time-out") else "ERROR")
    if name in KNOWN_FAILURES:
        ok = status == "FAIL"
    else:
        ok = status == "PASS"
    print("formal %s: %s in %.1f s (%.1f s processor)%s" % (
        name, status, wall, cpu, "" if ok else ", see %s" % (work / "run.txt")), flush=True)
    if not ok:
        for line in log.splitlines():
            if "Assert failed" in line or "ERROR" in line or "summary" in line:
                print("  " + line.strip())
    return name, mode, depth, status, cpu, ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--limit", type=int, default=600, help="wall-clock limit of one proof, seconds")
    parser.add_argument("proofs", nargs="*", help="proof names (default: every .sby file)")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby not found on PATH")
        return 1
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    files = sorted(HERE.glob("*.sby"))
    if args.proofs:
        files = [HERE / ("%s.sby" % name) for name in args.proofs]

    results = [run_proof(path, out_dir, args.limit) for path in files]

    # summary
    print("formal: %-22s %-6s %5s %-8s %9s" % ("proof", "mode", "depth", "result", "processor"))
    for name, mode, depth, status, cpu, ok in results:
        print("formal: %-22s %-6s %5d %-8s %8.1fs%s" % (
            name, mode, depth, status, cpu, "" if ok else "  FAILED"))
    total = sum(row[4] for row in results)
    failed = [row[0] for row in results if not row[5]]
    print("formal: %d proofs, %.1f s processor time, %d failed" % (len(results), total, len(failed)))
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
