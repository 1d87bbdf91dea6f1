#!/usr/bin/env python3
# ============================================================================
# check_scl.py : second CA-SCL implementation against the C model
# ============================================================================

import argparse
import ctypes
import math
import sys

import numpy as np
from py3gpp.helper import polar_precode_interleave

L = 8
LEAF_MAX = 32
LLR_MAX = 127
CRC24C = (1 << 24) | 0xB2B117
RNTIS = (0x4601, 0x1234, 0xC001, 0xFFF0)
RATE0, RATE1, REP, SPC, GENERIC = range(5)


def x_mod_g(m):
    value = 1 << m
    for bit in range(m, 23, -1):
        if value >> bit & 1:
            value ^= CRC24C << (bit - 24)
    return value


def polar_transform(bits):
    bits = bits.copy()
    half = 1
    while half < len(bits):
        for base in range(0, len(bits), 2 * half):
            bits[base:base + half] ^= bits[base + half:base + 2 * half]
        half *= 2
    return bits


# ----------------------------------------------------------------------------
# Decoder written from the algorithm document, fixed point
# ----------------------------------------------------------------------------

class Path:
    def __init__(self, n, mask):
        self.alpha = {}
        self.x = np.zeros(n, dtype=np.int64)
        self.u = []
        self.metric = 0
        self.syndrome = 0
        self.mask = mask
        self.flag = False
        self.gamma = 0
        self.order = []

    def copy(self):
        other = Path.__new__(Path)
        other.alpha = {d: v.copy() for d, v in self.alpha.items()}
        other.x = self.x.copy()
        other.u = list(self.u)
        other.metric = self.metric
        other.syndrome = self.syndrome
        other.mask = self.mask
        other.flag = self.flag
        other.gamma = self.gamma
        other.order = list(self.order)
        return other


