#!/usr/bin/env python3
"""Elevation DML accuracy figures from the model"""

import argparse
import ctypes
import os
import sys
import time

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

import dmle_ref as ref  # noqa: E402
from dmle_ref import tables  # noqa: E402

import mrs_scene  # noqa: E402

U32 = ref.U32
I32 = ref.I32
I16 = np.ctypeslib.ndpointer(np.int16, flags="C")

SCENE_ARRAY_SEED = 7
SEPARATION = 0.7
PSNR_ROWS = 400
SINGLE_TRIALS = 150
EDGE_TRIALS = 10
DIRECT_LEVELS = (3, 6, 12, 100, 2 ** 10, 2 ** 14, 2 ** 17)
SNAPSHOT_LEVELS = (1, 2, 3, 25, 256, 4096, 16384)
DDM_LEVELS = (1, 2, 3, 25, 256, 2048)
PAIR_LOG2_LEVELS = {"direct": (8, 16), "bfp": (6, 13), "ddm": (3, 10)}
DDM_M = 12
DDM_N = 11


def load(path):
    lib = ref.load_model(path, "dmle")
    lib.mrs_bfp_encode.argtypes = [I16, I16, U32]
    lib.mrs_bfp_decode.argtypes = [U32, I16, I16]
    lib.mrs_bfp_decode.restype = ctypes.c_int
    lib.mrs_snap_calibrate.argtypes = [U32, U32, U32, I32, I32]
    lib.mrs_ddm_demux.argtypes = [ctypes.c_uint32, ctypes.c_uint32, ctypes.c_uint32,
                                  ctypes.c_uint32, U32, U32, I32]
    lib.mrs_ddm_demux.restype = None
    lib.mrs_nci_encode.argtypes = [ctypes.c_uint64]
    lib.mrs_nci_encode.restype = ctypes.c_uint32
    lib.mrs_nci_decode.argtypes = [ctypes.c_uint32]
    lib.mrs_nci_decode.restype = ctypes.c_uint64
    return lib


def unpack_words(words):
    words = np.asarray(words, np.uint32)
    return ((words & 0xFFFF).astype(np.int16).astype(float) +
            1j * (words >> 16).astype(np.int16).astype(float))


class Outcome:
    """What one detection gave in the model and in double precision"""

    def __init__(self, word, scalars, exact, common=None, rotation=None):
        result = ref.unpack(word)
        self.argmax = int(scalars[3])
        self.edge = result["edge"]
        self.frac = result["frac"]
        self.rejected = int(scalars[9])
        self.two = int(result["count"] == 2)
        self.decision = ((1, result["index"], result["index2"]) if self.two
                         else (0, result["index"], 0))
        self.exact = exact
        self.common = exact if common is None else common
        self.rotation = rotation


class Path:
    """Targets to elements of the column, the model and the double-precision DML"""

    kind = "direct"

    def __init__(self, lib, geom, channels=192, tau_noise=None):
        self.lib = lib
        self.geom = geom
        self.length = geom.length
        self.direction = np.array(tables.direction_words(geom), np.uint32)
        self.pair = np.array(tables.pair_words(geom), np.uint32)
        self.reference = ref.Reference(geom)
        if tau_noise is None:
            tau_noise = tables.tau_noise(geom.length, channels)
        values = tables.defaults()
        self.thresholds = {"tau1": values["dmle_tau1"], "tau_noise": tau_noise,
                           "tau2": values["dmle_tau2"]}
        self.cfg = ref.config(geom.length, tau_noise=tau_noise)

    def name(self):
        return f"{self.geom.name}, DMLE_TAU_NOISE {self.thresholds['tau_noise']}"

    def model(self, elem_i, elem_q, noise_word, ddm_exp=0):
        products = np.zeros(2 * ref.N_STEER, np.int64)
        scalars = np.zeros(len(ref.SCALAR_NAMES), np.int64)
        word = int(self.lib.mrs_dmle(self.cfg, self.direction, self.pair,
                                     np.ascontiguousarray(elem_i, np.int32),
                                     np.ascontiguousarray(elem_q, np.int32),
                                     noise_word, ddm_exp, 0, products, scalars))
        return word, products, scalars

    def noise_word(self, sigma2):
        return int(self.lib.mrs_nci_encode(int(sigma2 * 192 / 16)))

    def trials(self, targets, sigma2, rng):
        """(format, outcome) of every format of this path"""
        x = tables.elements(self.geom, targets, sigma2, rng)
        part_i, part_q = tables.quantize(x)
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        elem_i[ref.FIRST:ref.FIRST + self.length] = part_i
        elem_q[ref.FIRST:ref.FIRST + self.length] = part_q
        word = self.noise_word(sigma2)
        exact = self.reference.decide(part_i + 1j * part_q, float(self.lib.mrs_nci_decode(word)),
                                      self.thresholds)
        got, _, scalars = self.model(elem_i, elem_q, word)
        return [("20-bit", Outcome(got, scalars, exact))]


