#!/usr/bin/env python3
# Formal proof runner

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))
STATUSES = ("pass", "known")
TOOLS = ("sby", "yosys")
DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
PRINT_LOCK = threading.Lock()
SUMMARY_LINE = re.compile(r"summary: (successful proof by [\w-]+|engine_\d+ \(.*\) returned \w+.*)")
FAILED_LINE = re.compile(r"summary:\s+failed assertion (\S+)")


class Proof:
    def __init__(self, name, sby_file, task, status, limit_s, where):
        self.name = name
        self.sby_file = sby_file
        self.task = task
        self.status = status
        self.limit_s = limit_s
        self.where = where
        self.verdict = "notrun"
        self.detail = ""
        self.seconds = 0.0


def parse_proofs(path):
    proofs = []
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            where = f"{os.path.relpath(path, REPO)}:{number}"
            fields = line.split()
            if len(fields) != 5:
                errors.append(f"{where}: expected name sby_file task status time_limit_s, got {line!r}")
                continue
            name, sby_file, task, status, limit = fields
            if status not in STATUSES:
                errors.append(f"{where}: status {status!r} is not one of {', '.join(STATUSES)}")
                continue
            if not limit.isdigit() or int(limit) == 0:
                errors.append(f"{where}: time limit {limit!r} is not a positive number of seconds")
                continue
            if not os.path.isfile(os.path.join(HERE, sby_file)):
                errors.append(f"{where}: task file {sby_file} is missing")
                continue
            proofs.append(Proof(name, sby_file, task, status, int(limit), where))
    return proofs, errors


def run_proof(proof, out_dir):
    work = os.path.join(out_dir, proof.name)
    log_path = os.path.join(out_dir, proof.name + ".log")
    command = ["sby", "-f", "-d", work, proof.sby_file, proof.task]
    start = time.monotonic()
    with PRINT_LOCK:
        print(f"formal: start {proof.name} ({proof.sby_file} {proof.task}), "
              f"limit {proof.limit_s} s", flush=True)
    with open(log_path, "w", encoding="utf-8") as log:
        # ABC can hang under a long temporary folder name
        env = dict(os.environ, TMPDIR="/tmp")
        process = subprocess.Popen(command, cwd=HERE, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=env)
        try:
            code = process.wait(timeout=proof.limit_s)
        except subprocess.TimeoutExpired:
            # Stop the solvers that sby started, too
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            code = None
    proof.seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()

    # Pass only on a clean exit with a pass line from sby
    done = DONE_LINE.findall(text)
    summaries = [match.group(1) for match in SUMMARY_LINE.finditer(text)]
    proof.detail = "; ".join(summaries[-2:])
    if code is None:
        proof.verdict = "fail"
        proof.detail = f"time limit of {proof.limit_s} s reached, undecided"
    elif not done:
        proof.verdict = "fail"
        proof.detail = f"no verdict from sby (exit {code}), see {os.path.relpath(log_path, REPO)}"
    elif done[-1][0] == "PASS" and code == 0:
        proof.verdict = "pass"
    else:
        proof.verdict = "fail"
        failed = sorted(set(FAILED_LINE.findall(text)))
        proof.detail = f"sby says {done[-1][0]} (exit {code}); {proof.detail}"
        if failed:
            proof.detail += f"; failed: {', '.join(failed)}"
    return proof


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs of dv/formal")
    parser.add_argument("--out", default=os.path.join(REPO, "build", "formal"),
                        help="build folder for the proof folders and logs")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="proofs run at once")
    parser.add_argument("--only", nargs="+", default=None, help="names of the proofs to run")
    parser.add_argument("--list", default=os.path.join(HERE, "proofs.txt"), help="proof list")
    args = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: FAIL, missing tool: {', '.join(missing)}", flush=True)
        return 1

    proofs, errors = parse_proofs(args.list)
    for error in errors:
        print(f"formal: {error}", flush=True)
    if errors:
        return 1
    if args.only:
        unknown = sorted(set(args.only) - {proof.name for proof in proofs})
        if unknown:
            print(f"formal: no such proof: {', '.join(unknown)}", flush=True)
            return 1
        proofs = [proof for proof in proofs if proof.name in args.only]
    if not proofs:
        print("formal: no proof to run", flush=True)
        return 1

    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)
    print(f"formal: {len(proofs)} proofs, {args.jobs} at a time, output in {out_dir}", flush=True)
    started = time.monotonic()
    total = len(proofs)
    finished = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_proof, proof, out_dir) for proof in proofs]
        for future in as_completed(futures):
            proof = future.result()
            finished += 1
            tag = {"pass": "PASS", "fail": "FAIL"}[proof.verdict]
            if proof.status == "known":
                tag = "UNEXPECTED PASS" if proof.verdict == "pass" else "KNOWN FAIL"
            with PRINT_LOCK:
                print(f"[{finished}/{total}] {tag} {proof.name} ({proof.sby_file} {proof.task}) "
                      f"{proof.seconds:.1f} s {proof.detail}".rstrip(), flush=True)

    required = [proof for proof in proofs if proof.status == "pass"]
    failed = [proof for proof in required if proof.verdict != "pass"]
    known = [proof for proof in proofs if proof.status == "known"]
    fixed = [proof for proof in known if proof.verdict == "pass"]
    print(f"formal: {len(required) - len(failed)} of {len(required)} required proofs passed, "
          f"{len(known)} known failures run, {time.monotonic() - started:.0f} s", flush=True)
    for proof in fixed:
        print(f"formal: {proof.name} is listed as known but passed, list it as pass ({proof.where})",
              flush=True)
    for proof in failed:
        print(f"formal: FAIL {proof.name}: {proof.detail}", flush=True)
    return 1 if failed or fixed else 0


if __name__ == "__main__":
    sys.exit(main())
