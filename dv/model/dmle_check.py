#!/usr/bin/env python3
"""Elevation DML model against the integer NumPy datapath"""

import argparse
import os
import sys
import time

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

import dmle_ref as ref  # noqa: E402
from dmle_ref import tables  # noqa: E402


FULL = 1 << 19
DDM_EXP_MIN = -16
DDM_EXP_MAX = 5
SENTINEL = -0x5A5A5A5A5A5A5A5A
ROWS_PER_LENGTH = 40


class Case:
    def __init__(self, label, cfg, table, elem_i, elem_q, noise=0, ddm_exp=0, read_error=0):
        self.label = label
        self.cfg = cfg
        self.table = table
        self.elem_i = np.asarray(elem_i, np.int32)
        self.elem_q = np.asarray(elem_q, np.int32)
        self.noise = int(noise)
        self.ddm_exp = int(ddm_exp)
        self.read_error = int(read_error)

    def describe(self):
        length = (int(self.cfg[ref.CFG_DMLE_CTRL]) >> 8) & 0xF
        cut = slice(ref.FIRST, ref.FIRST + length)
        return (f"{self.label}: ctrl 0x{int(self.cfg[ref.CFG_DMLE_CTRL]):04x}, taus "
                f"{[int(v) for v in self.cfg[ref.CFG_DMLE_TAU1:]]}, tables {self.table[0]}, "
                f"noise 0x{self.noise:04x}, e_d {self.ddm_exp}, read_error {self.read_error}, "
                f"I {[int(v) for v in self.elem_i[cut]]}, Q {[int(v) for v in self.elem_q[cut]]}")


# Tables

def geometry_tables(name, length):
    geom = tables.dmle_geometry(name, length=length)
    label = f"{name} L = {length}"
    return label, np.array(tables.direction_words(geom), np.uint32), \
        np.array(tables.pair_words(geom), np.uint32)


def synthetic_pairs(rng, kind):
    """Pair tables that no geometry gives: random entries with zero and largest gains,
    all degenerate, and no cross terms with the largest gain (saturated ties)"""
    shape = (tables.N_STEER, tables.OFFSETS)
    if kind == "random":
        beta_i = rng.integers(-32768, 32768, shape)
        beta_q = rng.integers(-32768, 32768, shape)
        gain = rng.integers(0, 1 << 18, shape)
        gain[rng.random(shape) < 0.1] = 0
        gain[rng.random(shape) < 0.05] = (1 << 18) - 1
    elif kind == "degenerate":
        beta_i = rng.integers(-32768, 32768, shape)
        beta_q = rng.integers(-32768, 32768, shape)
        gain = np.zeros(shape, np.int64)
    else:
        beta_i = np.zeros(shape, np.int64)
        beta_q = np.zeros(shape, np.int64)
        gain = np.full(shape, (1 << 18) - 1)
    words = np.zeros(2 * tables.N_STEER * tables.OFFSETS, np.int64)
    words[0::2] = ((beta_i & 0xFFFF) | ((beta_q & 0xFFFF) << 16)).ravel()
    # Fill the ignored bits 31:18 of the gain word
    words[1::2] = (gain | (rng.integers(0, 1 << 14, shape) << 18)).ravel()
    return words.astype(np.uint32)


# Detections

def noise_word(rng):
    return int(rng.integers(0, 32)) << 11 | int(rng.integers(0, 2048))


def elements(rng, length, part_i, part_q):
    """72 elements with the subarray in 64 to 63 + L and random values elsewhere,
    which the unit must ignore"""
    elem_i = rng.integers(-FULL, FULL, 72)
    elem_q = rng.integers(-FULL, FULL, 72)
    elem_i[ref.FIRST:ref.FIRST + length] = part_i
    elem_q[ref.FIRST:ref.FIRST + length] = part_q
    return elem_i, elem_q


