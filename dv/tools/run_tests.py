#!/usr/bin/env python3
# ==============================================================================
# run_tests.py
# Runs a list of top-level simulations
# ==============================================================================
"""Run a list of top-level simulations and report the results."""
import argparse
import concurrent.futures
import os
import re
import select
import subprocess
import sys
import threading
import time
from pathlib import Path

RESULT = re.compile(r"^TEST (PASSED|FAILED)\b")
METRIC = re.compile(r"^METRIC (\S+) (\S+)")
CONFIGS = ("default", "minimal", "reduced")


class Run:
    def __init__(self, line_number, config, test, seed, known):
        self.line_number = line_number
        self.config = config
        self.test = test
        self.seed = seed
        self.known = known
        self.passed = False
        self.reason = ""
        self.seconds = 0.0
        self.metrics = []

    @property
    def name(self):
        return f"{self.config}_{self.test}_{self.seed}"


def parse_list(path):
    runs = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        known = None
        if "known:" in line:
            line, known = (part.strip() for part in line.split("known:", 1))
            if not known:
                raise ValueError(f"{path}:{number}: known issue without a reason")
        fields = line.split()
        if len(fields) != 3 or fields[0] not in CONFIGS or not fields[2].isdigit() \
                or int(fields[2]) == 0:
            raise ValueError(f"{path}:{number}: expected '<cfg> <test> <seed>', got '{raw}'")
        runs.append(Run(number, fields[0], fields[1], int(fields[2]), known))
    if not runs:
        raise ValueError(f"{path}: no runs")
    names = [run.name for run in runs]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise ValueError(f"{path}: repeated runs {', '.join(duplicates)}")
    return runs


class Slots:
    """Job slots of the calling make, so runs share its -j with builds and other tests.

    The slot make holds for this command is the first. Each further run takes a
    token from make's job server and gives it back when it ends. Outside a job
    server only --jobs limits the runs.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = None
        auth = ""
        for flag in os.environ.get("MAKEFLAGS", "").split():
            if flag.startswith("--jobserver-auth="):
                auth = flag.split("=", 1)[1]
        try:
            if auth.startswith("fifo:"):
                # An open of its own, so a token taken by another reader
                # after the select leaves the read empty instead of blocked
                self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
            elif "," in auth:
                read_fd, write_fd = (int(part) for part in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            self.read_fd = self.write_fd = None

    def take(self):
        # A run waiting for a token must also see its own slot come free.
        # Blocked in a read, it would wait for ever once make has no token
        # left, for example under -j2 with another list running beside.
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return b""
            if self.read_fd is None:
                return b""
            ready, _, _ = select.select([self.read_fd], [], [], 0.2)
            if not ready:
                continue
            try:
                return os.read(self.read_fd, 1)
            except BlockingIOError:
                continue
            except InterruptedError:
                continue

    def give(self, token):
        if token:
            os.write(self.write_fd, token)
        else:
            with self.lock:
                self.own_free = True


def execute(run, args):
    binary = args.sim_dir / run.config / "Vnyl_tb"
    log = args.log_dir / f"{run.name}.log"
    data = args.log_dir / f"{run.name}.dat"
    partial = data.with_suffix(".dat.part")
    command = [str(binary), f"+TEST={run.test}", f"+SEED={run.seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{run.seed}",
               f"+CASES={args.cases}", f"+verilator+coverage+file+{partial}"]
    start = time.monotonic()
    data.unlink(missing_ok=True)
    partial.unlink(missing_ok=True)
    if not binary.is_file():
        run.reason = f"no simulator at {binary}"
        log.write_text(run.reason + "\n")
        return run
    with log.open("w") as output:
        output.write(" ".join(command) + "\n")
        output.flush()
        try:
            process = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                                     cwd=args.root, timeout=args.timeout)
            code = process.returncode
        except subprocess.TimeoutExpired:
            code = None
    run.seconds = time.monotonic() - start

    # Pass only on a clean exit whose last result line is TEST PASSED
    results = []
    for line in log.read_text(errors="replace").splitlines():
        match = RESULT.match(line)
        if match:
            results.append(match.group(1))
        match = METRIC.match(line)
        if match:
            run.metrics.append((match.group(1), match.group(2)))
    if code is None:
        run.reason = f"time-out after {args.timeout} s"
    elif code != 0:
        run.reason = f"exit code {code}"
    elif not results:
        run.reason = "no result line"
    elif results[-1] != "PASSED":
        run.reason = "TEST FAILED"
    else:
        run.passed = True

    # Coverage data is kept from passing runs only
    if run.passed and args.coverage:
        if partial.is_file() and partial.stat().st_size > 0:
            partial.replace(data)
        else:
            run.passed = False
            run.reason = "no coverage data"
    partial.unlink(missing_ok=True)
    return run


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", type=Path, required=True)
    parser.add_argument("--sim-dir", type=Path, required=True)
    parser.add_argument("--log-dir", type=Path, required=True)
    parser.add_argument("--cases", type=Path, required=True)
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--coverage", action="store_true",
                        help="fail a run that leaves no coverage data")
    args = parser.parse_args()

    try:
        runs = parse_list(args.list)
    except (OSError, ValueError) as error:
        print(f"run_tests: {error}")
        return 2
    args.log_dir.mkdir(parents=True, exist_ok=True)
    args.cases = args.cases.resolve()

    # Runs of the 256-lane builds start first, each build's in list order, so
    # the long runs belong at the top of a list. The table keeps list order.
    slots = Slots()

    def slotted(run):
        token = slots.take()
        try:
            return execute(run, args)
        finally:
            slots.give(token)

    order = sorted(runs, key=lambda run: run.config == "reduced")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(slotted, order))

    # Results table
    print(f"{'config':<9} {'test':<16} {'seed':>5} {'seconds':>8}  result")
    failures = 0
    for run in runs:
        if run.passed:
            result = "pass" + (f"  (known: {run.known}, now passes)" if run.known else "")
        elif run.known:
            result = f"FAIL, known: {run.known} ({run.reason})"
        else:
            result = f"FAIL ({run.reason})"
            failures += 1
        print(f"{run.config:<9} {run.test:<16} {run.seed:>5} {run.seconds:>8.1f}  {result}")
    for run in runs:
        for name, value in run.metrics:
            print(f"METRIC {run.name} {name} {value}")
    known_failed = sum(1 for run in runs if run.known and not run.passed)
    print(f"{len(runs)} runs, {failures} failed, {known_failed} known failures, "
          f"logs in {args.log_dir}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
