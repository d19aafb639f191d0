#!/usr/bin/env python3
# Line, branch and cover point coverage

import argparse
import csv
import fnmatch
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET_PERCENT = 90.0
BRANCH_KINDS = ("if", "elsif", "else", "case", "cond_then", "cond_else")
RTL_PREFIX = "rtl/"
MODEL_PREFIX = "rtl/model/"
CHECKER_PREFIX = "dv/checkers/"
ROW_MARKS = ("full", "quick")


class Point:
    def __init__(self, fields, count):
        self.file = fields.get("f", "")
        self.line = int(fields.get("l", "0"))
        self.column = fields.get("n", "")
        self.kind = fields.get("t", "")
        self.comment = fields.get("o", "")
        self.page = fields.get("page", "")
        self.lines = fields.get("S", "")
        self.hier = fields.get("h", "")
        self.count = count

    @property
    def module(self):
        # Fold the parameterized copies (NAME__N1 and so on) into one module
        name = self.page.split("/", 1)[1] if "/" in self.page else self.page
        return name.split("__", 1)[0]


def read_list(path, min_fields):
    """Return the non-comment lines of a list file, split on white space."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, min_fields - 1)
            if len(fields) < min_fields:
                raise ValueError(f"{path}:{number}: expected {min_fields} fields, got {line!r}")
            rows.append((f"{path}:{number}", fields))
    return rows


def parse_coverage(path):
    """Parse a Verilator coverage file into points; raise on any line not understood."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            if not line.startswith("C '") or "' " not in line:
                raise ValueError(f"{path}:{number}: unparsed line {line[:80]!r}")
            key, count = line[3:].rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01")[1:]:
                if "\x02" not in item:
                    raise ValueError(f"{path}:{number}: unparsed field {item[:40]!r}")
                name, value = item.split("\x02", 1)
                fields[name] = value
            if not count.strip().isdigit() or "f" not in fields or "t" not in fields:
                raise ValueError(f"{path}:{number}: unparsed line {line[:80]!r}")
            points.append(Point(fields, int(count)))
    return points


def source_lines(spec):
    """Expand Verilator's line list, for example 12,14-16, into numbers."""
    numbers = []
    for part in spec.split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            numbers.extend(range(int(low), int(high) + 1))
        else:
            numbers.append(int(part))
    return numbers


def run_row(test, args, env, counter, lock, total):
    out = os.path.join(args.out, "rows", test.name)
    os.makedirs(out, exist_ok=True)
    command = [
        os.path.join(REPO, "tools", "verilate.sh"),
        REPO,
        out,
        test.build,
        test.top,
        test.filelist,
        test.seed,
    ] + test.plusargs
    with lock:
        counter[0] += 1
        index = counter[0]
        print(f"[{index}/{total}] start {test.name} ({test.build}, seed {test.seed})", flush=True)
    start = time.monotonic()
    with open(os.path.join(out, "runner.log"), "w", encoding="utf-8") as log, run_tests.cpu_slot() as cpu:
        process = subprocess.Popen(
            command,
            stdout=log,
            stderr=subprocess.STDOUT,
            env=env,
            start_new_session=True,
            preexec_fn=run_tests.pinned_to(cpu),
        )
        code, cpu_seconds = run_tests.wait_with_usage(process, start + args.timeout)
    seconds = time.monotonic() - start
    reason = run_tests.judge_log(os.path.join(out, "sim.log"))
    data = os.path.join(out, "coverage.dat")
    if code is None:
        reason = f"no end within {args.timeout:.0f} s"
    elif code != 0:
        reason = reason or f"exit {code}"
    elif not reason and not os.path.isfile(data):
        reason = "no coverage.dat written"
    with lock:
        tag = "FAIL" if reason else "PASS"
        print(f"[{index}/{total}] {tag} {test.name} {seconds:.1f} s ({cpu_seconds:.1f} s cpu) {reason}".rstrip(), flush=True)
    return test.name, reason, data, cpu_seconds


