#!/usr/bin/env python3
# Simulation test runner

import argparse
import contextlib
import csv
import fcntl
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILDS = ("large", "small")
STATUSES = ("pass", "known")
DEFAULT_TIMEOUT_S = 2400
DEFAULT_VERILATOR_TIMEOUT_S = 3600
REGRESS_WORD = "regress"
VERILATOR_WORD = "verilator"
SEED_WORD = re.compile(r"^s?[0-9]+$")
SCRIPTS = {"simulator": "sim.sh", "verilator": "verilate.sh"}
CPU_LOCK_DIR = os.path.join(os.environ.get("TMPDIR", "/tmp"), "pgw-cpu-slots")


class Test:
    def __init__(self, name, build, top, filelist, seed, status, plusargs, where, runner, regress=False):
        self.name = name
        self.build = build
        self.top = top
        self.filelist = filelist
        self.seed = seed
        self.status = status
        self.plusargs = plusargs
        self.where = where
        self.runner = runner
        self.regress = regress
        self.result = "notrun"
        self.reason = ""
        self.seconds = 0.0
        self.cpu_seconds = 0.0


def parse_tests(path):
    tests = []
    errors = []
    names = set()
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            where = f"{path}:{number}"
            fields = line.split()
            if len(fields) < 6:
                errors.append(f"{where}: expected name build top filelist seed status, got {line!r}")
                continue
            name, build, top, filelist, seed, status = fields[:6]
            plusargs = fields[6:]
            regress = False
            if plusargs and plusargs[0] == REGRESS_WORD:
                regress = True
                plusargs = plusargs[1:]
            runner = "simulator"
            if plusargs and plusargs[0] == VERILATOR_WORD:
                runner = "verilator"
                plusargs = plusargs[1:]
            if build not in BUILDS:
                errors.append(f"{where}: build {build!r} is not one of {', '.join(BUILDS)}")
            if status not in STATUSES:
                errors.append(f"{where}: status {status!r} is not one of {', '.join(STATUSES)}")
            if not seed.isdigit():
                errors.append(f"{where}: seed {seed!r} is not a whole number")
            if name in names:
                errors.append(f"{where}: test {name!r} is listed twice")
            for plusarg in plusargs:
                if not plusarg.startswith("+"):
                    errors.append(f"{where}: extra field {plusarg!r} is not a plusarg")
            names.add(name)
            tests.append(Test(name, build, top, filelist, seed, status, plusargs, where, runner, regress))

    # Keep every test in the CI set by at least one row
    kept = {test_name(test.name) for test in tests if not test.regress}
    for test in tests:
        if test.regress and test_name(test.name) not in kept:
            errors.append(f"{test.where}: every row of test {test_name(test.name)} is marked {REGRESS_WORD}")
            kept.add(test_name(test.name))
    return tests, errors


def test_name(row_name):
    """Return a row's test name, the row name without its seed and build."""
    words = row_name.split("_")
    return "_".join(word for word in words if word not in BUILDS and not SEED_WORD.match(word))


def judge_log(log_path):
    """Return the reason a finished run fails, or an empty string."""
    try:
        with open(log_path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        return f"no log ({error.strerror})"
    bad = [line for line in lines if line.startswith("ERROR") or line.startswith("FATAL")]
    if bad:
        return bad[0].strip()[:100]
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return "no TEST PASSED line"
    return ""


def runner_env(test, args):
    """Return the environment of a row's run.

    A Verilator row whose model the coverage run also builds takes the
    coverage build, so that make coverage finds that model built. Any other
    Verilator row runs for a few seconds, so its model is built at -O0.
    """
    env = dict(os.environ)
    if test.runner == "verilator":
        env.setdefault("VERILATOR_MODELS", os.path.join(args.root, "build", "verilator"))
        if (test.build, test.top, test.filelist) in args.coverage_models:
            env["COVERAGE"] = "1"
        else:
            env.setdefault("VERILATOR_QUICK", "1")
    return env


def coverage_models(path, tests):
    """Return the build, top and file list of every row named in the coverage list."""
    by_name = {test.name: test for test in tests}
    models = set()
    try:
        with open(path, encoding="utf-8") as handle:
            for raw in handle:
                words = raw.split("#", 1)[0].split()
                name = words[0] if words else ""
                if name in by_name:
                    test = by_name[name]
                    models.add((test.build, test.top, test.filelist))
    except OSError:
        pass
    return models


@contextlib.contextmanager
def cpu_slot():
    """Hold one processor of this process's set for a run, or none when every one is taken.

    The simulator keeps a second thread busy beside its own, and on a loaded
    machine that thread costs processor time that no other run can use. Each
    run is therefore held to one processor of its own. The slots are lock files
    shared by every runner on the machine, so runners started side by side
    never pin two runs to one processor.
    """
    os.makedirs(CPU_LOCK_DIR, exist_ok=True)
    for cpu in sorted(os.sched_getaffinity(0)):
        handle = open(os.path.join(CPU_LOCK_DIR, f"cpu{cpu}.lock"), "w")
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except OSError:
            handle.close()
            continue
        try:
            yield cpu
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)
            handle.close()
        return
    yield None


