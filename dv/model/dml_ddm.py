#!/usr/bin/env python3
"""DML accuracy and DDM rotation with snapshots through the model's demultiplexer"""

import argparse
import ctypes
import json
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

CASES = os.path.join(HERE, "..", "tests", "cases", "dml_ddm.json")

U32 = np.ctypeslib.ndpointer(np.uint32, flags="C")
I32 = np.ctypeslib.ndpointer(np.int32, flags="C")
I16 = np.ctypeslib.ndpointer(np.int16, flags="C")
I64 = np.ctypeslib.ndpointer(np.int64, flags="C")

CFG_WORDS = 28
CFG_N_TX = 0
CFG_MIMO_MODE = 25
CFG_N_DDM = 26
CFG_DDM_WEAK = 27

SINGLE_TRIALS = 150
ROTATION_TRIALS = 2000
PSNR_ROWS = 48
SEPARATION = 0.7 * dml_model.BEAMWIDTH
FORMATS = ("16-bit", "BFP")


def load(path):
    lib = ctypes.CDLL(path)
    lib.mrs_bfp_encode.argtypes = [I16, I16, U32]
    lib.mrs_bfp_decode.argtypes = [U32, I16, I16]
    lib.mrs_bfp_decode.restype = ctypes.c_int
    lib.mrs_ddm_demux.argtypes = [ctypes.c_uint32, ctypes.c_uint32, ctypes.c_uint32,
                                  ctypes.c_uint32, U32, U32, I32]
    lib.mrs_ddm_demux.restype = None
    lib.mrs_snap_calibrate.argtypes = [U32, U32, U32, I32, I32]
    if hasattr(lib, "mrs_dml1_ddm"):
        lib.mrs_dml1_ddm.argtypes = [U32, U32, I32, I32, ctypes.c_uint32, ctypes.c_uint32,
                                     ctypes.c_uint32, I64, I64, ctypes.c_int32]
        lib.mrs_dml1_ddm.restype = ctypes.c_uint64
    lib.mrs_dml2.argtypes = [U32, U32, I64, I64]
    lib.mrs_dml2.restype = ctypes.c_uint64
    lib.mrs_nci_encode.argtypes = [ctypes.c_uint64]
    lib.mrs_nci_encode.restype = ctypes.c_uint32
    lib.mrs_nci_decode.argtypes = [ctypes.c_uint32]
    lib.mrs_nci_decode.restype = ctypes.c_uint64
    return lib


def load_cases():
    with open(CASES, encoding="ascii") as handle:
        return json.load(handle)


def unpack(words):
    words = np.asarray(words, np.uint32)
    return ((words & 0xFFFF).astype(np.int16).astype(float) +
            1j * (words >> 16).astype(np.int16).astype(float))


def wrap_doppler(index, m):
    """Full Doppler index in the signed range -64 M to 64 M - 1"""
    return (index + 64 * m) % (128 * m) - 64 * m


def twiddles(m):
    angle = 2 * np.pi * np.arange(m) / m
    return (np.array([round(65536 * np.cos(a)) for a in angle], np.int64),
            np.array([round(-65536 * np.sin(a)) for a in angle], np.int64))


