#!/usr/bin/env python3
"""Velocity disambiguation model against the NumPy integer version"""

import argparse
import ctypes
import json
import os
import sys
import time

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

import vel_ref as ref  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "tests", "cases", "vel.json")

U16 = np.ctypeslib.ndpointer(np.uint16, flags="C")
I16P = ctypes.POINTER(ctypes.c_int16)

RANDOM_TESTS = 4000
RANDOM_MAPS = 40
RANDOM_ROTATIONS = 20000

# rho and mu of the even and odd frames of a 0.9 period ratio
RHO_09, MU_09 = 0x399A, 0x0106
RHO_111, MU_111 = 0x471C, 0x0123


class Tally:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0

    def check(self, condition, label, detail=""):
        if condition:
            self.passed += 1
            return True
        self.failed += 1
        if self.failed <= 20:
            print(f"{self.name}: MISMATCH {label}{': ' + detail if detail else ''}", flush=True)
        return False


def load(path):
    lib = ctypes.CDLL(path)
    for name in ("mrs_vel_dilate", "mrs_vel_test", "mrs_vel_rotate"):
        if not hasattr(lib, name):
            raise SystemExit(f"vel-model-check: {path} has no {name}")
    u32, c_int = ctypes.c_uint32, ctypes.c_int
    lib.mrs_vel_dilate.argtypes = [U16, c_int, U16]
    lib.mrs_vel_dilate.restype = None
    lib.mrs_vel_test.argtypes = [U16, c_int, c_int, c_int, u32, u32, u32, u32, u32, c_int, c_int,
                                 u32, u32]
    lib.mrs_vel_test.restype = u32
    lib.mrs_vel_rotate.argtypes = [c_int, u32, ctypes.c_int16, ctypes.c_int16, I16P, I16P]
    lib.mrs_vel_rotate.restype = None
    return lib


class Model:
    def __init__(self, lib):
        self.lib = lib

    def dilate(self, nci, n_range, kept):
        out = np.ascontiguousarray(np.asarray(kept).reshape(-1), np.uint16).copy()
        self.lib.mrs_vel_dilate(np.ascontiguousarray(np.asarray(nci).reshape(-1), np.uint16),
                                n_range, out)
        return out.reshape(ref.N_RANGE, ref.N_DOPPLER).astype(np.int64)

    def test(self, kept, case):
        kept = np.ascontiguousarray(np.asarray(kept).reshape(-1), np.uint16)
        return int(self.lib.mrs_vel_test(kept, case["rows"], case["usable"], case["k"],
                                         case["rho"], case["mu"], case["cand"], case["gain"],
                                         case["weak"], case["range"], case["doppler"],
                                         case["noise"], case["entry"]))

    def rotate(self, k, phi, x_i, x_q):
        y_i, y_q = ctypes.c_int16(), ctypes.c_int16()
        self.lib.mrs_vel_rotate(int(k), int(phi), int(x_i), int(x_q), ctypes.byref(y_i),
                                ctypes.byref(y_q))
        return y_i.value, y_q.value


def reference_word(kept, case):
    return ref.pack(*ref.test(kept, case["rows"], case["usable"], case["k"], case["rho"],
                              case["mu"], case["cand"], case["gain"], case["weak"],
                              case["range"], case["doppler"], case["noise"], case["entry"]))


def describe(case):
    fields = ("k", "rho", "mu", "cand", "gain", "weak", "rows", "range", "doppler", "noise",
              "entry", "usable")
    return ", ".join(f"{name} {case[name]:#x}" if name in ("rho", "mu", "cand", "gain", "weak",
                                                         "noise", "entry")
                     else f"{name} {case[name]}" for name in fields)


def base_case(**fields):
    case = {"k": 15, "rho": RHO_09, "mu": MU_09, "cand": 0x1000, "gain": 0, "weak": 0x0100,
            "rows": 256, "range": 128, "doppler": 10, "noise": 0x5000, "entry": 0x8000,
            "usable": 1}
    case.update(fields)
    return case


def cell(case, k):
    """(r', d') that hypothesis k of a case reads"""
    ks, _, d_prev, r_prev = ref.hypotheses(case["rho"], case["mu"], case["k"], case["range"],
                                           case["doppler"])
    n = int(np.nonzero(ks == k)[0][0])
    return int(r_prev[n]), int(d_prev[n])


def background(level=0x4000):
    return np.full((ref.N_RANGE, ref.N_DOPPLER), level, np.int64)


# Reference arithmetic against hand-worked values

