#!/usr/bin/env python3
# ============================================================================
# peer_decode.py : py3gpp SC decoder beside the double-precision model
# ============================================================================

import argparse
import importlib
import os
import subprocess
import sys
import tempfile

import numpy as np
import py3gpp

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_chain  # noqa: E402

recover_module = importlib.import_module("py3gpp.nrRateRecoverPolar")

# (A, E, Es/N0 in dB): N = 512 with repetition, SNR inside the SC waterfall
CASES = ((40, 512, -4.5), (40, 1024, -7.5), (100, 1024, -5.0))

# Of the frames SC decodes, at least this share must also pass the SCL model
AGREEMENT_MIN = 0.90


def read_dump(path):
    correct = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.split()
            correct.append(int(fields[2]))
    return correct


def run_case(model, folder, a, e, snr, frames, seed):
    path = os.path.join(folder, f"peer_a{a}_e{e}.bin")
    dump = os.path.join(folder, f"peer_a{a}_e{e}.txt")
    subprocess.run([model, "encode", "--payload", str(a), "--e", str(e), "--rnti", "0x4601", "--snr", str(snr),
                    "--frames", str(frames), "--seed", str(seed), "-o", path], check=True)
    check_chain.run_decode(model, path, ["--double", "--dump", dump])
    model_ok = read_dump(dump)

    header, vectors = check_chain.read_vectors(path)
    if header["n_log2"] != 9 or header["mode"] != 0:
        raise RuntimeError(f"A={a} E={e} is not an N=512 repetition case")
    k = header["k"]
    counts = {"both right": 0, "both wrong": 0, "SC only": 0, "SCL only": 0}
    for (payload, _, llr), scl in zip(vectors, model_ok):
        channel = recover_module.nrRateRecoverPolar(np.array(llr), k, 512, discardRepetition=False)
        decoded = py3gpp.nrPolarDecode(channel, k, e, 8, nmax=9, iil=True)
        sc = int(np.array_equal(decoded, check_chain.crc_block(payload, header["rnti"])))
        key = {(1, 1): "both right", (0, 0): "both wrong", (1, 0): "SC only", (0, 1): "SCL only"}[(sc, scl)]
        counts[key] += 1
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", default="model/bng_model")
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()

    failures = 0
    print("peer_decode: case            frames  both right  both wrong  SC only  SCL only  SC->SCL")
    with tempfile.TemporaryDirectory() as folder:
        for a, e, snr in CASES:
            counts = run_case(args.model, folder, a, e, snr, args.frames, args.seed)
            sc_right = counts["both right"] + counts["SC only"]
            share = counts["both right"] / sc_right if sc_right else float("nan")
            print(f"peer_decode: A={a:<3} E={e:<4} {snr:+.1f} dB  {args.frames:6d}  {counts['both right']:10d}"
                  f"  {counts['both wrong']:10d}  {counts['SC only']:7d}  {counts['SCL only']:8d}  {share:7.3f}")
            if not sc_right or share < AGREEMENT_MIN:
                print(f"peer_decode: FAIL, A={a} E={e}: SCL passes {share:.3f} of the frames SC passes")
                failures += 1
    if failures:
        return 1
    print("peer_decode: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