def integer_demux(m, n_ddm, weak, folded, words):
    """Demultiplexer in integers as the datapath gives it: channel words and the info of
    the model's interface (rotation, exponent, weak flag, full Doppler index)"""
    x_i = (words[:16 * m] & 0xFFFF).astype(np.int16).astype(np.int64).reshape(m, 16)
    x_q = (words[:16 * m] >> 16).astype(np.int16).astype(np.int64).reshape(m, 16)
    w_i, w_q = twiddles(m)

    # Sum exactly over the slots
    k = np.outer(np.arange(m), np.arange(m)) % m
    sum_i = np.einsum("pq,pr->qr", w_i[k], x_i) - np.einsum("pq,pr->qr", w_q[k], x_q)
    sum_q = np.einsum("pq,pr->qr", w_q[k], x_i) + np.einsum("pq,pr->qr", w_i[k], x_q)

    # Scale by the leading one of the largest part
    magnitude = np.bitwise_or.reduce(np.concatenate([(sum_i ^ (sum_i >> 36)).ravel(),
                                                     (sum_q ^ (sum_q >> 36)).ravel()]))
    shift = max(int(magnitude).bit_length() - 14, 0)
    if shift:
        sum_i = (sum_i + (1 << (shift - 1))) >> shift
        sum_q = (sum_q + (1 << (shift - 1))) >> shift

    # Pick the rotation with the least empty-band power
    power = [int(np.sum(sum_i[q] ** 2 + sum_q[q] ** 2)) for q in range(m)]
    empty = [sum(power[(c + t) % m] for t in range(n_ddm, m)) for c in range(m)]
    rotation = empty.index(min(empty))
    second = min(empty[c] for c in range(m) if c != rotation)
    is_weak = int(second * 256 <= weak * empty[rotation])

    out = np.zeros(192, np.uint32)
    for t in range(n_ddm):
        band = (rotation + t) % m
        out[16 * t:16 * t + 16] = (sum_i[band] & 0xFFFF) | ((sum_q[band] & 0xFFFF) << 16)
    signed = folded if folded < 64 else folded - 128
    full = signed + 128 * rotation
    return out, [rotation, shift - 16, is_weak, full if full < 64 * m else full - 128 * m]


