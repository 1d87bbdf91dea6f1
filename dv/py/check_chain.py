#!/usr/bin/env python3
# ============================================================================
# check_chain.py : C encoding chain against py3gpp
# ============================================================================

import argparse
import importlib
import math
import os
import random
import struct
import subprocess
import sys
import tempfile
from fractions import Fraction

import numpy as np
import py3gpp

encode_module = importlib.import_module("py3gpp.nrPolarEncode")
rate_match_module = importlib.import_module("py3gpp.nrRateMatchPolar")
helper = importlib.import_module("py3gpp.helper")

E_MAX = 2048
MODES = ("repetition", "puncturing", "shortening")


# ----------------------------------------------------------------------------
# Lines py3gpp lacks, from TS 38.212
# ----------------------------------------------------------------------------

def mother_length(k, e):
    """TS 38.212, section 5.3.1, with n_max = 9 and R_min = 1/8."""
    c = math.ceil(math.log2(e))
    if e <= Fraction(9, 8) * 2 ** (c - 1) and Fraction(k, e) < Fraction(9, 16):
        n1 = c - 1
    else:
        n1 = c
    n2 = math.ceil(math.log2(8 * k))
    return 2 ** max(min(n1, n2, 9), 5)


def rate_mode(k, e, n):
    """TS 38.212, section 5.4.1.2."""
    if e >= n:
        return 0
    return 1 if Fraction(k, e) <= Fraction(7, 16) else 2


def subblock_map(n):
    return rate_match_module.subblock_interleaving(np.arange(n))


def info_set(k, e, n, mode):
    """TS 38.212, section 5.3.1.2, frozen set with puncturing and shortening."""
    jmap = subblock_map(n)
    excluded = set()
    if mode == 1:
        excluded.update(int(jmap[i]) for i in range(n - e))
        if e >= Fraction(3, 4) * n:
            t = math.ceil(Fraction(3, 4) * n - Fraction(e, 2))
        else:
            t = math.ceil(Fraction(9, 16) * n - Fraction(e, 4))
        excluded.update(range(t))
    elif mode == 2:
        excluded.update(int(jmap[i]) for i in range(e, n))
    order = [int(q) for q in helper.frozen_pos_table if q < n and int(q) not in excluded]
    info = np.sort(np.array(order[len(order) - k:], dtype=int))
    frozen = np.setdiff1d(np.arange(n), info)
    return frozen, info


def bit_selection(d, e, n, mode):
    if mode == 1:
        return d[n - e:]
    return d[:e]


# ----------------------------------------------------------------------------
# Reference chain
# ----------------------------------------------------------------------------

def crc_block(payload, rnti):
    block = py3gpp.nrCRCEncode(np.concatenate([np.ones(24, dtype=int), payload]), "24C", mask=rnti)
    return block[24:, 0].astype(int)


def reference(a, e, rnti, payload):
    k = a + 24
    n = mother_length(k, e)
    mode = rate_mode(k, e, n)
    block = crc_block(payload, rnti)

    frozen, info = info_set(k, e, n, mode)
    original = encode_module.generate_5g_ranking
    if mode != 0:
        encode_module.generate_5g_ranking = lambda k, n, sort=True: [frozen, info]
    try:
        codeword = py3gpp.nrPolarEncode(block, e, nmax=int(math.log2(n)), iil=True)
    finally:
        encode_module.generate_5g_ranking = original

    if mode == 0:
        ebits = py3gpp.nrRateMatchPolar(codeword, k, e)
    else:
        ebits = bit_selection(codeword[subblock_map(n)], e, n, mode)

    mask = np.ones(n, dtype=int)
    mask[info] = 0
    return n, mode, block, mask, codeword, np.asarray(ebits, dtype=int)


# ----------------------------------------------------------------------------
# Vector files
# ----------------------------------------------------------------------------

HEADER = struct.Struct("<4s9IQdd")
NOISELESS_LLR = 64.0