class Decoder:
    def __init__(self, chan, frozen, a, rnti_valid, walk_on=False):
        self.n = len(chan)
        self.chan = np.array(chan, dtype=np.int64)
        self.frozen = np.array(frozen, dtype=np.int64)
        self.a = a
        self.k = int(self.n - self.frozen.sum())
        self.pi = [int(v) for v in polar_precode_interleave(self.k)]
        self.walk_on = walk_on
        self.early = False
        self.size_max = {}
        self.crc_bits_ux = 0
        self.xm = [x_mod_g(m) for m in range(a + 48)]
        seed = 0
        for m in range(a + 24, a + 48):
            seed ^= self.xm[m]
        self.paths = [Path(self.n, rnti_valid)]
        self.paths[0].syndrome = seed
        self.rounds = []
        self.steps = 0
        self.cycles = 0
        self.leaves = 0
        self.decided = 0
        self.stop = False

    def label(self, base, size):
        f = self.frozen[base:base + size]
        count = int(f.sum())
        if count == size:
            return RATE0
        if count == 0:
            return RATE1
        if count == size - 1 and not f[-1]:
            return REP
        if count == 1 and f[0]:
            return SPC
        return GENERIC

    def is_leaf(self, label, size):
        if label == RATE0 or size == 1:
            return True
        return label == REP or (label in (RATE1, SPC) and size <= LEAF_MAX)

    def alpha(self, path, depth):
        return self.chan if depth == 0 else path.alpha[depth]

    # Selection, survivors renormalized
    def select(self, metrics, apply):
        candidates = sorted((metrics[p][c], p, c) for p in range(len(self.paths)) for c in (0, 1))
        survivors = candidates[:min(L, 2 * len(self.paths))]
        new_paths = []
        for metric, p, c in survivors:
            path = self.paths[p].copy()
            path.metric = metric
            apply(path, c)
            new_paths.append(path)
        best = new_paths[0].metric
        for path in new_paths:
            path.metric -= best
            assert path.metric <= 65024
        self.paths = new_paths
        self.rounds.append(([p.metric for p in new_paths], [s[1] for s in survivors], [s[2] for s in survivors]))

    def leaf(self, depth, base, size, label):
        self.leaves += 1
        kind = RATE0 if label == RATE0 else ("single" if size == 1 else label)
        self.size_max[kind] = max(self.size_max.get(kind, 0), size)
        if label == RATE0:
            for path in self.paths:
                alpha = self.alpha(path, depth)
                path.metric += int(-alpha[alpha < 0].sum())
                path.x[base:base + size] = 0
        elif size == 1:
            metrics = []
            for path in self.paths:
                value = int(self.alpha(path, depth)[0])
                hard = int(value < 0)
                metrics.append([path.metric + (abs(value) if hard != b else 0) for b in (0, 1)])

            def apply(path, c):
                path.x[base] = c
            self.select(metrics, apply)
        elif label == REP:
            metrics = []
            for path in self.paths:
                alpha = self.alpha(path, depth)
                metrics.append([path.metric + int(-alpha[alpha < 0].sum()), path.metric + int(alpha[alpha > 0].sum())])

            def apply(path, c):
                path.x[base:base + size] = c
            self.select(metrics, apply)
        else:
            spc = label == SPC
            for path in self.paths:
                alpha = self.alpha(path, depth)
                path.x[base:base + size] = (alpha < 0).astype(np.int64)
                path.order = sorted(range(size), key=lambda i: (abs(int(alpha[i])), i))
                path.gamma = int(path.x[base:base + size].sum() % 2)
                if spc:
                    path.metric += path.gamma * abs(int(alpha[path.order[0]]))
            rounds = min(L, size) if spc else min(L - 1, size)
            for t in range(1 if spc else 0, rounds):
                metrics = []
                for path in self.paths:
                    alpha = self.alpha(path, depth)
                    step = abs(int(alpha[path.order[t]]))
                    if spc:
                        step += (1 - 2 * path.gamma) * abs(int(alpha[path.order[0]]))
                    metrics.append([path.metric, path.metric + step])

                def apply(path, c, t=t):
                    if c:
                        path.x[base + path.order[t]] ^= 1
                        path.gamma ^= 1
                self.select(metrics, apply)
            if spc:
                for path in self.paths:
                    path.x[base + path.order[0]] ^= path.gamma

        # Information bits and CRC
        info = [i for i in range(size) if not self.frozen[base + i]]
        first = self.decided
        for slot, path in enumerate(self.paths):
            u = polar_transform(path.x[base:base + size])
            path.u.extend(int(u[i]) for i in info)
            if slot == 0:
                self.crc_bits_ux += sum(1 for n, i in enumerate(info)
                                        if self.pi[first + n] >= self.a and u[i] != path.x[base + i])
            for j in range(first, first + len(info)):
                idx = self.pi[j]
                if idx < self.a and path.u[j]:
                    path.syndrome ^= self.xm[self.a + 23 - idx]
            crc_bits = sorted((self.pi[j] - self.a, path.u[j]) for j in range(first, first + len(info))
                              if self.pi[j] >= self.a)
            for k, c in crc_bits:
                s = path.syndrome >> (23 - k) & 1
                if k < 8:
                    path.flag |= c != s
                else:
                    bit = 15 - (k - 8)
                    for r, rnti in enumerate(RNTIS):
                        if (rnti >> bit & 1) != (c ^ s):
                            path.mask &= ~(1 << r)
                    path.flag |= path.mask == 0
        self.decided = first + len(info)
        if all(path.flag for path in self.paths):
            self.early = True
            self.stop = not self.walk_on

    def walk(self, depth, j):
        size = self.n >> depth
        base = j * size
        label = self.label(base, size)
        if self.is_leaf(label, size):
            self.leaf(depth, base, size, label)
            return
        half = size // 2
        for path in self.paths:
            alpha = self.alpha(path, depth)
            left, right = alpha[:half], alpha[half:]
            path.alpha[depth + 1] = np.sign(np.where(left < 0, -1, 1) * np.where(right < 0, -1, 1)) * \
                np.minimum(np.abs(left), np.abs(right))
        self.steps += 1
        self.cycles += math.ceil(size / 128)
        self.walk(depth + 1, 2 * j)
        if self.stop:
            return
        for path in self.paths:
            alpha = self.alpha(path, depth)
            beta = path.x[base:base + half]
            path.alpha[depth + 1] = np.clip(alpha[half:] + (1 - 2 * beta) * alpha[:half], -LLR_MAX, LLR_MAX)
        self.steps += 1
        self.cycles += math.ceil(size / 128)
        self.walk(depth + 1, 2 * j + 1)
        if self.stop:
            return
        for path in self.paths:
            path.x[base:base + half] ^= path.x[base + half:base + size]

    def run(self):
        self.walk(0, 0)
        result = {"early": int(self.early), "detected": 0, "chosen": -1, "rnti_slot": -1}
        if self.early:
            return result
        unflagged = [s for s, p in enumerate(self.paths) if not p.flag]
        if not unflagged:
            return result
        chosen = min(unflagged, key=lambda s: (self.paths[s].metric, s))
        others = [p.metric for s, p in enumerate(self.paths) if s != chosen]
        margin = min(others) - self.paths[chosen].metric if others else 32767
        mask = self.paths[chosen].mask
        slot = min(r for r in range(4) if mask >> r & 1)
        payload = [0] * self.a
        for j in range(self.k):
            if self.pi[j] < self.a:
                payload[self.pi[j]] = self.paths[chosen].u[j]
        result.update(detected=1, chosen=chosen, rnti_slot=slot, rnti=RNTIS[slot],
                      margin=max(-32768, min(32767, margin)), payload=payload)
        return result


