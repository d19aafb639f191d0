#!/usr/bin/env python3
# Prove a planted fault equivalent

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
MUTANTS = os.path.dirname(HERE)
REPO = os.path.dirname(os.path.dirname(MUTANTS))
sys.path.insert(0, MUTANTS)
import draw  # noqa: E402
import run  # noqa: E402

BUILD = os.path.join(REPO, "build", "equiv")


def plant_renamed(row, folder):
    """Plant the fault in a copy of rtl/ and rename its module; return an error or ''."""
    error = run.plant(row, folder)
    if error:
        return error
    original = os.path.join(REPO, row["file"])
    planted = os.path.join(folder, row["file"])
    name = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(original, encoding="utf-8") as handle:
        before = handle.read().split("\n")
    with open(planted, encoding="utf-8") as handle:
        after = handle.read().split("\n")

    # Check that exactly one line changed
    changed = [index for index, (old, new) in enumerate(zip(before, after)) if old != new]
    if len(before) != len(after) or len(changed) != 1:
        return f"planting changed {len(changed)} lines of {row['file']}, expected 1"
    print(f"prove: {row['id']} planted at {row['file']}:{changed[0] + 1}: {after[changed[0]].strip()}", flush=True)

    # Rename the module so both versions elaborate together
    text, count = re.subn(rf"^module\s+{name}\b", f"module {name}_mut", "\n".join(after), flags=re.M)
    if count != 1:
        return f"found {count} declarations of module {name} in {row['file']}"
    with open(os.path.join(os.path.dirname(planted), f"{name}_mut.v"), "w", encoding="utf-8") as handle:
        handle.write(text)
    return ""


def read_tasks(sby):
    tasks = []
    with open(sby, encoding="utf-8") as handle:
        section = ""
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
            elif section == "[tasks]" and line:
                tasks.append(line.split()[0])
    return tasks


def main():
    parser = argparse.ArgumentParser(description="Plant one fault of dv/mutants/mutants.tsv and run its miter proof.")
    parser.add_argument("mutant", help="mutant id, e.g. M0007")
    parser.add_argument("tasks", nargs="*", help="tasks of the .sby file to run; default all")
    parser.add_argument("--plant", help="plant this other fault of the same file instead, as a control that must fail")
    parser.add_argument("--build", default=BUILD, help="folder for planted copies and task folders; default build/equiv")
    args = parser.parse_args()

    sby = os.path.join(HERE, f"{args.mutant}.sby")
    if not os.path.exists(sby):
        print(f"ERROR: no proof setup {os.path.relpath(sby, REPO)}", flush=True)
        return 1
    if shutil.which("sby") is None:
        print("ERROR: sby is not on the path", flush=True)
        return 1
    planted = args.plant or args.mutant
    table = draw.read_table()
    rows = [row for row in table if row["id"] == planted]
    if len(rows) != 1:
        print(f"ERROR: {len(rows)} rows of the mutant table have id {planted}", flush=True)
        return 1
    if args.plant:
        home = [row for row in table if row["id"] == args.mutant]
        if len(home) != 1 or home[0]["file"] != rows[0]["file"]:
            print(f"ERROR: control {args.plant} must change the file of {args.mutant}", flush=True)
            return 1
    tasks = args.tasks or read_tasks(sby)
    if not tasks:
        print(f"ERROR: no tasks in {os.path.relpath(sby, REPO)}", flush=True)
        return 1

    # Plant the fault in a fresh copy
    folder = os.path.join(os.path.abspath(args.build), args.mutant)
    if args.plant:
        print(f"prove: control run, {args.plant} planted into the {args.mutant} miter", flush=True)
    error = plant_renamed(rows[0], os.path.join(folder, "plant"))
    if error:
        print(f"ERROR: {error}", flush=True)
        return 1

    # Point the task files at the planted copy
    os.environ["PGW_EQUIV_PLANT"] = os.path.join(folder, "plant")

    # Run each task and collect its verdict
    verdicts = {}
    for task in tasks:
        workdir = os.path.join(folder, f"{task}_{args.plant}" if args.plant else task)
        print(f"prove: {args.mutant} task {task} running in {os.path.relpath(workdir, REPO)}", flush=True)
        start = time.monotonic()
        log = f"{workdir}.log"
        with open(log, "w", encoding="utf-8") as handle:
            subprocess.run(
                ["sby", "-f", "-d", workdir, sby, task], stdout=handle, stderr=subprocess.STDOUT, cwd=HERE, check=False
            )
        seconds = time.monotonic() - start
        status = os.path.join(workdir, "status")
        verdict = "ERROR"
        if os.path.exists(status):
            with open(status, encoding="utf-8") as handle:
                words = handle.read().split()
            verdict = words[0] if words else "ERROR"
        verdicts[task] = verdict
        print(f"prove: {args.mutant} task {task}: {verdict} in {seconds:.1f} s (log {os.path.relpath(log, REPO)})", flush=True)

    failed = [task for task, verdict in verdicts.items() if verdict != "PASS"]
    if failed:
        print(f"prove: {args.mutant} NOT PROVEN, tasks without PASS: {' '.join(failed)}", flush=True)
        return 1
    print(f"prove: {args.mutant} all tasks PASS", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
