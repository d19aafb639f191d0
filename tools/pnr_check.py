#!/usr/bin/env python3
# Layout sign-off check

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(
    r"^corner (\S+) setup_ws (-?[\d.]+) setup_tns (-?[\d.]+) hold_ws (-?[\d.]+) hold_tns (-?[\d.]+)$"
)
COUNT_LINE = re.compile(r"^(signal_nets|unrouted_nets|instances|core_cells) (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted_net \S+$")
REPAIR_LINE = re.compile(r"^route_repair\.tcl: corner (\S+) setup (-?[\d.]+) ps hold (-?[\d.]+) ps$")
DRC_METRICS = ("detailedroute__route__drc_errors", "detailedroute__route__drc_errors_not_counted")
FINAL_METRICS = {
    "area": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
    "cells": "finish__design__instance__count__stdcell",
    "setup_ws": "finish__timing__setup__ws",
    "hold_ws": "finish__timing__hold__ws",
}


def read_json(path, failures):
    try:
        with open(path, encoding="utf-8") as handle:
            return json.load(handle)
    except (OSError, ValueError) as error:
        failures.append(f"cannot read {path}: {error}")
        return None


def read_corners(path, failures):
    corners = {}
    counts = {}
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        failures.append(f"cannot read {path}: {error}")
        return corners, counts
    for number, line in enumerate(lines, start=1):
        corner = CORNER_LINE.match(line)
        count = COUNT_LINE.match(line)
        if corner:
            name = corner.group(1)
            corners[name] = {
                "setup_ws": float(corner.group(2)),
                "setup_tns": float(corner.group(3)),
                "hold_ws": float(corner.group(4)),
                "hold_tns": float(corner.group(5)),
            }
        elif count:
            counts[count.group(1)] = int(count.group(2))
        elif not UNROUTED_LINE.match(line):
            failures.append(f"{path}:{number}: line not understood: {line!r}")
    return corners, counts


def count_drc(path, failures):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
    except OSError as error:
        failures.append(f"cannot read {path}: {error}")
        return None
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def main():
    parser = argparse.ArgumentParser(description="judge the reports of one layout")
    parser.add_argument("--work", required=True, help="WORK_HOME of the flow")
    parser.add_argument("--build", required=True)
    parser.add_argument("--flow-exit", type=int, required=True)
    args = parser.parse_args()

    stem = os.path.join("asap7", f"pgw_{args.build}", "base")
    logs = os.path.join(args.work, "logs", stem)
    reports = os.path.join(args.work, "reports", stem)
    failures = []
    figures = []

    # Check that the flow ran to its end
    print(f"pnr_check.py: reading {reports} and {logs}")
    if args.flow_exit != 0:
        failures.append(f"the flow exited {args.flow_exit}")

    # Check the router's violations
    route = read_json(os.path.join(logs, "5_2_route.json"), failures)
    if route is not None:
        for metric in DRC_METRICS:
            if metric not in route:
                failures.append(f"5_2_route.json has no {metric}")
            elif route[metric] != 0:
                failures.append(f"{metric} is {route[metric]}")
        if DRC_METRICS[0] in route:
            figures.append(f"router DRC violations {route[DRC_METRICS[0]]}")
    drc = count_drc(os.path.join(reports, "5_route_drc.rpt"), failures)
    if drc is not None and drc != 0:
        failures.append(f"5_route_drc.rpt lists {drc} violations")

    # Check that the repair on the routed wires ran
    try:
        with open(os.path.join(logs, "5_2_route.log"), encoding="utf-8", errors="replace") as handle:
            repaired = {}
            for line in handle:
                match = REPAIR_LINE.match(line.strip())
                if match:
                    repaired[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        for name in CORNERS:
            if name not in repaired:
                failures.append(f"5_2_route.log has no slack of corner {name} after the routed repair")
            else:
                figures.append(
                    f"corner {name} after the routed repair: setup {repaired[name][0]:.1f} ps, "
                    f"hold {repaired[name][1]:.1f} ps"
                )
    except OSError as error:
        failures.append(f"cannot read 5_2_route.log: {error}")

    # Check the slack of each corner and the wiring
    corners, counts = read_corners(os.path.join(reports, "6_corners.rpt"), failures)
    for name in CORNERS:
        if name not in corners:
            failures.append(f"6_corners.rpt has no line for corner {name}")
            continue
        corner = corners[name]
        figures.append(
            f"corner {name}: worst setup slack {corner['setup_ws']:.1f} ps (total {corner['setup_tns']:.1f}), "
            f"worst hold slack {corner['hold_ws']:.1f} ps (total {corner['hold_tns']:.1f})"
        )
        if corner["setup_ws"] < 0:
            failures.append(f"negative setup slack at {name}: {corner['setup_ws']:.1f} ps")
        if corner["hold_ws"] < 0:
            failures.append(f"negative hold slack at {name}: {corner['hold_ws']:.1f} ps")
    for key in ("signal_nets", "unrouted_nets", "instances", "core_cells"):
        if key not in counts:
            failures.append(f"6_corners.rpt has no {key} line")
    if "signal_nets" in counts and counts["signal_nets"] == 0:
        failures.append("6_corners.rpt counts no signal net")
    if "unrouted_nets" in counts:
        figures.append(f"unrouted nets {counts['unrouted_nets']} of {counts.get('signal_nets', '?')}")
        if counts["unrouted_nets"] != 0:
            failures.append(f"{counts['unrouted_nets']} nets without a wire")

    # Take the area, utilization and cell count of the final report
    final = read_json(os.path.join(logs, "6_report.json"), failures)
    if final is not None:
        for label, key in FINAL_METRICS.items():
            if key not in final:
                failures.append(f"6_report.json has no {key}")
            else:
                figures.append(f"{label} {final[key]}")
        for label in ("setup_ws", "hold_ws"):
            key = FINAL_METRICS[label]
            if key in final and final[key] < 0:
                failures.append(f"the final report gives {label} {final[key]}")
    if "core_cells" in counts:
        figures.append(f"standard cells without taps and fillers {counts['core_cells']}")

    # Write the summary and judge
    verdict = "pass" if not failures else "FAIL"
    lines = [f"layout of the {args.build} build: {verdict}"] + figures
    lines += [f"ERROR: {failure}" for failure in failures]
    summary = os.path.join(args.work, "summary.txt")
    with open(summary, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"pnr_check.py: summary in {summary}")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
