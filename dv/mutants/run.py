#!/usr/bin/env python3
# Run planted faults against their tests

import argparse
import csv
import os
import shutil
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
import draw  # noqa: E402

sys.path.insert(0, os.path.join(REPO, "dv"))
import run_tests  # noqa: E402

RUNNER = os.path.join(REPO, "dv", "run_tests.py")
TESTS = os.path.join(REPO, "dv", "tests", "tests.txt")
# Keep the floor far above the testbench's wait of 1,000,000 clocks for
# init_complete. A fault that stops initialization is seen only when that wait
# runs out, after about 40 processor seconds on a top-level row, and a 60 s
# limit cut such runs short on a loaded machine.
MIN_TIMEOUT_S = 300
MAX_WAIVERS = 2
TIMEOUT_FACTOR = 5


def read_units(path):
    with open(path, encoding="utf-8") as handle:
        words = [line.split("#", 1)[0].strip() for line in handle]
    return [word for word in words if word]


def run_runner(root, out, tests, timeout, jobs=1):
    """Run tests through the runner; return {name: (result, seconds, reason)}."""
    command = [
        sys.executable,
        RUNNER,
        "--tests",
        TESTS,
        "--root",
        root,
        "--out",
        out,
        "-j",
        str(jobs),
        "--timeout",
        str(timeout),
        "--only",
    ] + list(tests)
    with open(os.path.join(os.path.dirname(out), "runner.out"), "w", encoding="utf-8") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, check=False)
    return read_results(os.path.join(out, "results.tsv"))


def read_results(path):
    results = {}
    if not os.path.exists(path):
        return results
    with open(path, encoding="utf-8") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            results[row["name"]] = (row["result"], float(row["seconds"]), row["reason"])
    return results


def run_one(root, out, test, timeout):
    """Run one test through the runner; return (result, seconds, reason)."""
    results = run_runner(root, out, [test], timeout)
    if test not in results:
        return "error", 0.0, "the runner wrote no result"
    return results[test]


def clean_results(folder):
    """Return the results of an earlier run of the test list on these very sources, or {}."""
    try:
        with open(os.path.join(folder, "sources.md5"), encoding="utf-8") as handle:
            stamp = handle.read().strip()
    except OSError:
        return {}
    if stamp != run_tests.source_stamp(REPO):
        return {}
    return read_results(os.path.join(folder, "results.tsv"))


def plant(row, folder):
    """Copy rtl/ into folder and plant the fault; return an error or ''."""
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    shutil.copytree(os.path.join(REPO, "rtl"), os.path.join(folder, "rtl"), symlinks=False)
    os.symlink(os.path.join(REPO, "dv"), os.path.join(folder, "dv"))
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return f"{row['file']} is missing"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")

    # Find the line, also where it has moved
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return f"line {row['line']} no longer reads {row['old']!r} ({len(matches)} matches elsewhere)"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return ""