class Chain:
    """Slot-channel snapshot to DML decision, in the model and in double precision"""

    def __init__(self, lib, cases, m, n_ddm):
        self.lib = lib
        self.m = m
        self.n_ddm = n_ddm
        self.weak = cases["ddm_weak"]
        self.array = mrs_scene.Array(cases["array_seed"])
        steering = self.array.steering()
        tables = mrs_dml_tables.build(steering)
        self.steering = steering
        self.direction = np.array(tables[5], np.uint32)
        self.pair = np.array(tables[6], np.uint32)
        self.channel_map = np.array(self.array.channel_map(n_ddm), np.uint32)
        self.calibration = np.array(self.array.calibration(), np.uint32)
        self.reference = dml_model.Reference(steering)
        defaults = mrs_dml_tables.defaults()
        self.thresholds = {"tau1": defaults["dml_tau1"], "tau_n": cases["dml_tau_noise"],
                           "tau2": defaults["dml_tau2"]}
        self.cfg = np.zeros(CFG_WORDS, np.uint32)
        self.cfg[CFG_N_TX] = m
        self.cfg[10:14] = (defaults["dml_tau1"], cases["dml_tau_noise"],
                           defaults["dml_tau2"], 2048)
        self.cfg[CFG_MIMO_MODE] = 1
        self.cfg[CFG_N_DDM] = n_ddm
        self.cfg[CFG_DDM_WEAK] = self.weak

        # Float calibration of the azimuth row, unused map words give zero elements
        coefficients = unpack(self.calibration)
        self.row_channel = np.array([v if v < 192 else 0 for v in self.channel_map[:64]])
        self.row_gain = np.where(self.channel_map[:64] < 192,
                                 coefficients[self.row_channel] / 4096.0, 0)

    def name(self):
        return f"M = {self.m}, N_ddm = {self.n_ddm}"

    def snapshot(self, targets, doppler, sigma2, rng):
        """Slot-channel words of targets (u, amplitude) at the full Doppler index doppler
        (in 128 M bins) with complex noise sigma2 on every slot channel. Returns the words,
        the folded bin, the true rotation and the nearest full Doppler index."""
        nearest = int(np.floor(doppler + 0.5))
        folded = nearest % 128
        signed = folded if folded < 64 else folded - 128
        fold = (nearest - signed) // 128
        offset = doppler - nearest

        # Apply every transmitter's code after the Doppler stage's slot correction
        slots = np.arange(self.m)
        transmitters = np.arange(self.n_ddm)
        codes = np.exp(2j * np.pi * np.outer(transmitters + fold + offset / 128, slots) / self.m)
        values = np.zeros((self.m, 16), complex)
        for u, amplitude in targets:
            response = self.array.response(u, 0).reshape(12, 16)[:self.n_ddm]
            values += amplitude * (codes.T @ response)
        values += np.sqrt(sigma2 / 2) * (rng.standard_normal(values.shape) +
                                         1j * rng.standard_normal(values.shape))
        words = np.zeros(192, np.uint32)
        words[:16 * self.m] = mrs_scene.pack_words(values.ravel())
        return words, folded, fold % self.m, wrap_doppler(nearest, self.m)

    def through_bfp(self, words):
        out = np.zeros(192, np.uint32)
        block = np.zeros(8, np.uint32)
        for group in range(self.m):
            channels = words[16 * group:16 * group + 16]
            i = np.ascontiguousarray((channels & 0xFFFF).astype(np.int16))
            q = np.ascontiguousarray((channels >> 16).astype(np.int16))
            self.lib.mrs_bfp_encode(i, q, block)
            if self.lib.mrs_bfp_decode(block, i, q):
                raise RuntimeError("BFP format error on a block the model encoded")
            out[16 * group:16 * group + 16] = (i.astype(np.uint32) & 0xFFFF) | \
                ((q.astype(np.uint32) & 0xFFFF) << 16)
        return out

    def demux(self, words, folded):
        out = np.zeros(192, np.uint32)
        info = np.zeros(4, np.int32)
        self.lib.mrs_ddm_demux(self.m, self.n_ddm, self.weak, folded, words, out, info)
        return out, info

    def row(self, channels):
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        self.lib.mrs_snap_calibrate(self.channel_map, self.calibration, channels, elem_i, elem_q)
        return elem_i[:64].copy(), elem_q[:64].copy()

    def dml1(self, row_i, row_q, noise_word, exponent):
        if not hasattr(self.lib, "mrs_dml1_ddm"):
            raise SystemExit("dml-ddm: the model has no DML1 with the DDM exponent")
        products = np.zeros(512, np.int64)
        scalars = np.zeros(4, np.int64)
        word = int(self.lib.mrs_dml1_ddm(self.cfg, self.direction, row_i, row_q, noise_word,
                                         0, 0, products, scalars, exponent))
        return word, products, scalars

    def model(self, words, folded, noise_word):
        """Decision (two, index, index2), DML1 word and demultiplexer info of the model"""
        channels, info = self.demux(words, folded)
        row_i, row_q = self.row(channels)
        word, products, scalars = self.dml1(row_i, row_q, noise_word, int(info[1]))
        decision = (0, (word >> 11) & 0xFF, 0)
        if (word >> 1) & 1:
            result = int(self.lib.mrs_dml2(self.cfg, self.pair, products, scalars))
            if (result >> 16) & 1:
                decision = (1, (result >> 8) & 0xFF, result & 0xFF)
        return decision, word, info

    def exact_channels(self, words):
        """Double-precision demultiplexer: rotation and unscaled channels X_r(q)"""
        slots = unpack(words[:16 * self.m]).reshape(self.m, 16)
        bands = np.fft.fft(slots, axis=0)
        power = np.sum(np.abs(bands) ** 2, axis=1)
        empty = [sum(power[(c + t) % self.m] for t in range(self.n_ddm, self.m))
                 for c in range(self.m)]
        rotation = int(np.argmin(empty))
        channels = np.zeros(192, complex)
        for t in range(self.n_ddm):
            channels[16 * t:16 * t + 16] = bands[(rotation + t) % self.m]
        return rotation, channels

    def exact(self, words, noise_word):
        """Double-precision rotation, single argmax and decision on the 16-bit snapshot.
        The row is not scaled by the demultiplexer exponent, so the decoded CFAR noise
        is already in its units."""
        rotation, channels = self.exact_channels(words)
        x = channels[self.row_channel] * self.row_gain
        single = self.reference.single(x)[0]
        noise = float(self.lib.mrs_nci_decode(noise_word))
        result = self.reference.decide(x, noise, self.thresholds)
        wanted = int(result[4] is not None)
        return rotation, single, tuple(int(v) for v in result[:3]), wanted

    def noise_word(self, sigma2):
        """CFAR noise of a DDM cell, which sums the power of 16 M slot channels"""
        return int(self.lib.mrs_nci_encode(int(16 * self.m * sigma2)))

    def doppler(self, rng):
        return rng.uniform(-64 * self.m, 64 * self.m)