def write_vectors(path, a, e, rnti, frames, seed=0, snr=0.0, flags=0, scale=6.0):
    """frames: list of (payload bits, stream LLRs, unquantized LLRs)."""
    k = a + 24
    n = mother_length(k, e)
    with open(path, "wb") as handle:
        handle.write(HEADER.pack(b"BNGV", 1, a, e, rnti, flags, len(frames), int(math.log2(n)), k,
                                 rate_mode(k, e, n), seed, snr, scale))
        for payload, stream, llr in frames:
            handle.write(np.asarray(payload, dtype=np.uint8).tobytes())
            handle.write(np.asarray(stream, dtype=np.int8).tobytes())
            handle.write(np.asarray(llr, dtype="<f8").tobytes())


def read_vectors(path):
    with open(path, "rb") as handle:
        data = handle.read()
    fields = HEADER.unpack_from(data)
    if fields[0] != b"BNGV" or fields[1] != 1:
        raise ValueError(f"{path} is not a version 1 vector file")
    a, e, rnti, flags, count = fields[2:7]
    header = {"a": a, "e": e, "rnti": rnti, "flags": flags, "frames": count, "n_log2": fields[7],
              "k": fields[8], "mode": fields[9], "seed": fields[10], "snr": fields[11], "scale": fields[12]}
    frames = []
    offset = HEADER.size
    for _ in range(count):
        payload = np.frombuffer(data, np.uint8, a, offset).astype(int)
        stream = np.frombuffer(data, np.int8, e, offset + a).astype(int)
        llr = np.frombuffer(data, "<f8", e, offset + a + e)
        frames.append((payload, stream, llr))
        offset += a + 9 * e
    if offset != len(data):
        raise ValueError(f"{path} has {len(data) - offset} bytes past its last frame")
    return header, frames


def run_decode(model, path, extra):
    run = subprocess.run([model, "decode", "--list", "8", *extra, path], capture_output=True, text=True,
                         check=False)
    if run.returncode != 0:
        raise RuntimeError(f"bng_model decode failed: {run.stderr.strip()}")
    summary = {}
    for line in run.stdout.splitlines():
        key, value = line.split()
        summary[key] = value
    return summary


# ----------------------------------------------------------------------------
# Noiseless detection on py3gpp vectors
# ----------------------------------------------------------------------------

def noiseless(model, seed):
    rng = np.random.default_rng(seed)
    others = [0x1111, 0x2222, 0x3333]
    failures = 0
    runs = 0
    with tempfile.TemporaryDirectory() as folder:
        for a in range(12, 141):
            k = a + 24
            edge = math.ceil(Fraction(16 * k, 7))
            for e in sorted({k, edge - 1, edge, 512, 2048}):
                if e < k or e > E_MAX:
                    continue
                rnti = int(rng.integers(0, 0x10000))
                frames = []
                for _ in range(3):
                    payload = rng.integers(0, 2, a)
                    ebits = reference(a, e, rnti, payload)[5]
                    llr = NOISELESS_LLR * (1 - 2 * ebits)
                    frames.append((payload, 127 * (1 - 2 * ebits), llr))
                path = os.path.join(folder, f"a{a}_e{e}.bin")
                write_vectors(path, a, e, rnti, frames, flags=1)
                rntis = ",".join(f"{v:#06x}" for v in others[:2] + [rnti] + others[2:])
                for extra in (["--fixed"], ["--double"]):
                    summary = run_decode(model, path, extra + ["--rnti", rntis])
                    runs += 1
                    if summary.get("frame_errors") != "0" or summary.get("false_detections") != "0":
                        failures += 1
                        print(f"check_chain: noiseless A={a} E={e} {extra[0]}: "
                              f"{summary.get('frame_errors')} errors")
    print(f"check_chain: noiseless, {runs} decode runs of 3 frames, A = 12 to 140, RNTI in slot 2")
    if failures:
        print(f"check_chain: FAIL, {failures} noiseless runs missed a detection")
        return 1
    print("check_chain: PASS")
    return 0


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------

