#!/usr/bin/env python3
"""DML test scenes: stimulus and expected results for the testbench, and accuracy figures."""

import argparse
import json
import os
import sys

# One BLAS thread: the small products here run far slower on a threaded BLAS
# when the machine is shared.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

import dml_model as dm

ELEMS = 72
ELEM_BITS = 71
DDM_EXP_MIN = -16
DDM_EXP_MAX = 6
DDM_TAU_N = 4104


def to_hex(value, bits):
    return f"{int(value) & ((1 << bits) - 1):0{(bits + 3) // 4}x}"


class Builder:
    """Frames of detections, run through the bit-accurate model as they are added."""

    def __init__(self, cases, seed):
        self.cases = cases
        self.rng = np.random.default_rng(seed)
        self.array = dm.Array(cases["array_seed"])
        self.steer = self.array.matrix()
        self.dirs = dm.direction_words(self.array.phase(self.array.grid))
        self.tables = [dm.pair_entries(self.steer)]
        self.bi, self.bq, self.g = self.tables[0]
        self.ref = dm.Reference(self.steer)
        self.frames = []
        self.elems = []
        self.exp1 = []
        self.exp2 = []
        self.expr = []
        self.info = []
        self.count = 0
        self.cfg = None
        self.new_frame = False

    def frame(self, tau1=None, tau_n=None, tau2=None, cap=2048, table=0):
        thr = self.cases["defaults"]
        self.cfg = {
            "tau1": thr["tau1"] if tau1 is None else tau1,
            "tau_n": thr["tau_n"] if tau_n is None else tau_n,
            "tau2": thr["tau2"] if tau2 is None else tau2,
            "cap": cap,
            "table": table,
        }
        self.bi, self.bq, self.g = self.tables[table]
        self.frames.append(dict(self.cfg))
        self.count = 0
        self.new_frame = True

    def detection(self, xi, xq, noise_word=0, read_error=0, label="", extra=None, ddm_exp=0):
        xi = np.asarray(xi, dtype=np.int64)
        xq = np.asarray(xq, dtype=np.int64)
        assert np.all(np.abs(xi) <= (1 << 19)) and np.all(np.abs(xq) <= (1 << 19))
        elev = self.rng.integers(-(1 << 19), 1 << 19, size=(2, ELEMS - dm.M))
        for m in range(ELEMS):
            vi = int(xi[m]) if m < dm.M else int(elev[0, m - dm.M])
            vq = int(xq[m]) if m < dm.M else int(elev[1, m - dm.M])
            word = ((ddm_exp & 0x1F) << 66 | (int(self.new_frame and m == 0) << 65)
                    | (read_error << 64)
                    | (noise_word << 48) | (int(m == ELEMS - 1) << 47) | (m << 40)
                    | ((vq & 0xFFFFF) << 20) | (vi & 0xFFFFF))
            self.elems.append(to_hex(word, ELEM_BITS))
        self.new_frame = False

        res1, self.count = dm.dml1(xi, xq, read_error, noise_word, self.dirs, self.cfg, self.count,
                                   ddm_exp)
        index, frac, edge, req, capped = res1.word()
        self.exp1.append(to_hex((index << 11) | ((frac & 0xFF) << 3) | (edge << 2) | (req << 1)
                                | capped, 19))
        for ri, rq in zip(res1.r_i, res1.r_q):
            self.expr.append(to_hex(((int(rq) & 0x3FFFF) << 18) | (int(ri) & 0x3FFFF), 36))
        entry = {"label": label, "index": index, "frac": frac, "edge": edge,
                 "requested": req, "capped": capped, "wanted": res1.wanted,
                 "bexp": dm.block_exponent(xi, xq), "ddm_exp": ddm_exp,
                 "noise_limit": res1.noise_limit, "residual": res1.residual}
        if req:
            two, ia, ib, _ = dm.dml2(res1, self.bi, self.bq, self.g, self.cfg["tau2"])
            self.exp2.append(to_hex((two << 16) | (ia << 8) | ib, 17))
            entry.update({"two": two, "index_a": ia, "index_b": ib})
        if extra:
            entry.update(extra)
        self.info.append(entry)
        return entry

    # Scene helpers

    def scene(self, us, amps, sigma2):
        x = np.zeros(dm.M, dtype=complex)
        for u, amp in zip(us, amps):
            x += amp * self.array.steer(u)[0]
        noise = (self.rng.normal(size=dm.M) + 1j * self.rng.normal(size=dm.M)) * np.sqrt(sigma2 / 2)
        return x + noise

    def add_scene(self, us, amps, sigma2, label, extra=None, ddm_exp=None):
        x = self.scene(us, amps, sigma2)
        xi, xq = dm.quantize_row(x)
        if ddm_exp is None:
            word = dm.noise_word_for(sigma2) if sigma2 > 0 else 0
        else:
            word = dm.noise_word_for(sigma2, channels=16, ddm_exp=ddm_exp) if sigma2 > 0 else 0
        xs = xi + 1j * xq
        two, i1, i2, res, ratio = self.ref.decide(xs, dm.nci_decode(word), self.cfg,
                                                  ddm_exp or 0)
        single, _, _ = self.ref.single(xs)
        info = {"dp_two": two, "dp_index": i1, "dp_index2": i2, "dp_single": single,
                "dp_residual": res, "dp_ratio": ratio, "u": [float(u) for u in us]}
        if extra:
            info.update(extra)
        return self.detection(xi, xq, word, 0, label, info, ddm_exp or 0)

    def write(self, out):
        os.makedirs(out, exist_ok=True)

        def dump(name, lines):
            with open(os.path.join(out, name), "w", encoding="ascii") as handle:
                handle.write("\n".join(lines) + ("\n" if lines else ""))

        dump("cfg.txt", [f"{f['tau1']:04x} {f['tau_n']:04x} {f['tau2']:04x} {f['cap']:04x} "
                         f"{f['table']:x}" for f in self.frames])
        for n, entries in enumerate(self.tables[1:], 1):
            dump(f"tbl6_{n}.txt", [f"{int(w) & 0xFFFFFFFF:08x}" for w in dm.table6_words(*entries)])
        dump("elem.txt", self.elems)
        dump("exp1.txt", self.exp1)
        dump("exp2.txt", self.exp2)
        dump("expr.txt", self.expr)
        with open(os.path.join(out, "meta.json"), "w", encoding="ascii") as handle:
            json.dump({"detections": self.info, "frames": self.frames}, handle)
        print(f"scenes: {len(self.info)} detections, {len(self.exp2)} requests, "
              f"{len(self.frames)} frames -> {out}")