def formats(chain, words):
    return (("16-bit", words), ("BFP", chain.through_bfp(words)))


def run_single(lib, cases, rng):
    print("dml-single-ddm: single targets at 10 dB per demultiplexed channel, Doppler over "
          "the whole unambiguous range, model against double precision on the 16-bit "
          "slot snapshot", flush=True)
    failed = False
    for spec in cases["configs"]:
        chain = Chain(lib, cases, spec["m"], spec["n_ddm"])
        total = {name: [0, 0, 0] for name in FORMATS}
        exact_wanted = 0
        count = 0
        for level in spec["levels"]:
            tally = {name: [0, 0, 0] for name in FORMATS}
            for _ in range(SINGLE_TRIALS):
                u = rng.uniform(chain.array.steer_u[1], chain.array.steer_u[-2])
                amplitude = level * np.exp(1j * rng.uniform(0, 2 * np.pi))
                sigma2 = chain.m * level * level / 10
                words, folded, _, _ = chain.snapshot([(u, amplitude)], chain.doppler(rng),
                                                     sigma2, rng)
                noise_word = chain.noise_word(sigma2)
                _, single, _, wanted = chain.exact(words, noise_word)
                exact_wanted += wanted
                for name, snapshot in formats(chain, words):
                    _, word, _ = chain.model(snapshot, folded, noise_word)
                    index = (word >> 11) & 0xFF
                    tally[name][0] += index == single
                    tally[name][1] += abs(index - single) > 1
                    tally[name][2] += (word >> 1) & 1
            count += SINGLE_TRIALS
            for name in FORMATS:
                total[name] = [a + b for a, b in zip(total[name], tally[name])]
            print(f"dml-single-ddm: {chain.name()}, level {level:>5d} LSB, {SINGLE_TRIALS} "
                  f"targets, argmax equal {100.0 * tally['16-bit'][0] / SINGLE_TRIALS:.1f}% "
                  f"16-bit, {100.0 * tally['BFP'][0] / SINGLE_TRIALS:.1f}% BFP, beyond one "
                  f"index {tally['16-bit'][1]} 16-bit, {tally['BFP'][1]} BFP", flush=True)
        for name in FORMATS:
            equal, far, requested = total[name]
            rate = 100.0 * equal / count
            print(f"dml-single-ddm: {chain.name()}, {name} format, {count} targets, argmax "
                  f"equal {rate:.2f}% (target 99), beyond one index {far} (target 0), "
                  f"two-target requests {requested} (double precision {exact_wanted})")
            failed |= rate < 99.0 or far > 0
    return 1 if failed else 0


