#!/usr/bin/env python3
# ============================================================================
# stats.py : BLER and false-alarm runs of the reference model
# ============================================================================

import argparse
import math
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

TARGET_GAP_DB = 0.25
TARGET_BLER = 0.01

# (A, E): five Es/N0 points in dB bracketing 1% BLER of the double model
BLER_CASES = {
    (40, 512): (-6.0, -5.5, -5.0, -4.5, -4.0),
    (40, 1024): (-9.0, -8.5, -8.0, -7.5, -7.0),
    (40, 2048): (-12.0, -11.5, -11.0, -10.5, -10.0),
    (100, 512): (-3.0, -2.5, -2.0, -1.5, -1.0),
    (100, 1024): (-6.0, -5.5, -5.0, -4.5, -4.0),
    (100, 2048): (-9.0, -8.5, -8.0, -7.5, -7.0),
    (140, 512): (-1.5, -1.0, -0.5, 0.0, 0.5),
    (140, 1024): (-4.5, -4.0, -3.5, -3.0, -2.5),
    (140, 2048): (-7.5, -7.0, -6.5, -6.0, -5.5),
}

# Short run: two cases, two points each
SHORT_CASES = {
    (40, 1024): (-9.5, -8.5),
    (140, 512): (-2.0, -1.0),
}

FAR_CASES = ((140, 1024), (40, 1024))
FAR_SNR_DB = -4.0
FAR_LIMIT_PER_200K = 2


def run(model, args):
    result = subprocess.run([model, *args], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(args)}: {result.stderr.strip()}")
    rows = [line.split() for line in result.stdout.splitlines() if line and not line.startswith("#")]
    if not rows:
        raise RuntimeError(f"{' '.join(args)}: no result line")
    return rows


def chunks(frames, parts):
    size = math.ceil(frames / parts)
    return [(first, min(size, frames - first)) for first in range(0, frames, size)]


# ----------------------------------------------------------------------------
# BLER
# ----------------------------------------------------------------------------

def snr_at_target(points):
    """Log-linear interpolation of (snr, bler) at TARGET_BLER, or None."""
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= TARGET_BLER > b1:
            if b1 == 0.0:
                return None
            t = (math.log10(TARGET_BLER) - math.log10(b0)) / (math.log10(b1) - math.log10(b0))
            return s0 + t * (s1 - s0)
    return None


def bler(model, cases, frames, seed, jobs, fast_leaves, limit_gap):
    tasks = []
    for (a, e), snrs in cases.items():
        for index, snr in enumerate(snrs):
            for first, count in chunks(frames, max(1, frames // 5000)):
                args = ["bler", "--payload", str(a), "--e", str(e), "--snr", f"{snr}", "--frames", str(count),
                        "--first", str(first), "--seed", str(seed + 1000 * index), "--fast-leaves",
                        str(fast_leaves)]
                tasks.append(((a, e, snr), args))

    start = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda task: (task[0], run(model, task[1])[-1]), tasks))
    elapsed = time.time() - start

    totals = {}
    for key, row in results:
        entry = totals.setdefault(key, [0, 0, 0, 0, 0])
        for i in range(5):
            entry[i] += int(row[1 + i])

    failures = 0
    print(f"bler: {frames} frames per point, seed {seed}, fast_leaves {fast_leaves}, scale from the model")
    print("bler: A    E     Es/N0   fixed BLER  double BLER  fixed false  double false")
    summary = []
    for (a, e), snrs in cases.items():
        fixed_points, double_points = [], []
        for snr in snrs:
            count, fixed_err, double_err, fixed_false, double_false = totals[(a, e, snr)]
            fixed_points.append((snr, fixed_err / count))
            double_points.append((snr, double_err / count))
            print(f"bler: {a:<4} {e:<5} {snr:+6.2f}  {fixed_err / count:10.5f}  {double_err / count:11.5f}"
                  f"  {fixed_false:11d}  {double_false:12d}")
        summary.append(((a, e), snr_at_target(fixed_points), snr_at_target(double_points)))

    if limit_gap:
        print(f"bler: SNR at {TARGET_BLER:.0%} BLER, log-linear, target gap {TARGET_GAP_DB} dB")
        print("bler: A    E     fixed dB  double dB  gap dB  verdict")
        for (a, e), fixed_snr, double_snr in summary:
            if fixed_snr is None or double_snr is None:
                print(f"bler: {a:<4} {e:<5} 1% BLER is not bracketed by the SNR points: FAIL")
                failures += 1
                continue
            gap = fixed_snr - double_snr
            verdict = "pass" if gap <= TARGET_GAP_DB else "FAIL"
            failures += verdict == "FAIL"
            print(f"bler: {a:<4} {e:<5} {fixed_snr:8.3f}  {double_snr:9.3f}  {gap:6.3f}  {verdict}")
    print(f"bler: {len(tasks)} runs on {jobs} workers in {elapsed:.1f} s")
    return failures, totals