def level_amp(rng, lo, hi):
    return float(2.0 ** rng.uniform(lo, hi))


# Scene sets


def build_unit(b):
    rng = b.rng
    grid = b.array.grid
    b.frame()
    for _ in range(8):
        xi = rng.integers(-(1 << 19), 1 << 19, dm.M)
        xq = rng.integers(-(1 << 19), 1 << 19, dm.M)
        b.detection(xi, xq, int(rng.integers(0, 1 << 16)), 0, "random full scale")
    for lsb in (1, 2, 3, 4):
        xi = rng.integers(-lsb, lsb + 1, dm.M)
        xq = rng.integers(-lsb, lsb + 1, dm.M)
        b.detection(xi, xq, dm.nci_encode(12 * lsb * lsb), 0, "few lsb")
    b.detection(np.full(dm.M, -(1 << 19)), np.full(dm.M, -(1 << 19)), 0, 0, "negative full scale")
    b.detection(np.zeros(dm.M), np.zeros(dm.M), 0, 0, "zero row")
    one = np.zeros(dm.M, dtype=np.int64)
    one[17] = 12345
    b.detection(one, np.zeros(dm.M), 0, 0, "one element")
    b.detection(np.zeros(dm.M), np.zeros(dm.M), 0, 1, "read error zero")
    xi = rng.integers(-5000, 5000, dm.M)
    b.detection(xi, xi, 99, 1, "read error with data")
    b.add_scene([grid[0] - 0.004], [3000.0], 3000.0 ** 2 / 100, "edge low")
    b.add_scene([grid[-1] + 0.004], [3000.0], 3000.0 ** 2 / 100, "edge high")
    b.add_scene([grid[0] + 0.3 / 144], [2000.0], 2000.0 ** 2 / 1000, "near index 0")
    for _ in range(6):
        amp = level_amp(rng, 1, 17)
        b.add_scene([rng.uniform(grid[2], grid[-3])], [amp], amp * amp / 10, "single 10 dB")
    for k in range(3):
        u = grid[60 + 40 * k] + 0.5 / 144
        b.add_scene([u], [20000.0], 20000.0 ** 2 / 10 ** 3.5, "strong midway")
    for _ in range(6):
        amp = level_amp(rng, 8, 16)
        uc = rng.uniform(-0.8, 0.8)
        sep = 0.7 * dm.BEAMWIDTH
        b.add_scene([uc - sep / 2, uc + sep / 2], [amp, amp * np.exp(1j * rng.uniform(0, 6.3))],
                    amp * amp / 100, "pair 20 dB")
    b.add_scene([-0.3, 0.4], [5000.0, 4000.0], 0.0, "pair far noiseless")

    b.frame(cap=2)
    for _ in range(5):
        amp = level_amp(rng, 8, 16)
        uc = rng.uniform(-0.8, 0.8)
        sep = 0.8 * dm.BEAMWIDTH
        b.add_scene([uc - sep / 2, uc + sep / 2], [amp, amp * np.exp(1j * rng.uniform(0, 6.3))],
                    amp * amp / 300, "pair cap 2")

    # Pair table with no cross terms and the largest gain: strong rows saturate
    # many pair costs, so the pair argmax falls to its tie rule.
    flat = np.zeros((dm.N_STEER, 128), dtype=np.int64)
    b.tables.append((flat, flat, flat + 0xFFFF))
    b.frame(tau1=0, tau_n=0, table=1)
    for level in (1 << 19, 1 << 17, 1 << 12):
        b.add_scene([rng.uniform(-0.5, 0.5)], [float(level - 1)], 0.0, "pair tie")

    b.frame(tau1=0, tau_n=0, cap=2048)
    for _ in range(6):
        amp = level_amp(rng, 4, 17)
        b.add_scene([rng.uniform(-0.85, 0.85)], [amp], amp * amp / 10, "all request single")
    b.detection(one, one, 0, 0, "all request one element")
    for _ in range(5):
        xi = rng.integers(-(1 << 19), 1 << 19, dm.M)
        xq = rng.integers(-(1 << 19), 1 << 19, dm.M)
        b.detection(xi, xq, 0, 0, "all request random")

    build_ddm(b)


