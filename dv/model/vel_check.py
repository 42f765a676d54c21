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
from check_tally import Tally  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scenes"))

import mrs_scene  # noqa: E402
import mrs_vel_scene  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases", "vel.json")

U16 = np.ctypeslib.ndpointer(np.uint16, flags="C")
U32 = np.ctypeslib.ndpointer(np.uint32, flags="C")
U64 = np.ctypeslib.ndpointer(np.uint64, flags="C")
I16 = np.ctypeslib.ndpointer(np.int16, flags="C")
I32 = np.ctypeslib.ndpointer(np.int32, flags="C")
I64 = np.ctypeslib.ndpointer(np.int64, flags="C")
I16P = ctypes.POINTER(ctypes.c_int16)

RANDOM_TESTS = 4000
RANDOM_MAPS = 40
RANDOM_ROTATIONS = 20000

# rho and mu of the even and odd frames of a 0.9 period ratio
RHO_09, MU_09 = 0x399A, 0x0106
RHO_111, MU_111 = 0x471C, 0x0123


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


def load_block(lib):
    vp, u32, u64 = ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint64
    for name in ("mrs_model_frame_vel_config", "mrs_model_vel_tag", "mrs_pcw_record_vel",
                 "mrs_pcw_summary_vel"):
        if not hasattr(lib, name):
            raise SystemExit(f"vel-model-check: the model has no {name}")
    lib.mrs_model_new.restype = vp
    lib.mrs_model_free.argtypes = [vp]
    lib.mrs_model_reset.argtypes = [vp]
    lib.mrs_model_apb_write.argtypes = [vp, u32, u32, u32]
    lib.mrs_model_apb_read.argtypes = [vp, u32, ctypes.POINTER(u32)]
    lib.mrs_model_stream_beat.argtypes = [vp, u64, u32, u32]
    lib.mrs_model_entry_count.argtypes = [vp]
    lib.mrs_model_entry_count.restype = u32
    lib.mrs_model_entry.argtypes = [vp, u32, U32]
    lib.mrs_model_mem_read.argtypes = [vp, u64, ctypes.c_char_p, u64]
    lib.mrs_model_error_range.argtypes = [vp, u64, u64, u32]
    lib.mrs_model_clear_error_ranges.argtypes = [vp]
    lib.mrs_model_mem_write.argtypes = [vp, u64, ctypes.c_char_p, u64]
    lib.mrs_model_protect_range.argtypes = [vp, u64, u64]
    lib.mrs_model_frame_done.argtypes = [vp, u32]
    lib.mrs_model_frame_config.argtypes = [vp, u32, U32]
    lib.mrs_model_frame_vel_config.argtypes = [vp, u32, U32]
    lib.mrs_model_vel_tag.argtypes = [vp, ctypes.POINTER(u32), ctypes.POINTER(u32)]
    lib.mrs_model_armed.argtypes = [vp]
    lib.mrs_doppler_fft.argtypes = [U32, U32, u32, U32, U32]
    lib.mrs_doppler_fft.restype = u32
    lib.mrs_cfar.argtypes = [U32, U16, U64, U32, U32]
    lib.mrs_cfar.restype = u32
    lib.mrs_snap_calibrate.argtypes = [U32, U32, U32, I32, I32]
    lib.mrs_bf.argtypes = [U32, I32, I32, u32]
    lib.mrs_bf.restype = u64
    lib.mrs_dml1.argtypes = [U32, U32, I32, I32, u32, u32, u32, I64, I64]
    lib.mrs_dml1.restype = u64
    lib.mrs_dml2.argtypes = [U32, U32, I64, I64]
    lib.mrs_dml2.restype = u64
    lib.mrs_bfp_decode.argtypes = [U32, I16, I16]
    lib.mrs_bfp_decode.restype = ctypes.c_int
    lib.mrs_pcw_record_full.argtypes = [u32, u32, u64, u64, u64, u64, u32, u32, U32, u32,
                                        ctypes.c_void_p, u64]
    lib.mrs_pcw_summary_full.argtypes = [u32] * 10 + [U32] + [u32] * 4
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


