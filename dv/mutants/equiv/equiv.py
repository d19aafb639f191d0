#!/usr/bin/env python3
# Prove a planted fault equivalent by structural and inductive equivalence

import argparse
import os
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import prove  # noqa: E402

SEQ_DEPTH = 8


def main():
    parser = argparse.ArgumentParser(description="Plant one fault and prove its module equal to the original.")
    parser.add_argument("mutant", help="mutant id, e.g. M0025")
    parser.add_argument("--build", default=prove.BUILD, help="folder for planted copies; default build/equiv")
    parser.add_argument(
        "--boxes",
        action="store_true",
        help="keep the submodules as black boxes, which equiv_make pairs by instance name",
    )
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE set on both copies, may repeat")
    args = parser.parse_args()

    if shutil.which("yosys") is None:
        print("ERROR: yosys is not on the path", flush=True)
        return 1
    rows = [row for row in prove.draw.read_table() if row["id"] == args.mutant]
    if len(rows) != 1:
        print(f"ERROR: {len(rows)} rows of the mutant table have id {args.mutant}", flush=True)
        return 1
    row = rows[0]

    # Plant the fault and rename the faulty module
    folder = os.path.join(os.path.abspath(args.build), args.mutant)
    plant = os.path.join(folder, "plant")
    error = prove.plant_renamed(row, plant)
    if error:
        print(f"ERROR: {error}", flush=True)
        return 1
    name = os.path.splitext(os.path.basename(row["file"]))[0]
    original = os.path.join(prove.REPO, row["file"])
    faulty = os.path.join(plant, os.path.dirname(row["file"]), f"{name}_mut.v")
    include = os.path.join(prove.REPO, "rtl", "include")
    siblings = [
        os.path.join(prove.REPO, line.strip())
        for line in open(os.path.join(prove.REPO, "rtl", "pgw_large.f"), encoding="utf-8")
        if line.strip().startswith("rtl/") and line.strip() not in ("rtl/pgw_top.v", "rtl/pgw_chan.v")
    ]

    # Match both modules, then prove the unmatched points by induction
    script = os.path.join(folder, "equiv.ys")
    params = ""
    for setting in args.param:
        key, _, value = setting.partition("=")
        params += f"chparam -set {key} {value} {name} {name}_mut\n"
    if args.boxes:
        # Read the other modules as black boxes, so no RAM is mapped into flip-flops
        others = [path for path in siblings if os.path.abspath(path) != os.path.abspath(original)]
        reads = "".join(f"read_verilog -sv -lib -I {include} {path}\n" for path in others)
        reads += f"read_verilog -sv -I {include} {original}\n"
        steps = "hierarchy\nproc -norom\nopt_clean\nasync2sync\n"
    else:
        reads = "".join(f"read_verilog -sv -I {include} {path}\n" for path in siblings)
        steps = "hierarchy\nproc -norom\nflatten\nopt_clean\nmemory_map\nopt -fast\nasync2sync\n"
    with open(script, "w", encoding="utf-8") as handle:
        handle.write(
            reads
            + f"read_verilog -sv -I {include} {faulty}\n"
            + params
            + steps
            + f"equiv_make {name} {name}_mut equiv\n"
            "hierarchy -top equiv\n"
            f"equiv_simple -seq {SEQ_DEPTH}\n"
            f"equiv_induct -seq {SEQ_DEPTH}\n"
            "equiv_status -assert\n"
        )
    log = os.path.join(folder, "equiv.log")
    if args.boxes or args.param:
        boxes = "submodules as black boxes " if args.boxes else ""
        print(f"equiv: {args.mutant} with {boxes}{' '.join(args.param)}".rstrip(), flush=True)
    print(f"equiv: {args.mutant} {name} running, log {os.path.relpath(log, prove.REPO)}", flush=True)
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(["yosys", "-s", script], stdout=handle, stderr=subprocess.STDOUT, check=False)
    seconds = time.monotonic() - start
    with open(log, encoding="utf-8") as handle:
        text = handle.read()
    if result.returncode != 0 or "Equivalence successfully proven" not in text:
        print(f"equiv: {args.mutant} NOT PROVEN in {seconds:.1f} s (exit {result.returncode})", flush=True)
        return 1
    print(f"equiv: {args.mutant} proven equal in {seconds:.1f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