def noise_words_around(tau_n, bexp, ddm_exp, target):
    """Noise entries whose noise term at e_d lies just below and just at or above target."""
    below, above = None, None
    for word in range(1 << 16):
        limit = dm.noise_term(tau_n, word, bexp, ddm_exp)
        if limit < target and (below is None or limit > below[1]):
            below = (word, limit)
        if limit >= target and (above is None or limit < above[1]):
            above = (word, limit)
    return below, above


def add_ddm_decided(b, xi, xq, ddm_exp, passes, label):
    """A row whose noise term passes (or fails) at its DDM exponent and does the
    opposite at e_d = 0, with the energy term passing."""
    res, _ = dm.dml1(xi, xq, 0, 0, b.dirs, b.cfg, 0)
    tau_n = b.cfg["tau_n"]
    if res.edge or res.residual * 65536 <= b.cfg["tau1"] * res.energy:
        sys.exit(f"scenes: {label}: the energy term or the edge decides this row")
    below, above = noise_words_around(tau_n, res.bexp, 0, res.residual)
    word = above[0] if passes else below[0]
    tdm_limit = dm.noise_term(tau_n, word, res.bexp)
    ddm_limit = dm.noise_term(tau_n, word, res.bexp, ddm_exp)
    if (res.residual > ddm_limit) != passes or (res.residual > tdm_limit) == passes:
        sys.exit(f"scenes: {label}: no noise entry that only e_d = {ddm_exp} decides")
    entry = b.detection(xi, xq, word, 0, label, {"tdm_noise_limit": tdm_limit}, ddm_exp)
    print(f"scenes: {label}: e_d {ddm_exp}, R1 {res.residual}, noise term {ddm_limit} "
          f"(at e_d = 0 {tdm_limit}), wanted {entry['wanted']}")
    return entry