def main():
    parser = argparse.ArgumentParser(description="Plant each fault of dv/mutants/mutants.tsv and run its test.")
    parser.add_argument("--units", help="file naming the units to run, one a line; default all")
    parser.add_argument("--only", nargs="*", help="run these mutant ids alone")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1, help="mutants at once")
    parser.add_argument("--update", action="store_true", help="write the results into the status column")
    parser.add_argument("--out", default=os.path.join(REPO, "build", "mutants"), help="results folder")
    parser.add_argument(
        "--baseline", help="results folder of a test run on the same sources, whose passes stand for the clean runs"
    )
    parser.add_argument(
        "--skip-accepted",
        action="store_true",
        help="plant the waived and proved-equivalent faults without running their tests",
    )
    args = parser.parse_args()

    rows = draw.read_table()
    if args.units:
        units = read_units(args.units)
        if not units:
            print(f"mutants: no unit listed in {os.path.relpath(args.units, REPO)}, nothing to run", flush=True)
            return 0
        known = {row["unit"] for row in rows}
        for unit in units:
            if unit not in known:
                print(f"ERROR: unit {unit} has no rows in the mutant table", flush=True)
                return 1
        rows = [row for row in rows if row["unit"] in units]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("ERROR: no mutant selected", flush=True)
        return 1
    out_root = os.path.abspath(args.out)
    os.makedirs(out_root, exist_ok=True)

    # Run each named test on the clean RTL first, unless the test step just ran it
    skipped = {row["id"] for row in rows if args.skip_accepted and accepted(row["status"])}
    tests = sorted({row["test"] for row in rows if row["id"] not in skipped})
    baseline = {}
    earlier = clean_results(os.path.abspath(args.baseline)) if args.baseline else {}
    for test in tests:
        if test in earlier and earlier[test][0] == "pass":
            baseline[test] = earlier[test][:2]
            print(f"mutants: baseline {test}: pass in {earlier[test][1]:.1f} s, taken from the test run", flush=True)
    missing = [test for test in tests if test not in baseline]
    print(f"mutants: {len(rows)} faults, baseline of {len(tests)} tests, {len(missing)} to run", flush=True)
    if missing:
        folder = os.path.join(out_root, "baseline")
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        results = run_runner(REPO, os.path.join(folder, "test"), missing, mutant_timeout(None), args.jobs)
        for test in missing:
            result, seconds, reason = results.get(test, ("error", 0.0, "the runner wrote no result"))
            baseline[test] = (result, seconds)
            print(f"mutants: baseline {test}: {result} in {seconds:.1f} s {reason}".rstrip(), flush=True)

    lock = threading.Lock()
    done = [0]

    def run_row(row):
        base_result, base_seconds = baseline.get(row["test"], ("pass", 0.0))
        folder = os.path.join(out_root, row["id"])
        if base_result != "pass":
            row["result"], row["reason"] = "baseline-fail", f"{row['test']} fails without the fault"
        else:
            error = plant(row, folder)
            if error:
                row["result"], row["reason"] = "stale", error
            elif row["id"] in skipped:
                row["result"], row["reason"] = "notrun", "planted but not run, " + row["status"].split(":", 1)[0]
                shutil.rmtree(folder, ignore_errors=True)
            else:
                result, _, reason = run_one(folder, os.path.join(folder, "test"), row["test"], mutant_timeout(base_seconds))
                row["result"] = {"pass": "survived", "fail": "killed"}.get(result, result)
                row["reason"] = reason
        with lock:
            done[0] += 1
            print(f"[{done[0]}/{len(rows)}] {row['id']} {row['file']}:{row['line']} {row['result']} {row['reason']}".rstrip(), flush=True)

    # Start the faults of the longest tests first
    order = sorted(rows, key=lambda row: -baseline.get(row["test"], ("", 0.0))[1])
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(run_row, order))

    # Report and judge
    print()
    print(f"{'id':<6}  {'unit':<10}  {'result':<13}  {'status':<10}  fault")
    failures = 0
    known = 0
    for row in rows:
        waived = accepted(row["status"])
        listed = row["result"] == "survived" and listed_known(row["status"])
        # A fault that breaks the build is not a kill, because no test saw it
        bad = row["result"] != "killed" and not waived and not listed
        failures += bad
        known += listed
        mark = f" <- {row['result']} without a waiver" if bad else ""
        if listed:
            mark = " <- survived, a listed known issue"
        print(f"{row['id']:<6}  {row['unit']:<10}  {row['result']:<13}  {row['status'][:10]:<10}  {row['file']}:{row['line']} {row['new']}{mark}")
    counts = {}
    for row in rows:
        counts[row["result"]] = counts.get(row["result"], 0) + 1
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"\nmutants: {summary}; {failures} neither killed, equivalent nor waived", flush=True)
    if known:
        print(f"mutants: known issues: {known} survivors listed as known issues", flush=True)
    waivers = [row["id"] for row in draw.read_table() if row["status"].startswith("waived:")]
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waived faults ({', '.join(waivers)}), more than {MAX_WAIVERS}", flush=True)
        failures += 1

    if args.update:
        by_id = {row["id"]: row for row in rows}
        table = draw.read_table()
        for row in table:
            if row["id"] in by_id and not accepted(row["status"]) and not listed_known(row["status"]):
                row["status"] = by_id[row["id"]]["result"]
        draw.write_table(table)
        print(f"mutants: status column updated in {os.path.relpath(draw.TABLE, REPO)}", flush=True)
    return 1 if failures else 0


def accepted(status):
    """A survivor is accepted when waived with a reason or proved equivalent by a named proof."""
    for word in ("waived:", "equivalent:"):
        if status.startswith(word) and status[len(word):].strip() != "":
            return True
    return False


def listed_known(status):
    """A survivor that no test kills yet and no proof covers, listed as a known issue."""
    return status.startswith("known:") and status[len("known:"):].strip() != ""


def mutant_timeout(base_seconds):
    limit = float(os.environ.get("TEST_TIMEOUT", run_tests.DEFAULT_TIMEOUT_S))
    if base_seconds is None:
        return limit
    return min(limit, max(MIN_TIMEOUT_S, TIMEOUT_FACTOR * base_seconds))


if __name__ == "__main__":
    sys.exit(main())