# Block model

CFG_INDEX = {name: (offset - 0x100) // 4 for name, offset in mrs_scene.CFG_OFFSETS.items()
             if 0x100 <= offset < 0x180}
VEL_INDEX = {name: (offset - ref.VEL_BASE) // 4 for name, offset in
             mrs_vel_scene.VEL_OFFSETS.items()}
BLOCK_SPEC = {"n_tx": 4, "n_loop": 64, "n_samp": 32, "n_range": 32, "recip_ns": 0,
              "range_shift": 0xF8, "doppler_shift": 0x21, "cfar_ctrl": 0x12083330,
              "cfar_scale": 0x0180, "dml_tau_noise": 1026}
RING_BASE = 0x20000000
CUBE_BYTES = 25165824


def block_config(**fields):
    spec = dict(mrs_scene.CFG_DEFAULTS)
    spec.update(BLOCK_SPEC)
    spec.update(fields)
    values = mrs_scene.config_words(spec)
    cfg = np.zeros(32, np.uint32)
    for name, value in values.items():
        if name in CFG_INDEX:
            cfg[CFG_INDEX[name]] = value & 0xFFFFFFFF
    return cfg


def vel_words(registers):
    words = np.array(ref.VEL_RESET, np.uint32)
    for name, value in registers.items():
        words[VEL_INDEX[name]] = value
    return words


class Block:
    """Block model instance, driven as the testbench drives the RTL"""

    def __init__(self, lib, sets, large):
        self.lib = lib
        self.handle = ctypes.c_void_p(lib.mrs_model_new())
        self.refused = 0
        self.released = 0
        self.write(0x02C, 16)
        self.write(0x024, RING_BASE)
        for table_set, small in enumerate(sets):
            self.tables(small, table_set)
        self.write(0x004, 2)
        self.tables(large)
        self.write(0x004, 0)

    def __del__(self):
        self.lib.mrs_model_free(self.handle)

    def write(self, addr, data, strb=0xF):
        error = self.lib.mrs_model_apb_write(self.handle, addr, int(data) & 0xFFFFFFFF, strb)
        self.refused += error
        return error

    def read(self, addr):
        data = ctypes.c_uint32()
        error = self.lib.mrs_model_apb_read(self.handle, addr, ctypes.byref(data))
        return data.value, error

    def tables(self, tables, table_set=0):
        for table_id, words in tables.items():
            self.write(0x038, table_id | (table_set << 8))
            self.write(0x03C, 0)
            for word in words:
                self.write(0x040, word)

    def configure(self, cfg, vel):
        for k, word in enumerate(cfg):
            self.write(0x100 + 4 * k, int(word))
        for k, word in enumerate(vel):
            self.write(ref.VEL_BASE + 4 * k, int(word))
        return self.write(0x004, 1)

    def release(self):
        words = np.zeros(8, np.uint32)
        count = self.lib.mrs_model_entry_count(self.handle)
        for n in range(self.released, count):
            self.lib.mrs_model_entry(self.handle, n, words)
            if words[0] >> 30 == 2:
                self.lib.mrs_model_frame_done(self.handle, int(words[0]) & 0xFFFF)
        self.released = count

    def stream(self, beats):
        self.release()
        beat = self.lib.mrs_model_stream_beat
        for data, user, last in zip(*(part.tolist() for part in beats)):
            beat(self.handle, data, user, last)

    def entries(self, first=0):
        words = np.zeros(8, np.uint32)
        result = []
        for n in range(first, self.lib.mrs_model_entry_count(self.handle)):
            self.lib.mrs_model_entry(self.handle, n, words)
            result.append(words.copy())
        return result

    def memory(self, addr, count):
        buffer = ctypes.create_string_buffer(count)
        self.lib.mrs_model_mem_read(self.handle, addr, buffer, count)
        return np.frombuffer(buffer.raw, np.uint32).copy()

    def tag(self):
        frame, rows = ctypes.c_uint32(), ctypes.c_uint32()
        valid = self.lib.mrs_model_vel_tag(self.handle, ctypes.byref(frame), ctypes.byref(rows))
        return valid, frame.value, rows.value