class SnapshotPath(Path):
    """16-bit snapshot of the scene's array, the column on receiver 0, calibrated by the
    model, in the 16-bit format and through the BFP blocks of the Doppler cube"""

    kind = "bfp"

    def __init__(self, lib, geom, slots=12, channels=192, tau_noise=None):
        super().__init__(lib, geom, channels, tau_noise)
        self.array = mrs_scene.Array(SCENE_ARRAY_SEED)
        self.slots = slots
        self.column = np.array(tables.channel_map_words(geom, slots))
        self.array.phase[self.column] = geom.phase
        self.channel_map = np.full(72, 255, np.uint32)
        self.channel_map[:64] = self.array.channel_map(slots)[:64]
        self.channel_map[ref.FIRST:ref.FIRST + self.length] = self.column
        self.calibration = np.array(self.array.calibration(), np.uint32)
        self.gain = unpack_words(self.calibration)[self.column] / 4096.0

    def response(self, targets, u_az):
        x = np.zeros(192, complex)
        for w, amplitude in targets:
            x += amplitude * self.array.response(u_az, w)
        return x

    def elements(self, words):
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        self.lib.mrs_snap_calibrate(self.channel_map, self.calibration, words, elem_i, elem_q)
        return elem_i, elem_q

    def through_bfp(self, words, groups):
        out = np.zeros(192, np.uint32)
        block = np.zeros(8, np.uint32)
        for group in range(groups):
            channels = words[16 * group:16 * group + 16]
            part_i = np.ascontiguousarray((channels & 0xFFFF).astype(np.int16))
            part_q = np.ascontiguousarray((channels >> 16).astype(np.int16))
            self.lib.mrs_bfp_encode(part_i, part_q, block)
            if self.lib.mrs_bfp_decode(block, part_i, part_q):
                raise RuntimeError("BFP format error on a block the model encoded")
            out[16 * group:16 * group + 16] = (part_i.astype(np.uint32) & 0xFFFF) | \
                ((part_q.astype(np.uint32) & 0xFFFF) << 16)
        return out

    def noise_word(self, sigma2):
        return int(self.lib.mrs_nci_encode(int(192 * sigma2)))

    def trials(self, targets, sigma2, rng):
        x = self.response(targets, rng.uniform(-0.8, 0.8))
        x += np.sqrt(sigma2 / 2) * (rng.standard_normal(192) + 1j * rng.standard_normal(192))
        words = mrs_scene.pack_words(x)
        word = self.noise_word(sigma2)
        noise = float(self.lib.mrs_nci_decode(word))

        # Score against double precision on the calibrated 16-bit snapshot
        elem_i, elem_q = self.elements(words)
        cut = slice(ref.FIRST, ref.FIRST + self.length)
        exact = self.reference.decide(elem_i[cut] + 1j * elem_q[cut].astype(float), noise,
                                      self.thresholds)
        out = []
        for name, snapshot in (("16-bit", words), ("BFP", self.through_bfp(words, self.slots))):
            elem_i, elem_q = self.elements(snapshot)
            got, _, scalars = self.model(elem_i, elem_q, word)

            # Score also against double precision on the snapshot the model was given
            common = self.reference.decide(elem_i[cut] + 1j * elem_q[cut].astype(float), noise,
                                           self.thresholds)
            out.append((name, Outcome(got, scalars, exact, common)))
        return out