# ----------------------------------------------------------------------------
# C model through its DPI entry points
# ----------------------------------------------------------------------------

def load(path):
    lib = ctypes.CDLL(path)
    for name in ("bng_dpi_job_new", "bng_dpi_decode"):
        getattr(lib, name).restype = ctypes.c_void_p
    lib.bng_dpi_job_new.argtypes = [ctypes.c_int] * 4 + [ctypes.c_double, ctypes.c_int]
    lib.bng_dpi_decode.argtypes = [ctypes.c_void_p] + [ctypes.c_int] * 6
    lib.bng_dpi_dec_free.argtypes = [ctypes.c_void_p]
    lib.bng_dpi_job_free.argtypes = [ctypes.c_void_p]
    return lib


def call(lib, name, *args):
    function = getattr(lib, name)
    function.argtypes = [ctypes.c_void_p] + [ctypes.c_int] * (len(args) - 1)
    return function(*args)


def compare(lib, a, e, seed, snr, flags, valid):
    job = lib.bng_dpi_job_new(a, e, 0x1234, seed, snr, flags)
    if not job:
        raise RuntimeError(f"A={a} E={e}: job refused")
    n = 1 << call(lib, "bng_dpi_job_n_log2", job)
    chan = [call(lib, "bng_dpi_job_chan_llr", job, i) for i in range(n)]
    frozen = [call(lib, "bng_dpi_job_frozen", job, i) for i in range(n)]
    dec = lib.bng_dpi_decode(job, valid, *RNTIS, 0)

    ref = Decoder(chan, frozen, a, valid)
    expected = ref.run()
    walk = Decoder(chan, frozen, a, valid, walk_on=True)
    walk.run()
    problems = []

    def check(name, got, want):
        if got != want:
            problems.append(f"{name}: model {got}, second implementation {want}")

    check("rounds", call(lib, "bng_dpi_dec_rounds", dec), len(ref.rounds))
    check("walk rounds", call(lib, "bng_dpi_dec_walk_rounds", dec), len(walk.rounds))
    for r, (metrics, parents, choices) in enumerate(walk.rounds[:call(lib, "bng_dpi_dec_walk_rounds", dec)]):
        got_active = call(lib, "bng_dpi_dec_round_active", dec, r)
        if got_active != len(metrics):
            problems.append(f"round {r}: active {got_active}, expected {len(metrics)}")
            break
        got = [(call(lib, "bng_dpi_dec_round_metric", dec, r, s), call(lib, "bng_dpi_dec_round_parent", dec, r, s),
                call(lib, "bng_dpi_dec_round_choice", dec, r, s)) for s in range(got_active)]
        if got != list(zip(metrics, parents, choices)):
            problems.append(f"round {r}: model {got}, expected {list(zip(metrics, parents, choices))}")
            break
    check("early", call(lib, "bng_dpi_dec_early", dec), expected["early"])
    check("detected", call(lib, "bng_dpi_dec_detected", dec), expected["detected"])
    check("chosen", call(lib, "bng_dpi_dec_chosen_slot", dec), expected["chosen"])
    check("node steps", call(lib, "bng_dpi_dec_node_steps", dec), ref.steps)
    check("step cycles", call(lib, "bng_dpi_dec_step_cycles", dec), ref.cycles)
    check("leaves", call(lib, "bng_dpi_dec_leaves", dec), ref.leaves)
    for kind, name in enumerate((RATE0, "single", REP, RATE1, SPC)):
        check(f"largest leaf {kind}", call(lib, "bng_dpi_dec_leaf_size_max", dec, kind), ref.size_max.get(name, 0))
    check("CRC bits with u and x apart", call(lib, "bng_dpi_dec_crc_bits_ux", dec), ref.crc_bits_ux)
    active = call(lib, "bng_dpi_dec_final_active", dec)
    check("final active", active, len(ref.paths))
    for s in range(min(active, len(ref.paths))):
        path = ref.paths[s]
        check(f"final metric {s}", call(lib, "bng_dpi_dec_final_metric", dec, s), path.metric)
        check(f"final flag {s}", call(lib, "bng_dpi_dec_final_flag", dec, s), int(path.flag))
        check(f"final mask {s}", call(lib, "bng_dpi_dec_final_mask", dec, s), path.mask)
        ubits = [call(lib, "bng_dpi_dec_final_ubit", dec, s, j) for j in range(call(lib, "bng_dpi_dec_decided", dec))]
        check(f"final ubits {s}", ubits, path.u)
    if expected["detected"]:
        check("rnti slot", call(lib, "bng_dpi_dec_rnti_slot", dec), expected["rnti_slot"])
        check("rnti", call(lib, "bng_dpi_dec_rnti", dec), expected["rnti"])
        check("margin", call(lib, "bng_dpi_dec_margin", dec), expected["margin"])
        check("payload", [call(lib, "bng_dpi_dec_payload_bit", dec, i) for i in range(a)], expected["payload"])
    truth = [call(lib, "bng_dpi_job_payload_bit", job, i) for i in range(a)]
    correct = expected["detected"] and expected.get("payload") == truth and expected.get("rnti") == 0x1234
    lib.bng_dpi_dec_free(ctypes.c_void_p(dec))
    lib.bng_dpi_job_free(ctypes.c_void_p(job))
    return problems, len(walk.rounds), expected, correct


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default="model/build/libbng_model.so")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--frames", type=int, default=6)
    args = parser.parse_args()
    lib = load(args.lib)

    # (A, E, Es/N0, flags, RNTI valid mask): noisy, noise-only, saturated,
    # no valid RNTI, puncturing and shortening
    cases = [
        (40, 1024, -8.5, 0, 0xF), (140, 512, -1.0, 0, 0xF), (100, 2048, -8.5, 0, 0x3),
        (40, 300, -3.0, 0, 0xF), (120, 200, 6.0, 0, 0xF), (60, 100, 3.0, 0, 0x2),
        (140, 1024, -4.0, 2, 0xF), (12, 2048, 0.0, 4, 0xF), (40, 512, 5.0, 0, 0x0),
    ]
    failures = 0
    total = 0
    for a, e, snr, flags, valid in cases:
        outcome = {"detected": 0, "correct": 0, "early": 0, "rounds": 0}
        for frame in range(args.frames):
            seed = args.seed * 1000 + frame
            problems, rounds, expected, correct = compare(lib, a, e, seed, snr, flags, valid)
            total += 1
            outcome["detected"] += expected["detected"]
            outcome["correct"] += int(bool(correct))
            outcome["early"] += expected["early"]
            outcome["rounds"] += rounds
            if problems:
                failures += 1
                print(f"check_scl: A={a} E={e} {snr:+.1f} dB flags {flags} seed {seed}:")
                for line in problems[:4]:
                    print(f"check_scl:   {line}")
        print(f"check_scl: A={a:<3} E={e:<4} {snr:+5.1f} dB flags {flags} valid {valid:#x}: "
              f"{args.frames} frames, {outcome['detected']} detected, {outcome['correct']} correct, "
              f"{outcome['early']} early, {outcome['rounds']} rounds compared")
    if failures:
        print(f"check_scl: FAIL, {failures} of {total} decodes differ")
        return 1
    print(f"check_scl: PASS, {total} decodes equal in trace, final state, costs and verdict")
    return 0


if __name__ == "__main__":
    sys.exit(main())
