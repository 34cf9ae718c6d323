#!/usr/bin/env python3
"""Mutation test runner."""

import argparse
import csv
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.csv"
WAIVERS = HERE / "waivers.csv"
# MDO_BUILD_DIR moves the project's builds and this runner's work folder together
BUILD = Path(os.environ.get("MDO_BUILD_DIR", ROOT / "build")).resolve()
WORK = BUILD / "mutants"

PRINT_LOCK = threading.Lock()


def say(text):
    with PRINT_LOCK:
        print(text, flush=True)


def read_csv(path):
    """Rows of a CSV file whose comment lines start with #."""
    body = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("\n".join(body))))


def select(rows, ids, units):
    """Rows named by an id list such as 1-10,14 and a unit list."""
    if ids:
        wanted = set()
        for part in ids.split(","):
            low, _, high = part.partition("-")
            wanted.update(range(int(low), int(high or low) + 1))
        rows = [row for row in rows if int(row["id"]) in wanted]
    if units:
        names = set(units.split(","))
        rows = [row for row in rows if row["unit"] in names]
    return rows


# ---------------------------------------------------------------------------
# One pytest run
# ---------------------------------------------------------------------------


def run_pytest(test, rtl_dir, build_dir, log_path, timeout):
    """Run one pytest file on an RTL tree; return (outcome, detail, seconds).

    The outcome is pass, fail, build error, timeout or error.
    """
    junit = log_path.with_suffix(".xml")
    junit.unlink(missing_ok=True)
    env = dict(os.environ)
    env["MDO_RTL_DIR"] = str(rtl_dir)
    env["MDO_BUILD_DIR"] = str(build_dir)
    # a mutant's run must not add to the coverage of the real RTL
    env.pop("MDO_COVERAGE_DIR", None)
    command = [
        sys.executable, "-m", "pytest", "-x", "-p", "no:cacheprovider", "-p", "no:xdist", "-o", "addopts=",
        "--tb=long", f"--junitxml={junit}", test,
    ]
    started = time.monotonic()
    with log_path.open("w") as log:
        process = subprocess.Popen(command, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"no result after {timeout} s", time.monotonic() - started
    seconds = time.monotonic() - started
    if code == 0:
        return "pass", "", seconds
    if code != 1 or not junit.exists():
        return "error", f"pytest exit code {code}", seconds

    # name the failing test and tell a build failure from a test failure
    for case in ElementTree.parse(junit).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is None:
            continue
        text = (failure.text or "") + (failure.get("message") or "")
        name = case.get("name")
        if build_failed(text):
            return "build error", name, seconds
        return "fail", f"{name}: {summary_of(log_path.read_text(errors='replace'), text)}", seconds
    return "error", "pytest failed with no failing test case", seconds


def build_failed(text):
    """True when the failure was raised while Verilator built the model."""
    frames = re.findall(r"^>\s+(.*)$", text, flags=re.MULTILINE)
    return any(frame.strip().startswith("runner.build(") for frame in frames)


def summary_of(log, text):
    """One line that says why a test failed: a checker assertion, a testbench check or the junit text."""
    patterns = (
        (log, r"Assertion failed in (\S+)"),
        (log, r"^\s*AssertionError: (.+)$"),
        (log, r"cocotb\.regression\s+(\S+ failed)"),
        (text, r"^E\s+(.+)$"),
    )
    for source, pattern in patterns:
        match = re.search(pattern, source, flags=re.MULTILINE)
        if match:
            return match.group(1).strip().rstrip(":")[:140]
    return "failed"


# ---------------------------------------------------------------------------
# Baselines and mutants
# ---------------------------------------------------------------------------


def baseline(test, timeout):
    """Run a test on the unchanged RTL; a mutant run means nothing unless this passes.

    The baseline uses the project's build folder, so a bench that make test
    has just built is run again without a new build.
    """
    name = Path(test).parent.name
    directory = WORK / "baseline" / name
    shutil.rmtree(directory, ignore_errors=True)
    directory.mkdir(parents=True)
    outcome, detail, seconds = run_pytest(test, ROOT / "rtl", BUILD, directory / "log.txt", timeout)
    say(f"baseline {test}: {outcome} {detail} ({seconds:.0f} s)")
    return outcome, detail, seconds


def prove(waiver, directory, rtl_copy, timeout):
    """Run the row's eqy or mcy proof of equivalence on the mutant copy; True when it passes."""
    template = ROOT / waiver["proof"]
    tool = template.suffix.lstrip(".")
    work = directory / "proof"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    script = work / template.name
    script.write_text(template.read_text().replace("{gold}", str(ROOT / "rtl")).replace("{gate}", str(rtl_copy)))
    with (work / "log.txt").open("w") as log:
        try:
            code = subprocess.run([tool, "-f", script.name], cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except (OSError, subprocess.TimeoutExpired) as error:
            log.write(f"{error}\n")
            return False
    return code == 0


def has_proof(waiver):
    return bool(waiver) and Path(waiver.get("proof", "")).suffix in (".eqy", ".mcy")


def locate(lines, old, drawn, strict):
    """Line number that holds the drawn text: the drawn line, else the nearest line with the same text.

    Lines above a row shift whenever the file is edited, and a shifted line is
    not gone. Two copies equally near the drawn line count as gone.
    """
    if drawn <= len(lines) and lines[drawn - 1].strip() == old:
        return drawn
    if strict:
        return None
    places = sorted((abs(index + 1 - drawn), index + 1) for index, line in enumerate(lines) if line.strip() == old)
    if not places or (len(places) > 1 and places[0][0] == places[1][0]):
        return None
    return places[0][1]


def mutant(row, timeout, keep, strict, waiver=None):
    """Apply one row to a copy of rtl/ and run its test, then its proof if it survives and has one."""
    directory = WORK / row["id"]
    shutil.rmtree(directory, ignore_errors=True)
    directory.mkdir(parents=True)
    rtl_copy = directory / "rtl"
    source = ROOT / row["file"]
    if not source.exists():
        return "line gone", f"{row['file']} no longer exists", 0.0

    # link the unchanged sources and copy only the file that changes
    for path in (ROOT / "rtl").rglob("*"):
        link = rtl_copy / path.relative_to(ROOT / "rtl")
        if path.is_dir():
            link.mkdir(parents=True, exist_ok=True)
        elif path != source:
            link.parent.mkdir(parents=True, exist_ok=True)
            link.symlink_to(path)
    target = rtl_copy / Path(row["file"]).relative_to("rtl")
    shutil.copyfile(source, target)

    # check the line and apply the change
    lines = target.read_text().split("\n")
    drawn = int(row["line"])
    number = locate(lines, row["old"], drawn, strict)
    if number is None:
        return "line gone", f"{row['file']}:{drawn} no longer holds the drawn text", 0.0
    moved = "" if number == drawn else f"line {drawn} now at {number}"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))

    started = time.monotonic()
    outcome, detail, _ = run_pytest(row["test"], rtl_copy, directory / "build", directory / "log.txt", timeout)
    if outcome == "pass" and has_proof(waiver):
        if prove(waiver, directory, rtl_copy, timeout):
            outcome, detail = "equivalent", f"proved by {waiver['proof']}"
        else:
            detail = f"proof {waiver['proof']} failed, see {directory.relative_to(ROOT)}/proof/log.txt"
    seconds = time.monotonic() - started
    if not keep:
        shutil.rmtree(rtl_copy, ignore_errors=True)
        shutil.rmtree(directory / "build", ignore_errors=True)
    result = {"pass": "survived", "fail": "killed"}.get(outcome, outcome)
    return result, "; ".join(part for part in (moved, detail) if part), seconds


