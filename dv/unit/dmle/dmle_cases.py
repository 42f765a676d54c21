#!/usr/bin/env python3
"""Elevation DML unit cases"""

import argparse
import ctypes
import json
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "scenes"))

import mrs_dmle_tables as tables  # noqa: E402

CASES = os.path.join(HERE, "..", "..", "tests", "cases", "dmle_unit.json")

ELEMS = 72
FIRST = 64
N_STEER = tables.N_STEER
N_ELEM = tables.N_ELEM
OFFSETS = tables.OFFSETS
FULL = 1 << 19
ELEM_BITS = 71
RES_BITS = 23
COST_MAX = (1 << 32) - 1

CFG_WORDS = 32
CFG_DMLE_CTRL = 28
CFG_DMLE_TAU1 = 29
CFG_DMLE_TAU_NOISE = 30
CFG_DMLE_TAU2 = 31

U32 = np.ctypeslib.ndpointer(np.uint32, flags="C")
I32 = np.ctypeslib.ndpointer(np.int32, flags="C")
I64 = np.ctypeslib.ndpointer(np.int64, flags="C")


def to_hex(value, bits):
    return f"{int(value) & ((1 << bits) - 1):0{(bits + 3) // 4}x}"


def unpack(word):
    frac = (word >> 7) & 0xFF
    return {"count": (word >> 21) & 3, "index": (word >> 15) & 0x3F,
            "frac": frac - 256 if frac & 0x80 else frac, "index2": (word >> 1) & 0x3F,
            "edge": word & 1}


class Model:
    """Elevation DML of the reference model, through ctypes"""

    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        self.lib.mrs_dmle.argtypes = [U32, U32, U32, I32, I32, ctypes.c_uint32, ctypes.c_int32,
                                      ctypes.c_uint32, I64, I64]
        self.lib.mrs_dmle.restype = ctypes.c_uint64
        self.lib.mrs_nci_encode.argtypes = [ctypes.c_uint64]
        self.lib.mrs_nci_encode.restype = ctypes.c_uint32

    def dmle(self, frame, direction, pair, elem_i, elem_q, noise, ddm_exp, read_error):
        cfg = np.zeros(CFG_WORDS, np.uint32)
        cfg[CFG_DMLE_CTRL] = tables.ctrl_word(frame["len"], frame["enable"])
        cfg[CFG_DMLE_TAU1] = frame["tau1"]
        cfg[CFG_DMLE_TAU_NOISE] = frame["tau_noise"]
        cfg[CFG_DMLE_TAU2] = frame["tau2"]
        products = np.zeros(2 * N_STEER, np.int64)
        scalars = np.zeros(16, np.int64)
        word = self.lib.mrs_dmle(cfg, direction, pair, np.ascontiguousarray(elem_i, np.int32),
                                 np.ascontiguousarray(elem_q, np.int32), noise, ddm_exp,
                                 read_error, products, scalars)
        return int(word), products

    def nci_encode(self, power):
        return int(self.lib.mrs_nci_encode(int(power)))


# Checks of the cases themselves, on the model's products

def powers(products):
    r_i = products[0::2].astype(object)
    r_q = products[1::2].astype(object)
    return [(int(a) * int(a) >> 2) + (int(b) * int(b) >> 2) for a, b in zip(r_i, r_q)]


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def pair_costs(products, pair):
    """Cost of every evaluated (row, offset) entry, in schedule order"""
    r_i = [int(v) for v in products[0::2]]
    r_q = [int(v) for v in products[1::2]]
    power = powers(products)
    costs = []
    for a in range(N_STEER):
        for t in range(OFFSETS):
            if not tables.evaluated(a, t):
                continue
            c = (a + 1 + t) % N_STEER
            e = OFFSETS * a + t
            beta_i = signed(int(pair[2 * e]) & 0xFFFF, 16)
            beta_q = signed(int(pair[2 * e]) >> 16 & 0xFFFF, 16)
            gain = int(pair[2 * e + 1]) & 0x3FFFF
            v_i = sat((beta_i * r_i[c] - beta_q * r_q[c] + (1 << 14)) >> 15, 18)
            v_q = sat((beta_i * r_q[c] + beta_q * r_i[c] + (1 << 14)) >> 15, 18)
            w = r_i[a] * v_i + r_q[a] * v_q
            sigma = max(power[a] + power[c] - (w >> 1), 0)
            costs.append(((a, c), min(sigma * gain >> 13, COST_MAX)))
    return costs


