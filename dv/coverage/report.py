#!/usr/bin/env python3
"""Coverage report of the shipped RTL."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
EXCLUSIONS = HERE / "exclusions.txt"
VARIANTS = ("a", "h")

# Verilator separates the fields of a point key with these two characters
FIELD = "\x01"
VALUE = "\x02"


class ReportError(Exception):
    pass


def shipped_files(variant):
    """Resolved paths of the RTL named by rtl/coe_<variant>.f."""
    files = set()
    for line in (ROOT / "rtl" / f"coe_{variant}.f").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("//", "#", "+incdir")):
            files.add((ROOT / "rtl" / line).resolve())
    return files


def read_exclusions(path):
    """Rows of (variants, file, first, last, reason); a malformed line is an error."""
    rows = []
    pattern = re.compile(r"^(a|h|ah)\s+(rtl/\S+\.v):(\d+)(?:-(\d+))?\s+(\S.*)$")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path.name}:{number}: expected '<a|h|ah> rtl/<file>.v:<line>[-<line>] <reason>'")
        variants, name, first, last, reason = match.groups()
        rows.append((variants, (ROOT / name).resolve(), int(first), int(last or first), reason))
    return rows


def merge(dat_files, merged):
    """Sum the points of every run with the instance path dropped.

    Verilator keys a point by its hierarchy too, so the same line seen from a
    unit bench and from the top level would count as two points. Dropping the
    path makes a line covered when any bench reaches it.
    """
    counts = {}
    for path in dat_files:
        for line in path.read_text(encoding="latin-1").splitlines():
            if not line.startswith("C "):
                if line.startswith("#"):
                    continue
                raise ReportError(f"{path}: unexpected line {line[:60]!r}")
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise ReportError(f"{path}: cannot parse point {line[:60]!r}")
            fields = [part for part in match.group(1).split(FIELD) if part and not part.startswith("h" + VALUE)]
            key = FIELD + FIELD.join(fields)
            counts[key] = counts.get(key, 0) + int(match.group(2))
    with merged.open("w", encoding="latin-1") as out:
        out.write("# SystemC::Coverage-3\n")
        for key in sorted(counts):
            out.write(f"C '{key}' {counts[key]}\n")
    return counts


def user_points(counts):
    """{(file, line, name): count} of the cover points written in the bound checkers."""
    points = {}
    for key, count in counts.items():
        fields = dict(part.split(VALUE, 1) for part in key.split(FIELD) if VALUE in part)
        if fields.get("page", "").startswith("v_user"):
            where = (Path(fields.get("f", "?")).name, int(fields.get("l", 0)), fields.get("o", "?"))
            points[where] = points.get(where, 0) + count
    return points


def read_info(path):
    """{file: ({line: count}, [(line, count)])} from a Verilator lcov file."""
    records = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        tag, _, value = line.partition(":")
        if line == "end_of_record":
            current = None
        elif tag == "TN":
            continue
        elif tag == "SF":
            current = records.setdefault(Path(value).resolve(), ({}, []))
        elif tag == "DA" and current is not None:
            where, count = value.split(",")[:2]
            current[0][int(where)] = max(current[0].get(int(where), 0), int(count))
        elif tag == "BRDA" and current is not None:
            parts = value.split(",")
            current[1].append((int(parts[0]), 0 if parts[3] == "-" else int(parts[3])))
        elif tag in ("BRF", "BRH", "LF", "LH", "FNF", "FNH"):
            continue
        else:
            raise ReportError(f"{path.name}:{number}: cannot parse {line[:60]!r}")
    return records


def excluded(rows, variant, path, line):
    for variants, name, first, last, _ in rows:
        if variant in variants and name == path and first <= line <= last:
            return True
    return False


def report(variant, build, rows, out):
    """Print and return (line %, branch %) of one variant."""
    folder = build / "coverage"
    dat_files = sorted((folder / variant).glob("*.dat")) + sorted((folder / "common").glob("*.dat"))
    if not (folder / variant).is_dir() or not any((folder / variant).glob("*.dat")):
        raise ReportError(f"variant {variant}: no coverage data in {folder / variant}; run make test first")
    print(f"coverage: variant {variant}, merging {len(dat_files)} runs", flush=True)

    # Merge and convert
    merged = folder / f"merged_{variant}.dat"
    counts = merge(dat_files, merged)
    info = folder / f"merged_{variant}.info"
    info.unlink(missing_ok=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    if not info.exists():
        raise ReportError(f"variant {variant}: verilator_coverage wrote no {info.name}")
    records = read_info(info)

    # Count shipped files only
    shipped = shipped_files(variant)
    totals = [0, 0, 0, 0]
    lines = []
    for path in sorted(shipped):
        if path not in records:
            lines.append(f"  {path.name:<28} no coverage points")
            continue
        line_counts, branches = records[path]
        line_keep = {where: count for where, count in line_counts.items() if not excluded(rows, variant, path, where)}
        branch_keep = [(where, count) for where, count in branches if not excluded(rows, variant, path, where)]
        figures = (sum(count > 0 for count in line_keep.values()), len(line_keep),
                   sum(count > 0 for _, count in branch_keep), len(branch_keep))
        totals = [total + figure for total, figure in zip(totals, figures)]
        lines.append(f"  {path.name:<28} lines {figures[0]:>5}/{figures[1]:<5} branches {figures[2]:>5}/{figures[3]:<5}")
    if totals[1] == 0:
        raise ReportError(f"variant {variant}: no line of the shipped RTL has a coverage point")

    # Stale exclusions
    for variants, name, first, last, _ in rows:
        if variant not in variants:
            continue
        points = records.get(name, ({}, []))[0]
        if not any(first <= where <= last for where in points):
            raise ReportError(f"exclusion {name.relative_to(ROOT)}:{first}-{last} covers no point of variant {variant}")

    line_rate = 100.0 * totals[0] / totals[1]
    branch_rate = 100.0 * totals[2] / totals[3] if totals[3] else 100.0
    points = user_points(counts)
    hit = sum(count > 0 for count in points.values())
    text = [f"variant {variant}"] + lines + [
        f"  total lines {totals[0]}/{totals[1]} {line_rate:.1f}%, branches {totals[2]}/{totals[3]} {branch_rate:.1f}%",
        f"  cover points of the checkers {hit}/{len(points)}",
        "  the four-rank benches (dv/tests/quad) are built without coverage and add nothing",
    ]

    # List every cover point with its hits, and print the ones not hit
    with (folder / f"cover_points_{variant}.txt").open("w") as table:
        for (name, line, label), count in sorted(points.items()):
            table.write(f"{name}:{line} {label} {count}\n")
    text += [f"  not hit: {name}:{line} {label}" for (name, line, label), count in sorted(points.items()) if count == 0]
    print("\n".join(text), flush=True)
    out.write("\n".join(text) + "\n")
    return line_rate, branch_rate


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in percent")
    parser.add_argument("--fail-under", action="store_true", help="fail when a figure is below the target")
    args = parser.parse_args()

    try:
        rows = read_exclusions(EXCLUSIONS)
        missed = []
        (args.build / "coverage").mkdir(parents=True, exist_ok=True)
        with (args.build / "coverage" / "summary.txt").open("w") as out:
            for variant in VARIANTS:
                line_rate, branch_rate = report(variant, args.build.resolve(), rows, out)
                for name, rate in (("lines", line_rate), ("branches", branch_rate)):
                    if rate < args.target:
                        missed.append(f"variant {variant} {name} {rate:.1f}% below {args.target:.0f}%")
    except (ReportError, subprocess.CalledProcessError, OSError, ValueError) as error:
        print(f"coverage: {error}", flush=True)
        return 1
    for line in missed:
        print(f"coverage: {line}", flush=True)
    return 1 if missed and args.fail_under else 0


if __name__ == "__main__":
    sys.exit(main())
