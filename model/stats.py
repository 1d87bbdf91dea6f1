#!/usr/bin/env python3
# ============================================================================
# stats.py : BLER and false-alarm runs of the model and the RTL
# ============================================================================

import argparse
import functools
import hashlib
import math
import os
import re
import subprocess
import sys
import threading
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
FAR_RNTIS = "0x4601,0x1234,0xC001,0xFFF0"

VECTOR_HEADER = 64


def run(model, args):
    result = subprocess.run([model, *args], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(args)}: {result.stderr.strip()}")
    rows = [line.split() for line in result.stdout.splitlines() if line and not line.startswith("#")]
    if not rows:
        raise RuntimeError(f"{' '.join(args)}: no result line")
    return rows


def model_runs(model, tasks, jobs, first):
    """Five counts from column first of each run's last row, summed per key, and the wall time."""
    start = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda task: (task[0], run(model, task[1])[-1]), tasks))
    totals = {}
    for key, row in results:
        entry = totals.setdefault(key, [0] * 5)
        for i in range(5):
            entry[i] += int(row[first + i])
    return totals, time.time() - start


def print_times(command, runs, jobs, elapsed, rtl):
    print(f"{command}: models, {runs} runs on {jobs} workers in {elapsed:.1f} s")
    if rtl:
        frames = sum(entry[0] for entry in rtl[0].values())
        print(f"{command}: RTL, {frames} frames on {jobs} processes in {rtl[1]:.1f} s, {frames / rtl[1]:.1f} frames/s")


def chunks(frames, parts):
    size = math.ceil(frames / parts)
    return [(first, min(size, frames - first)) for first in range(0, frames, size)]


# ----------------------------------------------------------------------------
# RTL runs on the core testbench
# ----------------------------------------------------------------------------

def split_vectors(path, parts):
    with open(path, "rb") as source:
        header = bytearray(source.read(VECTOR_HEADER))
        a, e, frames = (int.from_bytes(header[at:at + 4], "little") for at in (8, 12, 24))
        pieces = []
        for index, (_, count) in enumerate(chunks(frames, parts)):
            piece = f"{path[:-4]}-{index}.bin"
            header[24:28] = count.to_bytes(4, "little")
            with open(piece, "wb") as target:
                target.write(header)
                for _ in range(count):
                    frame = source.read(a + 9 * e)
                    if len(frame) != a + 9 * e:
                        raise RuntimeError(f"{path} is truncated")
                    target.write(frame)
            pieces.append(piece)
    os.remove(path)
    return pieces


def run_core(core, vectors, table, seed):
    args = [core, "+test=vectors", f"+vectors={vectors}", "+verilator+rand+reset+2",
            f"+verilator+seed+{seed}", f"+seed={seed}", *([f"+rnti_table={table}"] if table else [])]
    result = subprocess.run(args, capture_output=True, text=True, check=False)
    log = result.stdout + result.stderr
    passed = re.search(r"^tb_core: PASS .* (\d+) early,", log, re.M)
    counts = re.search(r"^vectors: .* frames=(\d+) block_errors=(\d+) detections=(\d+)$", log, re.M)
    if result.returncode or not passed or not counts:
        with open(vectors + ".log", "w", encoding="utf-8") as file:
            file.write(log)
        failure = re.search(r"^tb_core: FAIL .*$", log, re.M)
        raise RuntimeError(f"{vectors}: {failure.group(0) if failure else 'no verdict'}, see {vectors}.log")
    os.remove(vectors)
    return [*map(int, counts.groups()), int(passed.group(1))]


def source_tag():
    """Hash of the sources behind an RTL result, so a saved point is reused only for the same tree."""
    digest = hashlib.sha256()
    for folder in ("rtl", "dv/core", "dv/common", "dv/formal", "model"):
        for root, _, files in sorted(os.walk(folder)):
            if "build" in root.split(os.sep):
                continue
            for name in sorted(files):
                if name.endswith((".sv", ".svh", ".f", ".vlt", ".c", ".h", ".mk")):
                    with open(os.path.join(root, name), "rb") as file:
                        digest.update(name.encode() + file.read())
    return digest.hexdigest()[:16]