def test_times(baselines):
    """Seconds of each test file: its baseline run, else the sum of its cases in the last make test."""
    times = dict(baselines)
    report = BUILD / "test_report.xml"
    if not times and report.exists():
        for case in ElementTree.parse(report).getroot().iter("testcase"):
            test = case.get("classname", "").replace(".", "/") + ".py"
            times[test] = times.get(test, 0.0) + float(case.get("time", 0.0))
    return times


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    parser.add_argument("--ids", help="rows to run, such as 1-10,14 (default: all)")
    parser.add_argument("--units", help="comma-separated units to run (default: all)")
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="wall-clock limit of one test run in seconds (default 3600, or five times the "
                             "baseline time once the baseline has run, whichever is less)")
    parser.add_argument("--no-baseline", action="store_true", help="skip the runs on unchanged RTL")
    parser.add_argument("--keep", action="store_true", help="keep each mutant's RTL copy and build")
    parser.add_argument("--dry-run", action="store_true", help="only find each row's line, build nothing")
    parser.add_argument("--strict-lines", action="store_true",
                        help="count a row whose text has moved off its drawn line as gone")
    args = parser.parse_args()

    rows = select(read_csv(TABLE), args.ids, args.units)
    waivers = {row["id"]: row for row in read_csv(WAIVERS)}
    if not rows:
        say("mutants: no rows selected")
        return 1
    if args.dry_run:
        gone = 0
        for row in rows:
            path = ROOT / row["file"]
            lines = path.read_text().split("\n") if path.exists() else []
            number = locate(lines, row["old"], int(row["line"]), args.strict_lines)
            gone += number is None
            state = "line gone" if number is None else f"line {number}"
            say(f"mutant {row['id']:>3} {row['unit']:<10} {row['file']}:{row['line']} {state}")
        return 1 if gone else 0
    WORK.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    say(f"mutants: {len(rows)} rows, {args.jobs} jobs")

    # baselines
    limits = {}
    seconds_of = {}
    broken = {}
    tests = sorted({row["test"] for row in rows})
    if not args.no_baseline:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {pool.submit(baseline, test, args.timeout): test for test in tests}
            for future in as_completed(futures):
                test = futures[future]
                outcome, detail, seconds = future.result()
                if outcome == "pass":
                    limits[test] = min(args.timeout, max(300.0, 5 * seconds))
                    seconds_of[test] = seconds
                else:
                    broken[test] = f"test fails on unchanged RTL ({outcome} {detail})".strip()

    # Start the rows whose tests take longest first, so that no long run
    # starts last and leaves the other jobs idle
    expected = test_times(seconds_of)
    order = sorted(rows, key=lambda row: -expected.get(row["test"], 0.0))

    # mutants
    results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in order:
            if row["test"] in broken:
                results[row["id"]] = ("error", broken[row["test"]], 0.0)
                say(f"mutant {row['id']:>3} {row['unit']:<10} {row['operator']:<18} error: {broken[row['test']]}")
                continue
            limit = limits.get(row["test"], args.timeout)
            futures[pool.submit(mutant, row, limit, args.keep, args.strict_lines, waivers.get(row["id"]))] = row
        for future in as_completed(futures):
            row = futures[future]
            try:
                outcome, detail, seconds = future.result()
            except Exception as error:  # noqa: BLE001
                outcome, detail, seconds = "error", f"runner failed: {error}", 0.0
            if outcome == "survived" and row["id"] in waivers and not has_proof(waivers[row["id"]]):
                outcome, detail = "waived", waivers[row["id"]]["reason"]
            results[row["id"]] = (outcome, detail, seconds)
            place = f"{row['file']}:{row['line']}"
            say(f"mutant {row['id']:>3} {row['unit']:<10} {row['operator']:<18} {place:<30} "
                f"{outcome}: {detail} ({seconds:.0f} s)")

    # summary
    say("")
    say(f"{'id':>3}  {'unit':<10} {'class':<8} {'operator':<18} {'result':<12} detail")
    for row in rows:
        outcome, detail, _ = results[row["id"]]
        test = Path(row["test"]).name
        if outcome == "killed":
            detail = f"{test} {detail}"
        say(f"{row['id']:>3}  {row['unit']:<10} {row['class']:<8} {row['operator']:<18} {outcome:<12} {detail}")
    counts = {}
    for outcome, _, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    say("")
    say("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())) +
        f" of {len(rows)}, {time.monotonic() - started:.0f} s")
    argued = [key for key, waiver in waivers.items() if not has_proof(waiver)]
    if len(argued) > 2:
        say(f"mutants: {len(argued)} waivers without a proof, more than the two allowed")
        return 1
    bad = {outcome for outcome in counts if outcome not in ("killed", "waived", "equivalent")}
    if "line gone" in bad or "build error" in bad:
        say("mutants: a row that does not build or whose line is gone must leave the table")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