def run_pair(lib, cases, rng, trials):
    print(f"dml-pair-ddm: {trials} equal-power pairs 0.7 beamwidths apart at 20 dB per "
          f"demultiplexed channel, DML_TAU_NOISE {cases['dml_tau_noise']}, model against "
          "double precision on the 16-bit slot snapshot", flush=True)
    failed = False
    for spec in cases["pair_configs"]:
        chain = Chain(lib, cases, spec["m"], spec["n_ddm"])
        match = {name: 0 for name in FORMATS}
        requested = {name: 0 for name in FORMATS}
        two = {name: 0 for name in FORMATS}
        exact_two = 0
        for trial in range(trials):
            level = 2.0 ** rng.uniform(*spec["log2_levels"])
            centre = rng.uniform(-0.8, 0.8)
            phase = rng.uniform(0, 2 * np.pi)
            targets = [(centre - SEPARATION / 2, level),
                       (centre + SEPARATION / 2, level * np.exp(1j * phase))]
            sigma2 = chain.m * level * level / 100
            words, folded, _, _ = chain.snapshot(targets, chain.doppler(rng), sigma2, rng)
            noise_word = chain.noise_word(sigma2)
            decision = chain.exact(words, noise_word)[2]
            exact_two += decision[0]
            for name, snapshot in formats(chain, words):
                got, word, _ = chain.model(snapshot, folded, noise_word)
                match[name] += got == decision
                requested[name] += (word >> 1) & 1
                two[name] += got[0]
            if (trial + 1) % 500 == 0:
                print(f"dml-pair-ddm: {chain.name()}, {trial + 1} trials, "
                      f"{match['16-bit']} 16-bit and {match['BFP']} BFP decisions match",
                      flush=True)
        print(f"dml-pair-ddm: {chain.name()}, double precision decides two in "
              f"{100.0 * exact_two / trials:.2f}%")
        for name in FORMATS:
            rate = 100.0 * match[name] / trials
            print(f"dml-pair-ddm: {chain.name()}, {name} format, hypothesis requested in "
                  f"{100.0 * requested[name] / trials:.2f}%, two targets decided in "
                  f"{100.0 * two[name] / trials:.2f}%, decision and both indices match in "
                  f"{rate:.2f}% (target 98)")
            failed |= rate < 98.0
    return 1 if failed else 0


def run_rotation(lib, cases, rng):
    print(f"ddm-rotation: {ROTATION_TRIALS} single targets per configuration at 10 dB per "
          "demultiplexed channel, Doppler uniform over the whole unambiguous range, model "
          "rotation against the true one", flush=True)
    failed = False
    for spec in cases["configs"]:
        chain = Chain(lib, cases, spec["m"], spec["n_ddm"])
        right = {name: 0 for name in FORMATS}
        index_right = {name: 0 for name in FORMATS}
        weak = {name: 0 for name in FORMATS}
        exact_right = 0
        wrapped = 0
        differ = 0
        for trial in range(ROTATION_TRIALS):
            level = spec["levels"][trial % len(spec["levels"])]
            u = rng.uniform(chain.array.steer_u[1], chain.array.steer_u[-2])
            amplitude = level * np.exp(1j * rng.uniform(0, 2 * np.pi))
            sigma2 = chain.m * level * level / 10
            words, folded, rotation, full = chain.snapshot([(u, amplitude)],
                                                           chain.doppler(rng), sigma2, rng)
            wrapped += rotation + chain.n_ddm > chain.m
            exact_right += chain.exact_channels(words)[0] == rotation
            for name, snapshot in formats(chain, words):
                channels, info = chain.demux(snapshot, folded)
                expected = integer_demux(chain.m, chain.n_ddm, chain.weak, folded, snapshot)
                differ += not (np.array_equal(channels, expected[0]) and
                               list(info) == expected[1])
                right[name] += int(info[0]) == rotation
                index_right[name] += int(info[3]) == full
                weak[name] += int(info[2])
        print(f"ddm-rotation: {chain.name()}, {wrapped} of {ROTATION_TRIALS} targets have "
              f"copies that wrap, double precision finds the true rotation in "
              f"{100.0 * exact_right / ROTATION_TRIALS:.2f}%, {differ} of "
              f"{2 * ROTATION_TRIALS} demultiplexer results differ from the integer "
              "NumPy version (target 0)")
        failed |= differ > 0
        for name in FORMATS:
            rate = 100.0 * right[name] / ROTATION_TRIALS
            print(f"ddm-rotation: {chain.name()}, {name} format, rotation equal {rate:.2f}% "
                  f"(target 99), full Doppler index equal "
                  f"{100.0 * index_right[name] / ROTATION_TRIALS:.2f}%, weak flag "
                  f"{100.0 * weak[name] / ROTATION_TRIALS:.2f}%", flush=True)
            failed |= rate < 99.0
    return 1 if failed else 0