def pinned_to(cpu):
    """Return a function that holds a child to cpu, or None to leave it free."""
    if cpu is None:
        return None
    return lambda: os.sched_setaffinity(0, {cpu})


def wait_with_usage(process, deadline):
    """Wait for a run; return its exit code, or None past the deadline, and its processor seconds."""
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def run_one(test, args, counter, lock, total):
    out = os.path.join(args.out, test.name)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    command = [
        os.path.join(REPO, "tools", SCRIPTS[test.runner]),
        args.root,
        out,
        test.build,
        test.top,
        test.filelist,
        test.seed,
    ] + test.plusargs
    with lock:
        counter[0] += 1
        index = counter[0]
        under = ", Verilator" if test.runner == "verilator" else ""
        print(f"[{index}/{total}] start {test.name} ({test.build}, seed {test.seed}{under})", flush=True)
    start = time.monotonic()
    with open(os.path.join(out, "runner.log"), "w", encoding="utf-8") as runner_log, cpu_slot() as cpu:
        process = subprocess.Popen(
            command,
            stdout=runner_log,
            stderr=subprocess.STDOUT,
            env=runner_env(test, args),
            start_new_session=True,
            preexec_fn=pinned_to(cpu),
        )
        timeout = args.verilator_timeout if test.runner == "verilator" else args.timeout
        code, test.cpu_seconds = wait_with_usage(process, start + timeout)
    test.seconds = time.monotonic() - start

    # Judge the run
    if code is None:
        test.result = "timeout"
        test.reason = f"no end within {timeout:.0f} s"
    elif code == 3:
        test.result = "nobuild"
        test.reason = judge_log(os.path.join(out, "sim.log")) or "build failed"
    else:
        reason = judge_log(os.path.join(out, "sim.log"))
        if code != 0:
            test.result = "fail"
            test.reason = reason or f"simulator exit {code}"
        elif reason:
            test.result = "fail"
            test.reason = reason
        else:
            test.result = "pass"
    with lock:
        tag = "PASS" if test.result == "pass" else test.result.upper()
        known = " (known issue)" if test.status == "known" else ""
        print(
            f"[{index}/{total}] {tag} {test.name}{known} {test.seconds:.1f} s ({test.cpu_seconds:.1f} s cpu) "
            f"{test.reason}".rstrip(),
            flush=True,
        )


def write_results(tests, path):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("name\tbuild\tseed\tstatus\tresult\tseconds\tcpu_seconds\treason\n")
        for test in tests:
            handle.write(
                f"{test.name}\t{test.build}\t{test.seed}\t{test.status}\t{test.result}\t"
                f"{test.seconds:.1f}\t{test.cpu_seconds:.1f}\t{test.reason}\n"
            )


def print_table(tests):
    width = max([len(test.name) for test in tests] + [4])
    print()
    print(f"{'test':<{width}}  {'build':<5}  {'seed':>6}  {'status':<6}  {'result':<8}  {'time':>7}  reason")
    for test in tests:
        print(
            f"{test.name:<{width}}  {test.build:<5}  {test.seed:>6}  {test.status:<6}  "
            f"{test.result:<8}  {test.seconds:>6.1f}s  {test.reason}"
        )
    print()


def source_stamp(root):
    """Return a digest of every file under rtl/ and dv/ of root."""
    digest = hashlib.md5()
    for folder in ("rtl", "dv"):
        for base, dirs, files in os.walk(os.path.join(root, folder), followlinks=True):
            dirs[:] = sorted(name for name in dirs if name != "__pycache__")
            for name in sorted(files):
                path = os.path.join(base, name)
                digest.update(os.path.relpath(path, root).encode())
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def read_times(path):
    """Return the seconds of each passed row of an earlier results.tsv."""
    times = {}
    try:
        with open(path, encoding="utf-8") as handle:
            for row in csv.DictReader(handle, delimiter="\t"):
                if row.get("result") == "pass":
                    times[row["name"]] = float(row.get("cpu_seconds") or row["seconds"])
    except (OSError, KeyError, ValueError):
        return {}
    return times


LONG_PLUSARGS = ("+max_cycles=", "+runs=", "+iterations=")
LONG_TESTS = ("accuracy", "budget", "residual", "refresh")