def rtl_runs(model, core, seed, work, jobs, table, points):
    """Totals [frames, block errors, detections, early] per key, and the wall time.

    The RTL decodes against the same RNTI table as the fixed model (table, or
    the transmitted RNTI alone), so its totals must equal the fixed model's
    on the same frames. Each point's totals are saved in work as soon as its
    last piece ends and match, and a later run of the same sources takes them
    from there, so a long run can be stopped and continued.
    """
    os.makedirs(work, exist_ok=True)
    tag = source_tag()
    start = time.time()
    totals, pending, futures, expected, mismatches = {}, {}, [], {}, []
    lock = threading.Lock()

    def saved_name(key):
        return os.path.join(work, "_".join(map(str, key)) + f"-{seed}-{table or 'one'}.result")

    # A saved point also names the frames it encoded, so a shorter run is never
    # taken for a longer one
    def point_tag(encode_args):
        return hashlib.sha256(" ".join([tag, *encode_args]).encode()).hexdigest()[:16]

    def piece_done(key, saved_tag, future):
        if future.cancelled() or future.exception():
            return
        with lock:
            entry = totals.setdefault(key, [0, 0, 0, 0])
            for i, value in enumerate(future.result()):
                entry[i] += value
            pending[key] -= 1
            if pending[key] == 0 and entry != expected[key]:
                mismatches.append(f"rtl point {' '.join(map(str, key))}: RTL frames, block errors, detections "
                                  f"and early ends {entry}, fixed model {expected[key]}")
            elif pending[key] == 0:
                with open(saved_name(key) + ".tmp", "w", encoding="utf-8") as file:
                    file.write(" ".join([saved_tag, *map(str, entry)]) + "\n")
                os.replace(saved_name(key) + ".tmp", saved_name(key))
                print(f"rtl point {' '.join(map(str, key))}: frames {entry[0]} block errors {entry[1]} "
                      f"detections {entry[2]} early {entry[3]}, {time.time() - start:.0f} s", flush=True)

    pool = ThreadPoolExecutor(max_workers=jobs)
    try:
        for key, encode_args, check in points:
            if os.path.exists(saved_name(key)):
                with open(saved_name(key), encoding="utf-8") as file:
                    saved_tag, *counts = file.read().split()
                if saved_tag == point_tag(encode_args) and len(counts) == 4:
                    totals[key] = [int(value) for value in counts]
                    print(f"rtl point {' '.join(map(str, key))}: taken from {saved_name(key)}", flush=True)
                    continue
            # Encode only a little ahead of the RTL to bound the disk space
            while sum(not future.done() for _, future in futures) > 2 * jobs:
                time.sleep(0.5)
            for _, future in futures:
                if future.done():
                    future.result()
            path = os.path.join(work, "_".join(map(str, key)) + ".bin")
            encoded = subprocess.run([model, "encode", *encode_args, "-o", path], capture_output=True,
                                     text=True, check=False)
            if encoded.returncode:
                raise RuntimeError(f"encode {key}: {encoded.stderr.strip()}")
            expected[key] = check(path)
            pieces = split_vectors(path, jobs)
            pending[key] = len(pieces)
            for piece in pieces:
                future = pool.submit(run_core, core, piece, table, seed)
                future.add_done_callback(functools.partial(piece_done, key, point_tag(encode_args)))
                futures.append((key, future))

        for _, future in futures:
            future.result()
    finally:
        pool.shutdown(cancel_futures=True)
    if mismatches:
        raise RuntimeError("; ".join(mismatches))
    return totals, time.time() - start


def check_frames(model, reference, names, options, path):
    """Raise unless the vector file gives the last four counts of the model run.

    Returns the fixed model's [frames, block errors, detections, early ends]
    on the file, the totals the RTL must give. A block error is every frame
    that is not detected with the transmitted RNTI and payload, which is every
    frame of a noise-only file.
    """
    expected = [int(value) for value in run(model, reference)[-1][-4:]]
    decodes = []
    for kind in ("--fixed", "--double"):
        decodes.append(dict(row for row in run(model, ["decode", kind, *options, path]) if len(row) == 2))
    seen = [int(counts[name]) for name in names for counts in decodes]
    if seen != expected:
        raise RuntimeError(f"{path} does not hold the frames of the model run: {seen} against {expected}")
    fixed = {name: int(value) for name, value in decodes[0].items() if value.lstrip("-").isdigit()}
    frames = fixed["frames"]
    errors = frames if "noise_only" in fixed else fixed["frame_errors"]
    return [frames, errors, fixed["detections"], fixed["early_terminations"]]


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