class DdmPath(SnapshotPath):
    """Slot snapshot of a DDM frame through the model's demultiplexer, in the 16-bit
    format and through the BFP blocks"""

    kind = "ddm"

    def __init__(self, lib, geom, m=DDM_M, n_ddm=DDM_N):
        super().__init__(lib, geom, n_ddm, 16)
        self.m = m
        self.n_ddm = n_ddm
        self.weak = 0x0400

    def name(self):
        return f"{super().name()}, M = {self.m}, N_ddm = {self.n_ddm}"

    def noise_word(self, sigma2):
        return int(self.lib.mrs_nci_encode(int(16 * self.m * sigma2)))

    def snapshot(self, targets, doppler, u_az, sigma2, rng):
        nearest = int(np.floor(doppler + 0.5))
        folded = nearest % 128
        signed = folded if folded < 64 else folded - 128
        fold = (nearest - signed) // 128
        offset = doppler - nearest

        # Apply every transmitter's code after the slot correction of the Doppler stage
        slots = np.arange(self.m)
        codes = np.exp(2j * np.pi * np.outer(np.arange(self.n_ddm) + fold + offset / 128, slots)
                       / self.m)
        values = np.zeros((self.m, 16), complex)
        for w, amplitude in targets:
            response = self.array.response(u_az, w).reshape(12, 16)[:self.n_ddm]
            values += amplitude * (codes.T @ response)
        values += np.sqrt(sigma2 / 2) * (rng.standard_normal(values.shape) +
                                         1j * rng.standard_normal(values.shape))
        words = np.zeros(192, np.uint32)
        words[:16 * self.m] = mrs_scene.pack_words(values.ravel())
        return words, folded, fold % self.m

    def exact_elements(self, words):
        """Double-precision demultiplexer and calibration, not scaled by the exponent,
        and the rotation it picks"""
        slots = unpack_words(words[:16 * self.m]).reshape(self.m, 16)
        bands = np.fft.fft(slots, axis=0)
        power = np.sum(np.abs(bands) ** 2, axis=1)
        empty = [sum(power[(c + t) % self.m] for t in range(self.n_ddm, self.m))
                 for c in range(self.m)]
        rotation = int(np.argmin(empty))
        channels = np.zeros(192, complex)
        for t in range(self.n_ddm):
            channels[16 * t:16 * t + 16] = bands[(rotation + t) % self.m]
        return channels[self.column] * self.gain, rotation

    def trials(self, targets, sigma2, rng):
        words, folded, rotation = self.snapshot(targets, rng.uniform(-64 * self.m, 64 * self.m),
                                                rng.uniform(-0.8, 0.8), sigma2, rng)
        word = self.noise_word(sigma2)
        noise = float(self.lib.mrs_nci_decode(word))
        elements, exact_rotation = self.exact_elements(words)
        exact = self.reference.decide(elements, noise, self.thresholds)
        exact["rotation"] = exact_rotation
        exact["true_rotation"] = rotation
        out = []
        for name, snapshot in (("16-bit", words), ("BFP", self.through_bfp(words, self.m))):
            channels = np.zeros(192, np.uint32)
            info = np.zeros(4, np.int32)
            self.lib.mrs_ddm_demux(self.m, self.n_ddm, self.weak, folded, snapshot, channels,
                                   info)
            elem_i, elem_q = self.elements(channels)
            got, _, scalars = self.model(elem_i, elem_q, word, int(info[1]))
            common = self.reference.decide(self.exact_elements(snapshot)[0], noise,
                                           self.thresholds)
            out.append((name, Outcome(got, scalars, exact, common, int(info[0]))))
        return out


# Scenes

def single_scene(path, level, snr_db, rng, u=None):
    grid = tables.grid()
    if u is None:
        u = rng.uniform(grid[1], grid[-2])
    sigma2 = level * level / 10 ** (snr_db / 10)
    if path.kind == "ddm":
        sigma2 *= path.m
    return [(u, level * np.exp(1j * rng.uniform(0, 2 * np.pi)))], sigma2


def pair_scene(path, level, snr_db, rng):
    half = SEPARATION * tables.beamwidth(path.geom) / 2
    centre = rng.uniform(-0.8, 0.8)
    sigma2 = level * level / 10 ** (snr_db / 10)
    if path.kind == "ddm":
        sigma2 *= path.m
    return [(centre - half, level),
            (centre + half, level * np.exp(1j * rng.uniform(0, 2 * np.pi)))], sigma2


def levels_of(path):
    return {"direct": DIRECT_LEVELS, "bfp": SNAPSHOT_LEVELS, "ddm": DDM_LEVELS}[path.kind]


def within_one(got, expected):
    return got[0] == expected[0] and abs(got[1] - expected[1]) <= 1 and \
        abs(got[2] - expected[2]) <= 1


# Figures