class Builder:
    """Frames of detections with the model's result for each"""

    def __init__(self, model, cases):
        self.model = model
        self.cases = cases
        self.rng = np.random.default_rng(cases["seed"])
        self.geometry = cases["geometry"]
        self.dir_tables = []
        self.pair_tables = []
        self.frames = []
        self.elems = []
        self.expected = []
        self.labels = []
        self.results = []
        self.frame_cfg = None
        self.direction = None
        self.pair = None
        self.new_frame = False
        self.group = ""

    def geom(self, length=8):
        return tables.dmle_geometry(self.geometry, length=length)

    def shipped(self, length=8):
        geom = self.geom(length)
        return tables.direction_words(tables.dmle_geometry(self.geometry)), tables.pair_words(geom)

    def table_id(self, store, words):
        words = [int(w) & 0xFFFFFFFF for w in words]
        for n, known in enumerate(store):
            if known == words:
                return n
        store.append(words)
        return len(store) - 1

    def frame(self, enable=1, length=8, tau1=None, tau_noise=None, tau2=None, direction=None,
              pair=None, measure=0):
        thr = self.cases["defaults"]
        if direction is None or pair is None:
            shipped_dir, shipped_pair = self.shipped(length if 3 <= length <= 8 else 8)
            direction = shipped_dir if direction is None else direction
            pair = shipped_pair if pair is None else pair
        self.frame_cfg = {
            "enable": enable, "len": length,
            "tau1": thr["tau1"] if tau1 is None else tau1,
            "tau_noise": thr["tau_noise"] if tau_noise is None else tau_noise,
            "tau2": thr["tau2"] if tau2 is None else tau2,
            "dir_table": self.table_id(self.dir_tables, direction),
            "pair_table": self.table_id(self.pair_tables, pair),
            "measure": measure,
        }
        self.direction = np.array(self.dir_tables[self.frame_cfg["dir_table"]], np.uint32)
        self.pair = np.array(self.pair_tables[self.frame_cfg["pair_table"]], np.uint32)
        self.frames.append(dict(self.frame_cfg))
        self.new_frame = True

    def detection(self, label, sub_i, sub_q, noise=0, ddm_exp=0, errors=(), rest="random"):
        """One detection: sub_i, sub_q hold the first elements of the subarray, and the
        elements after them are random full scale, zero, or as given in rest"""
        sub_i = [int(v) for v in sub_i]
        sub_q = [int(v) for v in sub_q]
        fill = N_ELEM - len(sub_i)
        if rest == "random":
            sub_i += [int(v) for v in self.rng.integers(-FULL, FULL, fill)]
            sub_q += [int(v) for v in self.rng.integers(-FULL, FULL, fill)]
        else:
            sub_i += [0] * fill
            sub_q += [0] * fill
        assert all(-FULL <= v < FULL for v in sub_i + sub_q)
        row_i = [int(v) for v in self.rng.integers(-FULL, FULL, FIRST)] + sub_i
        row_q = [int(v) for v in self.rng.integers(-FULL, FULL, FIRST)] + sub_q
        for m in range(ELEMS):
            word = ((ddm_exp & 0x1F) << 66 | int(self.new_frame and m == 0) << 65
                    | int(m in errors) << 64 | noise << 48 | int(m == ELEMS - 1) << 47
                    | m << 40 | (row_q[m] & 0xFFFFF) << 20 | (row_i[m] & 0xFFFFF))
            self.elems.append(to_hex(word, ELEM_BITS))
        self.new_frame = False

        word, products = self.model.dmle(self.frame_cfg, self.direction, self.pair, row_i, row_q,
                                         noise, ddm_exp, int(len(errors) > 0))
        self.expected.append(to_hex(word, RES_BITS))
        self.labels.append(f"{self.group}: {label}")
        self.results.append({"label": self.labels[-1], "frame": len(self.frames) - 1,
                             **unpack(word)})
        return word, products

    def scene(self, label, targets, sigma2=0.0, length=None, ddm_exp=0, channels=192, **kw):
        length = self.frame_cfg["len"] if length is None else length
        if not tables.LEN_MIN <= length <= N_ELEM:
            length = N_ELEM
        x = tables.elements(self.geom(length), targets, sigma2, self.rng)
        part_i, part_q = tables.quantize(x)
        noise = self.noise_word(sigma2, ddm_exp, channels) if sigma2 > 0 else 0
        return self.detection(label, part_i, part_q, noise, ddm_exp, **kw)

    def noise_word(self, sigma2, ddm_exp=0, channels=192):
        return self.model.nci_encode(int(sigma2 * channels * 2.0 ** (2 * ddm_exp) / 16))

    def random_detection(self, label, length=8, **kw):
        part_i = self.rng.integers(-FULL, FULL, length)
        part_q = self.rng.integers(-FULL, FULL, length)
        return self.detection(label, part_i, part_q, int(self.rng.integers(0, 1 << 16)), **kw)

    def write(self, out):
        os.makedirs(out, exist_ok=True)

        def dump(name, lines):
            with open(os.path.join(out, name), "w", encoding="ascii") as handle:
                handle.writelines(line + "\n" for line in lines)

        dump("frames.txt", [f"{f['enable']:x} {f['len']:x} {f['tau1']:04x} {f['tau_noise']:04x} "
                            f"{f['tau2']:04x} {f['dir_table']} {f['pair_table']} "
                            f"{f['measure']:x}" for f in self.frames])
        for n, words in enumerate(self.dir_tables):
            dump(f"tbl7_{n}.txt", [to_hex(w, 32) for w in words])
        for n, words in enumerate(self.pair_tables):
            dump(f"tbl8_{n}.txt", [to_hex(w, 32) for w in words])
        dump("elem.txt", self.elems)
        dump("exp.txt", self.expected)
        dump("cases.txt", self.labels)
        with open(os.path.join(out, "results.json"), "w", encoding="ascii") as handle:
            json.dump({"frames": self.frames, "results": self.results}, handle, indent=1)


