#!/usr/bin/env python3
"""Velocity disambiguation figures from the model"""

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
import mrs_vel_scene  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases", "vel.json")

U32 = np.ctypeslib.ndpointer(np.uint32, flags="C")
I32 = np.ctypeslib.ndpointer(np.int32, flags="C")
I64 = np.ctypeslib.ndpointer(np.int64, flags="C")
U16 = np.ctypeslib.ndpointer(np.uint16, flags="C")
U64 = np.ctypeslib.ndpointer(np.uint64, flags="C")
PTR = ctypes.c_void_p

# Frame and disambiguation settings
N_TX = 12
N_LOOP = 128
K_MAX = 15
RATIO = 0.9
MIGRATION = 0.004
DUTY = 0.1
CFAR_CTRL = 0x12084110
CFAR_SCALE = 0x0300
DOPPLER_SHIFT = 0x3F

# Rows of the trial window around the detection's range bin: the CFAR window in the
# current frame, and every row a hypothesis or its dilation can reach in the previous
PREVIOUS_HALF = 11
CURRENT_HALF = 5
SPAN = 1983.0
LEVELS = (6.0, 10.0)
SEPARATION = 0.7 * dml_model.BEAMWIDTH * 144.0

FIGURES = {
    "wrap": "single targets, k equal to the true wrap count",
    "wrap-bfp": "single targets through the BFP encode and decode, k equal to the true one",
    "strong": "a target 10 dB stronger in the same range bin, wrong resolved k",
    "dml-single": "DML1 argmax of targets beyond the span against double precision",
    "dml-pair": "two-target decisions of pairs beyond the span against double precision",
}


def load(path):
    lib = ctypes.CDLL(path)
    for name in ("mrs_vel_dilate", "mrs_vel_test", "mrs_vel_rotate"):
        if not hasattr(lib, name):
            raise SystemExit(f"vel-accuracy: {path} has no {name}")
    u32, c_int = ctypes.c_uint32, ctypes.c_int
    lib.mrs_doppler_fft.argtypes = [PTR, PTR, u32, PTR, PTR]
    lib.mrs_doppler_fft.restype = u32
    lib.mrs_nci_cell.argtypes = [PTR, u32]
    lib.mrs_nci_cell.restype = u32
    lib.mrs_bfp_encode.argtypes = [PTR, PTR, PTR]
    lib.mrs_bfp_decode.argtypes = [PTR, PTR, PTR]
    lib.mrs_bfp_decode.restype = ctypes.c_int
    lib.mrs_cfar.argtypes = [U32, U16, U64, U32, U32]
    lib.mrs_cfar.restype = u32
    lib.mrs_vel_dilate.argtypes = [U16, c_int, U16]
    lib.mrs_vel_test.argtypes = [U16, c_int, c_int, c_int, u32, u32, u32, u32, u32, c_int,
                                 c_int, u32, u32]
    lib.mrs_vel_test.restype = u32
    lib.mrs_vel_rotate.argtypes = [c_int, u32, ctypes.c_int16, ctypes.c_int16,
                                   ctypes.POINTER(ctypes.c_int16), ctypes.POINTER(ctypes.c_int16)]
    lib.mrs_snap_calibrate.argtypes = [U32, U32, U32, I32, I32]
    lib.mrs_dml1.argtypes = [U32, U32, I32, I32, u32, u32, u32, I64, I64]
    lib.mrs_dml1.restype = ctypes.c_uint64
    lib.mrs_dml2.argtypes = [U32, U32, I64, I64]
    lib.mrs_dml2.restype = ctypes.c_uint64
    lib.mrs_nci_decode.argtypes = [ctypes.c_uint64]
    lib.mrs_nci_decode.restype = ctypes.c_uint64
    return lib


def unpack(words):
    words = np.asarray(words, np.uint32)
    return ((words & 0xFFFF).astype(np.int16).astype(float) +
            1j * (words >> 16).astype(np.int16).astype(float))


def split(words):
    words = np.asarray(words, np.uint32)
    return (words & 0xFFFF).astype(np.int16), (words >> 16).astype(np.int16)


def join(i, q):
    return (np.asarray(i, np.int64) & 0xFFFF | (np.asarray(q, np.int64) & 0xFFFF) << 16) \
        .astype(np.uint32)