def run_psnr(lib, rng):
    geom = tables.dmle_geometry("uniform8")
    path = Path(lib, geom)
    print(f"dmle-psnr: {PSNR_ROWS} full-scale random columns of {geom.name}, scalar products "
          "of the model against double precision", flush=True)
    full = ref.K_GAIN * 2.0 ** 19
    error = 0.0
    for n in range(PSNR_ROWS):
        parts = rng.integers(-(1 << 19), 1 << 19, (2, 72)).astype(np.int32)
        _, products, scalars = path.model(parts[0], parts[1], 0)
        got = (products[0::2] + 1j * products[1::2]) * 2.0 ** (-int(scalars[0]))
        cut = slice(ref.FIRST, ref.FIRST + geom.length)
        expected = ref.K_GAIN / 8 * path.reference.products(parts[0, cut] + 1j * parts[1, cut])
        error += float(np.sum(np.abs(got - expected) ** 2))
        if (n + 1) % 100 == 0:
            print(f"dmle-psnr: {n + 1} columns", flush=True)
    psnr = 10 * np.log10(full * full / (error / (PSNR_ROWS * ref.N_STEER)))
    print(f"dmle-psnr: L = 8, PSNR {psnr:.2f} dB (target 90)")
    return 0 if psnr >= 90.0 else 1


def run_single(paths, rng, label):
    failed = False
    for path in paths:
        print(f"{label}: {path.name()}, single targets at 10 dB per channel, argmax of the "
              "model against double precision", flush=True)
        total = {}
        count = 0
        for level in levels_of(path):
            tally = {}
            for _ in range(SINGLE_TRIALS):
                for name, outcome in path.trials(*single_scene(path, level, 10, rng), rng):
                    entry = tally.setdefault(name, [0, 0, 0, 0])
                    entry[0] += outcome.argmax == outcome.exact["single"]
                    entry[1] += abs(outcome.argmax - outcome.exact["single"]) > 1
                    entry[2] += outcome.two
                    entry[3] += outcome.exact["decision"][0]
            count += SINGLE_TRIALS
            text = ", ".join(f"{name} {100.0 * v[0] / SINGLE_TRIALS:.1f}% equal, {v[1]} beyond "
                             "one index" for name, v in tally.items())
            print(f"{label}: level {level:>6d} LSB, {SINGLE_TRIALS} targets, {text}", flush=True)
            for name, v in tally.items():
                total[name] = [a + b for a, b in zip(total.get(name, [0] * 4), v)]
        for name, (equal, far, two, exact_two) in total.items():
            rate = 100.0 * equal / count
            print(f"{label}: {path.geom.name}, {name} format, {count} targets, argmax equal "
                  f"{rate:.2f}% (target 99), beyond one index {far} (target 0), two targets "
                  f"decided {two} (double precision {exact_two})")
            failed |= rate < 99.0 or far > 0

        # Keep the edge targets within |u| < 1. The grid spans a whole period of u on a
        # column of integer heights, so a target further out aliases into the grid.
        if path.kind == "direct":
            flagged = 0
            grid = tables.grid()
            for n in range(2 * EDGE_TRIALS):
                beyond = rng.uniform(0.1, 0.45) / 32
                u = grid[0] - beyond if n % 2 else grid[-1] + beyond
                scene = single_scene(path, 2.0 ** 14, 30, rng, u)
                outcome = path.trials(*scene, rng)[0][1]
                flagged += (outcome.edge == 1 and outcome.frac == 0 and outcome.two == 0 and
                            outcome.argmax in (0, ref.N_STEER - 1))
            print(f"{label}: {path.geom.name}, {2 * EDGE_TRIALS} targets 0.1 to 0.45 grid steps "
                  f"beyond either end at 30 dB, edge flag with one target {flagged} (target "
                  f"{2 * EDGE_TRIALS})")
            failed |= flagged != 2 * EDGE_TRIALS
    return 1 if failed else 0


