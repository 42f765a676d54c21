#!/usr/bin/env python3
"""DML accuracy with snapshots through the BFP Doppler-cube encode and decode"""

import argparse
import ctypes
import os
import sys
import time

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scenes"))
sys.path.insert(0, os.path.join(HERE, "..", "unit", "dml"))

import dml_model  # noqa: E402
import mrs_dml_tables  # noqa: E402
import mrs_scene  # noqa: E402

U32 = np.ctypeslib.ndpointer(np.uint32, flags="C")
I32 = np.ctypeslib.ndpointer(np.int32, flags="C")
I16 = np.ctypeslib.ndpointer(np.int16, flags="C")
I64 = np.ctypeslib.ndpointer(np.int64, flags="C")

SINGLE_LEVELS = (1, 2, 3, 25, 256, 4096, 16384)
SINGLE_TRIALS = 150
PAIR_LEVELS = (6, 13)
SEPARATION = 0.7 * dml_model.BEAMWIDTH


def load(path):
    lib = ctypes.CDLL(path)
    lib.mrs_bfp_encode.argtypes = [I16, I16, U32]
    lib.mrs_bfp_decode.argtypes = [U32, I16, I16]
    lib.mrs_snap_calibrate.argtypes = [U32, U32, U32, I32, I32]
    lib.mrs_dml1.argtypes = [U32, U32, I32, I32, ctypes.c_uint32, ctypes.c_uint32,
                             ctypes.c_uint32, I64, I64]
    lib.mrs_dml1.restype = ctypes.c_uint64
    lib.mrs_dml2.argtypes = [U32, U32, I64, I64]
    lib.mrs_dml2.restype = ctypes.c_uint64
    lib.mrs_nci_encode.argtypes = [ctypes.c_uint64]
    lib.mrs_nci_encode.restype = ctypes.c_uint32
    lib.mrs_nci_decode.argtypes = [ctypes.c_uint32]
    lib.mrs_nci_decode.restype = ctypes.c_uint64
    return lib


class Chain:
    """Snapshot to DML decision, in the model and in double precision"""

    def __init__(self, lib, array_seed):
        self.lib = lib
        self.array = mrs_scene.Array(array_seed)
        steering = self.array.steering()
        tables = mrs_dml_tables.build(steering)
        self.direction = np.array(tables[5], np.uint32)
        self.pair = np.array(tables[6], np.uint32)
        self.channel_map = np.array(self.array.channel_map(12), np.uint32)
        self.calibration = np.array(self.array.calibration(), np.uint32)
        self.reference = dml_model.Reference(steering)
        defaults = mrs_dml_tables.defaults()
        self.thresholds = {"tau1": defaults["dml_tau1"], "tau_n": defaults["dml_tau_noise"],
                           "tau2": defaults["dml_tau2"]}
        self.cfg = np.zeros(25, np.uint32)
        self.cfg[10:14] = (defaults["dml_tau1"], defaults["dml_tau_noise"],
                           defaults["dml_tau2"], 2048)

    def snapshot(self, targets, sigma2, rng):
        """16-bit snapshot words of targets (u, complex amplitude) in complex noise sigma2"""
        x = np.zeros(192, complex)
        for u, amplitude in targets:
            x += amplitude * self.array.response(u, 0)
        x += np.sqrt(sigma2 / 2) * (rng.standard_normal(192) + 1j * rng.standard_normal(192))
        return mrs_scene.pack_words(x)

    def through_bfp(self, words):
        out = np.zeros(192, np.uint32)
        block = np.zeros(8, np.uint32)
        for t in range(12):
            group = words[16 * t:16 * t + 16]
            i = np.ascontiguousarray((group & 0xFFFF).astype(np.int16))
            q = np.ascontiguousarray((group >> 16).astype(np.int16))
            self.lib.mrs_bfp_encode(i, q, block)
            self.lib.mrs_bfp_decode(block, i, q)
            out[16 * t:16 * t + 16] = (i.astype(np.uint32) & 0xFFFF) | \
                ((q.astype(np.uint32) & 0xFFFF) << 16)
        return out

    def row(self, words):
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        self.lib.mrs_snap_calibrate(self.channel_map, self.calibration, words, elem_i, elem_q)
        return elem_i[:64].copy(), elem_q[:64].copy()

    def model(self, words, noise_word):
        """(two, index, index2) and the DML1 index of the model"""
        row_i, row_q = self.row(words)
        products = np.zeros(512, np.int64)
        scalars = np.zeros(4, np.int64)
        dml1 = int(self.lib.mrs_dml1(self.cfg, self.direction, row_i, row_q, noise_word, 0, 0,
                                     products, scalars))
        index = (dml1 >> 11) & 0xFF
        if (dml1 >> 1) & 1:
            dml2 = int(self.lib.mrs_dml2(self.cfg, self.pair, products, scalars))
            if (dml2 >> 16) & 1:
                return (1, (dml2 >> 8) & 0xFF, dml2 & 0xFF), index
        return (0, index, 0), index

    def exact(self, words, noise_word):
        """Double-precision single argmax and decision on the calibrated 16-bit row"""
        row_i, row_q = self.row(words)
        x = row_i + 1j * row_q
        single = self.reference.single(x)[0]
        noise = float(self.lib.mrs_nci_decode(noise_word))
        two, first, second = self.reference.decide(x, noise, self.thresholds)[:3]
        return single, (two, first, second)

    def noise_word(self, sigma2):
        return int(self.lib.mrs_nci_encode(int(192 * sigma2)))


