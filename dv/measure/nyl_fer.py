#!/usr/bin/env python3
# ==============================================================================
# nyl_fer.py
# Soft-read gap of the fixed-point model to sum-product
# ==============================================================================
"""Find the 10^-2 frame error rate crossing of the fixed-point reference model
and of the floating-point sum-product decoder on the default code with
three-plane input, and fail when they are more than 0.25 dB apart."""
import argparse
import concurrent.futures
import math
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

import nyl_spa

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
TARGET_FER = 1.0e-2
GAP_LIMIT_DB = 0.25
CODEWORDS = 2000
CODE = "default"
PLANES = 3
STEP_SIGMAS = 0.4       # read level step
LLR_SCALE = 4.0         # table steps per nat
OFFSET = 2
LIMIT = 20
SNR_STEP_DB = 0.05
MAX_POINTS = 8
NUM_ENTRIES = 8
START_DB = {"fixed-point": 6.30, "floating-point": 6.10}
SEED_BASE = {"fixed-point": 7000, "floating-point": 9000}

METRIC = re.compile(r"^METRIC (\S+) (\S+)")
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)

# ------------------------------------------------------------------------------
# One point of each decoder
# ------------------------------------------------------------------------------
def seed_of(curve, snr):
    return SEED_BASE[curve] + int(round(snr * 1000))


def fixed_point(sim, cases, snr):
    command = [str(sim), f"+cases={cases}", f"+code={CODE}", f"+snr={snr:.4f}", f"+step={STEP_SIGMAS}",
               f"+scale={LLR_SCALE}", f"+planes={PLANES}", f"+offset={OFFSET}", f"+limit={LIMIT}",
               f"+count={CODEWORDS}", f"+seed={seed_of('fixed-point', snr)}"]
    run = subprocess.run(command, capture_output=True, text=True)
    metrics = dict(METRIC.match(line).groups() for line in run.stdout.splitlines() if METRIC.match(line))
    if run.returncode != 0 or "failures" not in metrics or int(metrics.get("codewords", -1)) != CODEWORDS:
        raise RuntimeError(f"fixed-point run at {snr:.3f} dB failed (exit {run.returncode}):\n"
                           + run.stdout[-2000:] + run.stderr[-2000:])
    if metrics["llr_table"] != expected_table(snr):
        raise RuntimeError(f"fixed-point LLR table {metrics['llr_table']} at {snr:.3f} dB, "
                           f"the page model gives {expected_table(snr)}")
    return int(metrics["failures"]), float(metrics["mean_iterations"]), metrics


def expected_table(snr):
    """Table of the soft-read rule from the bin LLRs of the sum-product side."""
    llr = nyl_spa.bin_llrs(snr, STEP_SIGMAS, PLANES)
    entries = {}
    for bin_number, value in enumerate(llr):
        scaled = LLR_SCALE * value
        entries[nyl_spa.bin_index(bin_number)] = max(-127, min(127, int(math.copysign(math.floor(abs(scaled) + 0.5), scaled))))
    return ",".join(str(entries[index]) for index in range(NUM_ENTRIES))


def floating_point(code, snr):
    failures, mean = nyl_spa.measure(code, snr, STEP_SIGMAS, PLANES, LIMIT, CODEWORDS,
                                     seed_of("floating-point", snr))
    return failures, mean, {}

# ------------------------------------------------------------------------------
# Bracket and crossing
# ------------------------------------------------------------------------------
def rounded(value):
    return round(value, 4)


def next_point(points):
    """Next SNR to measure, or None once the target is bracketed by usable points."""
    above = [x for x, f in points.items() if f >= TARGET_FER]
    if not above:
        return rounded(min(points) - SNR_STEP_DB)
    low = max(above)
    higher = sorted(x for x in points if x > low)
    if not higher:
        return rounded(low + SNR_STEP_DB)
    if points[higher[0]] > 0:
        return None
    # No error at the next point up, so log interpolation needs a point between
    return rounded((low + higher[0]) / 2)


def crossing(points):
    """SNR where log FER crosses the target, linear between the bracketing points."""
    low = max(x for x, f in points.items() if f >= TARGET_FER)
    high = min(x for x in points if x > low)
    f_low, f_high = points[low], points[high]
    fraction = (math.log10(f_low) - math.log10(TARGET_FER)) / (math.log10(f_low) - math.log10(f_high))
    return low + fraction * (high - low)


def sweep(curve, measure):
    points = {}
    snr = START_DB[curve]
    while snr is not None:
        if len(points) == MAX_POINTS or snr in points:
            say(f"{curve}: no bracket of {TARGET_FER:g} in {len(points)} points")
            return points, None
        failures, mean, metrics = measure(snr)
        points[snr] = failures / CODEWORDS
        table = f"  LLR table {metrics['llr_table']}" if "llr_table" in metrics else ""
        say(f"{curve:<15} {snr:6.3f} dB  {failures:5d} of {CODEWORDS} frames failed  "
            f"FER {points[snr]:.5f}  mean iterations {mean:5.2f}{table}")
        snr = next_point(points)
    return points, crossing(points)

# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def main():
    global CODEWORDS
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", type=Path, required=True, help="reference model measurement binary")
    parser.add_argument("--cases", type=Path, required=True)
    parser.add_argument("--count", type=int, default=CODEWORDS, help="codewords per point, for trials only")
    args = parser.parse_args()
    CODEWORDS = args.count
    if not args.sim.is_file():
        print(f"FAIL fer: missing {args.sim}")
        return 1
    code = nyl_spa.Code(args.cases, CODE)
    say(f"code {CODE}, {PLANES} planes, read level step {STEP_SIGMAS} sigma, LLR scale {LLR_SCALE} per nat, "
        f"offset {OFFSET}, iteration limit {LIMIT}, {CODEWORDS} codewords per point")
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        fixed = pool.submit(sweep, "fixed-point", lambda snr: fixed_point(args.sim, args.cases, snr))
        floating = pool.submit(sweep, "floating-point", lambda snr: floating_point(code, snr))
        fixed_points, fixed_db = fixed.result()
        floating_points, floating_db = floating.result()
    if fixed_db is None or floating_db is None:
        print("FAIL fer: a curve does not bracket the target frame error rate")
        return 1
    gap = fixed_db - floating_db
    print(f"METRIC fer_seconds {time.monotonic() - start:.0f}")
    print(f"METRIC fer_fixed_point_crossing_db {fixed_db:.3f}")
    print(f"METRIC fer_floating_point_crossing_db {floating_db:.3f}")
    print(f"METRIC fer_gap_db {gap:.3f}")
    verdict = "PASS" if gap <= GAP_LIMIT_DB else "FAIL"
    print(f"{verdict} fer: fixed-point {fixed_db:.3f} dB, floating-point {floating_db:.3f} dB at FER "
          f"{TARGET_FER:g}, gap {gap:.3f} dB, limit {GAP_LIMIT_DB} dB")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