def rough_seconds(test):
    """Guess a row's length from its kind when no earlier time is known."""
    seconds = 10.0
    if test.top == "tb_top":
        seconds = 120.0 if test.build == "large" else 30.0
        named = [plusarg for plusarg in test.plusargs if plusarg.startswith("+test=")]
        if any(plusarg.startswith(LONG_PLUSARGS) for plusarg in test.plusargs) or any(
            word in plusarg for plusarg in named for word in LONG_TESTS
        ):
            seconds *= 3
    if test.runner == "verilator":
        seconds += 600.0 if test.top == "tb_top" else 120.0
    return seconds


def main():
    parser = argparse.ArgumentParser(description="Run the simulation tests listed in a test list.")
    parser.add_argument("--tests", default=os.path.join(REPO, "dv", "tests", "tests.txt"), help="test list")
    parser.add_argument("--root", default=REPO, help="folder holding rtl/ and dv/")
    parser.add_argument("--out", default=os.path.join(REPO, "build", "test"), help="results folder")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1, help="tests at once")
    parser.add_argument(
        "--timeout",
        type=float,
        default=float(os.environ.get("TEST_TIMEOUT", DEFAULT_TIMEOUT_S)),
        help="wall-clock seconds a test",
    )
    parser.add_argument(
        "--verilator-timeout",
        type=float,
        default=float(os.environ.get("VERILATOR_TIMEOUT", DEFAULT_VERILATOR_TIMEOUT_S)),
        help="wall-clock seconds a Verilator test, its model build included",
    )
    parser.add_argument("--regress", action="store_true", help=f"also run the rows marked {REGRESS_WORD}")
    parser.add_argument(
        "--times", action="append", default=[], help="results.tsv of an earlier run, to start the longest rows first"
    )
    parser.add_argument("--only", nargs="*", default=None, help="run these tests alone")
    parser.add_argument(
        "--coverage-rows",
        default=os.path.join(REPO, "dv", "tests", "coverage.txt"),
        help="coverage list, whose models the Verilator rows build with coverage",
    )
    args = parser.parse_args()
    args.root = os.path.abspath(args.root)
    args.out = os.path.abspath(args.out)

    # Read the list
    tests, errors = parse_tests(args.tests)
    for error in errors:
        print(f"ERROR: {error}", flush=True)
    if errors:
        return 1
    args.coverage_models = coverage_models(args.coverage_rows, tests)
    if args.only is not None:
        missing = sorted(set(args.only) - {test.name for test in tests})
        for name in missing:
            print(f"ERROR: no test named {name} in {args.tests}", flush=True)
        if missing:
            return 1
        tests = [test for test in tests if test.name in args.only]
        chosen = "named"
    elif args.regress:
        chosen = "whole list"
    else:
        left_out = sum(1 for test in tests if test.regress)
        tests = [test for test in tests if not test.regress]
        chosen = f"CI set, {left_out} regression-only rows left out"
    if not tests:
        print("ERROR: no test to run", flush=True)
        print("0 passed, 0 failed")
        return 1

    # Start the longest rows first
    times = {}
    for path in args.times:
        times.update(read_times(path))
    order = sorted(tests, key=lambda test: -times.get(test.name, rough_seconds(test)))

    # Run in parallel
    jobs = max(1, min(args.jobs, len(tests)))
    limits = f"{args.timeout:.0f} s limit each"
    if any(test.runner == "verilator" for test in tests):
        limits += f", {args.verilator_timeout:.0f} s under Verilator"
    print(f"running {len(tests)} tests ({chosen}), {jobs} at once, {limits}", flush=True)
    os.makedirs(args.out, exist_ok=True)
    stamp_path = os.path.join(args.out, "sources.md5")
    if os.path.exists(stamp_path):
        os.remove(stamp_path)
    stamp = source_stamp(args.root)
    started = time.monotonic()
    lock = threading.Lock()
    counter = [0]
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, test, args, counter, lock, len(tests)) for test in order]
        for future in futures:
            future.result()

    # Report
    write_results(tests, os.path.join(args.out, "results.tsv"))
    if source_stamp(args.root) == stamp:
        with open(stamp_path, "w", encoding="utf-8") as handle:
            handle.write(stamp + "\n")
    print_table(tests)
    print(f"logs: {os.path.relpath(args.out)}/NAME/sim.log")
    print(f"wall time: {time.monotonic() - started:.0f} s, processor time of the rows: "
          f"{sum(test.cpu_seconds for test in tests):.0f} s")
    required = [test for test in tests if test.status == "pass"]
    known = [test for test in tests if test.status == "known"]
    passed = sum(1 for test in required if test.result == "pass")
    failed = len(required) - passed
    known_failed = sum(1 for test in known if test.result != "pass")
    print(f"known issues: {len(known)} ran, {known_failed} failed")
    print(f"{passed} passed, {failed} failed", flush=True)
    if failed or not required and not known:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
