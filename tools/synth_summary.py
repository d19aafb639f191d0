#!/usr/bin/env python3
# Synthesis summary and checks of one build

import argparse
import collections
import gzip
import os
import re
import sys

MACROS = {"fakeram_256x64", "fakeram_256x128"}
PATH_COUNT = 10


def fail(findings, text):
    findings.append(text)
    print(f"synth_summary: FAIL: {text}")


def read_text(path, findings):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        fail(findings, f"missing or empty report {path}")
        return None
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def open_liberty(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt", encoding="utf-8", errors="replace")
    return open(path, encoding="utf-8", errors="replace")


# Classify each library cell as flip-flop, latch or logic
def read_liberty_cells(paths):
    kinds = {}
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
    for path in paths:
        name = None
        with open_liberty(path) as handle:
            for line in handle:
                match = cell_re.match(line)
                if match:
                    name = match.group(1)
                    kinds.setdefault(name, "logic")
                    continue
                if name is None:
                    continue
                stripped = line.strip()
                if stripped.startswith("latch") and "(" in stripped:
                    kinds[name] = "latch"
                elif stripped.startswith("ff") and "(" in stripped:
                    if kinds[name] != "latch":
                        kinds[name] = "ff"
    return kinds


# Count the cell types that the flat netlist instantiates
def read_netlist_cells(path):
    counts = collections.Counter()
    inst_re = re.compile(r"^\s{2}([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
    keywords = {"input", "output", "inout", "wire", "assign", "module", "endmodule", "reg"}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = inst_re.match(line.rstrip())
            if match and match.group(1) not in keywords:
                counts[match.group(1)] += 1
    return counts


# Map instance names to module names from the RTL
def read_rtl_instances(files):
    modules = {}
    module_re = re.compile(r"\bmodule\s+(\w+)")
    inst_re = re.compile(r"\b((?:pgw|fakeram)_\w+)\s*(#?)")
    for path in files:
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        match = module_re.search(text)
        if not match:
            continue
        owner = match.group(1)
        children = modules.setdefault(owner, {})
        for found in inst_re.finditer(text):
            if text[max(0, found.start() - 7):found.start()].strip().endswith("module"):
                continue
            position = found.end()
            if found.group(2) == "#":
                position = text.find("(", position)
                depth = 0
                while position < len(text):
                    if text[position] == "(":
                        depth += 1
                    elif text[position] == ")":
                        depth -= 1
                        if depth == 0:
                            position += 1
                            break
                    position += 1
            name = re.match(r"\s*(\w+)\s*\(", text[position:])
            if name:
                children[name.group(1)] = found.group(1)
    return modules


def unit_of(point, modules, top):
    if point.endswith("(port)") or "/" not in point and "." not in point:
        return "port"
    path = point.split("/")[0]
    parts = re.split(r"\.(?![^\[]*\])", path)
    module = top
    for part in parts[:-1]:
        child = modules.get(module, {}).get(re.sub(r"\[.*\]$", "", part))
        if child:
            module = child
    return module


def rtl_files(file_list):
    files = []
    with open(file_list, encoding="utf-8") as handle:
        for line in handle:
            word = line.strip()
            if word and not word.startswith(("+", "-", "//", "#")):
                files.append(word)
    return files


# Read the worst paths of the timing report
def read_paths(text, modules):
    paths = []
    blocks = re.split(r"\n(?=Endpoint )", text.strip())
    for block in blocks:
        lines = block.splitlines()
        head = re.match(r"Endpoint (\S+), slack (\S+)", lines[0])
        start = re.match(r"Startpoint (\S+?),? ", lines[1]) if len(lines) > 1 else None
        if not head or not start:
            continue
        cells = [line for line in lines if "->" in line and "(" in line]
        depth = len(cells)
        if start.group(1).endswith("/CLK") or "/" in start.group(1):
            depth -= 1
        end = head.group(1)
        paths.append(
            {
                "start": start.group(1),
                "end": end,
                "slack": float(head.group(2)),
                "start_unit": unit_of(start.group(1), modules, "pgw_top"),
                "end_unit": unit_of(end, modules, "pgw_top"),
                "depth": depth,
            }
        )
    return paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--hold", choices=["run", "failed"], required=True)
    args = parser.parse_args()

    out = args.out
    findings = []
    summary = []

    # Read the results
    results = read_text(f"{out}/results.txt", findings)
    figures = {}
    if results:
        for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
            match = re.search(rf"^{key} (\S+)", results, re.M)
            if match:
                figures[key] = match.group(1)
            else:
                fail(findings, f"results.txt has no line '{key}'")
    log = read_text(f"{out}/gatesyn.log", findings) or ""
    notes = [line for line in log.splitlines() if re.match(r"Note: \[FLOW-04[0-6]\]", line)]
    if not any("[FLOW-040]" in line for line in notes):
        fail(findings, "the log has no FLOW-040 result note")
    warnings = [line for line in log.splitlines() if line.startswith(("Warning", "ERROR"))]

    summary.append(f"Synthesis of the {args.build} build, clock period {args.period:g} ps")
    summary.append("")
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        summary.append(f"{key:22s} {figures.get(key, 'missing')}")

    # Count failing endpoints
    ends = read_text(f"{out}/setup_ends.txt", findings) or ""
    slacks = [float(value) for value in re.findall(r"slack (-?[\d.]+)", ends)]
    failing = sum(1 for value in slacks if value < 0)
    summary.append(f"{'failing endpoints':22s} {failing}")
    if len(slacks) >= 1000 and failing == len(slacks):
        summary.append("  (the report lists 1000 endpoints, so there may be more)")
    margin = re.search(r"^synth\.tcl: setup margin (\S+) ps", log, re.M)
    if not margin:
        fail(findings, "the log does not give the setup margin of synthesis")
    else:
        short = sum(1 for value in slacks if value < float(margin.group(1)))
        summary.append(f"{'setup margin':22s} {margin.group(1)} ps, {short} endpoints within it")
    summary.append("")
    summary.append("Result notes of the synthesis log:")
    summary.extend(f"  {line}" for line in notes)
    if any("[FLOW-042]" in line for line in notes):
        fail(findings, "FLOW-042: the clock is out of reach, so synthesis aimed at a slower clock")

    # Check cells against the libraries
    kinds = read_liberty_cells(args.libs)
    netlist_cells = read_netlist_cells(f"{out}/pgw_top.v")
    if not netlist_cells:
        fail(findings, "no cell instances found in the netlist")
    latches = {cell: count for cell, count in netlist_cells.items() if kinds.get(cell) == "latch"}
    unknown = {cell: count for cell, count in netlist_cells.items() if cell not in kinds}
    boxes = {cell: count for cell, count in unknown.items() if cell not in MACROS}
    macros = {cell: count for cell, count in netlist_cells.items() if cell in MACROS}
    summary.append("")
    summary.append(f"{'latch cells':22s} {sum(latches.values())} {sorted(latches) or ''}")
    summary.append(f"{'cells of no library':22s} {sum(boxes.values())} {sorted(boxes) or ''}")
    summary.append(f"{'macros':22s} {dict(sorted(macros.items()))}")
    if latches:
        fail(findings, f"latches in the netlist: {latches}")
    if boxes:
        fail(findings, f"cells that no library defines: {boxes}")
    for cell in sorted(MACROS - set(macros)):
        fail(findings, f"the RAM macro {cell} is missing from the netlist")

    # Count removed register bits by class and unit
    removed = read_text(f"{out}/removed_registers.tsv", findings) or ""
    classes = collections.Counter()
    by_unit = collections.Counter()
    for line in removed.splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 3 or fields[1] == "kept":
            continue
        classes[(fields[1], fields[2])] += 1
        register = re.sub(r"\[\d+\]", "[*]", fields[0])
        by_unit[(fields[2], register)] += 1
    summary.append("")
    summary.append("Register bits of the RTL without a flip-flop, by reason:")
    for (kind, why), count in classes.most_common():
        summary.append(f"  {count:6d}  {kind}: {why}")
    summary.append("The largest groups (all channels and lanes together):")
    for (why, register), count in by_unit.most_common(15):
        summary.append(f"  {count:6d}  {why:28s} {register}")

    # List the worst paths
    modules = read_rtl_instances(rtl_files(f"rtl/pgw_{args.build}.f"))
    paths_text = read_text(f"{out}/setup_paths.txt", findings) or ""
    paths = read_paths(paths_text, modules)
    if len(paths) < min(PATH_COUNT, len(slacks)):
        fail(findings, f"setup_paths.txt gave {len(paths)} paths, expected {PATH_COUNT}")
    summary.append("")
    summary.append(f"The {len(paths)} worst setup paths (depth counts cells between the registers):")
    summary.append(f"  {'slack':>7s} {'depth':>5s}  {'start unit':14s} {'end unit':14s} start -> end")
    for path in paths:
        summary.append(
            f"  {path['slack']:7.1f} {path['depth']:5d}  {path['start_unit']:14s} {path['end_unit']:14s} "
            f"{path['start']} -> {path['end']}"
        )

    # Read the hold check
    summary.append("")
    if args.hold == "failed":
        fail(findings, "the hold check at the fast corner did not run")
        summary.append("Hold at the fast corner: NOT RUN (the timer failed, see hold.log)")
    else:
        hold = read_text(f"{out}/hold_summary.txt", findings) or ""
        values = dict(re.findall(r"^(\w+) (\S+)$", hold, re.M))
        for key in ("worst_hold_slack", "total_hold_slack", "hold_violations"):
            if key not in values:
                fail(findings, f"hold_summary.txt has no {key}")
        summary.append("Hold at the fast corner, ideal clocks, before layout (reported, not judged):")
        for key, value in values.items():
            summary.append(f"  {key:20s} {value}")

    # List every warning of the synthesis log
    summary.append("")
    summary.append(f"Warnings and errors of the synthesis log: {len(warnings)}")
    summary.extend(f"  {line}" for line in warnings)
    if any(line.startswith("ERROR") for line in warnings):
        fail(findings, "the synthesis log has errors")

    # Judge setup
    worst = figures.get("worst slack")
    if worst is None or worst == "none":
        fail(findings, "no timed path, so setup was not checked")
    elif float(worst) < 0:
        fail(findings, f"setup is violated at {args.period:g} ps: worst slack {worst} ps")

    summary.append("")
    if findings:
        summary.append(f"FAILED ({len(findings)} findings):")
        summary.extend(f"  {text}" for text in findings)
    else:
        summary.append("PASSED")
    with open(f"{out}/summary.txt", "w", encoding="utf-8") as handle:
        handle.write("\n".join(summary) + "\n")
    print("\n".join(summary))
    return 1 if findings else 0


if __name__ == "__main__":
    sys.exit(main())