def run_pair(paths, rng, trials, label):
    failed = False
    for path in paths:
        print(f"{label}: {path.name()}, {trials} equal-power pairs {SEPARATION} beamwidths apart "
              "at 20 dB per channel, uniform relative phase", flush=True)
        low, high = PAIR_LOG2_LEVELS[path.kind]
        match = {}
        near = {}
        two = {}
        common = {}
        rotation_missed = {}
        rotation_apart = {}
        exact_two = 0
        exact_rotation_wrong = 0
        for trial in range(trials):
            scene = pair_scene(path, 2.0 ** rng.uniform(low, high), 20, rng)
            for name, outcome in path.trials(*scene, rng):
                equal = outcome.decision == outcome.exact["decision"]
                match[name] = match.get(name, 0) + equal
                near[name] = near.get(name, 0) + within_one(outcome.decision,
                                                            outcome.exact["decision"])
                two[name] = two.get(name, 0) + outcome.two
                common[name] = common.get(name, 0) + \
                    (outcome.decision == outcome.common["decision"])
                if path.kind == "ddm" and not equal:
                    rotation_missed[name] = rotation_missed.get(name, 0) + \
                        (outcome.rotation != outcome.exact["true_rotation"])
                    rotation_apart[name] = rotation_apart.get(name, 0) + \
                        (outcome.rotation != outcome.exact["rotation"])
            exact_two += outcome.exact["decision"][0]
            if path.kind == "ddm":
                exact_rotation_wrong += outcome.exact["rotation"] != outcome.exact["true_rotation"]
            if (trial + 1) % 500 == 0:
                text = ", ".join(f"{v} {name}" for name, v in match.items())
                print(f"{label}: {trial + 1} trials, decisions equal {text}", flush=True)
        print(f"{label}: {path.geom.name}, double precision decides two in "
              f"{100.0 * exact_two / trials:.2f}%")
        for name in match:
            rate = 100.0 * match[name] / trials
            print(f"{label}: {path.geom.name}, {name} format, model decides two in "
                  f"{100.0 * two[name] / trials:.2f}%, decision and both indices equal in "
                  f"{rate:.2f}% (target 98), both indices within one step in "
                  f"{100.0 * near[name] / trials:.2f}%")
            failed |= rate < 98.0

            # Report the diagnostic figures next to the official one
            mismatches = trials - match[name]
            close = near[name] - match[name]
            text = (f"{label}: {path.geom.name}, {name} format, diagnostic: decisions equal to "
                    f"double precision on the snapshot the model was given in "
                    f"{100.0 * common[name] / trials:.2f}%, {mismatches} mismatches of which "
                    f"{close} within one step")
            if path.kind == "ddm":
                text += (f", {rotation_missed.get(name, 0)} with a wrong rotation q0 in the "
                         f"model, {rotation_apart.get(name, 0)} with a q0 other than that of "
                         f"double precision, which picks a wrong one in {exact_rotation_wrong} "
                         "trials")
            print(text)
    return 1 if failed else 0


def run_thresholds(lib, rng, trials):
    """Residual statistics behind the defaults, on the direct path of both columns"""
    failed = False
    for geom in (tables.dmle_geometry("uniform8"), tables.dmle_geometry("column6")):
        path = Path(lib, geom)
        print(f"dmle-thresholds: {path.name()}", flush=True)

        # Single targets at 10 dB
        outcomes = []
        for level in DIRECT_LEVELS:
            for _ in range(SINGLE_TRIALS):
                outcomes += [o for _, o in path.trials(*single_scene(path, level, 10, rng), rng)]
        rejected = sum(o.rejected for o in outcomes)
        two = sum(o.two for o in outcomes)
        exact_rejected = sum(o.exact["rejected"] for o in outcomes)
        exact_two = sum(o.exact["decision"][0] for o in outcomes)
        print(f"dmle-thresholds: {len(outcomes)} single targets at 10 dB, fit rejected "
              f"{rejected} (double precision {exact_rejected}), two targets decided {two} "
              f"(double precision {exact_two}), target at most 1%")
        failed |= max(two, exact_two) > 0.01 * len(outcomes)

        # Strong single targets swept over one grid step
        grid = tables.grid()
        strong = []
        for snr in (30, 40, None):
            for base in (12, 31, 50):
                for step in range(11):
                    u = grid[base] + step / 10 / 32
                    sigma2 = 0 if snr is None else 2.0 ** 30 / 10 ** (snr / 10)
                    targets = [(u, 2.0 ** 15 * np.exp(1j * 0.7 * step))]
                    strong += [o for _, o in path.trials(targets, sigma2, rng)]
        worst = max(o.exact["fraction"] for o in strong)
        strong_two = sum(o.two for o in strong)
        print(f"dmle-thresholds: {len(strong)} single targets at 30 dB, 40 dB and noiseless "
              f"swept over a grid step, largest (E - P1) / E {100 * worst:.3f}% (DMLE_TAU1 "
              f"{100 * 1311 / 65536:.2f}%), two targets decided {strong_two} (target 0)")
        failed |= strong_two > 0

        # Single targets at 15 and 20 dB that pass both residual terms
        middle = []
        for snr in (15, 20):
            for level in DIRECT_LEVELS[3:]:
                for _ in range(SINGLE_TRIALS):
                    middle += [o for _, o in path.trials(*single_scene(path, level, snr, rng),
                                                         rng)]
        passed = [o for o in middle if o.exact["rejected"]]
        ratio = max((o.exact["ratio"] for o in passed), default=0.0)
        print(f"dmle-thresholds: {len(middle)} single targets at 15 and 20 dB, {len(passed)} "
              f"pass both terms in double precision, largest (E - P1) / (E - C2) {ratio:.2f} "
              f"(DMLE_TAU2 4.0), two targets decided {sum(o.two for o in middle)}")

        # Pairs at 20 dB
        pairs = []
        for _ in range(trials):
            scene = pair_scene(path, 2.0 ** rng.uniform(*PAIR_LOG2_LEVELS["direct"]), 20, rng)
            pairs += [o for _, o in path.trials(*scene, rng)]
        fractions = np.array([o.exact["fraction"] for o in pairs])
        ratios = np.array([o.exact["ratio"] for o in pairs])
        pair_two = sum(o.two for o in pairs)
        exact_pair_two = sum(o.exact["decision"][0] for o in pairs)
        print(f"dmle-thresholds: {len(pairs)} pairs at 20 dB, (E - P1) / E smallest "
              f"{100 * fractions.min():.2f}%, 1st percentile "
              f"{100 * np.percentile(fractions, 1):.2f}%, (E - P1) / (E - C2) smallest "
              f"{ratios.min():.2f}, 1st percentile {np.percentile(ratios, 1):.2f}")
        print(f"dmle-thresholds: pairs at 20 dB decide two in {100.0 * pair_two / len(pairs):.2f}% "
              f"(double precision {100.0 * exact_pair_two / len(pairs):.2f}%), target 95%")
        failed |= min(pair_two, exact_pair_two) < 0.95 * len(pairs)
        print_alternatives(geom, outcomes, pairs)
    return 1 if failed else 0