def run_psnr(lib, cases, rng):
    print(f"dml-psnr-ddm: {PSNR_ROWS} full-scale random slot snapshots per configuration, "
          "scalar products of the demultiplexed and calibrated row against double precision",
          flush=True)
    full = dml_model.K_GAIN * 2.0 ** 19
    failed = False
    for spec in cases["configs"]:
        chain = Chain(lib, cases, spec["m"], spec["n_ddm"])
        row_error = 0.0
        chain_error = 0.0
        peak = 0
        for _ in range(PSNR_ROWS):
            words = np.zeros(192, np.uint32)
            parts = rng.integers(-32768, 32768, (2, 16 * chain.m))
            words[:16 * chain.m] = (parts[0] & 0xFFFF) | ((parts[1] & 0xFFFF) << 16)
            channels, info = chain.demux(words, 0)
            row_i, row_q = chain.row(channels)
            _, products, scalars = chain.dml1(row_i, row_q, 0, int(info[1]))
            got = (products[0::2] + 1j * products[1::2]) * 2.0 ** (-int(scalars[0]))
            scale = dml_model.K_GAIN / 64

            # Score against the same integer row, and against the exact demultiplexer
            x = row_i + 1j * row_q
            peak = max(peak, int(np.max(np.abs(x))))
            row_error += float(np.sum(np.abs(got - scale * (chain.steering.conj() @ x)) ** 2))
            exact = chain.exact_channels(words)[1][chain.row_channel] * chain.row_gain
            exact *= 2.0 ** (-int(info[1]))
            chain_error += float(np.sum(np.abs(got - scale * (chain.steering.conj() @ exact))
                                        ** 2))
        count = PSNR_ROWS * 256
        psnr = 10 * np.log10(full * full / (row_error / count))
        chain_psnr = 10 * np.log10(full * full / (chain_error / count))
        own = 20 * np.log10(full / (dml_model.K_GAIN * peak))
        print(f"dml-psnr-ddm: {chain.name()}, PSNR {psnr:.2f} dB on the integer rows "
              f"(target 90), {chain_psnr:.2f} dB against the double-precision demultiplexer")
        print(f"dml-psnr-ddm: {chain.name()}, the largest element is {peak}, so against the "
              f"rows' own peak the figures are {psnr - own:.2f} dB and {chain_psnr - own:.2f} dB")
        failed |= psnr < 90.0
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=["single", "pair", "rotation", "psnr"])
    parser.add_argument("library", help="shared library of the model")
    parser.add_argument("--trials", type=int, default=2000, help="pair trials")
    parser.add_argument("--seed", type=int, default=0)
    args = parser.parse_args()
    lib = load(args.library)
    cases = load_cases()
    seed = args.seed or cases[args.kind + "_seed"]
    rng = np.random.default_rng(seed)
    started = time.time()
    if args.kind == "single":
        result = run_single(lib, cases, rng)
    elif args.kind == "pair":
        result = run_pair(lib, cases, rng, args.trials)
    elif args.kind == "rotation":
        result = run_rotation(lib, cases, rng)
    else:
        result = run_psnr(lib, cases, rng)
    label = "ddm-rotation" if args.kind == "rotation" else f"dml-{args.kind}-ddm"
    print(f"{label}: seed {seed}, {'passed' if result == 0 else 'FAIL below target'} "
          f"({time.time() - started:.0f} s)")
    return result


if __name__ == "__main__":
    sys.exit(main())