def run_single(chain, rng):
    print("dml-single-bfp: single targets at 10 dB per channel, model after the BFP encode and "
          "decode against double precision on the 16-bit snapshot", flush=True)
    grid = chain.array.steer_u
    total = {"bfp": [0, 0], "plain": [0, 0]}
    count = 0
    for level in SINGLE_LEVELS:
        tally = {"bfp": [0, 0], "plain": [0, 0]}
        for _ in range(SINGLE_TRIALS):
            u = rng.uniform(grid[1], grid[-2])
            amplitude = level * np.exp(1j * rng.uniform(0, 2 * np.pi))
            sigma2 = level * level / 10
            words = chain.snapshot([(u, amplitude)], sigma2, rng)
            noise_word = chain.noise_word(sigma2)
            single, _ = chain.exact(words, noise_word)
            for name, snapshot in (("bfp", chain.through_bfp(words)), ("plain", words)):
                index = chain.model(snapshot, noise_word)[1]
                tally[name][0] += index == single
                tally[name][1] += abs(index - single) > 1
        count += SINGLE_TRIALS
        for name in tally:
            total[name][0] += tally[name][0]
            total[name][1] += tally[name][1]
        print(f"dml-single-bfp: level {level:>5d} LSB, {SINGLE_TRIALS} targets, argmax equal "
              f"{100.0 * tally['bfp'][0] / SINGLE_TRIALS:.1f}% BFP, "
              f"{100.0 * tally['plain'][0] / SINGLE_TRIALS:.1f}% 16-bit, beyond one index "
              f"{tally['bfp'][1]} BFP, {tally['plain'][1]} 16-bit", flush=True)
    rate = 100.0 * total["bfp"][0] / count
    print(f"dml-single-bfp: 16-bit format, {count} targets, argmax equal "
          f"{100.0 * total['plain'][0] / count:.2f}%, beyond one index {total['plain'][1]}")
    print(f"dml-single-bfp: BFP format, {count} targets, argmax equal {rate:.2f}% (target 99), "
          f"beyond one index {total['bfp'][1]} (target 0)")
    return 0 if rate >= 99.0 and total["bfp"][1] == 0 else 1


def run_pair(chain, rng, trials):
    print(f"dml-pair-bfp: {trials} equal-power pairs 0.7 beamwidths apart at 20 dB, default "
          "thresholds, model after the BFP encode and decode against double precision on the "
          "16-bit snapshot", flush=True)
    match = {"bfp": 0, "plain": 0}
    two = {"bfp": 0, "plain": 0, "exact": 0}
    for trial in range(trials):
        level = 2.0 ** rng.uniform(*PAIR_LEVELS)
        centre = rng.uniform(-0.8, 0.8)
        phase = rng.uniform(0, 2 * np.pi)
        targets = [(centre - SEPARATION / 2, level),
                   (centre + SEPARATION / 2, level * np.exp(1j * phase))]
        sigma2 = level * level / 100
        words = chain.snapshot(targets, sigma2, rng)
        noise_word = chain.noise_word(sigma2)
        _, decision = chain.exact(words, noise_word)
        two["exact"] += decision[0]
        for name, snapshot in (("bfp", chain.through_bfp(words)), ("plain", words)):
            got = chain.model(snapshot, noise_word)[0]
            match[name] += got == decision
            two[name] += got[0]
        if (trial + 1) % 500 == 0:
            print(f"dml-pair-bfp: {trial + 1} trials, {match['bfp']} BFP and {match['plain']} "
                  "16-bit decisions match", flush=True)
    rate = 100.0 * match["bfp"] / trials
    print(f"dml-pair-bfp: double precision decides two in {100.0 * two['exact'] / trials:.2f}%, "
          f"the model in {100.0 * two['bfp'] / trials:.2f}% (BFP) and "
          f"{100.0 * two['plain'] / trials:.2f}% (16-bit)")
    print(f"dml-pair-bfp: 16-bit format, decision and both indices match in "
          f"{100.0 * match['plain'] / trials:.2f}%")
    print(f"dml-pair-bfp: BFP format, decision and both indices match in {rate:.2f}% (target 98)")
    return 0 if rate >= 98.0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=["single", "pair"])
    parser.add_argument("library", help="shared library of the model")
    parser.add_argument("--trials", type=int, default=2000, help="pair trials")
    parser.add_argument("--seed", type=int, default=0)
    args = parser.parse_args()
    lib = load(args.library)
    cases = dml_model.load_cases()
    chain = Chain(lib, 7)
    seed = args.seed or cases["single_seed" if args.kind == "single" else "pair_seed"]
    rng = np.random.default_rng(seed)
    started = time.time()
    if args.kind == "single":
        result = run_single(chain, rng)
    else:
        result = run_pair(chain, rng, args.trials)
    print(f"dml-{args.kind}-bfp: {'passed' if result == 0 else 'FAIL below target'} "
          f"({time.time() - started:.0f} s)")
    return result


if __name__ == "__main__":
    sys.exit(main())