def bler_short(model, frames, seed, jobs):
    failures, totals = bler(model, SHORT_CASES, frames, seed, jobs, 0, False)
    for key, (count, fixed_err, double_err, _, _) in totals.items():
        # Rough agreement of the two models on the same frames
        allowed = max(8, 0.3 * double_err)
        if abs(fixed_err - double_err) > allowed:
            print(f"bler: FAIL, A={key[0]} E={key[1]} {key[2]:+.1f} dB: fixed {fixed_err} and double "
                  f"{double_err} errors in {count} frames")
            failures += 1
        if double_err == 0:
            print(f"bler: FAIL, A={key[0]} E={key[1]} {key[2]:+.1f} dB has no double errors to compare")
            failures += 1
    return failures


# ----------------------------------------------------------------------------
# False alarms
# ----------------------------------------------------------------------------

def far(model, frames, seed, jobs):
    limit = FAR_LIMIT_PER_200K * frames // 200000
    if frames < 200000:
        limit = max(limit, 1)
    tasks = []
    for a, e in FAR_CASES:
        for first, count in chunks(frames, max(1, frames // 10000)):
            args = ["far", "--payload", str(a), "--e", str(e), "--snr", str(FAR_SNR_DB), "--frames", str(count),
                    "--first", str(first), "--seed", str(seed)]
            tasks.append(((a, e), args))

    start = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda task: (task[0], run(model, task[1])[-1]), tasks))
    elapsed = time.time() - start

    totals = {}
    for key, row in results:
        entry = totals.setdefault(key, [0, 0, 0, 0, 0])
        for i in range(5):
            entry[i] += int(row[i])

    failures = 0
    print(f"far: noise-only decodes against four RNTIs, Es/N0 {FAR_SNR_DB} dB, seed {seed}, "
          f"limit {limit} per case")
    print("far: A    E     decodes  fixed det  double det  fixed early  double early  verdict")
    for (a, e), (count, fixed_det, double_det, fixed_early, double_early) in totals.items():
        verdict = "pass" if max(fixed_det, double_det) <= limit else "FAIL"
        failures += verdict == "FAIL"
        print(f"far: {a:<4} {e:<5} {count:7d}  {fixed_det:9d}  {double_det:10d}  {fixed_early:11d}"
              f"  {double_early:12d}  {verdict}")
    print(f"far: {len(tasks)} runs on {jobs} workers in {elapsed:.1f} s")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("bler", "bler-short", "far"))
    parser.add_argument("--model", default="model/bng_model")
    parser.add_argument("--frames", type=int)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--fast-leaves", type=int, default=0)
    args = parser.parse_args()

    try:
        if args.command == "bler":
            failures, _ = bler(args.model, BLER_CASES, args.frames or 20000, args.seed, args.jobs,
                               args.fast_leaves, True)
        elif args.command == "bler-short":
            failures = bler_short(args.model, args.frames or 1000, args.seed, args.jobs)
        else:
            failures = far(args.model, args.frames or 20000, args.seed, args.jobs)
    except RuntimeError as error:
        print(f"{args.command}: FAIL, {error}")
        return 1
    print(f"{args.command}: {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