def decides_two(exact, tau1, tau_noise, tau2):
    residual = exact["residual"]
    return (not exact["edge"] and residual > tau1 / 65536 * exact["energy"] and
            residual > tau_noise * exact["noise_unit"] and
            residual > tau2 / 4096 * exact["second"])


def print_alternatives(geom, singles, pairs):
    """Double-precision decisions of the same scenes at other noise multiples and
    DMLE_TAU2 values"""
    for multiple in (1.5, 2.0, 3.0):
        tau_noise = tables.tau_noise(geom.length, 192, multiple)
        for tau2 in (16384, 20480, 24576):
            single_two = sum(decides_two(o.exact, 1311, tau_noise, tau2) for o in singles)
            pair_two = sum(decides_two(o.exact, 1311, tau_noise, tau2) for o in pairs)
            print(f"dmle-thresholds: {geom.name}, DMLE_TAU_NOISE {tau_noise} ({multiple} times "
                  f"the noise residual), DMLE_TAU2 {tau2}: singles at 10 dB decide two in "
                  f"{single_two} of {len(singles)}, pairs at 20 dB in "
                  f"{100.0 * pair_two / len(pairs):.2f}%")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("figure", choices=["psnr", "single", "pair", "single-bfp", "pair-bfp",
                                           "single-ddm", "pair-ddm", "thresholds"])
    parser.add_argument("library", help="shared library of the model")
    parser.add_argument("--trials", type=int, default=2000, help="pair trials")
    parser.add_argument("--seed", type=int, default=0)
    args = parser.parse_args()
    lib = load(args.library)
    cases = tables.load_cases()
    kind = args.figure.split("-")[0]
    seed = args.seed or cases[f"{kind}_seed"]
    rng = np.random.default_rng(seed)
    label = f"dmle-{args.figure}"
    started = time.time()

    columns = [tables.dmle_geometry("uniform8"), tables.dmle_geometry("column6")]
    if args.figure == "psnr":
        result = run_psnr(lib, rng)
    elif args.figure == "thresholds":
        result = run_thresholds(lib, rng, args.trials)
    else:
        if args.figure.endswith("bfp"):
            paths = [SnapshotPath(lib, geom) for geom in columns]
        elif args.figure.endswith("ddm"):
            paths = [DdmPath(lib, columns[1])]
        else:
            paths = [Path(lib, geom) for geom in columns]
        if kind == "single":
            result = run_single(paths, rng, label)
        else:
            result = run_pair(paths, rng, args.trials, label)
    print(f"{label}: seed {seed}, {'passed' if result == 0 else 'FAIL below target'} "
          f"({time.time() - started:.0f} s)")
    return result


if __name__ == "__main__":
    sys.exit(main())