def amplitude(rng, low, high):
    return float(2.0 ** rng.uniform(low, high))


def phase(rng):
    return np.exp(1j * rng.uniform(0, 2 * np.pi))


def announce(b, name):
    b.group = name
    print(f"dmle-cases: group {name}, from detection {len(b.expected)}")


# Groups

def group_start(b):
    """Feature off in the first frame, so it runs without tables right after a reset"""
    announce(b, "start")
    b.frame(enable=0, length=0)
    for n in range(3):
        b.random_detection(f"feature off, LEN 0, detection {n}")


def group_single(b):
    announce(b, "single")
    grid = tables.grid()
    step = grid[1] - grid[0]
    b.frame()
    for s in (0, 1, 2, 31, 32, 61, 62, 63):
        level = amplitude(b.rng, 12, 18)
        b.scene(f"on vector {s}", [(grid[s], level * phase(b.rng))], level * level / 1000)
    for steps in (0.1, 0.3, 0.5, 0.8, 2.0, 5.0):
        level = amplitude(b.rng, 12, 18)
        b.scene(f"{steps} steps below vector 0", [(grid[0] - steps * step, level)],
                level * level / 1000)
        b.scene(f"{steps} steps above vector 63", [(grid[63] + steps * step, level)],
                level * level / 1000)
    for _ in range(8):
        level = amplitude(b.rng, 6, 18)
        u = b.rng.uniform(grid[1], grid[62])
        b.scene(f"off grid at u {u:.4f}", [(u, level * phase(b.rng))], level * level / 100)


def group_length(b):
    """Every L, elements past L full scale"""
    announce(b, "length")
    grid = tables.grid()
    for length in range(tables.LEN_MIN, N_ELEM + 1):
        geom = b.geom(length)
        b.frame(length=length, tau_noise=tables.tau_noise(length))
        level = amplitude(b.rng, 12, 18)
        b.scene(f"L {length} on vector 20", [(grid[20], level)], level * level / 1000)
        u = b.rng.uniform(-0.7, 0.7)
        b.scene(f"L {length} single at u {u:.4f}", [(u, level * phase(b.rng))],
                level * level / 100)
        u = b.rng.uniform(-0.6, 0.6 - tables.beamwidth(geom))
        b.scene(f"L {length} pair one beamwidth apart",
                [(u, level), (u + tables.beamwidth(geom), level * phase(b.rng))],
                level * level / 10000)
        b.random_detection(f"L {length} random full scale", length)
        part_i = b.rng.integers(-FULL, FULL, length)
        part_q = b.rng.integers(-FULL, FULL, length)
        noise = int(b.rng.integers(0, 1 << 16))
        first, _ = b.detection(f"L {length} elements past L random", part_i, part_q, noise)
        second, _ = b.detection(f"L {length} same, elements past L zero", part_i, part_q, noise,
                                rest="zero")
        if first != second:
            sys.exit(f"dmle-cases: the model reads elements past L = {length}")