def thresholds(rng, n):
    choice = n % 4
    if choice == 0:
        return {}
    if choice == 1:
        return {"tau1": 0, "tau_noise": 0}
    if choice == 2:
        return {"tau1": int(rng.integers(0, 1 << 16)), "tau_noise": int(rng.integers(0, 1 << 16)),
                "tau2": int(rng.integers(0, 1 << 16))}
    return {"tau1": 0xFFFF, "tau_noise": 0xFFFF, "tau2": 0xFFFF}


def scene_row(rng, geom, n):
    """Targets of the column: singles, pairs, bridges and mirrors at random levels"""
    level = 2.0 ** rng.uniform(1, 18.5)
    kind = n % 4
    bw = tables.beamwidth(geom)
    if kind == 0:
        targets = [(rng.uniform(-1.0, 1.0), level * np.exp(1j * rng.uniform(0, 2 * np.pi)))]
        sigma2 = level * level / 10
    elif kind == 1:
        centre = rng.uniform(-0.8, 0.8)
        targets = [(centre - 0.35 * bw, level),
                   (centre + 0.35 * bw, level * np.exp(1j * rng.uniform(0, 2 * np.pi)))]
        sigma2 = level * level / 100
    elif kind == 2:
        targets = tables.bridge_targets(geom, rng, level / 2)
        sigma2 = level * level / 100
    else:
        targets = tables.mirror_targets(geom, rng, level)
        sigma2 = level * level / 100
    return tables.quantize(tables.elements(geom, targets, sigma2, rng))


def build_cases(rng):
    cases = []
    for length in range(3, 9):
        table = geometry_tables("uniform8", length)
        geom = tables.dmle_geometry("uniform8", length=length)
        for n in range(ROWS_PER_LENGTH):
            cfg = ref.config(length, **thresholds(rng, n))
            kind = n % 8
            if kind == 0:
                part = rng.integers(-FULL, FULL, (2, length))
                label = "random full scale"
            elif kind == 1:
                lsb = int(rng.integers(1, 5))
                part = rng.integers(-lsb, lsb + 1, (2, length))
                label = f"{lsb} LSB"
            elif kind == 2:
                part = rng.integers(-FULL, FULL, (2, length)) >> int(rng.integers(0, 19))
                label = "random level"
            else:
                part = scene_row(rng, geom, n)
                label = "scene"
            elem_i, elem_q = elements(rng, length, *part)
            ddm_exp = (DDM_EXP_MIN, DDM_EXP_MAX, 0,
                       int(rng.integers(DDM_EXP_MIN, DDM_EXP_MAX + 1)))[n % 4]
            cases.append(Case(f"{label}, L = {length}", cfg, table, elem_i, elem_q,
                              noise_word(rng), ddm_exp))

        # Extremes of the elements
        cfg = ref.config(length, tau1=0, tau_noise=0)
        for label, value_i, value_q in (("zero", 0, 0), ("all -2^19", -FULL, -FULL),
                                        ("all 2^19 - 1", FULL - 1, FULL - 1),
                                        ("all -1", -1, -1), ("mixed extremes", -FULL, FULL - 1)):
            elem_i, elem_q = elements(rng, length, np.full(length, value_i),
                                      np.full(length, value_q))
            cases.append(Case(f"{label}, L = {length}", cfg, table, elem_i, elem_q, 0xFFFF,
                              DDM_EXP_MIN))
            cases.append(Case(f"{label}, L = {length}", cfg, table, elem_i, elem_q, 0,
                              DDM_EXP_MAX))
        one = np.zeros(length, np.int64)
        one[length - 1] = -12345
        elem_i, elem_q = elements(rng, length, one, np.zeros(length, np.int64))
        cases.append(Case(f"one element, L = {length}", cfg, table, elem_i, elem_q))

    # Non-uniform column
    table = geometry_tables("column6", 6)
    geom = tables.dmle_geometry("column6")
    for n in range(ROWS_PER_LENGTH):
        elem_i, elem_q = elements(rng, 6, *scene_row(rng, geom, n))
        ddm_exp = int(rng.integers(DDM_EXP_MIN, DDM_EXP_MAX + 1))
        cases.append(Case("column6 scene", ref.config(6, **thresholds(rng, n)), table, elem_i,
                          elem_q, noise_word(rng), ddm_exp))

    # Pair tables of no geometry
    direction = geometry_tables("uniform8", 8)[1]
    for kind in ("random", "degenerate", "flat"):
        table = (f"synthetic {kind}", direction, synthetic_pairs(rng, kind))
        for n in range(12):
            length = int(rng.integers(3, 9))
            part = rng.integers(-FULL, FULL, (2, length)) >> int(rng.integers(0, 19))
            elem_i, elem_q = elements(rng, length, *part)
            cfg = ref.config(length, tau1=0, tau_noise=0)
            cases.append(Case(f"{kind} pairs, L = {length}", cfg, table, elem_i, elem_q,
                              noise_word(rng), 0))

    # Skipped detections
    table = geometry_tables("uniform8", 8)
    for n in range(6):
        elem_i, elem_q = elements(rng, 8, *rng.integers(-FULL, FULL, (2, 8)))
        cfg = ref.config(8, enable=n % 2 == 0)
        cases.append(Case("skipped", cfg, table, elem_i, elem_q, noise_word(rng), 0,
                          read_error=n % 2 == 0))
    return cases