def frame_beats(words):
    """Beats of a frame as arrays (data, user, last), frame start on the first"""
    n_loop, n_tx, n_rx, n_samp = words.shape
    data = words[..., 0::2].astype(np.uint64) | (words[..., 1::2].astype(np.uint64) << 32)
    loop, slot, rx, _ = np.meshgrid(np.arange(n_loop), np.arange(n_tx), np.arange(n_rx),
                                    np.arange(n_samp // 2), indexing="ij")
    user = (rx | (slot << 4) | (loop << 8)).astype(np.uint32)
    last = np.zeros(data.shape, np.uint32)
    last[..., -1] = 1
    user = user.ravel()
    user[0] |= 0x8000
    return data.ravel(), user, last.ravel()


class Expected:
    """Records and summaries from the unit functions and the NumPy version, with the
    kept map and its tag tracked across frames"""

    def __init__(self, lib, sets, large):
        self.lib = lib
        self.sets = [{k: np.array(v, np.uint32) for k, v in small.items()} for small in sets]
        self.direction = np.array(large[5], np.uint32)
        self.pair = np.array(large[6], np.uint32)
        self.kept = np.zeros((ref.N_RANGE, ref.N_DOPPLER), np.int64)
        self.valid = False
        self.tag_frame = 0
        self.rows = 0

    def doppler(self, block, frame, cfg):
        """Doppler outputs y (range, Doppler, 192) from the frame's range cube in memory"""
        n_tx, n_loop, n_range = int(cfg[0]), int(cfg[1]), int(cfg[3])
        slot = frame & 1
        base = int(cfg[CFG_INDEX["rc_base1_lo" if slot else "rc_base0_lo"]]) & 0xFFFFF000
        bfp = int(cfg[CFG_INDEX["cube_format"]]) & 1
        y = np.zeros((n_range, 128, 192), np.uint32)
        events = 0
        column = np.zeros(128, np.uint32)
        small = self.sets[int(cfg[CFG_INDEX["table_set"]]) & 1]
        window = small[1]
        i = np.zeros(16, np.int16)
        q = np.zeros(16, np.int16)
        for b in range(n_range // 2):
            for t in range(n_tx):
                samples = np.zeros((2, 16, 128), np.uint32)
                if bfp:
                    tile = block.memory(base + (b * 6 + t // 2) * 128 * 128, 128 * 128)
                    for loop in range(n_loop):
                        for r in range(2):
                            j = 2 * (t & 1) + r
                            self.lib.mrs_bfp_decode(tile[(loop * 4 + j) * 8:][:8].copy(), i, q)
                            samples[r, :, loop] = (i.astype(np.uint32) & 0xFFFF) | \
                                ((q.astype(np.uint32) & 0xFFFF) << 16)
                else:
                    tile = block.memory(base + (b * 12 + t) * 128 * 128, 128 * 128)
                    units = tile.reshape(128, 16, 2)
                    for r in range(2):
                        samples[r, :, :n_loop] = units[:n_loop, :, r].T
                for r in range(2):
                    for x in range(16):
                        events += self.lib.mrs_doppler_fft(
                            cfg, window, int(small[2][t]),
                            np.ascontiguousarray(samples[r, x]), column)
                        y[2 * b + r, :, 16 * t + x] = column
        return y, events

    def snapshot(self, block, frame, cfg, r, d):
        slot = frame & 1
        base = int(cfg[CFG_INDEX["dc_base1_lo" if slot else "dc_base0_lo"]]) & 0xFFFFF000
        if not int(cfg[CFG_INDEX["cube_format"]]) & 1:
            return block.memory(base + (r * 128 + d) * 768, 768)
        n_tx = int(cfg[0])
        raw = block.memory(base + (r * 128 + d) * 384, 384)
        words = np.zeros(192, np.uint32)
        i = np.zeros(16, np.int16)
        q = np.zeros(16, np.int16)
        for t in range(4 * ((n_tx + 3) // 4)):
            self.lib.mrs_bfp_decode(raw[8 * t:8 * t + 8].copy(), i, q)
            words[16 * t:16 * t + 16] = (i.astype(np.uint32) & 0xFFFF) | \
                ((q.astype(np.uint32) & 0xFFFF) << 16)
        return words

    def results(self, cfg, vel, frame, nci, listing):
        """(k, resolved, weak) of every list entry, then the dilation of this frame"""
        usable = self.valid and self.tag_frame == (frame - 1) & 0xFFFF
        rho, mu = ref.frame_pair(vel, frame)
        results = []
        for det in listing:
            r, d, noise = (det >> 32) & 0xFF, (det >> 25) & 0x7F, det & 0xFFFF
            results.append(ref.test(self.kept, self.rows, usable, (int(vel[ref.CTRL]) >> 8) & 0xF,
                                    rho, mu, int(vel[ref.CAND]), int(vel[ref.GAIN]),
                                    int(vel[ref.WEAK]), r, d, noise, int(nci[r, d])))
        n_range = int(cfg[3])
        self.kept = ref.dilate(nci, n_range, self.kept)
        self.valid, self.tag_frame, self.rows = True, frame & 0xFFFF, n_range
        return results, not usable

    def record(self, block, frame, cfg, seq, det, result, read_error, requests, events):
        """Record words, DML1 word and whether a request was made"""
        r, d, noise = (det >> 32) & 0xFF, (det >> 25) & 0x7F, det & 0xFFFF
        k, resolved, weak = result
        small = self.sets[int(cfg[CFG_INDEX["table_set"]]) & 1]
        snapshot = np.zeros(192, np.uint32) if read_error else \
            self.snapshot(block, frame, cfg, r, d)
        if resolved and k and not read_error:
            snapshot = ref.rotate_snapshot(k, small[2], snapshot)
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        self.lib.mrs_snap_calibrate(small[3], small[4],
                                    np.ascontiguousarray(snapshot, np.uint32), elem_i, elem_q)
        if read_error:
            elem_i[:] = 0
            elem_q[:] = 0
        bf = int(self.lib.mrs_bf(cfg, elem_i, elem_q, noise))
        products = np.zeros(512, np.int64)
        scalars = np.zeros(4, np.int64)
        dml1 = int(self.lib.mrs_dml1(cfg, self.direction, elem_i[:64].copy(), elem_q[:64].copy(),
                                     noise, read_error, requests, products, scalars))
        dml2 = 0
        if (dml1 >> 1) & 1:
            dml2 = int(self.lib.mrs_dml2(cfg, self.pair, products, scalars))
        words = np.zeros(8, np.uint32)
        self.lib.mrs_pcw_record_full(frame, seq, det, bf, dml1, dml2, 1 << 4 if events else 0,
                                     read_error, words, 0, None, 0)
        return words, dml1

    def frame(self, block, frame, cfg, vel, aborted=False, error_rows=()):
        """Records and summary of a TDM frame, and whether it found no usable map"""
        vel_on = int(vel[ref.CTRL]) & 1
        n_tx, n_range = int(cfg[0]), int(cfg[3])
        records = []
        length = total = drops = events = requests = read_errors = resolved_count = 0
        capped = False
        no_map = bool(vel_on)
        if aborted or not vel_on:
            self.valid = False
        if not aborted:
            y, events = self.doppler(block, frame, cfg)
            nci = ref.nci_map(y, n_range, 16 * n_tx)
            listing = np.zeros(4096, np.uint64)
            counts = np.zeros(2, np.uint32)
            length = int(self.lib.mrs_cfar(cfg, nci.astype(np.uint16).ravel(), listing,
                                           counts[0:1], counts[1:2]))
            total, drops = int(counts[0]), int(counts[1])
            listing = [int(det) for det in listing[:length]]
            results = [(0, 0, 0)] * length
            if vel_on:
                results, no_map = self.results(cfg, vel, frame, nci, listing)
            for seq, det in enumerate(listing):
                read_error = int(((det >> 32) & 0xFF) in error_rows)
                words, dml1 = self.record(block, frame, cfg, seq, det, results[seq], read_error,
                                          requests, events)
                requests += (dml1 >> 1) & 1
                capped |= bool(dml1 & 1)
                read_errors += read_error
                k, resolved, weak = results[seq]
                if vel_on:
                    d = (det >> 25) & 0x7F
                    words[5] = ((d if d < 64 else d - 128) + 128 * k) & 0xFFF
                    words[6] |= np.uint32((resolved << 30) | (weak << 31))
                resolved_count += resolved
                records.append(words)

        flags = (1 if aborted else 0) | (16 if events else 0) | (32 if drops else 0) | \
            (64 if capped else 0) | (128 if read_errors else 0)
        summary = np.zeros(8, np.uint32)
        self.lib.mrs_pcw_summary_full(frame, length, min(total, 0xFFFF), min(drops, 0xFFFF), 0,
                                      requests, flags, 0, min(events, 0xFFFF), read_errors,
                                      summary, 0, 0, 0, 0)
        if vel_on:
            summary[3] |= np.uint32((1 << 27) | (int(no_map) << 28))
            summary[6] = resolved_count
        return records, summary, no_map


def compare_frame(tally, label, got, want_records, want_summary):
    records = [w for w in got if w[0] >> 30 == 1]
    summaries = [w for w in got if w[0] >> 30 == 2]
    ok = len(records) == len(want_records) and len(summaries) == 1
    detail = f"{len(records)} records and {len(summaries)} summaries, expected " \
        f"{len(want_records)} and 1"
    if ok:
        for seq, (a, b) in enumerate(zip(records, want_records)):
            if not np.array_equal(a, b):
                ok = False
                detail = f"record {seq} differs: model {[hex(int(v)) for v in a]}, expected " \
                    f"{[hex(int(v)) for v in b]}"
                break
    if ok and not np.array_equal(summaries[0], want_summary):
        ok = False
        detail = f"summary differs: model {[hex(int(v)) for v in summaries[0]]}, expected " \
            f"{[hex(int(v)) for v in want_summary]}"
    tally.check(ok, label, detail)
    return records


def outcome_counts(records):
    resolved = sum(int(w[6]) >> 30 & 1 for w in records)
    weak = sum(int(w[6]) >> 31 & 1 for w in records)
    wrapped = sum(int(w[6]) >> 30 & 1 and not -64 <= ref.signed(int(w[5]), 12) < 64
                  for w in records)
    return resolved, weak, wrapped


def check_registers(lib, small, large, tally):
    print("vel-model-check: block registers, masks, armed writes and commit checks", flush=True)
    block = Block(lib, [small], large)
    values = [block.read(ref.VEL_BASE + 4 * k) for k in range(ref.VEL_WORDS)]
    tally.check(values == [(v, 0) for v in ref.VEL_RESET], "velocity registers reset",
                f"read {values}")
    for k in range(ref.VEL_WORDS):
        block.write(ref.VEL_BASE + 4 * k, 0xFFFFFFFF)
    values = [block.read(ref.VEL_BASE + 4 * k)[0] for k in range(ref.VEL_WORDS)]
    tally.check(values == list(ref.VEL_MASK) and block.refused == 0, "velocity register masks",
                f"read {[hex(v) for v in values]}")
    block.write(ref.VEL_BASE + 4 * ref.WEAK, 0x1234)
    block.write(ref.VEL_BASE + 4 * ref.WEAK, 0xFFAB, 0x1)
    tally.check(block.read(ref.VEL_BASE + 4 * ref.WEAK)[0] == 0x12AB, "byte strobes",
                f"read {block.read(ref.VEL_BASE + 4 * ref.WEAK)[0]:#x}")
    for addr in (0x180, 0x1BC, 0x1E0, 0x1FC, 0x200):
        read_error = block.read(addr)[1]
        write_error = lib.mrs_model_apb_write(block.handle, addr, 1, 0xF)
        tally.check(read_error == 1 and write_error == 1, f"{addr:#05x} unmapped",
                    f"read error {read_error}, write error {write_error}")
    tally.check(all(block.read(0x100 + 4 * k)[1] == 0 for k in range(32)),
                "pending set at 0x100 still 32 words")

    # Commit checks, applied only with ENABLE set
    timing = mrs_vel_scene.Interleave(n_tx=4)
    good = vel_words(timing.registers())
    cfg = block_config()
    ddm = block_config(mimo_mode=1, n_ddm=3)
    trials = [("K = 0", cfg, {ref.CTRL: 0x0001}, False),
              ("rho even 0x1FFF", cfg, {ref.RHO_EVEN: 0x1FFF}, False),
              ("rho odd 0x8000", cfg, {ref.RHO_ODD: 0x8000}, False),
              ("rho even 0xFFFF", cfg, {ref.RHO_EVEN: 0xFFFF}, False),
              ("rho odd 0x0000", cfg, {ref.RHO_ODD: 0}, False),
              ("DDM frame", ddm, {}, False),
              ("rho 0x2000 and 0x7FFF, K = 1", cfg, {ref.RHO_EVEN: 0x2000, ref.RHO_ODD: 0x7FFF,
                                                     ref.CTRL: 0x0101}, True),
              ("K = 0, bad rho and DDM with ENABLE 0", ddm, {ref.CTRL: 0, ref.RHO_EVEN: 0,
                                                            ref.RHO_ODD: 0xFFFF}, True)]
    for label, trial_cfg, changes, accepted in trials:
        trial = Block(lib, [small], large)
        words = good.copy()
        for index, value in changes.items():
            words[index] = value
        error = trial.configure(trial_cfg, words)
        armed = lib.mrs_model_armed(trial.handle)
        tally.check(error == (0 if accepted else 1) and armed == (1 if accepted else 0),
                    f"commit with {label} {'accepted' if accepted else 'refused'}",
                    f"PSLVERR {error}, armed {armed}")
        if accepted:
            refused = [trial.write(ref.VEL_BASE + 4 * k, 0) for k in range(ref.VEL_WORDS)]
            kept = [trial.read(ref.VEL_BASE + 4 * k) for k in range(ref.VEL_WORDS)]
            tally.check(refused == [1] * ref.VEL_WORDS and
                        kept == [(int(v), 0) for v in words & np.array(ref.VEL_MASK)],
                        f"writes refused while armed after the commit with {label}",
                        f"PSLVERR {refused}, read {kept}")


def preload_comb(block, cfg, rng):
    """Range cube whose Doppler spectrum is zero at every odd bin of every even range bin
    and at every bin of the odd ones, so every even cell is a local maximum. Writes to the
    cube are dropped from then on."""
    base = int(cfg[CFG_INDEX["rc_base0_lo"]])
    n_tx, n_range = int(cfg[0]), int(cfg[3])
    for b in range(n_range // 2):
        half = rng.integers(-300, 301, (n_tx, 64, 16, 2))
        loops = np.concatenate([half, half], axis=1)
        units = np.zeros((n_tx, 128, 16, 2), np.uint32)
        units[:, :, :, 0] = (loops[..., 0] & 0xFFFF) | ((loops[..., 1] & 0xFFFF) << 16)
        for t in range(n_tx):
            addr = base + (b * 12 + t) * 128 * 128
            block.lib.mrs_model_mem_write(block.handle, addr, units[t].tobytes(), 128 * 128)
    block.lib.mrs_model_protect_range(block.handle, base, base + CUBE_BYTES)


def block_plan():
    """Frames of the block run: number, label, configuration name, feature and options"""
    return [
        (0, "first frame, no map", "plain", True, {}),
        (1, "kept map of frame 0", "plain", True, {}),
        (2, "snapshot read errors", "plain", True, {"error_rows": (8, 16)}),
        (3, "feature off", "plain", False, {}),
        (4, "after a frame with the feature off", "plain", True, {}),
        (5, "kept map of frame 4", "plain", True, {}),
        (6, "aborted", "plain", True, {"abort": True}),
        (7, "after an aborted frame", "plain", True, {}),
        (8, "BFP cube", "bfp", True, {}),
        (9, "DDM frame, feature off", "ddm", False, {}),
        (10, "after a DDM frame", "plain", True, {}),
        (11, "kept map of frame 10", "plain", True, {}),
        (12, "list overflow", "overflow", True, {}),
    ]


def check_block(lib, cases, tally):
    print("vel-model-check: block model over interleaved frames", flush=True)
    rng = np.random.default_rng(cases["block_seed"])
    array = mrs_scene.Array(cases["array_seed"])
    timing = mrs_vel_scene.Interleave(n_tx=4, n_loop=BLOCK_SPEC["n_loop"])
    small = mrs_scene.small_tables(array, BLOCK_SPEC)
    small[2] = timing.phase_words(0)
    rect = dict(small)
    rect[0] = mrs_scene.window_words("rect", 256)
    rect[1] = mrs_scene.window_words("rect", 128)
    sets = [small, rect]
    large = mrs_scene.large_tables(array, {})
    check_registers(lib, small, large, tally)

    # Targets that stay inside the 32 range bins over the frames
    velocities = [-420.0, 300.0, -150.0, 95.0, 40.0, -520.0]
    centres = [10.0, 20.0, 14.0, 22.0, 8.0, 16.0]
    targets = [mrs_vel_scene.target(centre - timing.migration * v * 6, v, rng.uniform(30, 220),
                                    0.0, rng.uniform(0.04, 0.06), rng.uniform(0, 2 * np.pi))
               for v, centre in zip(velocities, centres)]
    configs = {"plain": block_config(), "bfp": block_config(cube_format=1),
               "ddm": block_config(mimo_mode=1, n_ddm=3),
               "overflow": block_config(n_range=256, n_loop=128, n_samp=2, cfar_scale=0,
                                        table_set=1)}
    features = {True: vel_words(timing.registers(k_max=15)),
                False: vel_words(timing.registers(k_max=15, enable=False))}
    scene_cfg = mrs_scene.config_words(dict(mrs_scene.CFG_DEFAULTS, **BLOCK_SPEC))

    block = Block(lib, sets, large)
    expected = Expected(lib, sets, large)
    active = None
    aborted = None
    totals = {"resolved": 0, "weak": 0, "wrapped": 0, "no map": 0}
    for frame, label, name, feature, options in block_plan():
        cfg, vel = configs[name], features[feature]
        if active != (name, feature):
            tally.check(block.configure(cfg, vel) == 0, f"commit before frame {frame}")
            active = (name, feature)

        # Fail the snapshot reads of a band of range bins
        error_rows = ()
        if "error_rows" in options:
            low, high = options["error_rows"]
            error_rows = tuple(range(low, high))
            base = int(cfg[CFG_INDEX["dc_base0_lo" if frame % 2 == 0 else "dc_base1_lo"]])
            lib.mrs_model_error_range(block.handle, base + low * 128 * 768,
                                      base + high * 128 * 768, 1)

        if name == "overflow":
            preload_comb(block, cfg, rng)
            words = np.zeros((128, 4, 16, 2), np.uint32)
        else:
            words = mrs_vel_scene.frame_words(array, scene_cfg, timing, frame, targets, rng, 20.0)
        beats = frame_beats(words)
        first = lib.mrs_model_entry_count(block.handle)
        if options.get("abort"):
            block.stream(tuple(part[:len(part) // 2] for part in beats))
            aborted = (frame, label, cfg, vel, first)
            continue
        if aborted is not None:
            block.stream(tuple(part[:1] for part in beats))
            tally.check(block.tag()[0] == 0, f"frame {aborted[0]}: the abort clears the tag",
                        f"tag {block.tag()}")
            block.stream(tuple(part[1:] for part in beats))
        else:
            block.stream(beats)
        want_tag = (1, frame, int(cfg[3])) if feature else (0,)
        tally.check(block.tag()[:len(want_tag)] == want_tag, f"frame {frame}: kept map tag",
                    f"tag {block.tag()}, expected {want_tag}")

        # The frame start aborted the frame before
        if aborted is not None:
            a_frame, a_label, a_cfg, a_vel, a_first = aborted
            records, summary, _ = expected.frame(block, a_frame, a_cfg, a_vel, aborted=True)
            compare_frame(tally, f"frame {a_frame}, {a_label}", block.entries(a_first)[:1],
                          records, summary)
            print(f"vel-model-check: frame {a_frame}, {a_label}: summary flags "
                  f"{(int(summary[3]) >> 16) & 0x1FFF:#06x}", flush=True)
            first = a_first + 1
            aborted = None
        lib.mrs_model_clear_error_ranges(block.handle)
        got = block.entries(first)

        if name == "ddm":
            expected.valid = False
            summaries = [w for w in got if w[0] >> 30 == 2]
            records = [w for w in got if w[0] >> 30 == 1]
            tally.check(len(summaries) == 1 and (int(summaries[0][3]) >> 27) & 3 == 0 and
                        int(summaries[0][6]) == 0 and
                        all(int(w[6]) >> 30 == 0 for w in records),
                        f"frame {frame}, {label}: no velocity fields")
            print(f"vel-model-check: frame {frame}, {label}: {len(records)} records", flush=True)
            continue

        records, summary, no_map = expected.frame(block, frame, cfg, vel, error_rows=error_rows)
        got_records = compare_frame(tally, f"frame {frame}, {label}", got, records, summary)
        resolved, weak, wrapped = outcome_counts(records)
        print(f"vel-model-check: frame {frame}, {label}: {len(records)} records, {resolved} "
              f"resolved ({wrapped} beyond the span), {weak} weak, no map {int(no_map)}",
              flush=True)
        if feature:
            totals["resolved"] += resolved
            totals["weak"] += weak
            totals["wrapped"] += wrapped
            totals["no map"] += no_map
        if name == "overflow":
            tally.check((int(summary[3]) >> 21) & 1 and len(records) == 4096,
                        f"frame {frame}: the list overflows", f"{len(records)} records")
        if error_rows:
            errors = [w for w in got_records if (int(w[1]) >> 25) & 1]
            resolved_errors = [w for w in errors if int(w[6]) >> 30 & 1]
            tally.check(len(resolved_errors) > 0, f"frame {frame}: resolved records with read "
                        "errors", f"{len(errors)} read errors, {len(resolved_errors)} resolved")
        vel_cfg = np.zeros(ref.VEL_WORDS, np.uint32)
        lib.mrs_model_frame_vel_config(block.handle, frame, vel_cfg)
        tally.check(np.array_equal(vel_cfg, vel), f"frame {frame}: context holds the words")

    print(f"vel-model-check: block frames {totals}", flush=True)
    tally.check(totals["wrapped"] > 0 and totals["no map"] == 4,
                "block frames resolve targets beyond the span, and four find no map",
                f"{totals}")

    # Either reset clears the tag
    valid_before = block.tag()[0]
    lib.mrs_model_reset(block.handle)
    tally.check(valid_before == 1 and block.tag()[0] == 0, "reset clears the kept map's tag")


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
    check_block(load_block(model.lib), cases, tally)

    print(f"vel-model-check: {tally.passed} passed, {tally.failed} failed "
          f"({time.time() - started:.0f} s)")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