# Trials start at the range cube, which the scene gives in double precision for the rows
# that a trial reads. Everything after the rounding to 16 bits (or the BFP blocks) is the
# model: Doppler FFT, NCI, CFAR over the window, dilation, hypothesis test, rotation,
# calibration and DML. Rows outside the window cannot change a result, because no
# hypothesis reaches them.
LEVEL = ("range cube in double precision for the rows a trial reads, then the model's "
         "Doppler FFT, NCI, CFAR, dilation, hypothesis test, rotation, calibration and DML")


class Chain:
    """Range cube to detection, wrap count and angle, in the model and in double precision"""

    def __init__(self, lib, cases, bfp=False):
        self.lib = lib
        self.bfp = bfp
        self.array = mrs_scene.Array(cases["array_seed"])
        self.timing = mrs_vel_scene.Interleave(n_tx=N_TX, ratio=RATIO, migration=MIGRATION,
                                               duty=DUTY, n_loop=N_LOOP)
        self.registers = self.timing.registers(k_max=K_MAX)
        spec = {"n_tx": N_TX, "n_loop": N_LOOP}
        small = mrs_scene.small_tables(self.array, spec)
        self.window = np.array(small[1], np.uint32)
        self.channel_map = np.array(small[3], np.uint32)
        self.calibration = np.array(small[4], np.uint32)
        steering = self.array.steering()
        tables = mrs_dml_tables.build(steering)
        self.direction = np.array(tables[5], np.uint32)
        self.pair = np.array(tables[6], np.uint32)
        self.reference = dml_model.Reference(steering)
        defaults = mrs_dml_tables.defaults()
        self.thresholds = {"tau1": defaults["dml_tau1"], "tau_n": defaults["dml_tau_noise"],
                           "tau2": defaults["dml_tau2"]}
        self.cfg = np.zeros(32, np.uint32)
        self.cfg[0:4] = (N_TX, N_LOOP, 256, 2 * CURRENT_HALF + 1)
        self.cfg[6] = DOPPLER_SHIFT
        self.cfg[8:14] = (CFAR_CTRL, CFAR_SCALE, defaults["dml_tau1"],
                          defaults["dml_tau_noise"], defaults["dml_tau2"], 2048)

        # Float calibration of the azimuth row, and the slot of every row element
        coefficients = unpack(self.calibration)
        self.row_channel = self.channel_map[:64].astype(np.int64)
        self.row_gain = coefficients[self.row_channel] / 4096.0
        self.row_slot = self.row_channel // 16

        # Noise per range-cube sample for a given per-channel SNR at the Doppler cell
        w = self.window[:N_LOOP] / 65536.0
        self.snr_factor = np.sum(w) ** 2 / np.sum(w * w)

    # Scene

    def sigma(self, level, snr_db):
        return level * np.sqrt(self.snr_factor / 10 ** (snr_db / 10))

    def place(self, item, frame, range_bin):
        """Target moved so that it sits its own range offset from range_bin in the middle
        of frame"""
        placed = dict(item)
        placed["range"] = range_bin + item["range"] - self.timing.migration * \
            item["velocity"] * (frame + self.timing.duty * 0.5)
        return placed

    def cube(self, frame, targets, rows, sigma, rng):
        """Range-cube words (rows, channels, loops), through the BFP blocks when asked"""
        values = mrs_vel_scene.range_cube(self.array, self.timing, frame, targets, rows, rng,
                                          sigma)
        words = mrs_vel_scene.pack_words(values)
        if self.bfp:
            words = self.through_bfp(words.reshape(len(rows), N_LOOP, N_TX, 16))
        return np.ascontiguousarray(words.reshape(len(rows), N_LOOP, 16 * N_TX)
                                    .transpose(0, 2, 1))

    def through_bfp(self, words):
        """Blocks of 16 receivers of one slot, encoded and decoded by the model"""
        blocks = words.reshape(-1, 16)
        i, q = (np.ascontiguousarray(part) for part in split(blocks))
        packed = np.zeros(8, np.uint32)
        encode, decode = self.lib.mrs_bfp_encode, self.lib.mrs_bfp_decode
        step = 32
        pi, pq, pb = i.ctypes.data, q.ctypes.data, packed.ctypes.data
        for n in range(len(blocks)):
            encode(pi + step * n, pq + step * n, pb)
            decode(pb, pi + step * n, pq + step * n)
        return join(i, q).reshape(words.shape)

    # Model

    def doppler(self, columns):
        """Doppler outputs (rows, 128, channels) of the model from (rows, channels, loops)"""
        rows = columns.shape[0]
        columns = np.ascontiguousarray(columns, np.uint32)
        out = np.zeros((rows, 16 * N_TX, 128), np.uint32)
        phase = self.timing.phase_words(0)
        fft = self.lib.mrs_doppler_fft
        pc, pw = self.cfg.ctypes.data, self.window.ctypes.data
        pi, po = columns.ctypes.data, out.ctypes.data
        for n in range(rows * 16 * N_TX):
            fft(pc, pw, phase[(n % (16 * N_TX)) // 16], pi + 512 * n, po + 512 * n)
        return np.ascontiguousarray(out.transpose(0, 2, 1))

    def nci(self, y):
        rows = y.shape[0]
        cell = self.lib.mrs_nci_cell
        base = y.ctypes.data
        stride = 4 * 16 * N_TX
        values = [cell(base + stride * n, 16 * N_TX) for n in range(rows * 128)]
        return np.array(values, np.uint16).reshape(rows, 128)

    def detections(self, current):
        """List of the model's CFAR over the current window: (row, bin, noise, entry)"""
        nci = np.zeros((256, 128), np.uint16)
        nci[:current.shape[0]] = current
        listing = np.zeros(4096, np.uint64)
        counts = np.zeros(2, np.uint32)
        length = self.lib.mrs_cfar(self.cfg, nci.ravel(), listing, counts[0:1], counts[1:2])
        result = []
        for det in listing[:length]:
            det = int(det)
            r, d = (det >> 32) & 0xFF, (det >> 25) & 0x7F
            result.append((r, d, det & 0xFFFF, int(nci[r, d])))
        return result

    def kept(self, previous):
        nci = np.zeros((256, 128), np.uint16)
        nci[:previous.shape[0]] = previous
        out = np.zeros(256 * 128, np.uint16)
        self.lib.mrs_vel_dilate(nci.ravel(), previous.shape[0], out)
        return out

    def test(self, kept, rows, frame, row, doppler, noise, entry):
        """(k, resolved, weak) of the model"""
        parity = "odd" if frame & 1 else "even"
        word = int(self.lib.mrs_vel_test(kept, rows, 1, K_MAX,
                                         self.registers["vel_rho_" + parity],
                                         self.registers["vel_mu_" + parity],
                                         self.registers["vel_cand"], self.registers["vel_gain"],
                                         self.registers["vel_weak"], row, doppler, noise, entry))
        k = word & 0x1F
        return (k - 32 if k & 0x10 else k), (word >> 6) & 1, (word >> 5) & 1

    def rotate(self, words, k):
        phase = self.timing.phase_words(0)
        i, q = split(words)
        y_i, y_q = ctypes.c_int16(), ctypes.c_int16()
        out = np.zeros(len(words), np.uint32)
        for v in range(len(words)):
            self.lib.mrs_vel_rotate(k, phase[v >> 4], int(i[v]), int(q[v]), ctypes.byref(y_i),
                                    ctypes.byref(y_q))
            out[v] = (y_i.value & 0xFFFF) | ((y_q.value & 0xFFFF) << 16)
        return out

    def dml(self, words, noise):
        """(two, index, index2) and the DML1 argmax of the model"""
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        self.lib.mrs_snap_calibrate(self.channel_map, self.calibration,
                                    np.ascontiguousarray(words, np.uint32), elem_i, elem_q)
        products = np.zeros(512, np.int64)
        scalars = np.zeros(4, np.int64)
        dml1 = int(self.lib.mrs_dml1(self.cfg, self.direction, elem_i[:64].copy(),
                                     elem_q[:64].copy(), noise, 0, 0, products, scalars))
        index = (dml1 >> 11) & 0xFF
        if (dml1 >> 1) & 1:
            dml2 = int(self.lib.mrs_dml2(self.cfg, self.pair, products, scalars))
            if (dml2 >> 16) & 1:
                return (1, (dml2 >> 8) & 0xFF, dml2 & 0xFF), index
        return (0, index, 0), index

    def exact(self, words, k, noise):
        """Double-precision argmax and decision on the snapshot compensated for the true
        wrap count"""
        fraction = self.timing.slot_fraction[0]
        x = unpack(words)[self.row_channel] * self.row_gain * \
            np.exp(-2j * np.pi * k * fraction * self.row_slot)
        single = self.reference.single(x)[0]
        noise_value = float(self.lib.mrs_nci_decode(noise))
        return single, tuple(int(v) for v in
                             self.reference.decide(x, noise_value, self.thresholds)[:3])

    # Trial

    def trial(self, targets, frame, range_bin, snr_db, level, rng):
        """Detections of the current frame near the targets, each with the model's wrap
        count result, the true wrap count of its bin and its snapshot"""
        centre = int(np.floor(range_bin + 0.5))
        previous_rows = np.arange(centre - PREVIOUS_HALF, centre + PREVIOUS_HALF + 1)
        current_rows = np.arange(centre - CURRENT_HALF, centre + CURRENT_HALF + 1)
        sigma = self.sigma(level, snr_db)
        placed = [self.place(item, frame, range_bin) for item in targets]

        previous = self.nci(self.doppler(self.cube(frame - 1, placed, previous_rows, sigma, rng)))
        current_y = self.doppler(self.cube(frame, placed, current_rows, sigma, rng))
        current = self.nci(current_y)
        kept = self.kept(previous)
        listing = self.detections(current)

        # Give every detection to its nearest target, the stronger one on a tie
        truths = [mrs_vel_scene.truth(self.timing, frame, item) for item in placed]
        owner = {}
        for r, d, noise, entry in listing:
            for n, (item, truth) in enumerate(zip(placed, truths)):
                distance = abs(r - CURRENT_HALF - (truth["range"] - centre)) + \
                    abs((d - truth["doppler_full"] + 64) % 128 - 64)
                key = (distance, -item["amp"])
                if distance <= 2.5 and ((r, d) not in owner or key < owner[(r, d)][0]):
                    owner[(r, d)] = (key, n, noise, entry)

        found = []
        for n, truth in enumerate(truths):
            mine = [(key, r, d, noise, entry) for (r, d), (key, index, noise, entry)
                    in owner.items() if index == n]
            if not mine:
                found.append(None)
                continue
            _, r, d, noise, entry = min(mine)
            d_s = d if d < 64 else d - 128
            k_true = int(np.floor((truth["doppler_full"] - d_s) / 128 + 0.5))
            row = r + PREVIOUS_HALF - CURRENT_HALF
            result = self.test(kept, len(previous_rows), frame, row, d, noise, entry)
            found.append({"k": result[0], "resolved": result[1], "weak": result[2],
                          "k_true": k_true, "noise": noise,
                          "snapshot": current_y[r, d].copy()})
        return found

    def frame_number(self, rng):
        return int(rng.integers(2, 4))

    def level(self, rng):
        return 2.0 ** rng.uniform(*LEVELS)


def beyond_span(rng, frame, timing):
    """Velocity whose unwrapped index in frame has a wrap count other than zero"""
    while True:
        big_d = rng.uniform(-SPAN, SPAN)
        if abs(big_d) >= 64.5:
            return big_d * timing.periods[0] / timing.period(frame)


def state_rule(chain, label):
    rows = chain.timing.margins(K_MAX)
    closest = {}
    for parity, n, alias, offset in rows:
        if alias < 3:
            closest.setdefault(parity, []).append((n, alias, offset))
    registers = chain.registers
    print(f"{label}: N_tx {N_TX}, N_l {N_LOOP}, K {K_MAX}, loop period ratio {RATIO}, range "
          f"migration {MIGRATION} bins per even-frame Doppler bin, {DUTY:.0%} of the frame "
          "interval inside a frame")
    print(f"{label}: rho even {registers['vel_rho_even']:#06x}, odd "
          f"{registers['vel_rho_odd']:#06x}; mu even {registers['vel_mu_even']:#06x}, odd "
          f"{registers['vel_mu_odd']:#06x}; VEL_CAND {registers['vel_cand']:#06x}, VEL_GAIN "
          f"{registers['vel_gain']:#06x}, VEL_WEAK {registers['vel_weak']:#06x}, CFAR_SCALE "
          f"{CFAR_SCALE:#06x}")
    for parity in (0, 1):
        text = ", ".join(f"n = {n}: a {alias:.1f}, b {offset:.1f}"
                         for n, alias, offset in closest.get(parity, []))
        print(f"{label}: rule, {'odd' if parity else 'even'} pair: every n from 1 to {2 * K_MAX} "
              f"has a(n) or b(n) of 3 bins or more; a(n) below 3 at {text or 'no n'}")
    if not chain.timing.keeps_rule(K_MAX):
        raise SystemExit(f"{label}: the settings break the rule")


# Figures

def run_wrap(chain, rng, trials, label):
    print(f"{label}: {trials} single targets at 10 dB per channel, velocities uniform over "
          f"-{SPAN:.0f} to {SPAN:.0f} bins, range-cube level 2^{LEVELS[0]:.0f} to "
          f"2^{LEVELS[1]:.0f}, {'BFP' if chain.bfp else '16-bit'} range cube", flush=True)
    state_rule(chain, label)
    tally = {"missed": 0, "equal": 0, "wrong": 0, "unresolved": 0, "weak": 0, "field": 0}
    for trial in range(trials):
        frame = chain.frame_number(rng)
        velocity = rng.uniform(-SPAN, SPAN) * chain.timing.periods[0] / chain.timing.period(frame)
        item = mrs_vel_scene.target(0, velocity, rng.uniform(24, 231), 0.0, 1.0,
                                    rng.uniform(0, 2 * np.pi))
        level = chain.level(rng)
        item["amp"] = level
        found = chain.trial([item], frame, rng.uniform(20, 236), 10.0, level, rng)[0]
        if found is None:
            tally["missed"] += 1
        else:
            right = found["k"] == found["k_true"]
            tally["equal"] += found["resolved"] and right
            tally["wrong"] += found["resolved"] and not right
            tally["unresolved"] += not found["resolved"]
            tally["weak"] += found["weak"]
            tally["field"] += right
        if (trial + 1) % 250 == 0:
            print(f"{label}: {trial + 1} trials, {tally['equal']} resolved with the true k",
                  flush=True)
    rate = 100.0 * tally["equal"] / trials
    print(f"{label}: missed detections {tally['missed']}, unresolved "
          f"{100.0 * tally['unresolved'] / trials:.2f}%, weak {100.0 * tally['weak'] / trials:.2f}%, "
          f"wrong resolved k {tally['wrong']}, k field equal (unresolved as 0) "
          f"{100.0 * tally['field'] / trials:.2f}%")
    print(f"{label}: resolved with k equal to the true wrap count in {rate:.2f}% of {trials} "
          "(target 99)")
    return 0 if rate >= 99.0 else 1


def run_strong(chain, rng, trials, label):
    print(f"{label}: {trials} targets at 10 dB per channel with a second target 10 dB "
          "stronger in the same range bin at an independent velocity, 16-bit range cube",
          flush=True)
    state_rule(chain, label)
    tally = {"missed": 0, "equal": 0, "wrong": 0, "unresolved": 0, "weak": 0}
    strong = {"missed": 0, "equal": 0, "wrong": 0}
    for trial in range(trials):
        frame = chain.frame_number(rng)
        pair = mrs_vel_scene.same_bin_pair(rng, 0, SPAN, 10.0, (24, 231))
        level = chain.level(rng)
        for item in pair:
            item["velocity"] *= chain.timing.periods[0] / chain.timing.period(frame)
            item["amp"] *= level
        range_bin = np.floor(rng.uniform(20, 236)) + rng.uniform(0, 1, 2)
        pair[1]["range"] = range_bin[1] - range_bin[0]
        found = chain.trial(pair, frame, range_bin[0], 10.0, level, rng)
        for result, counts in zip(found, (tally, strong)):
            if result is None:
                counts["missed"] += 1
                continue
            right = result["k"] == result["k_true"]
            counts["equal"] += result["resolved"] and right
            counts["wrong"] += result["resolved"] and not right
            if counts is tally:
                tally["unresolved"] += not result["resolved"]
                tally["weak"] += result["weak"]
        if (trial + 1) % 250 == 0:
            print(f"{label}: {trial + 1} trials, {tally['wrong']} wrong resolved k", flush=True)
    rate = 100.0 * tally["wrong"] / trials
    print(f"{label}: weaker target: missed {tally['missed']}, resolved right "
          f"{100.0 * tally['equal'] / trials:.2f}%, unresolved "
          f"{100.0 * tally['unresolved'] / trials:.2f}%, weak {100.0 * tally['weak'] / trials:.2f}%")
    print(f"{label}: stronger target: missed {strong['missed']}, resolved right "
          f"{100.0 * strong['equal'] / trials:.2f}%, wrong resolved k {strong['wrong']}")
    print(f"{label}: weaker target resolved with a wrong k in {rate:.2f}% of {trials} "
          "(target at most 1)")
    return 0 if rate <= 1.0 else 1


def run_dml(chain, rng, trials, label, pair):
    snr_db = 20.0 if pair else 10.0
    kind = "equal-power coherent pairs 0.7 beamwidths apart" if pair else "single targets"
    print(f"{label}: {trials} {kind} at {snr_db:.0f} dB per channel beyond the unambiguous "
          "span (true k not zero), model with the feature on and off against double-precision "
          "DML on the snapshot compensated for the true k", flush=True)
    state_rule(chain, label)
    names = ("on", "off")
    equal = {name: 0 for name in names}
    far = {name: 0 for name in names}
    two = {name: 0 for name in names}
    exact_two = 0
    tally = {"missed": 0, "resolved": 0, "wrong": 0}
    for trial in range(trials):
        frame = chain.frame_number(rng)
        velocity = beyond_span(rng, frame, chain.timing)
        level = chain.level(rng) / (2 if pair else 1)
        if pair:
            centre = rng.uniform(24 + SEPARATION / 2, 231 - SEPARATION / 2)
            phase = rng.uniform(0, 2 * np.pi)
            targets = [mrs_vel_scene.target(0, velocity, centre - SEPARATION / 2, 0.0, level, 0.0),
                       mrs_vel_scene.target(0, velocity, centre + SEPARATION / 2, 0.0, level, phase)]
        else:
            targets = [mrs_vel_scene.target(0, velocity, rng.uniform(24, 231), 0.0, level,
                                            rng.uniform(0, 2 * np.pi))]
        found = chain.trial(targets, frame, rng.uniform(20, 236), snr_db, level, rng)[0]
        if found is None:
            tally["missed"] += 1
            continue
        tally["resolved"] += found["resolved"]
        tally["wrong"] += found["resolved"] and found["k"] != found["k_true"]
        words = found["snapshot"]
        single, decision = chain.exact(words, found["k_true"], found["noise"])
        exact_two += decision[0]
        rotated = chain.rotate(words, found["k"]) if found["resolved"] and found["k"] else words
        for name, snapshot in (("on", rotated), ("off", words)):
            got, index = chain.dml(snapshot, found["noise"])
            if pair:
                equal[name] += got == decision
                two[name] += got[0]
            else:
                equal[name] += index == single
                far[name] += abs(index - single) > 1
        if (trial + 1) % 250 == 0:
            print(f"{label}: {trial + 1} trials, {equal['on']} equal with the feature on, "
                  f"{equal['off']} off", flush=True)

    print(f"{label}: missed detections {tally['missed']}, resolved "
          f"{100.0 * tally['resolved'] / trials:.2f}%, wrong resolved k {tally['wrong']}")
    if pair:
        print(f"{label}: double precision decides two in {100.0 * exact_two / trials:.2f}%, the "
              f"model in {100.0 * two['on'] / trials:.2f}% (feature on) and "
              f"{100.0 * two['off'] / trials:.2f}% (feature off)")
        print(f"{label}: feature off, decision and both indices match in "
              f"{100.0 * equal['off'] / trials:.2f}% (no target, for comparison)")
        rate = 100.0 * equal["on"] / trials
        print(f"{label}: feature on, decision and both indices match in {rate:.2f}% of {trials} "
              "(target 98)")
        return 0 if rate >= 98.0 else 1
    print(f"{label}: feature off, argmax equal {100.0 * equal['off'] / trials:.2f}%, beyond one "
          f"index {far['off']} (no target, for comparison)")
    rate = 100.0 * equal["on"] / trials
    beyond = far["on"] + tally["missed"]
    print(f"{label}: feature on, argmax equal {rate:.2f}% of {trials} (target 99), beyond one "
          f"index or missed {beyond} (target 0)")
    return 0 if rate >= 99.0 and beyond == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("figure", choices=sorted(FIGURES))
    parser.add_argument("library", help="shared library of the model")
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=0)
    args = parser.parse_args()
    with open(CASES, encoding="ascii") as handle:
        cases = json.load(handle)
    lib = load(args.library)
    label = f"vel-{args.figure}"
    seed = args.seed or cases[args.figure.replace("-", "_") + "_seed"]
    rng = np.random.default_rng(seed)
    started = time.time()
    print(f"{label}: {FIGURES[args.figure]}, seed {seed}", flush=True)
    print(f"{label}: built from the {LEVEL}", flush=True)
    chain = Chain(lib, cases, bfp=args.figure == "wrap-bfp")
    if args.figure in ("wrap", "wrap-bfp"):
        result = run_wrap(chain, rng, args.trials, label)
    elif args.figure == "strong":
        result = run_strong(chain, rng, args.trials, label)
    else:
        result = run_dml(chain, rng, args.trials, label, args.figure == "dml-pair")
    print(f"{label}: {'passed' if result == 0 else 'FAIL below target'} "
          f"({time.time() - started:.0f} s)")
    return result


if __name__ == "__main__":
    sys.exit(main())