def check_reference(tally):
    print("vel-model-check: reference arithmetic against worked values", flush=True)
    worked = [
        # rho, mu, doppler, k, d', r - r'
        (0x2000, 0, 63, 15, 96, 0),        # 0.5 x 1983 = 991.5 rounds up to 992
        (0x7FFF, 0, 64, -15, 0, 0),        # 32767 x -1984 / 2^14 = -3967.9 gives -3968
        (0x4000, 0x8000, 1, 0, 1, 0),      # round(-0.5, 16) is 0
        (0x5000, 0, 5, 4, 6, 0),           # 1.25 x 517 = 646.25
        (RHO_09, MU_09, 63, 15, 121, 8),   # 0.90002 x 1983 = 1784.8, 0.0040 x 1983 = 7.9
        (RHO_09, 0xFEFA, 64, -15, 6, 8),   # -1785.6 rounds to -1786, -mu x -1984 = 7.9
    ]
    for rho, mu, doppler, k, d_want, shift_want in worked:
        ks, big_d, d_prev, r_prev = ref.hypotheses(rho, mu, 15, 100, doppler)
        n = int(np.nonzero(ks == k)[0][0])
        r_shift = 100 - int(r_prev[n])
        tally.check(int(d_prev[n]) == d_want and r_shift == shift_want,
                    f"reference hypothesis rho {rho:#x} mu {mu:#x} doppler {doppler} k {k}",
                    f"D {int(big_d[n])}, d' {int(d_prev[n])} (worked {d_want}), r - r' {r_shift} "
                    f"(worked {shift_want})")
    y_i, y_q = ref.rotate(1, 16384, 32767, 32767)
    tally.check(int(y_i) == 32767 and abs(int(y_q)) <= 1,
                "reference rotation of (32767, 32767) by -45 degrees",
                f"gives ({int(y_i)}, {int(y_q)})")


# Dilation