def case_list(seed):
    rng = random.Random(seed)
    cases = []
    for a in range(12, 141):
        k = a + 24
        values = {k, 512, 1024, 2048, 600, 1500}
        e = math.ceil(Fraction(16 * k, 7))
        values.update({e - 1, e})
        e = (16 * k) // 9 + 1
        values.update({e - 1, e})
        for c in range(6, 12):
            e = (9 * 2 ** (c - 1)) // 8
            values.update({e, e + 1})
        # 4E = 3N choice of the puncturing prefix, where its ceiling matters
        for n in (64, 128, 256, 512):
            values.update({3 * n // 4 - 1, 3 * n // 4, 3 * n // 4 + 1, 3 * n // 4 + 3})
        values.update(rng.randint(k, E_MAX) for _ in range(3))
        cases.extend((a, e) for e in sorted(values) if k <= e <= E_MAX)
    return cases


def bits(text):
    return np.array([int(ch) for ch in text], dtype=int)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", default="model/bng_model")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--noiseless", action="store_true", help="decode noiseless py3gpp vectors")
    args = parser.parse_args()
    if args.noiseless:
        return noiseless(args.model, args.seed)

    cases = case_list(args.seed)
    rntis = [0x4601, 0xFFFF, 0x0001, 0xA5C3]
    lines = [f"{a} {e} {rntis[i % 4]:#06x} {args.seed * 100000 + i}" for i, (a, e) in enumerate(cases)]
    run = subprocess.run([args.model, "chain"], input="\n".join(lines) + "\n", capture_output=True,
                         text=True, check=False)
    if run.returncode != 0:
        print(run.stderr, file=sys.stderr)
        print("check_chain: FAIL, bng_model chain did not run")
        return 1
    outputs = run.stdout.splitlines()
    if len(outputs) != len(cases):
        print(f"check_chain: FAIL, {len(outputs)} outputs for {len(cases)} cases")
        return 1

    failures = 0
    counts = {mode: 0 for mode in MODES}
    boundary = {"punct_short": set(), "n_rule_8e": set(), "n_rule_16k": set()}
    for (a, e), line, request in zip(cases, outputs, lines):
        rnti = int(request.split()[2], 16)
        fields = line.split()
        if len(fields) != 9 or int(fields[0]) != a or int(fields[1]) != e:
            print(f"check_chain: unparsed output for A={a} E={e}: {line[:60]}")
            failures += 1
            continue
        payload = bits(fields[4])
        n, mode, block, mask, codeword, ebits = reference(a, e, rnti, payload)
        got = {
            "N": int(fields[2]) == n,
            "mode": int(fields[3]) == mode,
            "crc block": np.array_equal(bits(fields[5]), block),
            "frozen set": np.array_equal(bits(fields[6]), mask),
            "codeword": np.array_equal(bits(fields[7]), codeword),
            "rate matching": np.array_equal(bits(fields[8]), ebits),
        }
        bad = [name for name, ok in got.items() if not ok]
        if bad:
            failures += 1
            if failures <= 20:
                print(f"check_chain: A={a} E={e} N={n} {MODES[mode]}: mismatch in {', '.join(bad)}")
        counts[MODES[mode]] += 1

        k = a + 24
        if mode != 0:
            boundary["punct_short"].add((a, mode))
        c = math.ceil(math.log2(e))
        if e in ((9 * 2 ** (c - 1)) // 8, (9 * 2 ** (c - 1)) // 8 + 1):
            boundary["n_rule_8e"].add((a, 8 * e <= 9 * 2 ** (c - 1)))
        if e in ((16 * k) // 9, (16 * k) // 9 + 1):
            boundary["n_rule_16k"].add((a, 16 * k < 9 * e))

    print(f"check_chain: {len(cases)} cases, A = 12 to 140, "
          + ", ".join(f"{count} {mode}" for mode, count in counts.items()))
    for name, seen in boundary.items():
        sides = {side for _, side in seen}
        print(f"check_chain: boundary {name}: {len(seen)} (A, side) pairs, sides {sorted(sides)}")
        if len(sides) < 2:
            print(f"check_chain: FAIL, boundary {name} not covered on both sides")
            failures += 1
    if failures:
        print(f"check_chain: FAIL, {failures} cases differ")
        return 1
    print("check_chain: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