def group_pairs(b):
    """Two equal targets at every offset, rows below and above 32; thresholds at 0 so
    that the winning pair is reported"""
    announce(b, "pairs")
    grid = tables.grid()
    b.frame(tau1=0, tau_noise=0, tau2=0)
    hits = set()
    for t in range(OFFSETS):
        for low in (True, False):
            a = int(b.rng.integers(0, 32)) if low else int(b.rng.integers(32, 64))
            c = (a + 1 + t) % N_STEER
            level = amplitude(b.rng, 14, 17)
            word, _ = b.scene(f"row {a} offset {t} (vectors {a} and {c})",
                              [(grid[a], level), (grid[c], level * phase(b.rng))])
            r = unpack(word)
            if r["count"] == 2 and {r["index"], r["index2"]} == {a, c}:
                hits.add(t)
    print(f"dmle-cases: pairs won at their own vectors for {len(hits)} of {OFFSETS} offsets")


def group_ties(b):
    announce(b, "ties")
    grid = tables.grid()
    geom = b.geom()

    # Vectors 32 to 63 repeat 0 to 31, so powers tie and pairs (s, s + 32) are degenerate
    directions = tables.element_directions(tables.dmle_geometry(b.geometry))
    directions[32:] = directions[:32]
    planes = (directions[:, None, :] >> np.arange(16)[None, :, None]) & 1
    direction = [int(w) for w in np.sum(planes << np.arange(N_ELEM), axis=2).ravel()]
    u = np.concatenate([grid[:32], grid[:32]])
    vectors = tables.steering(geom, u)
    rows = np.arange(N_STEER)[:, None]
    other = (rows + 1 + np.arange(OFFSETS)[None, :]) % N_STEER
    beta = np.einsum("ak,abk->ab", np.conj(vectors), vectors[other]) / geom.length
    beta_i = np.clip(np.floor(beta.real * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    beta_q = np.clip(np.floor(beta.imag * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    magnitude2 = np.abs(beta) ** 2
    with np.errstate(divide="ignore"):
        gain = np.floor(np.where(magnitude2 < 1, 2.0**13 / (1 - magnitude2), 2.0**40) + 0.5)
    gain = np.where(gain <= tables.GAIN_MAX, gain, 0).astype(np.int64)
    pair = np.zeros(2 * N_STEER * OFFSETS, np.int64)
    pair[0::2] = ((beta_i & 0xFFFF) | ((beta_q & 0xFFFF) << 16)).ravel()
    pair[1::2] = gain.ravel()
    b.frame(direction=direction, pair=[int(w) for w in pair])
    for s in (0, 5, 20, 31):
        level = amplitude(b.rng, 14, 17)
        word, products = b.scene(f"equal powers at vectors {s} and {s + 32}", [(grid[s], level)])
        p = powers(products)
        if p[s] != p[s + 32] or max(p) != p[s]:
            print(f"dmle-cases: note: vector {s} is not the tied peak")
    b.detection("zero elements, every power 0", [0] * 8, [0] * 8, 0, rest="zero")
    b.frame(direction=direction, pair=[int(w) for w in pair], tau1=0, tau_noise=0, tau2=0)
    for s, c in ((3, 12), (10, 40), (25, 50)):
        level = amplitude(b.rng, 14, 17)
        word, products = b.scene(f"pair at vectors {s} and {c}, costs tie with copies",
                                 [(grid[s], level), (grid[c], level * phase(b.rng))])
        costs = [cost for _, cost in pair_costs(products, b.pair)]
        if costs.count(max(costs)) < 2:
            sys.exit(f"dmle-cases: ties: no tie of the largest cost for {s} and {c}")

    # No cross terms and the largest gain, so strong elements saturate many costs
    flat = np.zeros(2 * N_STEER * OFFSETS, np.int64)
    flat[1::2] = tables.GAIN_MAX
    b.frame(pair=[int(w) for w in flat], tau1=0, tau_noise=0, tau2=0)
    for level in (FULL - 1, 1 << 16, 1 << 12):
        u = b.rng.uniform(-0.6, 0.6)
        word, products = b.scene(f"saturated costs, level {level}", [(u, float(level))])
        costs = [cost for _, cost in pair_costs(products, b.pair)]
        print(f"dmle-cases: ties: level {level}, {costs.count(max(costs))} pairs share the "
              f"largest cost {max(costs)}")


def group_gain(b):
    """Largest shipped g, and degenerate entries beside the best pair"""
    announce(b, "gain")
    grid = tables.grid()
    direction, pair = b.shipped()
    gain = np.array(pair[1::2]).reshape(N_STEER, OFFSETS)
    mask = np.array([[tables.evaluated(a, t) for t in range(OFFSETS)] for a in range(N_STEER)])
    partner = (np.arange(N_STEER)[:, None] + 1 + np.arange(OFFSETS)[None, :]) % N_STEER
    inner = mask & (np.arange(N_STEER)[:, None] > 1) & (np.arange(N_STEER)[:, None] < 62) & \
        (partner > 1) & (partner < 62)
    b.frame(tau1=0, tau_noise=0, tau2=0)
    for name, where in (("", mask), ("away from the edges ", inner)):
        a, t = np.unravel_index(np.argmax(np.where(where, gain, -1)), gain.shape)
        a, t = int(a), int(t)
        c = int(partner[a, t])
        for _ in range(3):
            level = amplitude(b.rng, 15, 18)
            b.scene(f"largest g {name}{gain[a, t]} at row {a} offset {t}",
                    [(grid[a], level), (grid[c], level * phase(b.rng))])

    # Find the winner of a pair scene on the shipped table
    level = amplitude(b.rng, 15, 17)
    targets = [(grid[12], level), (grid[17], 0.8 * level * phase(b.rng))]
    x = tables.elements(b.geom(), targets, level * level / 10000, b.rng)
    part_i, part_q = tables.quantize(x)
    frame = {"enable": 1, "len": 8, "tau1": 0, "tau_noise": 0, "tau2": 0}
    row_i = np.concatenate([np.zeros(FIRST, np.int64), part_i])
    row_q = np.concatenate([np.zeros(FIRST, np.int64), part_q])
    word, _ = b.model.dmle(frame, np.array(direction, np.uint32), np.array(pair, np.uint32),
                           row_i, row_q, 0, 0, 0)
    r = unpack(word)
    low, high = r["index"], r["index2"]
    if r["count"] != 2:
        sys.exit("dmle-cases: gain: the pair scene does not give two targets")
    best_t = (high - low - 1) % N_STEER
    best_a = low
    if best_t >= OFFSETS:
        best_a, best_t = high, (low - high - 1) % N_STEER
    best = OFFSETS * best_a + best_t

    def variant(entries):
        words = list(pair)
        for e in entries:
            words[2 * e + 1] = 0
        return words

    beside = [e for e in (best - 1, best + 1) if e // OFFSETS == best_a]
    for name, entries in (("beside the best pair", beside), ("on the best pair", [best]),
                          ("everywhere", range(N_STEER * OFFSETS))):
        b.frame(tau1=0, tau_noise=0, tau2=0, pair=variant(entries))
        b.detection(f"g = 0 {name} ({low}, {high})", part_i, part_q, 0, rest="zero")
        b.scene(f"g = 0 {name}, second scene",
                [(grid[low], level), (grid[high], level * phase(b.rng))], level * level / 1000)


def group_scale(b):
    announce(b, "scale")
    b.frame()
    b.detection("all -2^19", [-FULL] * 8, [-FULL] * 8, 0xFFFF)
    b.detection("all 2^19 - 1", [FULL - 1] * 8, [FULL - 1] * 8, 0)
    b.detection("alternating full scale", [FULL - 1, -FULL] * 4, [-FULL, FULL - 1] * 4, 0x1234)
    for _ in range(3):
        b.random_detection("random full scale")
    for lsb in (1, 2, 3, 4):
        part_i = b.rng.integers(-lsb, lsb + 1, 8)
        part_q = b.rng.integers(-lsb, lsb + 1, 8)
        b.detection(f"few LSB, |v| <= {lsb}", part_i, part_q, b.model.nci_encode(12 * lsb * lsb))
    b.detection("all -1", [-1] * 8, [-1] * 8, 1)
    b.detection("one element of 1", [0, 0, 0, 1, 0, 0, 0, 0], [0] * 8, 0)
    b.detection("zero elements", [0] * 8, [0] * 8, 0, rest="zero")
    b.detection("zero elements, noise entry full", [0] * 8, [0] * 8, 0xFFFF, rest="zero")
    b.frame(length=3, tau_noise=tables.tau_noise(3))
    b.detection("L 3, full scale", [-FULL, FULL - 1, -FULL], [FULL - 1, -FULL, -FULL], 0)
    b.detection("L 3, few LSB", [1, -1, 0], [0, 1, -2], 3)
    b.detection("L 3, zero, past L full scale", [0, 0, 0], [0, 0, 0], 0)


def group_ddm(b):
    announce(b, "ddm")
    grid = tables.grid()
    b.frame(tau_noise=tables.tau_noise(8, channels=16))
    for ddm_exp in b.cases["ddm_exponents"]:
        level = amplitude(b.rng, 10, 18)
        u = b.rng.uniform(grid[2], grid[61])
        b.scene(f"e_d {ddm_exp}, single at 10 dB", [(u, level)], level * level / 10,
                ddm_exp=ddm_exp, channels=16)
        sep = 0.7 * tables.beamwidth(b.geom())
        b.scene(f"e_d {ddm_exp}, pair 0.7 beamwidths apart at 20 dB",
                [(u - sep / 2, level), (u + sep / 2, level * phase(b.rng))], level * level / 100,
                ddm_exp=ddm_exp, channels=16)
    for ddm_exp in (-16, 5):
        b.random_detection(f"e_d {ddm_exp}, full scale", ddm_exp=ddm_exp)
        b.detection(f"e_d {ddm_exp}, all -1, noise entry full", [-1] * 8, [-1] * 8, 0xFFFF,
                    ddm_exp)
        b.detection(f"e_d {ddm_exp}, zero elements", [0] * 8, [0] * 8, 0x1234, ddm_exp,
                    rest="zero")


def group_skipped(b):
    """Read errors and frames with the feature off between computed detections, and
    the two slots switching at each start"""
    announce(b, "skipped")
    grid = tables.grid()

    def computed(label):
        level = amplitude(b.rng, 10, 18)
        sep = 0.8 * tables.beamwidth(b.geom())
        u = b.rng.uniform(-0.7, 0.7)
        b.scene(label, [(u, level), (u + sep, level * phase(b.rng))], level * level / 300)

    b.frame()
    computed("computed")
    b.random_detection("read error on the last element, right after a computed one",
                       errors=(71,))
    computed("computed")
    b.random_detection("read error on element 64", errors=(64,))
    b.random_detection("read error on element 5 of the azimuth row", errors=(5,))
    computed("computed after two read errors")
    b.random_detection("read error on every element", errors=tuple(range(ELEMS)))
    computed("computed")
    computed("computed")

    # Off after on, on after off, at each slot
    b.frame(enable=0, length=8)
    for n in range(3):
        computed(f"feature off after on, detection {n}")
    b.frame()
    computed("feature on after off")
    b.random_detection("feature on after off, read error", errors=(70,))
    computed("feature on after off")
    b.frame(enable=0, length=15)
    computed("feature off, LEN 15")
    b.frame(length=5, tau_noise=tables.tau_noise(5))
    computed("feature on, L 5")
    b.frame(enable=0, length=3)
    computed("feature off, L 3 programmed")
    b.frame(length=8)
    for _ in range(3):
        level = amplitude(b.rng, 10, 18)
        b.scene("feature on, single", [(b.rng.uniform(grid[1], grid[62]), level)],
                level * level / 100)

    # Runs of skipped detections behind computed ones
    computed("computed before a run of read errors")
    for n in range(16):
        b.random_detection(f"read error {n} of a run of 16", errors=(71,))
    computed("computed after a run of read errors")
    for n in range(8):
        computed(f"alternating, computed {n}")
        b.random_detection(f"alternating, read error {n}", errors=(int(b.rng.integers(0, 72)),))
    b.frame(enable=0, length=8)
    for n in range(20):
        computed(f"feature off, long frame, detection {n}")


def group_rate(b):
    announce(b, "rate")
    grid = tables.grid()
    b.frame(measure=1)
    for n in range(b.cases["rate_detections"]):
        level = amplitude(b.rng, 8, 18)
        if n % 2:
            u = b.rng.uniform(grid[1], grid[62])
            b.scene("back to back, single", [(u, level * phase(b.rng))], level * level / 100)
        else:
            sep = tables.beamwidth(b.geom())
            u = b.rng.uniform(-0.7, 0.7)
            b.scene("back to back, pair", [(u, level), (u + sep, level * phase(b.rng))],
                    level * level / 100)


def group_random(b):
    """Random frames: L, thresholds, levels, noise, DDM exponents and read errors"""
    announce(b, "random")
    grid = tables.grid()
    thresholds = (0, 1, 0xFFFF)
    for _ in range(b.cases["random_frames"]):
        length = int(b.rng.integers(tables.LEN_MIN, N_ELEM + 1))
        pick = [int(b.rng.choice(thresholds)) if b.rng.random() < 0.3 else None
                for _ in range(3)]
        b.frame(length=length, tau1=pick[0], tau_noise=pick[1], tau2=pick[2])
        geom = b.geom(length)
        for _ in range(b.cases["random_detections"]):
            level = amplitude(b.rng, 1, 19)
            snr = 10.0 ** b.rng.uniform(0, 4)
            ddm_exp = int(b.rng.integers(-16, 6)) if b.rng.random() < 0.3 else 0
            channels = 16 if ddm_exp else 192
            errors = (int(b.rng.integers(0, ELEMS)),) if b.rng.random() < 0.1 else ()
            u = b.rng.uniform(grid[0] - 0.05, grid[63] + 0.05)
            if b.rng.random() < 0.5:
                b.scene(f"L {length}, single at u {u:.4f}", [(u, level * phase(b.rng))],
                        level * level / snr, ddm_exp=ddm_exp, channels=channels, errors=errors)
            else:
                sep = b.rng.uniform(0.3, 3.0) * tables.beamwidth(geom)
                ratio = 10.0 ** b.rng.uniform(-1, 0)
                b.scene(f"L {length}, pair at u {u:.4f} and {u + sep:.4f}",
                        [(u, level * phase(b.rng)), (u + sep, ratio * level * phase(b.rng))],
                        level * level / snr, ddm_exp=ddm_exp, channels=channels, errors=errors)


def group_column(b):
    """The shipped 6-element column with a gap, and its own tables"""
    announce(b, "column")
    geom = tables.dmle_geometry("column6")
    grid = tables.grid()
    b.frame(length=geom.length, tau_noise=tables.tau_noise(geom.length),
            direction=tables.direction_words(geom), pair=tables.pair_words(geom))
    for _ in range(12):
        level = amplitude(b.rng, 8, 18)
        u = b.rng.uniform(grid[1], grid[62])
        x = tables.elements(geom, [(u, level * phase(b.rng))], level * level / 100, b.rng)
        part_i, part_q = tables.quantize(x)
        b.detection(f"single at u {u:.4f}", part_i, part_q, b.noise_word(level * level / 100))
        sep = tables.beamwidth(geom)
        x = tables.elements(geom, [(u, level), (u + sep, level * phase(b.rng))],
                            level * level / 1000, b.rng)
        part_i, part_q = tables.quantize(x)
        b.detection(f"pair at u {u:.4f}, one beamwidth", part_i, part_q,
                    b.noise_word(level * level / 1000))


GROUPS = {
    "start": group_start,
    "single": group_single,
    "rate": group_rate,
    "skipped": group_skipped,
    "length": group_length,
    "pairs": group_pairs,
    "ties": group_ties,
    "gain": group_gain,
    "scale": group_scale,
    "ddm": group_ddm,
    "column": group_column,
    "random": group_random,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True, help="reference model library")
    parser.add_argument("--out", required=True, help="folder for the testbench files")
    parser.add_argument("--cases", default=CASES)
    args = parser.parse_args()

    with open(args.cases, encoding="ascii") as handle:
        cases = json.load(handle)
    b = Builder(Model(args.model), cases)
    for build in GROUPS.values():
        build(b)
    b.write(args.out)

    counts = [r["count"] for r in b.results]
    print(f"dmle-cases: {len(b.expected)} detections in {len(b.frames)} frames, "
          f"{counts.count(0)} skipped, {counts.count(1)} single, {counts.count(2)} pairs, "
          f"{len(b.dir_tables)} direction and {len(b.pair_tables)} pair tables -> {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