def bler(model, cases, frames, seed, jobs, limit_gap, rtl=None):
    tasks, points = [], []
    for (a, e), snrs in cases.items():
        for index, snr in enumerate(snrs):
            code = ["--payload", str(a), "--e", str(e), "--snr", f"{snr}", "--seed", str(seed + 1000 * index)]
            for first, count in chunks(frames, max(1, frames // 5000)):
                args = ["bler", *code, "--frames", str(count), "--first", str(first)]
                tasks.append(((a, e, snr), args))
            if rtl:
                subset = [*code, "--frames", str(rtl.frames)]
                check = functools.partial(check_frames, model, ["bler", *subset],
                                          ("frame_errors", "false_detections"), [])
                points.append(((a, e, snr), subset, check))

    totals, elapsed = model_runs(model, tasks, jobs, 1)

    if rtl:
        rtl_totals, rtl_elapsed = rtl_runs(model, rtl.core, rtl.seed, rtl.work, jobs, "", points)

    failures = 0
    print(f"bler: {frames} frames per point on the models, seed {seed}, fixed point with fast leaves, "
          f"double precision with plain SC leaves, scale from the model")
    if rtl:
        print(f"bler: {rtl.frames} frames per point on the RTL, the first {rtl.frames} of each point, "
              f"every decode compared bit for bit with the fixed model")
    print(f"bler: A    E     Es/N0 {'  RTL BLER' if rtl else ''}  fixed BLER  double BLER"
          f"{'  RTL false' if rtl else ''}  fixed false  double false")
    summary = []
    for (a, e), snrs in cases.items():
        rtl_points, fixed_points, double_points = [], [], []
        for snr in snrs:
            count, fixed_err, double_err, fixed_false, double_false = totals[(a, e, snr)]
            fixed_points.append((snr, fixed_err / count))
            double_points.append((snr, double_err / count))
            rtl_bler = rtl_false = ""
            if rtl:
                rtl_count, rtl_err, rtl_det, _ = rtl_totals[(a, e, snr)]
                rtl_points.append((snr, rtl_err / rtl_count))
                rtl_bler = f"  {rtl_err / rtl_count:8.5f}"
                rtl_false = f"  {rtl_det - (rtl_count - rtl_err):9d}"
            print(f"bler: {a:<4} {e:<5} {snr:+6.2f}{rtl_bler}  {fixed_err / count:10.5f}  "
                  f"{double_err / count:11.5f}{rtl_false}  {fixed_false:11d}  {double_false:12d}")
        summary.append(((a, e), snr_at_target(rtl_points), snr_at_target(fixed_points),
                        snr_at_target(double_points)))

    def decibels(value, width):
        return f"{'n/a':>{width}}" if value is None else f"{value:{width}.3f}"

    if limit_gap:
        # A gap from fewer frames than the target names is printed, not judged
        judge_rtl = rtl is not None and rtl.frames >= frames
        print(f"bler: SNR at {TARGET_BLER:.0%} BLER, log-linear, target gap {TARGET_GAP_DB} dB")
        if rtl and not judge_rtl:
            print(f"bler: the RTL gap is not judged, the RTL ran {rtl.frames} of {frames} frames per point")
        print(f"bler: A    E    {'   RTL dB' if rtl else ''}  fixed dB  double dB{'  RTL gap' if rtl else ''}"
              f"  fixed gap  verdict")
        for (a, e), rtl_snr, fixed_snr, double_snr in summary:
            gaps = {}
            for name, value in (("RTL", rtl_snr), ("fixed", fixed_snr)):
                if value is not None and double_snr is not None:
                    gaps[name] = value - double_snr
            judged = ("fixed", "RTL") if judge_rtl else ("fixed",)
            verdict = "pass" if all(gaps.get(name, math.inf) <= TARGET_GAP_DB for name in judged) else "FAIL"
            failures += verdict == "FAIL"
            rtl_snr_text = f"  {decibels(rtl_snr, 7)}" if rtl else ""
            rtl_gap_text = f"  {decibels(gaps.get('RTL'), 7)}" if rtl else ""
            print(f"bler: {a:<4} {e:<5}{rtl_snr_text}  {decibels(fixed_snr, 8)}  {decibels(double_snr, 9)}"
                  f"{rtl_gap_text}  {decibels(gaps.get('fixed'), 9)}  {verdict}")
    print_times("bler", len(tasks), jobs, elapsed, rtl and (rtl_totals, rtl_elapsed))
    return failures, totals


def bler_short(model, frames, seed, jobs):
    failures, totals = bler(model, SHORT_CASES, frames, seed, jobs, False)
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

def far_limit(frames):
    limit = FAR_LIMIT_PER_200K * frames // 200000
    return max(limit, 1) if frames < 200000 else limit


def far(model, frames, seed, jobs, rtl=None):
    limit = far_limit(frames)
    tasks, points = [], []
    for a, e in FAR_CASES:
        code = ["--payload", str(a), "--e", str(e), "--snr", str(FAR_SNR_DB), "--seed", str(seed)]
        for first, count in chunks(frames, max(1, frames // 10000)):
            tasks.append(((a, e), ["far", *code, "--frames", str(count), "--first", str(first)]))
        if rtl:
            subset = [*code, "--frames", str(rtl.frames)]
            check = functools.partial(check_frames, model, ["far", *subset],
                                      ("false_detections", "early_terminations"), ["--rnti", FAR_RNTIS])
            points.append(((a, e), [*subset, "--noise-only", "--rnti", FAR_RNTIS.split(",")[0]], check))

    totals, elapsed = model_runs(model, tasks, jobs, 0)

    if rtl:
        rtl_totals, rtl_elapsed = rtl_runs(model, rtl.core, rtl.seed, rtl.work, jobs,
                                           FAR_RNTIS.replace("0x", "").lower(), points)

    failures = 0
    print(f"far: noise-only decodes against four RNTIs, Es/N0 {FAR_SNR_DB} dB, seed {seed}, "
          f"limit {limit} per case on the models")
    if rtl:
        print(f"far: {rtl.frames} decodes per case on the RTL, the first {rtl.frames} frames, limit "
              f"{far_limit(rtl.frames)}, the model's four RNTIs")
    print(f"far: A    E    {'  RTL decodes  RTL det  RTL early' if rtl else ''}  decodes  fixed det  double det"
          f"  fixed early  double early  verdict")
    for (a, e), (count, fixed_det, double_det, fixed_early, double_early) in totals.items():
        passed = max(fixed_det, double_det) <= limit
        rtl_text = ""
        if rtl:
            rtl_count, _, rtl_det, rtl_early = rtl_totals[(a, e)]
            passed = passed and rtl_det <= far_limit(rtl_count)
            rtl_text = f"  {rtl_count:11d}  {rtl_det:7d}  {rtl_early:9d}"
        failures += not passed
        print(f"far: {a:<4} {e:<5}{rtl_text}  {count:7d}  {fixed_det:9d}  {double_det:10d}  {fixed_early:11d}"
              f"  {double_early:12d}  {'pass' if passed else 'FAIL'}")
    print_times("far", len(tasks), jobs, elapsed, rtl and (rtl_totals, rtl_elapsed))
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("bler", "bler-short", "far"))
    parser.add_argument("--model", default="model/bng_model")
    parser.add_argument("--frames", type=int)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--core", help="core testbench binary, which adds the RTL column")
    parser.add_argument("--core-seed", type=int, default=7)
    parser.add_argument("--rtl-frames", type=int, help="RTL frames per point, by default all of them")
    parser.add_argument("--work", default="build/model/vectors", help="folder for the RTL vector files")
    args = parser.parse_args()

    frames = args.frames or {"bler": 20000, "bler-short": 1000, "far": 20000}[args.command]
    rtl = None
    if args.core:
        rtl_frames = frames if args.rtl_frames is None else args.rtl_frames
        rtl = argparse.Namespace(core=args.core, frames=rtl_frames, seed=args.core_seed, work=args.work)
        if not os.access(args.core, os.X_OK) or not 0 < rtl.frames <= frames or args.command == "bler-short":
            print(f"{args.command}: FAIL, the RTL column needs an executable --core with bler or far, "
                  f"and 1 to {frames} RTL frames")
            return 1

    try:
        if args.command == "bler":
            failures, _ = bler(args.model, BLER_CASES, frames, args.seed, args.jobs, True, rtl)
        elif args.command == "bler-short":
            failures = bler_short(args.model, frames, args.seed, args.jobs)
        else:
            failures = far(args.model, frames, args.seed, args.jobs, rtl)
    except RuntimeError as error:
        print(f"{args.command}: FAIL, {error}")
        return 1
    print(f"{args.command}: {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