def build_ddm(b):
    """DDM rows at the DDM noise threshold, e_d over its whole range."""
    rng = b.rng
    grid = b.array.grid
    b.frame(tau_n=DDM_TAU_N)

    # Single targets at 10 dB, one for every exponent
    for ddm_exp in range(DDM_EXP_MIN, DDM_EXP_MAX + 1):
        amp = level_amp(rng, 8, 17)
        b.add_scene([rng.uniform(grid[2], grid[-3])], [amp], amp * amp / 10, "ddm single 10 dB",
                    ddm_exp=ddm_exp)

    # Noise entries either side of the residual, so the exact noise term decides
    sep = 0.7 * dm.BEAMWIDTH
    for ddm_exp in range(DDM_EXP_MIN, DDM_EXP_MAX + 1):
        amp = level_amp(rng, 8, 16)
        uc = rng.uniform(-0.8, 0.8)
        x = b.scene([uc - sep / 2, uc + sep / 2], [amp, amp * np.exp(1j * rng.uniform(0, 6.3))],
                    amp * amp / 100)
        xi, xq = dm.quantize_row(x)
        res, _ = dm.dml1(xi, xq, 0, 0, b.dirs, b.cfg, 0)
        for side, found in zip(("below", "above"),
                               noise_words_around(b.cfg["tau_n"], res.bexp, ddm_exp,
                                                  res.residual)):
            if found is not None:
                b.detection(xi, xq, found[0], 0, f"ddm noise term {side} residual", None, ddm_exp)

    # Rows that only the DDM exponent sends to DML2, or only it keeps back
    for ddm_exp, passes in ((1, True), (DDM_EXP_MAX, True), (-1, False), (DDM_EXP_MIN, False)):
        amp = level_amp(rng, 8, 16)
        uc = rng.uniform(-0.8, 0.8)
        x = b.scene([uc - sep / 2, uc + sep / 2], [amp, amp * np.exp(1j * rng.uniform(0, 6.3))],
                    amp * amp / 100)
        xi, xq = dm.quantize_row(x)
        label = "ddm passes by e_d" if passes else "ddm fails by e_d"
        entry = add_ddm_decided(b, xi, xq, ddm_exp, passes, label)
        if entry["wanted"] != int(passes):
            sys.exit(f"scenes: {label}: the model gives wanted {entry['wanted']}")

    # Extreme shifts: full-scale rows at e_d = 6 and rows of -1 and 0 at e_d = -16
    xi = rng.integers(-(1 << 19), 1 << 19, dm.M)
    xq = rng.integers(-(1 << 19), 1 << 19, dm.M)
    b.detection(xi, xq, 0x07FF, 0, "ddm full scale, shortest noise shift", None, DDM_EXP_MAX)
    b.detection(np.full(dm.M, -1), np.zeros(dm.M), 0xFFFF, 0, "ddm row of -1, longest noise shift",
                None, DDM_EXP_MIN)
    b.detection(np.zeros(dm.M), np.zeros(dm.M), 0x1234, 0, "ddm zero row", None, DDM_EXP_MIN)

    # No noise term: the longest shift of a zero product must give zero
    b.frame(tau_n=0)
    one = np.zeros(dm.M, dtype=np.int64)
    one[5] = -1
    one[40] = -1
    b.detection(one, np.full(dm.M, -1), 0xFFFF, 0, "ddm no noise term, longest noise shift",
                None, DDM_EXP_MIN)
    for ddm_exp in (DDM_EXP_MIN, DDM_EXP_MAX):
        xi = rng.integers(-(1 << 12), 1 << 12, dm.M)
        xq = rng.integers(-(1 << 12), 1 << 12, dm.M)
        b.detection(xi, xq, int(rng.integers(0, 1 << 16)), 0, "ddm no noise term", None, ddm_exp)


def build_psnr(b):
    b.frame()
    for _ in range(48):
        xi = b.rng.integers(-(1 << 19), 1 << 19, dm.M)
        xq = b.rng.integers(-(1 << 19), 1 << 19, dm.M)
        b.detection(xi, xq, 0, 0, "psnr")


def build_single(b):
    grid = b.array.grid
    b.frame()
    for level in (3, 6, 12, 100, 2 ** 10, 2 ** 14, 2 ** 17):
        for _ in range(150):
            u = b.rng.uniform(grid[1], grid[-2])
            amp = level * np.exp(1j * b.rng.uniform(0, 2 * np.pi))
            b.add_scene([u], [amp], level * level / 10, "single", {"level": level})


