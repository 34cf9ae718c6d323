#!/usr/bin/env python3
# Place and route results of one block
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
FINISH_SECTIONS = (
    "report_worst_slack",
    "report_checks -path_delay max",
    "report_checks -path_delay min",
    "setup_violation_count",
    "hold_violation_count",
)
CORNER_LINE = re.compile(r"^corner (\S+) (setup|hold) worst_slack (\S+) failing_endpoints (\d+)$")


def fail(message):
    print(f"pnr: FAIL {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def metric(metrics, name, path):
    if name not in metrics:
        fail(f"no {name} in {path}")
    return metrics[name]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="flow work folder (MDO_PNR_DIR)")
    parser.add_argument("block")
    parser.add_argument("variant")
    args = parser.parse_args()
    name = f"{args.block}_v{args.variant}"
    reports = args.work / "reports" / "asap7" / name / "base"
    logs = args.work / "logs" / "asap7" / name / "base"
    print(f"pnr: reading the reports of {name} in {reports}")
    failures = []

    # check the sections of the flow's final report
    finish_path = reports / "6_finish.rpt"
    finish = read(finish_path)
    for section in FINISH_SECTIONS:
        if not re.search(rf"^finish {re.escape(section)}$", finish, re.M):
            fail(f"no section '{section}' in {finish_path}")
    for check in CHECKS:
        found = re.search(rf"^{check} violation count (\d+)$", finish, re.M)
        if not found:
            fail(f"no {check} violation count in {finish_path}")
        if int(found.group(1)) > 0:
            failures.append(f"{found.group(1)} {check} violations over all corners")

    # read cells, area and utilization from the final metrics
    final_path = logs / "6_report.json"
    final = json.loads(read(final_path))
    cells = metric(final, "finish__design__instance__count__stdcell", final_path)
    macros = metric(final, "finish__design__instance__count__macros", final_path)
    area = metric(final, "finish__design__instance__area", final_path)
    utilization = metric(final, "finish__design__instance__utilization", final_path)
    print(f"pnr: {cells} standard cells, {macros} macros, {area:.1f} um2, "
          f"utilization {100 * utilization:.1f}%")

    # check setup and hold slack by corner
    corners_path = reports / "6_corners.rpt"
    seen = {}
    unrouted = None
    for line in read(corners_path).splitlines():
        found = CORNER_LINE.match(line)
        if found:
            corner, check, slack, failing = found.groups()
            seen[(corner, check)] = (float(slack), int(failing))
        elif line.startswith("unrouted_nets "):
            unrouted = int(line.split()[1])
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in seen:
                fail(f"no {check} slack for corner {corner} in {corners_path}")
            slack, failing = seen[(corner, check)]
            print(f"pnr: {corner} {check} worst slack {slack:.1f} ps, "
                  f"{failing} failing end points")
            if slack < 0 or failing > 0:
                failures.append(f"negative {check} slack at {corner}")

    # check routing
    if unrouted is None:
        fail(f"no unrouted net count in {corners_path}")
    print(f"pnr: {unrouted} unrouted nets")
    if unrouted > 0:
        failures.append(f"{unrouted} unrouted nets")
    route_path = logs / "5_2_route.json"
    route = json.loads(read(route_path))
    drc_errors = metric(route, "detailedroute__route__drc_errors", route_path)
    drc_path = reports / "5_route_drc.rpt"
    drc_listed = len(re.findall(r"^\s*violation type", read(drc_path), re.M))
    print(f"pnr: {drc_errors} router DRC violations, {drc_listed} listed in {drc_path.name}")
    if drc_errors > 0 or drc_listed > 0:
        failures.append(f"{max(drc_errors, drc_listed)} router DRC violations")

    for failure in failures:
        print(f"pnr: FAIL {failure}")
    if failures:
        sys.exit(1)
    print(f"pnr: {name} passed")


if __name__ == "__main__":
    main()