def earlier_counts(chosen, tests, folder):
    """Map each chosen row to a passed Verilator row of the test run in folder that ran it alike."""
    try:
        with open(os.path.join(folder, "sources.md5"), encoding="utf-8") as handle:
            if handle.read().strip() != run_tests.source_stamp(REPO):
                return {}
        with open(os.path.join(folder, "results.tsv"), encoding="utf-8") as handle:
            passed = {row["name"] for row in csv.DictReader(handle, delimiter="\t") if row["result"] == "pass"}
    except (OSError, KeyError):
        return {}
    found = {}
    for test in chosen:
        for other in tests:
            alike = (other.build, other.top, other.filelist, other.seed, other.plusargs) == (
                test.build,
                test.top,
                test.filelist,
                test.seed,
                test.plusargs,
            )
            data = os.path.join(folder, other.name, "coverage.dat")
            if other.runner == "verilator" and alike and other.name in passed and os.path.isfile(data):
                found[test.name] = (other.name, data)
                break
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Measure line, branch and cover point coverage of the RTL.")
    dv = os.path.join(REPO, "dv", "tests")
    parser.add_argument("--tests", default=os.path.join(dv, "tests.txt"), help="test list")
    parser.add_argument("--rows", default=os.path.join(dv, "coverage.txt"), help="rows to run")
    parser.add_argument("--exclude", default=os.path.join(dv, "coverage_exclude.txt"), help="exclusions")
    parser.add_argument("--known", default=os.path.join(dv, "coverage_known.txt"), help="known misses")
    parser.add_argument("--out", default=os.path.join(REPO, "build", "coverage"), help="results folder")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="rows at once")
    parser.add_argument("--timeout", type=float, default=3600.0, help="wall-clock seconds a row")
    parser.add_argument("--report-only", action="store_true", help="merge and report the last run")
    parser.add_argument("--full", action="store_true", help="also run the rows marked full")
    parser.add_argument("--reuse", help="results folder of a test run whose Verilator rows count where alike")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    os.makedirs(args.out, exist_ok=True)

    # Read the lists
    try:
        tests, errors = run_tests.parse_tests(args.tests)
        rows = read_list(args.rows, 1)
        exclusions = read_list(args.exclude, 3)
        known = read_list(args.known, 3)
    except (OSError, ValueError) as error:
        print(f"ERROR: {error}", flush=True)
        return 1
    for error in errors:
        print(f"ERROR: {error}", flush=True)
    by_name = {test.name: test for test in tests}
    chosen = []
    quick = set()
    for where, fields in rows:
        name, *marks = fields[0].split()
        if any(mark not in ROW_MARKS for mark in marks):
            print(f"ERROR: {where}: unknown mark in {' '.join(marks)!r}", flush=True)
            errors.append(name)
            continue
        if "full" in marks and not args.full:
            continue
        if "quick" in marks:
            quick.add(name)
        if name not in by_name:
            print(f"ERROR: {where}: no test named {name} in {args.tests}", flush=True)
            errors.append(name)
            continue
        chosen.append(by_name[name])

    # Check that the rows of one model agree on its optimization
    models = {}
    for test in chosen:
        models.setdefault((test.build, test.top, test.filelist), set()).add(test.name in quick)
    for (build, top, filelist), kinds in sorted(models.items()):
        if len(kinds) > 1:
            print(f"ERROR: rows of the {build} {top} model differ in the mark quick", flush=True)
            errors.append(top)
    if errors or not chosen:
        print("ERROR: coverage not computed", flush=True)
        return 1

    # Run every row under Verilator with coverage, unless the test step ran the same row so
    results = []
    if not args.report_only:
        reused = {}
        if args.reuse:
            reused = earlier_counts(chosen, tests, os.path.abspath(args.reuse))
        for test in chosen:
            if test.name in reused:
                print(f"coverage: {test.name} taken from the test run of {reused[test.name][0]}", flush=True)
                data = os.path.join(args.out, "rows", test.name, "coverage.dat")
                os.makedirs(os.path.dirname(data), exist_ok=True)
                shutil.copyfile(reused[test.name][1], data)
                results.append((test.name, "", data, 0.0))
        to_run = [test for test in chosen if test.name not in reused]
        env = dict(os.environ, COVERAGE="1")
        env.setdefault("VERILATOR_MODELS", os.path.join(REPO, "build", "verilator"))
        print(f"coverage: running {len(to_run)} rows, {args.jobs} at once", flush=True)
        lock = threading.Lock()
        counter = [0]
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [
                pool.submit(run_row, test, args, dict(env, VERILATOR_QUICK="1" if test.name in quick else "0"),
                            counter, lock, len(to_run))
                for test in to_run
            ]
            results += [future.result() for future in futures]
        with open(os.path.join(args.out, "rows.tsv"), "w", encoding="utf-8") as handle:
            handle.write("name\tresult\tcpu_seconds\n")
            for name, reason, _, cpu_seconds in results:
                handle.write(f"{name}\t{'fail' if reason else 'pass'}\t{cpu_seconds:.1f}\n")
        print(f"coverage: processor time of the rows {sum(row[3] for row in results):.0f} s", flush=True)
    else:
        for test in chosen:
            data = os.path.join(args.out, "rows", test.name, "coverage.dat")
            reason = "" if os.path.isfile(data) else "no coverage.dat"
            results.append((test.name, reason, data, 0.0))
    failed = [(name, reason) for name, reason, _, _ in results if reason]
    for name, reason in failed:
        print(f"ERROR: row {name} failed: {reason}", flush=True)
    if failed:
        print("ERROR: coverage not computed", flush=True)
        return 1

    # Check that every row's file parses, because the merge drops lines it does not understand
    for _, _, data, _ in results:
        try:
            parse_coverage(data)
        except (OSError, ValueError) as error:
            print(f"ERROR: {error}", flush=True)
            print("ERROR: coverage not computed", flush=True)
            return 1

    # Merge the rows
    merged = os.path.join(args.out, "merged.dat")
    command = ["verilator_coverage", "--write", merged] + [data for _, _, data, _ in results]
    print("coverage: merging with verilator_coverage", flush=True)
    merge = subprocess.run(command, capture_output=True, text=True)
    if merge.returncode != 0 or not os.path.isfile(merged):
        print(merge.stdout + merge.stderr, flush=True)
        print("ERROR: verilator_coverage did not merge the rows", flush=True)
        return 1
    try:
        points = parse_coverage(merged)
    except (OSError, ValueError) as error:
        print(f"ERROR: {error}", flush=True)
        return 1

    # Fold the instances of each point together
    folded = {}
    for point in points:
        if not point.file.startswith(RTL_PREFIX) and not point.file.startswith(CHECKER_PREFIX):
            continue
        key = (point.file, point.line, point.column, point.kind, point.comment, point.module)
        if key in folded:
            folded[key].count += point.count
        else:
            folded[key] = point
    # Leave out the RAM macros' simulation models, which are not taped out
    rtl = [
        p
        for p in folded.values()
        if p.file.startswith(RTL_PREFIX) and not p.file.startswith(MODEL_PREFIX) and p.kind in ("line", "branch")
    ]
    covers = [p for p in folded.values() if p.file.startswith(CHECKER_PREFIX) and p.kind == "user"]
    if not rtl:
        print("ERROR: the merged file holds no RTL line or branch point", flush=True)
        return 1

    # Apply the exclusions
    excluded = set()
    used = set()
    for where, (path, lines, _reason) in exclusions:
        try:
            wanted = set(source_lines(lines))
        except ValueError:
            print(f"ERROR: {where}: line list {lines!r} not understood", flush=True)
            return 1
        for point in rtl:
            if fnmatch.fnmatch(point.file, path) and point.line in wanted:
                excluded.add(id(point))
                used.add(where)
    for where, _ in exclusions:
        if where not in used:
            print(f"ERROR: {where}: exclusion matches no point", flush=True)
            return 1
    kept = [p for p in rtl if id(p) not in excluded]

    # Count lines and branches per module
    modules = {}
    for point in kept:
        entry = modules.setdefault(point.module, {"lines": {}, "branches": [0, 0], "missed": []})
        for number in source_lines(point.lines) or [point.line]:
            where = (point.file, number)
            entry["lines"][where] = entry["lines"].get(where, False) or point.count > 0
        if point.kind == "branch" or point.comment in BRANCH_KINDS:
            entry["branches"][1] += 1
            if point.count > 0:
                entry["branches"][0] += 1
            else:
                entry["missed"].append(f"{point.file}:{point.line} {point.comment}")
    known_by_subject = {}
    for where, (subject, name, reason) in known:
        known_by_subject[(subject, name)] = reason

    # Report per module and in total
    report = []
    width = max(len(name) for name in modules) + 2
    report.append(f"{'module':<{width}}{'lines':>18}{'branches':>18}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    shortfalls = []
    for name in sorted(modules):
        entry = modules[name]
        line_hit = sum(1 for hit in entry["lines"].values() if hit)
        line_all = len(entry["lines"])
        branch_hit, branch_all = entry["branches"]
        total_lines[0] += line_hit
        total_lines[1] += line_all
        total_branches[0] += branch_hit
        total_branches[1] += branch_all
        line_text = f"{line_hit}/{line_all} {percent(line_hit, line_all):5.1f}%"
        branch_text = f"{branch_hit}/{branch_all} {percent(branch_hit, branch_all):5.1f}%"
        report.append(f"{name:<{width}}{line_text:>18}{branch_text:>18}")
    line_text = f"{total_lines[0]}/{total_lines[1]} {percent(*total_lines):5.1f}%"
    branch_text = f"{total_branches[0]}/{total_branches[1]} {percent(*total_branches):5.1f}%"
    report.append(f"{'total':<{width}}{line_text:>18}{branch_text:>18}")
    if percent(*total_lines) < TARGET_PERCENT:
        shortfalls.append(("total", "lines", f"lines {percent(*total_lines):.1f}% below {TARGET_PERCENT:.0f}%"))
    if percent(*total_branches) < TARGET_PERCENT:
        shortfalls.append(
            ("total", "branches", f"branches {percent(*total_branches):.1f}% below {TARGET_PERCENT:.0f}%")
        )

    # List the cover points
    report.append("")
    report.append(f"{'cover point':<60}{'hits':>10}")
    for point in sorted(covers, key=lambda p: (p.file, p.line)):
        name = f"{point.module}.{point.comment}"
        report.append(f"{name:<60}{point.count:>10}")
        if point.count == 0:
            shortfalls.append(("cover", name, f"cover point {name} never hit"))
    if not covers:
        shortfalls.append(("cover", "none", "no cover point in the merged file"))

    # List the missed branches
    report.append("")
    report.append("missed branches")
    for name in sorted(modules):
        for miss in modules[name]["missed"]:
            report.append(f"  {name}  {miss}")

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, flush=True)
    print(f"report: {os.path.relpath(os.path.join(args.out, 'report.txt'))}", flush=True)

    # Judge against the target
    failures = 0
    for subject, name, message in shortfalls:
        reason = known_by_subject.get((subject, name))
        if reason is not None:
            print(f"known issue: {message} ({reason})", flush=True)
        else:
            print(f"ERROR: {message}", flush=True)
            failures += 1
    total_text = f"lines {percent(*total_lines):.1f}%, branches {percent(*total_branches):.1f}%"
    if failures:
        print(f"coverage FAILED: {total_text}, {failures} unmet", flush=True)
        return 1
    print(f"coverage PASSED: {total_text}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