def build_pair(b, trials):
    b.frame()
    sep = 0.7 * dm.BEAMWIDTH
    for _ in range(trials):
        level = level_amp(b.rng, 8, 16)
        uc = b.rng.uniform(-0.8, 0.8)
        phase = b.rng.uniform(0, 2 * np.pi)
        b.add_scene([uc - sep / 2, uc + sep / 2], [level, level * np.exp(1j * phase)],
                    level * level / 100, "pair", {"level": level})


def build_sweep(b):
    grid = b.array.grid
    b.frame()
    for snr in (30, 40, None):
        for base in (40, 128, 200):
            for step in range(11):
                u = grid[base] + (step / 10.0) / 144
                level = 2.0 ** 15
                sigma2 = 0 if snr is None else level * level / 10 ** (snr / 10)
                b.add_scene([u], [level * np.exp(1j * 0.7 * step)], sigma2, "strong single",
                            {"snr": snr})
    for k in range(24):
        uc = b.rng.uniform(-0.75, 0.75)
        sep = dm.BEAMWIDTH * (0.7 + 0.1 * (k % 8))
        phase = b.rng.uniform(0, 2 * np.pi)
        b.add_scene([uc - sep / 2, uc + sep / 2], [2.0 ** 14, 2.0 ** 14 * np.exp(1j * phase)],
                    0.0, "noiseless pair")
    for u in (grid[-1] + 0.3 * dm.BEAMWIDTH, grid[0] - 0.3 * dm.BEAMWIDTH):
        b.add_scene([u], [2.0 ** 14], 2.0 ** 28 / 1000, "beyond edge")


# Figures from a run


def read_words(path):
    with open(path, encoding="ascii") as handle:
        return [int(line, 16) for line in handle if line.strip()]


def decode1(word):
    frac = (word >> 3) & 0xFF
    return {"index": word >> 11, "frac": frac - 256 if frac > 127 else frac,
            "edge": (word >> 2) & 1, "requested": (word >> 1) & 1, "capped": word & 1}


def decode2(word):
    return {"two": word >> 16, "index_a": (word >> 8) & 0xFF, "index_b": word & 0xFF}


def load_run(out):
    with open(os.path.join(out, "meta.json"), encoding="ascii") as handle:
        meta = json.load(handle)
    res1 = [decode1(w) for w in read_words(os.path.join(out, "res1.txt"))]
    res2 = [decode2(w) for w in read_words(os.path.join(out, "res2.txt"))]
    dets = meta["detections"]
    if len(res1) != len(dets):
        raise SystemExit(f"measure: {len(res1)} DML1 results for {len(dets)} detections")
    queue = iter(res2)
    for det, r1 in zip(dets, res1):
        det["rtl"] = dict(r1)
        det["rtl"]["two"] = 0
        if r1["requested"]:
            det["rtl"].update(next(queue))
    return meta, dets


def rtl_decision(det):
    r = det["rtl"]
    if r["two"]:
        return 1, r["index_a"], r["index_b"]
    return 0, r["index"], 0


def measure_psnr(out, b):
    meta, dets = load_run(out)
    words = read_words(os.path.join(out, "prod.txt"))
    elems = []
    with open(os.path.join(out, "elem.txt"), encoding="ascii") as handle:
        elems = [int(line, 16) for line in handle if line.strip()]
    err = 0.0
    count = 0
    for n, det in enumerate(dets):
        block = elems[n * ELEMS:n * ELEMS + dm.M]
        xi = np.array([((w & 0xFFFFF) ^ 0x80000) - 0x80000 for w in block], dtype=float)
        xq = np.array([(((w >> 20) & 0xFFFFF) ^ 0x80000) - 0x80000 for w in block], dtype=float)
        ref = dm.K_GAIN / dm.M * (b.steer.conj() @ (xi + 1j * xq))
        prods = words[n * dm.N_STEER:(n + 1) * dm.N_STEER]
        ri = np.array([((w & 0x3FFFF) ^ 0x20000) - 0x20000 for w in prods], dtype=float)
        rq = np.array([(((w >> 18) & 0x3FFFF) ^ 0x20000) - 0x20000 for w in prods], dtype=float)
        rtl = (ri + 1j * rq) * 2.0 ** (-det["bexp"])
        err += float(np.sum(np.abs(rtl - ref) ** 2))
        count += dm.N_STEER
    full = dm.K_GAIN * 2.0 ** 19
    psnr = 10 * np.log10(full * full / (err / count))
    print(f"dml-psnr: {len(dets)} full-scale rows x 256 vectors, PSNR {psnr:.2f} dB (target 90)")
    return 0 if psnr >= 90.0 else 1