# Comparison

def run_model(lib, case):
    products = np.full(1024, SENTINEL, np.int64)
    scalars = np.full(32, SENTINEL, np.int64)
    word = int(lib.mrs_dmle(case.cfg, case.table[1], case.table[2], case.elem_i, case.elem_q,
                            case.noise, case.ddm_exp, case.read_error, products, scalars))
    return word, products, scalars


def compare(lib, case):
    """Result of the NumPy datapath and the differences of the model, as text lines"""
    word, products, scalars = ref.dmle(case.cfg, case.table[1], case.table[2], case.elem_i,
                                       case.elem_q, case.noise, case.ddm_exp, case.read_error)
    got_word, got_products, got_scalars = run_model(lib, case)
    lines = []
    if got_word != word:
        lines.append(f"result: spec {ref.unpack(word)}, model {ref.unpack(got_word)}")
    if word == 0:
        return word, lines
    # Clamp T_n as the model reports it. R1 is below 2^32, so the clamp never changes
    # the residual test.
    scalars = list(scalars)
    scalars[5] = min(scalars[5], (1 << 63) - 1)
    for n, name in enumerate(ref.SCALAR_NAMES):
        if int(got_scalars[n]) != int(scalars[n]):
            lines.append(f"{name}: spec {scalars[n]}, model {int(got_scalars[n])}")
    differ = np.nonzero(got_products[:2 * ref.N_STEER] != products)[0]
    if len(differ):
        n = int(differ[0])
        lines.append(f"products: {len(differ)} differ, first r_{n // 2} {'IQ'[n % 2]} spec "
                     f"{products[n]}, model {got_products[n]}")
    return word, lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library", help="shared library of the model")
    parser.add_argument("--seed", type=int, default=0)
    args = parser.parse_args()
    lib = ref.load_model(args.library, "dmle-model-check")
    seed = args.seed or tables.load_cases()["check_seed"]
    started = time.time()

    rng = np.random.default_rng(seed)
    cases = build_cases(rng)
    print(f"dmle-model-check: {len(cases)} detections, seed {seed}", flush=True)

    failed = 0
    decided = {0: 0, 1: 0, 2: 0}
    for n, case in enumerate(cases):
        word, lines = compare(lib, case)
        decided[ref.unpack(word)["count"]] += 1
        if lines:
            failed += 1
            if failed <= 8:
                print(f"dmle-model-check: MISMATCH {case.describe()}")
                for line in lines:
                    print(f"dmle-model-check:   {line}")
        if (n + 1) % 100 == 0:
            print(f"dmle-model-check: {n + 1} detections, {failed} differ", flush=True)

    print(f"dmle-model-check: results skipped {decided[0]}, one target {decided[1]}, "
          f"two targets {decided[2]}")
    print(f"dmle-model-check: {len(cases) - failed} of {len(cases)} detections equal, "
          f"{'passed' if failed == 0 else 'FAIL'} ({time.time() - started:.0f} s)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