def check_dilation(model, rng, tally):
    print("vel-model-check: dilation of random maps, Doppler wrap and range edges", flush=True)
    sizes = [1, 2, 3, 16, 17, 128, 254, 255, 256] + \
        [int(v) for v in rng.integers(1, 257, RANDOM_MAPS)]
    for n_range in sizes:
        nci = rng.integers(0, 1 << 16, (ref.N_RANGE, ref.N_DOPPLER))
        if n_range % 3 == 0:
            nci >>= int(rng.integers(0, 12))
        kept = rng.integers(0, 1 << 16, (ref.N_RANGE, ref.N_DOPPLER))
        want = ref.dilate(nci, n_range, kept)
        got = model.dilate(nci, n_range, kept)
        differ = np.argwhere(got != want)
        detail = ""
        if len(differ):
            r, d = differ[0]
            detail = f"{len(differ)} cells differ, first ({r}, {d}) model {got[r, d]} " \
                f"reference {want[r, d]}"
        tally.check(not len(differ), f"dilation of a random map, N_r {n_range}", detail)

    # Spikes at the Doppler ends and the range edges, against the written-out footprint
    for n_range in (2, 16, 256):
        for r, d in ((0, 0), (0, 127), (n_range - 1, 0), (n_range - 1, 127), (n_range // 2, 64)):
            nci = np.zeros((ref.N_RANGE, ref.N_DOPPLER), np.int64)
            nci[r, d] = 0xBEEF
            kept = np.full((ref.N_RANGE, ref.N_DOPPLER), 0x0123, np.int64)
            want = kept.copy()
            want[:n_range] = 0
            for r2 in range(max(r - 1, 0), min(r + 1, n_range - 1) + 1):
                for e in (-1, 0, 1):
                    want[r2, (d + e) % 128] = 0xBEEF
            got = model.dilate(nci, n_range, kept)
            tally.check(np.array_equal(got, want) and np.array_equal(ref.dilate(nci, n_range, kept),
                                                                     want),
                        f"dilation of a spike at ({r}, {d}), N_r {n_range}",
                        f"{int(np.sum(got != want))} cells of the model differ from the footprint")


# Hypothesis test

def placed(case, values, level=0x4000, rows_fill=None):
    """Kept map of a background level with values[k] at the cell of hypothesis k"""
    kept = background(level)
    if rows_fill is not None:
        kept[case["rows"]:] = rows_fill
    for k, value in values.items():
        r, d = cell(case, k)
        if 0 <= r < ref.N_RANGE:
            kept[r, d] = value
    return kept


def corner_cases():
    """(label, case, kept map, expected (k, resolved, weak) or None for the reference only)"""
    cases = []

    # Largest wrap counts at both ends of the signed bin. With mu = 0 a rho of 0.9 reads
    # one cell for hypotheses 10 apart.
    for doppler, k, mu in ((64, -15, MU_09), (63, 15, MU_09), (64, -15, 0xFEFA), (63, 15, 0xFEFA),
                           (64, -15, 0), (63, 15, 0)):
        case = base_case(doppler=doppler, mu=mu)
        cases.append((f"D = {(doppler if doppler < 64 else doppler - 128) + 128 * k}, mu {mu:#x}",
                      case, placed(case, {k: 0x8000}), (k, 1, 0) if mu else (0, 0, 1)))

    # K from 1 to 15 with the target at the last hypothesis, and one beyond K
    for k_max in (1, 2, 7, 14, 15):
        for sign in (1, -1):
            case = base_case(k=k_max, doppler=30)
            cases.append((f"K {k_max}, target at k = {sign * k_max}", case,
                          placed(case, {sign * k_max: 0x8000}), (sign * k_max, 1, 0)))
        wide = base_case(k=15, doppler=30)
        target = placed(wide, {k_max + 1: 0x8000}) if k_max < 15 else background()
        case = base_case(k=k_max, doppler=30)
        cases.append((f"K {k_max}, target beyond K", case, target, (0, 0, 0)))

    # Range edges: r' at -1, 0, rows - 1 and rows, with rows below N_r and stale rows above
    for mu in (MU_09, 0xFEFA):
        for doppler, k in ((63, 15), (64, -15)):
            for rows in (256, 200, 17, 2):
                probe = base_case(doppler=doppler, mu=mu, rows=rows)
                shift = probe["range"] - cell(probe, k)[0]
                for r_prev, inside in ((-1, False), (0, True), (rows - 1, True), (rows, False)):
                    r = r_prev + shift
                    if not 0 <= r < 256:
                        continue
                    case = base_case(doppler=doppler, mu=mu, rows=rows, range=r)
                    kept = background(0x1000)
                    kept[rows:] = 0xF000
                    if 0 <= r_prev < 256:
                        kept[r_prev, cell(case, k)[1]] = 0x8000
                    want = (k, 1, 0) if inside else (0, 0, 0)
                    cases.append((f"r' = {r_prev}, rows {rows}, mu {mu:#x}, k {k}", case, kept,
                                  want))

    # Aliasing rho of 1.25 with mu = 0: hypotheses 4 apart read one cell
    for k_max in (1, 2, 4, 15):
        case = base_case(rho=0x5000, mu=0, k=k_max, doppler=20)
        want = (1, 1, 0) if k_max < 3 else (0, 0, 1)
        cases.append((f"rho 1.25, mu 0, K {k_max}", case, placed(case, {1: 0x8000}), want))
    case = base_case(rho=0x5000, mu=0, k=2, doppler=20)
    cases.append(("rho 1.25, mu 0, K 2, k = 2", case, placed(case, {2: 0x8000}), (0, 0, 1)))
    case = base_case(rho=0x5000, mu=0, k=15, doppler=100)
    cases.append(("rho 1.25, mu 0, K 15, k = -7", case, placed(case, {-7: 0x8000}), (0, 0, 1)))

    # Exact tie, and rivals at and beyond the weak margin
    case = base_case(doppler=5)
    cases.append(("exact tie", case, placed(case, {3: 0x7000, -2: 0x9000}), (0, 0, 1)))
    for weak in (0, 1, 0x0100, 0xFFFF):
        for gap in (0, 1, weak, weak + 1):
            if gap > 0x7FFF:
                continue
            case = base_case(doppler=5, weak=weak, entry=0x8000)
            kept = placed(case, {3: 0x8000, -2: 0x8000 + gap})
            want = (0, 0, 1) if gap <= weak else (3, 1, 0)
            cases.append((f"weak margin {weak:#x}, rival {gap} above", case, kept, want))

    # Candidate threshold, strict and in 17 bits
    for noise, cand in ((0x5000, 0x1000), (0xFFFF, 0xFFFF), (0xFFFF, 0), (0, 0), (0x8000, 0x7FFF)):
        limit = noise + cand
        for value, want in ((limit, False), (limit + 1, True)):
            if value > 0xFFFF:
                continue
            case = base_case(noise=noise, cand=cand, entry=value, doppler=40)
            kept = placed(case, {-6: value}, level=0)
            cases.append((f"candidate at N + C {'+ 1' if want else ''}, N {noise:#x}, C {cand:#x}",
                          case, kept, (-6, 1, 0) if want else (0, 0, 0)))
    case = base_case(noise=0xFFFF, cand=0xFFFF, doppler=40)
    cases.append(("N + C above every map value", case, placed(case, {-6: 0xFFFF}, level=0xFFFF),
                  (0, 0, 0)))
    cases.append(("no candidate", base_case(), background(0x1000), (0, 0, 0)))

    # Gain moves the best candidate
    for gain, want in ((0, 2), (0x1000, 2), (0xF000, -9), (0x8000, -9), (0x7FFF, 2)):
        case = base_case(doppler=12, gain=gain, entry=0x9000, weak=0x0100)
        kept = placed(case, {2: 0x9000, -9: 0xA000}, level=0x1000)
        cases.append((f"gain {gain:#x}", case, kept, (want, 1, 0)))

    # Map not usable
    case = base_case(doppler=63, usable=0)
    cases.append(("map not usable", case, placed(case, {15: 0x8000}), (0, 0, 0)))

    # rho at both limits
    for rho in (0x2000, 0x7FFF):
        for doppler, k in ((63, 15), (64, -15), (0, 1), (127, -1)):
            case = base_case(rho=rho, mu=0x0200, doppler=doppler)
            cases.append((f"rho {rho:#x}, doppler {doppler}, k {k}", case,
                          placed(case, {k: 0x8000}), (k, 1, 0)))
    return cases


def random_case(rng):
    k_max = int(rng.integers(1, 16))
    rho = int(rng.choice([0x2000, 0x7FFF, RHO_09, RHO_111, 0x5000, 0x4000,
                          int(rng.integers(0x2000, 0x8000))]))
    mu = int(rng.choice([0, MU_09, 0xFEFA, 0x8000, 0x7FFF, int(rng.integers(0, 1 << 16)),
                         int(rng.integers(-0x300, 0x300)) & 0xFFFF]))
    rows = int(rng.choice([256, int(rng.integers(2, 257))]))
    noise = int(rng.integers(0x3000, 0x6000))
    case = {"k": k_max, "rho": rho, "mu": mu,
            "cand": int(rng.choice([0, 0x1000, int(rng.integers(0, 0x3000))])),
            "gain": int(rng.choice([0, int(rng.integers(-0x800, 0x800)) & 0xFFFF,
                                    int(rng.integers(0, 1 << 16))])),
            "weak": int(rng.choice([0, 0x0100, 0xFFFF, int(rng.integers(0, 0x800))])),
            "rows": rows, "range": int(rng.integers(0, 256)), "doppler": int(rng.integers(0, 128)),
            "noise": noise, "entry": int(rng.integers(0x5000, 0xA000)),
            "usable": int(rng.random() < 0.97)}

    # Noise, clutter, stale rows and targets at some of the hypotheses
    kept = rng.integers(noise - 0x800, noise + 0x800, (ref.N_RANGE, ref.N_DOPPLER))
    clutter = rng.random(kept.shape) < 0.02
    kept[clutter] = rng.integers(0x6000, 0xB000, int(clutter.sum()))
    for k in rng.integers(-k_max, k_max + 1, int(rng.integers(0, 4))):
        r, d = cell(case, int(k))
        if 0 <= r < 256:
            kept[max(r - 1, 0):r + 2, [(d - 1) % 128, d, (d + 1) % 128]] = \
                int(rng.integers(0x6000, 0xB000))
    return case, kept


def check_hypotheses(model, rng, tally):
    print("vel-model-check: hypothesis test, corner cases", flush=True)
    for label, case, kept, want in corner_cases():
        word = reference_word(kept, case)
        got = model.test(kept, case)
        detail = f"model {ref.unpack(got)}, reference {ref.unpack(word)}" + \
            (f", expected {want}" if want is not None else "") + f"; {describe(case)}"
        ok = got == word and (want is None or ref.unpack(word) == want)
        tally.check(ok, label, detail)

    print(f"vel-model-check: hypothesis test, {RANDOM_TESTS} random detections", flush=True)
    outcomes = {"resolved": 0, "weak": 0, "none": 0}
    wraps = set()
    for n in range(RANDOM_TESTS):
        case, kept = random_case(rng)
        word = reference_word(kept, case)
        got = model.test(kept, case)
        k, resolved, weak = ref.unpack(word)
        outcomes["resolved" if resolved else ("weak" if weak else "none")] += 1
        if resolved:
            wraps.add(k)
        tally.check(got == word, f"random detection {n}",
                    f"model {ref.unpack(got)}, reference {ref.unpack(word)}; {describe(case)}")
    print(f"vel-model-check: random outcomes resolved {outcomes['resolved']}, weak "
          f"{outcomes['weak']}, no candidate or no map {outcomes['none']}, {len(wraps)} "
          "wrap counts resolved", flush=True)
    tally.check(min(outcomes.values()) >= RANDOM_TESTS // 20 and len(wraps) == 31,
                "random detections reach every outcome and every wrap count",
                f"{outcomes}, wrap counts {sorted(wraps)}")


# Rotation

def check_rotation(model, rng, tally):
    print("vel-model-check: rotation of every slot of a 12-slot table", flush=True)
    phase = [int(np.floor(2**24 * t / (12 * 128) + 0.5)) for t in range(12)]
    levels = [(1000, -2000), (-32768, 0), (12345, 31000), (-1, -1), (0, 0)]
    for t, phi in enumerate(phase):
        bad = 0
        far = 0
        for k in range(-15, 16):
            for x_i, x_q in levels:
                got = model.rotate(k, phi, x_i, x_q)
                want = tuple(int(v) for v in ref.rotate(k, phi, x_i, x_q))
                bad += got != want
                turns = ((128 * k * phi) % (1 << 24)) / float(1 << 24)
                exact = complex(x_i, x_q) * np.exp(-2j * np.pi * turns)
                if max(abs(exact.real), abs(exact.imag)) < 32767:
                    far += abs(got[0] - exact.real) > 2 or abs(got[1] - exact.imag) > 2
        tally.check(bad == 0 and far == 0, f"slot {t} of 12, k -15 to 15",
                    f"{bad} differ from the reference, {far} more than 2 LSB from "
                    "exp(-j 2 pi theta)")

    print("vel-model-check: rotation corner cases", flush=True)
    corner = [
        ("full scale at -45 degrees saturates I", 1, 16384, 32767, 32767, (32767, None)),
        ("full scale at -135 degrees saturates Q", 3, 16384, -32768, -32768, (None, 32767)),
        ("negative full scale at -45 degrees saturates I", 1, 16384, -32768, -32768,
         (-32768, None)),
        ("k = 0 leaves the element", 0, 0x123456, -32768, 32767, (-32768, 32767)),
        ("zero phase step leaves the element", 15, 0, 32767, -32768, (32767, -32768)),
        ("phase step bits above 23 ignored", 7, 0xFF000000 | 16384, 20000, -5000, None),
        ("k = -15 with the largest phase step", -15, 0xFFFFFF, 32767, 32767, None),
    ]
    for label, k, phi, x_i, x_q, want in corner:
        got = model.rotate(k, phi, x_i, x_q)
        reference = tuple(int(v) for v in ref.rotate(k, phi & 0xFFFFFF, x_i, x_q))
        ok = got == reference
        if want is not None:
            ok &= all(w is None or g == w for g, w in zip(got, want))
        tally.check(ok, label, f"model {got}, reference {reference}, expected {want}")

    print(f"vel-model-check: rotation of {RANDOM_ROTATIONS} random elements", flush=True)
    bad = 0
    saturated = 0
    for _ in range(RANDOM_ROTATIONS):
        k = int(rng.integers(-15, 16))
        phi = int(rng.integers(0, 1 << 24))
        x_i, x_q = (int(v) for v in rng.integers(-32768, 32768, 2))
        got = model.rotate(k, phi, x_i, x_q)
        want = tuple(int(v) for v in ref.rotate(k, phi, x_i, x_q))
        saturated += 32767 in want or -32768 in want
        if not tally.check(got == want, "random rotation",
                           f"k {k}, phi {phi:#x}, x ({x_i}, {x_q}): model {got}, reference {want}"):
            bad += 1
    print(f"vel-model-check: {bad} random rotations differ, {saturated} saturate", flush=True)
    tally.check(saturated > 0, "random rotations include saturated results")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library", help="shared library of the model")
    parser.add_argument("--seed", type=int, default=0)
    args = parser.parse_args()
    started = time.time()
    with open(CASES, encoding="ascii") as handle:
        cases = json.load(handle)
    seed = args.seed or cases["check_seed"]
    model = Model(load(args.library))
    rng = np.random.default_rng(seed)
    tally = Tally("vel-model-check")
    print(f"vel-model-check: seed {seed}", flush=True)

    check_reference(tally)
    check_dilation(model, rng, tally)
    check_hypotheses(model, rng, tally)
    check_rotation(model, rng, tally)

    print(f"vel-model-check: {tally.passed} passed, {tally.failed} failed "
          f"({time.time() - started:.0f} s)")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