def measure_single(out):
    meta, dets = load_run(out)
    levels = sorted({d["level"] for d in dets})
    total_equal = 0
    total_far = 0
    for level in levels:
        sub = [d for d in dets if d["level"] == level]
        equal = sum(d["rtl"]["index"] == d["dp_single"] for d in sub)
        far = sum(abs(d["rtl"]["index"] - d["dp_single"]) > 1 for d in sub)
        total_equal += equal
        total_far += far
        print(f"dml-single: level {level:>8.0f} LSB, {len(sub)} targets, argmax equal "
              f"{100.0 * equal / len(sub):.1f}%, beyond one index {far}")
    rate = 100.0 * total_equal / len(dets)
    print(f"dml-single: 10 dB, {len(dets)} targets, argmax equal {rate:.2f}% (target 99), "
          f"beyond one index {total_far} (target 0)")
    return 0 if rate >= 99.0 and total_far == 0 else 1


def measure_pair(out):
    meta, dets = load_run(out)
    match = 0
    dp_two = 0
    rtl_two = 0
    for d in dets:
        dp = (d["dp_two"], d["dp_index"], d["dp_index2"])
        rtl = rtl_decision(d)
        dp_two += d["dp_two"]
        rtl_two += rtl[0]
        match += dp == rtl
    n = len(dets)
    rate = 100.0 * match / n
    print(f"dml-pair: {n} equal-power pairs 0.7 beamwidths apart at 20 dB, default thresholds")
    print(f"dml-pair: double-precision model decides two in {100.0 * dp_two / n:.2f}%, "
          f"RTL in {100.0 * rtl_two / n:.2f}%")
    print(f"dml-pair: decision and both indices match the model in {rate:.2f}% (target 98)")
    return 0 if rate >= 98.0 else 1


def measure_sweep(out):
    meta, dets = load_run(out)
    fail = 0
    singles = [d for d in dets if d["label"] == "strong single"]
    ones = sum(rtl_decision(d)[0] == 0 for d in singles)
    requested = sum(d["rtl"]["requested"] for d in singles)
    print(f"dml-sweep: strong single targets swept between grid points: {len(singles)}, "
          f"decided one {ones}, requested {requested}")
    fail += ones != len(singles)
    pairs = [d for d in dets if d["label"] == "noiseless pair"]
    good = sum(rtl_decision(d) == (d["dp_two"], d["dp_index"], d["dp_index2"]) and d["dp_two"]
               for d in pairs)
    print(f"dml-sweep: noiseless off-grid pairs: {len(pairs)}, two targets with the NumPy "
          f"indices {good}")
    fail += good != len(pairs)
    edges = [d for d in dets if d["label"] == "beyond edge"]
    flagged = sum(d["rtl"]["edge"] == 1 and d["rtl"]["frac"] == 0 for d in edges)
    print(f"dml-sweep: targets beyond the grid edge: {len(edges)}, edge flag and zero fraction "
          f"{flagged} (indices {[d['rtl']['index'] for d in edges]})")
    fail += flagged != len(edges)
    return 1 if fail else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["build", "measure"])
    parser.add_argument("kind", choices=["unit", "psnr", "single", "pair", "sweep"])
    parser.add_argument("--out", required=True)
    parser.add_argument("--trials", type=int, default=2000)
    args = parser.parse_args()

    cases = dm.load_cases()
    b = Builder(cases, cases[{"unit": "unit_seed", "psnr": "psnr_seed", "single": "single_seed",
                              "pair": "pair_seed", "sweep": "sweep_seed"}[args.kind]])
    if args.action == "build":
        print(f"scenes: building {args.kind}")
        if args.kind == "unit":
            build_unit(b)
        elif args.kind == "psnr":
            build_psnr(b)
        elif args.kind == "single":
            build_single(b)
        elif args.kind == "pair":
            build_pair(b, args.trials)
        else:
            build_sweep(b)
        b.write(args.out)
        return 0
    if args.kind == "psnr":
        return measure_psnr(args.out, b)
    if args.kind == "single":
        return measure_single(args.out)
    if args.kind == "pair":
        return measure_pair(args.out)
    if args.kind == "sweep":
        return measure_sweep(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
