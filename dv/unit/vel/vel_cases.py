#!/usr/bin/env python3
"""Velocity disambiguation unit cases"""

import argparse
import ctypes
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "..", "tests", "cases", "vel_unit.json")

ROWS = 256
BINS = 128
FRAME_MOD = 1 << 16

RESOLVED = 1 << 6
WEAK = 1 << 5

# Map levels: background, the CFAR noise estimate given with a detection, and targets
BG_LOW = 12000
BG_HIGH = 16000
NOISE = 16000
LEVEL_LOW = 26000
LEVEL_HIGH = 60000

# Pairs of the examples in the specification
PAIR_A = {"rho_even": 0x399A, "mu_even": 0x0106, "rho_odd": 0x471C, "mu_odd": 0x00EC}
PAIR_125 = {"rho_even": 0x5000, "mu_even": 0, "rho_odd": 0x5000, "mu_odd": 0}

# Faults that a group must be able to catch, each a change to the reference below
TEST_FAULTS = ("clamp", "stale", "rp8", "cand16", "noabs", "weak_lt", "gain_unsigned",
               "rho_floor", "mu_floor", "k_wide", "k_narrow")
DILATE_FAULTS = ("no_wrap", "rows_wrap", "no_range", "no_doppler", "shift")

U16 = np.ctypeslib.ndpointer(np.uint16, flags="C")


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def rnd(value, bits):
    return (value + (1 << (bits - 1))) >> bits


def signed_bin(d):
    return d if d < 64 else d - 128


def unpack(word):
    k = word & 31
    return {"k": k - 32 if k & 16 else k, "resolved": word >> 6 & 1, "weak": word >> 5 & 1}


def describe(word):
    r = unpack(word)
    if r["resolved"]:
        return f"resolved k {r['k']}"
    return "weak" if r["weak"] else "no candidate"


# Reference arithmetic, written from the specification

def dilate_ref(source, rows, fault=None):
    m = source[:rows].astype(np.int64)
    pad = np.zeros((rows + 2, BINS), np.int64)
    pad[1:-1] = m
    if fault == "rows_wrap":
        pad[0] = m[-1]
        pad[-1] = m[0]
    band = m if fault == "no_range" else np.maximum(np.maximum(pad[:-2], pad[1:-1]), pad[2:])
    if fault == "no_doppler":
        out = band
    elif fault == "no_wrap":
        left = np.zeros_like(band)
        right = np.zeros_like(band)
        left[:, 1:] = band[:, :-1]
        right[:, :-1] = band[:, 1:]
        out = np.maximum(np.maximum(left, band), right)
    elif fault == "shift":
        out = np.maximum(np.maximum(band, np.roll(band, -1, axis=1)), np.roll(band, -2, axis=1))
    else:
        out = np.maximum(np.maximum(np.roll(band, 1, axis=1), band), np.roll(band, -1, axis=1))
    return out.astype(np.uint16)


def hypothesis(k, r, d, rho, mu, fault=None):
    big_d = signed_bin(d) + 128 * k
    if fault == "rho_floor":
        dp = (rho * big_d >> 14) & 127
    else:
        dp = rnd(rho * big_d, 14) & 127
    if fault == "mu_floor":
        rp = r - (signed16(mu) * big_d >> 16)
    else:
        rp = r - rnd(signed16(mu) * big_d, 16)
    return rp, dp


def test_ref(kept, rows, usable, k_max, rho, mu, cand, gain, weak, r, d, noise, entry,
             fault=None):
    if not usable and fault != "usable":
        return 0
    g = gain & 0xFFFF if fault == "gain_unsigned" else signed16(gain)
    limit = noise + cand
    if fault == "cand16":
        limit &= 0xFFFF
    found = []
    reach = k_max + {"k_wide": 1, "k_narrow": -1}.get(fault, 0)
    for k in range(-reach, reach + 1):
        rp, dp = hypothesis(k, r, d, rho, mu, fault)
        if fault == "clamp":
            rp = min(max(rp, 0), rows - 1)
        elif fault == "rp8":
            rp &= 0xFF
        inside = 0 <= rp < (ROWS if fault == "stale" else rows)
        p = int(kept[rp][dp]) if inside else 0
        if p > limit:
            score = p + g - entry if fault == "noabs" else abs(p + g - entry)
            found.append((score, abs(k), 0 if k < 0 else 1, k))
    if not found:
        return 0
    found.sort()
    if len(found) > 1:
        gap = found[1][0] - found[0][0]
        if gap < weak if fault == "weak_lt" else gap <= weak:
            return WEAK
    return RESOLVED | (found[0][3] & 31)


class Model:
    """Velocity disambiguation of the reference model, through ctypes"""

    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        for name in ("mrs_vel_dilate", "mrs_vel_test"):
            if not hasattr(self.lib, name):
                sys.exit(f"vel-cases: FAILED, {name} is missing from {path}")
        self.lib.mrs_vel_dilate.argtypes = [U16, ctypes.c_int, U16]
        self.lib.mrs_vel_dilate.restype = None
        self.lib.mrs_vel_test.argtypes = ([U16, ctypes.c_int, ctypes.c_int, ctypes.c_int]
                                          + [ctypes.c_uint32] * 5
                                          + [ctypes.c_int, ctypes.c_int, ctypes.c_uint32,
                                             ctypes.c_uint32])
        self.lib.mrs_vel_test.restype = ctypes.c_uint32

    def dilate(self, source, rows, kept):
        out = np.ascontiguousarray(kept, np.uint16).copy()
        self.lib.mrs_vel_dilate(np.ascontiguousarray(source, np.uint16), rows, out)
        return out

    def test(self, kept, rows, usable, k_max, rho, mu, cand, gain, weak, r, d, noise, entry):
        return int(self.lib.mrs_vel_test(np.ascontiguousarray(kept, np.uint16), rows, usable,
                                         k_max, rho, mu, cand, gain, weak, r, d, noise, entry))


class Frame:
    """One detection stage: context, NCI map, list and the events the testbench adds"""

    def __init__(self, group, number, rows, enable=True, aborted=False, slot=None, k_max=15,
                 pair=None, cand=0x1000, gain=0, weak=0x0100, rate=False, stream=None,
                 generated=False, tone_add=False, check=(0, 0), check_k=0):
        self.group = group
        self.number = number % FRAME_MOD
        self.stream = self.number if stream is None else stream % FRAME_MOD
        self.generated = generated
        self.tone = tone_add or generated
        self.tone_add = tone_add
        self.check = check
        self.check_k = check_k
        self.rows = rows
        self.enable = enable
        self.aborted = aborted
        self.slot = self.number % 2 if slot is None else slot
        self.k_max = k_max
        self.pair = dict(PAIR_A if pair is None else pair)
        self.cand = cand
        self.gain = gain
        self.weak = weak
        self.rate = rate
        self.map = np.zeros((ROWS, BINS), np.uint16)
        self.dets = []
        self.probe = None
        self.reset = None
        self.after_reset = False
        self.min_resolved = 0
        self.usable = False
        self.no_map = -1
        self.source = None
        self.claimed = np.zeros((ROWS, BINS), np.int32)

    @property
    def rho(self):
        return self.pair["rho_odd"] if self.stream & 1 else self.pair["rho_even"]

    @property
    def mu(self):
        return self.pair["mu_odd"] if self.stream & 1 else self.pair["mu_even"]

    @property
    def passes(self):
        return self.enable and not self.aborted

    @property
    def dilates(self):
        return self.passes and not self.generated

    def tone_cell(self, det):
        return self.tone and (det["r"], det["d"]) == self.check

    def where(self, k, r, d):
        return hypothesis(k, r, d, self.rho, self.mu)


def block(values, rp, dp, radius, rows):
    """Cells within radius of (rp, dp), Doppler wrapping, inside rows"""
    lo, hi = max(rp - radius, 0), min(rp + radius + 1, rows)
    cols = [(dp + e) % BINS for e in range(-radius, radius + 1)]
    return values[lo:hi][:, cols]


class Builder:
    def __init__(self, model, cases):
        self.model = model
        self.cases = cases
        self.rng = np.random.default_rng(cases["seed"])
        self.frames = []
        self.faults = {}
        self.number = 0
        self.group = ""

    def announce(self, name, faults=()):
        self.group = name
        self.faults[name] = tuple(faults)
        print(f"vel-cases: group {name}, from frame {len(self.frames)}")

    # Frames and maps

    def kept_frame(self):
        """Frame whose dilated map the kept map holds, whatever its tag says"""
        for g in reversed(self.frames):
            if not g.dilates or (g.reset is not None and g.reset[0] == "requests"):
                continue
            if g.reset is not None and g.reset[0] == "cells":
                return None
            return g
        return None

    def frame(self, rows, number=None, background=True, **kw):
        self.number = self.number + 1 if number is None else number
        f = Frame(self.group, self.number, rows, **kw)
        f.source = self.kept_frame()
        if background:
            f.map[:rows] = self.rng.integers(BG_LOW, BG_HIGH, (rows, BINS))
        self.frames.append(f)
        return f

    def level(self):
        return int(self.rng.integers(LEVEL_LOW, LEVEL_HIGH))

    # Detections. An echo (k, value) is written into the map that the frame reads, at
    # the cell that hypothesis k of the detection reads.

    def det(self, f, label, r, d, entry, noise=NOISE, echoes=(), expect=None, own=True):
        assert 0 <= r < f.rows and 0 <= d < BINS and 0 <= entry <= 0xFFFF
        src = f.source
        if src is not None:
            for k, value in echoes:
                assert 0 <= value <= 0xFFFF
                rp, dp = f.where(k, r, d)
                if 0 <= rp < src.rows:
                    src.map[rp][dp] = max(int(src.map[rp][dp]), value)
            for k in range(-f.k_max, f.k_max + 1):
                rp, dp = f.where(k, r, d)
                if 0 <= rp < src.rows:
                    lo, hi = max(rp - 1, 0), min(rp + 2, src.rows)
                    for e in (-1, 0, 1):
                        src.claimed[lo:hi, (dp + e) % BINS] += 1
        f.dets.append({"label": f"{f.group}: {label}", "r": int(r), "d": int(d),
                       "noise": int(noise), "entry": int(entry), "expect": expect})
        if own:
            f.map[r][d] = max(int(f.map[r][d]), entry)

    def quiet(self, f, r, d, echo_ks=(), allow=(), claims=True):
        """True when every hypothesis of (r, d) but those of its echoes reads background,
        and its echoes land inside the kept rows, clear of other detections"""
        src = f.source
        if src is None:
            return True
        for k in sorted(set(range(-f.k_max, f.k_max + 1)) | set(echo_ks)):
            if k in allow:
                continue
            rp, dp = f.where(k, r, d)
            if not 0 <= rp < src.rows:
                if k in echo_ks:
                    return False
                continue
            if np.any(block(src.map, rp, dp, 2 if k in echo_ks else 1, src.rows) > BG_HIGH):
                return False
            if k in echo_ks and claims and src.claimed[rp][dp]:
                return False
        return True

    def draw(self, f, echo_ks, rs=None, ds=None, strict=True, tries=400):
        """A quiet cell of frame f for a detection with echoes at echo_ks"""
        for _ in range(tries):
            r = int(self.rng.choice(rs)) if rs is not None else int(self.rng.integers(0, f.rows))
            d = int(self.rng.choice(ds)) if ds is not None else int(self.rng.integers(0, BINS))
            if self.quiet(f, r, d, echo_ks):
                return r, d, True
        if strict:
            sys.exit(f"vel-cases: {f.group}: no quiet cell in frame {f.number} for {echo_ks}")
        return r, d, False

    def target(self, f, label, r, d, k, level=None, expect=None, jitter=32):
        level = self.level() if level is None else level
        echo = min(max(level - signed16(f.gain) + int(self.rng.integers(-jitter, jitter + 1)),
                       0), 0xFFFF)
        self.det(f, f"{label}, k {k}", r, d, level, echoes=[(k, echo)], expect=expect)

    def targets(self, f, count, ks=None, rs=None, strict=True, tries=400, meant=True):
        """Targets at quiet cells, meant to resolve to their own k when the map is usable.
        With strict off, a target that finds no quiet cell goes in unchecked."""
        for _ in range(count):
            k = int(self.rng.choice(ks)) if ks is not None else \
                int(self.rng.integers(-f.k_max, f.k_max + 1))
            r, d, ok = self.draw(f, [k], rs=rs, strict=strict, tries=tries)
            self.target(f, f"target at ({r}, {d})", r, d, k,
                        expect=("target", k) if ok and meant else None)

    def clutter(self, f, count):
        for _ in range(count):
            r = int(self.rng.integers(0, f.rows))
            d = int(self.rng.integers(0, BINS))
            self.det(f, f"clutter at ({r}, {d})", r, d, int(self.rng.integers(0, 1 << 16)),
                     noise=int(self.rng.integers(0, 1 << 16)), own=False)

    def aim(self, f, ks, rp, dp, quiet=True):
        """A cell (r, d) of frame f whose hypothesis k, one of ks, reads (rp, dp), with
        the other hypotheses on background when quiet is set"""
        for k in ks:
            for d in self.rng.permutation(BINS):
                d = int(d)
                r = rp + rnd(signed16(f.mu) * (signed_bin(d) + 128 * k), 16)
                if 0 <= r < f.rows and f.where(k, r, d) == (rp, dp) and \
                        (not quiet or self.quiet(f, r, d, allow=(k,))):
                    return k, r, d
        sys.exit(f"vel-cases: {f.group}: no detection of frame {f.number} reads ({rp}, {dp})")

    # Tag, model results and checks

    def plan(self):
        """Follow the kept map's tag through the frames, as the specification gives it"""
        valid, tag, holder = False, None, None
        reset_before = False
        for f in self.frames:
            f.after_reset = reset_before
            if reset_before:
                valid = False
            reset_before = f.reset is not None
            f.usable = f.dilates and valid and tag == (f.stream - 1) % FRAME_MOD
            if f.usable and f.source is not holder:
                sys.exit(f"vel-cases: frame {f.number} reads another map than the planned one")
            if f.enable:
                f.no_map = 0 if f.usable else 1
            if f.reset is not None and f.reset[0] in ("requests", "cells"):
                valid = False
            elif f.generated:
                pass
            elif not f.passes:
                valid = False
            else:
                valid, tag, holder = True, f.stream, f
            if f.reset is not None and f.reset[0] == "idle":
                valid = False

    def run(self):
        self.plan()
        kept = self.rng.integers(0, 1 << 16, (ROWS, BINS)).astype(np.uint16)
        faulty = {fault: kept.copy() for fault in DILATE_FAULTS}
        rows = 0
        caught = {g: set() for g in self.faults}
        bad = 0
        for f in self.frames:
            if not f.passes:
                continue
            if f.probe is not None:
                f.probe(self, f, kept, rows)
            for det in f.dets:
                if f.tone_cell(det):
                    det["word"] = RESOLVED | (f.check_k & 31)
                    continue
                if f.generated:
                    det["word"] = 0
                    continue
                args = (f.k_max, f.rho, f.mu, f.cand, f.gain, f.weak, det["r"], det["d"],
                        det["noise"], det["entry"])
                word = self.model.test(kept, rows, int(f.usable), *args)
                ref = test_ref(kept, rows, f.usable, *args)
                det["word"] = word
                if word != ref:
                    bad += 1
                    print(f"vel-cases: ERROR model {word:02x} ({describe(word)}), reference "
                          f"{ref:02x} ({describe(ref)}) for frame {f.number} [{det['label']}]")
                if f.usable:
                    for fault in TEST_FAULTS:
                        if test_ref(kept, rows, True, *args, fault=fault) != word:
                            caught[f.group].add(fault)
                    for fault in DILATE_FAULTS:
                        if test_ref(faulty[fault], rows, True, *args) != word:
                            caught[f.group].add(fault)
                elif f.source is not None:
                    if test_ref(kept, rows, False, *args, fault="usable") != word:
                        caught[f.group].add("usable")
            if f.generated or (f.reset is not None and f.reset[0] == "requests"):
                continue
            if f.reset is not None and f.reset[0] == "cells":
                kept[:f.rows] = self.rng.integers(0, 1 << 16, (f.rows, BINS))
                continue
            new = self.model.dilate(f.map, f.rows, kept)
            ref = dilate_ref(f.map, f.rows)
            if not np.array_equal(new[:f.rows], ref):
                bad += 1
                print(f"vel-cases: ERROR model dilation of frame {f.number} differs from the "
                      f"reference in {int(np.sum(new[:f.rows] != ref))} cells")
            kept[:f.rows] = new[:f.rows]
            rows = f.rows
            for fault in DILATE_FAULTS:
                faulty[fault][:f.rows] = dilate_ref(f.map, f.rows, fault)
        if bad:
            sys.exit(f"vel-cases: FAILED, the model and the reference disagree {bad} times")
        self.check(caught)

    def check(self, caught):
        """Every case must give the outcome it was built for, and every group must be able
        to tell the faults it is meant to catch"""
        failures = []
        for f in self.frames:
            resolved = 0
            for det in f.dets:
                if "word" not in det:
                    continue
                word = det["word"]
                resolved += word >> 6 & 1
                want = det["expect"]
                if isinstance(want, tuple):
                    want = want[1] if f.usable else "none"
                if want is None:
                    continue
                if want == "none":
                    ok = word == 0
                elif want == "weak":
                    ok = word == WEAK
                else:
                    ok = word == RESOLVED | (want & 31)
                if not ok:
                    failures.append(f"frame {f.number} [{det['label']}]: meant {want}, "
                                    f"model gives {describe(word)}")
            if resolved < f.min_resolved:
                failures.append(f"frame {f.number} ({f.group}): {resolved} resolved, meant at "
                                f"least {f.min_resolved}")
        for group, faults in self.faults.items():
            for fault in faults:
                if fault not in caught[group]:
                    failures.append(f"group {group} cannot tell the fault {fault}")
        for line in failures:
            print(f"vel-cases: ERROR {line}")
        if failures:
            sys.exit(f"vel-cases: FAILED, {len(failures)} cases do not test what they are meant to")
        for group, faults in self.faults.items():
            if faults:
                print(f"vel-cases: group {group} tells {', '.join(faults)}")

    # Files for the testbench

    def write(self, out):
        os.makedirs(out, exist_ok=True)

        def dump(name, lines):
            with open(os.path.join(out, name), "w", encoding="ascii") as handle:
                handle.writelines(line + "\n" for line in lines)

        phases = {None: 0, "requests": 1, "cells": 2, "idle": 3}
        frames, reqs, expected, labels, cells = [], [], [], [], []
        for f in self.frames:
            dets = f.dets if f.passes else []
            phase, at, length = f.reset if f.reset is not None else (None, 0, 0)
            p = f.pair
            frames.append(
                f"{f.number} {f.slot} {int(f.aborted)} {int(f.enable)} {f.k_max} "
                f"{p['rho_even']:04x} {p['rho_odd']:04x} {p['mu_even'] & 0xFFFF:04x} "
                f"{p['mu_odd'] & 0xFFFF:04x} {f.cand:04x} {f.gain & 0xFFFF:04x} {f.weak:04x} "
                f"{f.rows} {len(reqs)} {len(dets)} {f.no_map} {int(f.rate)} {phases[phase]} "
                f"{at} {length} {int(f.after_reset)} {int(f.usable)} {f.stream} "
                f"{int(f.generated)} {int(f.tone_add)} {f.check[0]} {f.check[1]} {f.check_k}")
            for det in dets:
                reqs.append(f"{det['r']:02x} {det['d']:02x} {det['noise']:04x} "
                            f"{det['entry']:04x}")
                expected.append(f"{det['word']:02x}")
                labels.append(det["label"])
            if f.dilates:
                cells.extend(f"{v:04x}" for v in f.map[:f.rows].ravel())
        dump("frames.txt", frames)
        dump("req.txt", reqs)
        dump("exp.txt", expected)
        dump("cases.txt", labels)
        dump("cells.txt", cells)
        words = [int(w, 16) for w in expected]
        summary = {"frames": len(self.frames), "requests": len(words),
                   "resolved": sum(w >> 6 & 1 for w in words),
                   "weak": sum(w >> 5 & 1 for w in words), "cells": len(cells)}
        with open(os.path.join(out, "summary.json"), "w", encoding="ascii") as handle:
            json.dump(summary, handle, indent=1)
        return summary


# Groups

def group_first(b):
    """First frame after reset: no map, and its own map starts the chain"""
    b.announce("first")
    f = b.frame(32, number=500)
    b.targets(f, 4)
    b.clutter(f, 2)
    for det in f.dets:
        det["expect"] = "none"


def group_chain(b):
    """Frames that each read the map of the one before, kept frames of fewer and more rows"""
    b.announce("chain")
    for rows in (32, 48, 64, 40, 64, 32):
        f = b.frame(rows)
        b.targets(f, 10)
        b.clutter(f, 3)


def group_wrap(b):
    """Frame numbers across 65535 to 0, after a gap in the numbers"""
    b.announce("wrap", ("usable",))
    for number in (65534, 65535, 0, 1):
        f = b.frame(32, number=number)
        b.targets(f, 6)


def group_k(b):
    """K from 1 to 15, targets at the largest wrap and one past it"""
    b.announce("k", ("k_wide", "k_narrow"))
    for k_max in (1, 2, 3, 5, 8, 11, 14, 15):
        f = b.frame(64, k_max=k_max)
        for k in sorted({-k_max, -k_max + 1, 0, k_max - 1, k_max}):
            b.targets(f, 1, ks=[k])
        if k_max < 15:
            for k in (-k_max - 1, k_max + 1):
                r, d, _ = b.draw(f, [k])
                b.target(f, f"K {k_max}, target past K at ({r}, {d})", r, d, k, expect="none")


def group_rho(b):
    """rho at both ends of its range, mu positive, negative and zero"""
    b.announce("rho")
    setups = (
        ({"rho_even": 0x2000, "mu_even": 0x0400, "rho_odd": 0x471C, "mu_odd": 0x00EC}, 4, True),
        ({"rho_even": 0x399A, "mu_even": 0x0106, "rho_odd": 0x7FFF, "mu_odd": 0xF800}, 4, True),
        ({"rho_even": 0x7FFF, "mu_even": 0x0800, "rho_odd": 0x2000, "mu_odd": 0xFC00}, 3, True),
        ({"rho_even": 0x399A, "mu_even": 0x0106, "rho_odd": 0x2000, "mu_odd": 0x0000}, 3, False),
    )
    for pair, k_max, resolves in setups:
        f = b.frame(64, pair=pair, k_max=k_max)
        for _ in range(6):
            k = int(b.rng.integers(-k_max, k_max + 1))
            r, d, _ = b.draw(f, [k])
            b.target(f, f"rho {f.rho:#06x} mu {f.mu:#06x}, target at ({r}, {d})", r, d, k,
                     expect=("target", k) if resolves else "weak")


def group_extreme(b):
    """D at -1,984 and 1,983, then hypotheses far outside the kept rows"""
    b.announce("extreme")
    f = b.frame(64, k_max=15)
    for d, k in ((64, -15), (63, 15), (64, 15), (63, -15), (0, 15), (127, -15), (0, -15)):
        r, d, _ = b.draw(f, [k], ds=[d])
        b.target(f, f"d_s {signed_bin(d)} D {signed_bin(d) + 128 * k} at row {r}", r, d, k,
                 expect=("target", k))
    # Rows 32 to 63 stay in the kept map while the next frame, of 32 rows, is current
    f.map[32:64] = b.rng.integers(38000, 42000, (32, BINS))

    b.announce("far", ("clamp", "stale", "rp8"))
    bright = b.frame(32, background=False)
    bright.map[:32] = b.rng.integers(38000, 42000, (32, BINS))
    b.targets(bright, 4, strict=False, tries=50)
    for mu in (0x8000, 0x7FFF):
        f = b.frame(256 if mu == 0x8000 else 64, k_max=15,
                    pair={"rho_even": 0x4000, "mu_even": mu, "rho_odd": 0x4000, "mu_odd": mu})
        for _ in range(24):
            r = int(b.rng.integers(0, f.rows))
            d = int(b.rng.integers(0, BINS))
            b.det(f, f"mu {mu:#06x} at ({r}, {d})", r, d, 40000, own=False)
        if mu == 0x8000:
            # Rows 0 to 15 bright for the frame with mu 0x7FFF
            f.map[:16] = b.rng.integers(38000, 42000, (16, BINS))


def group_edges(b):
    """Hypotheses at and past both edges of the kept rows, rows past them left from an
    older frame, and Doppler wrap in the dilation"""
    b.announce("edges", ("clamp", "stale", "rows_wrap", "no_range"))
    stale = b.frame(64)
    stale.map[40:64] = b.rng.integers(38000, 42000, (24, BINS))
    b.targets(stale, 4, strict=False, tries=50)

    spots = b.frame(40)
    spots.map[0][20] = 50000
    spots.map[39][90] = 47000
    spots.map[0][100] = 43000
    spots.map[39][10] = 45000
    pair = {"rho_even": 0x5000, "mu_even": 0x028F, "rho_odd": 0x5000, "mu_odd": 0x028F}
    f = b.frame(40, k_max=1, pair=pair)
    probes = ((0, 20, 50000, True), (-1, 20, 50000, False), (1, 21, 50000, True),
              (2, 20, 50000, False), (39, 90, 47000, True), (38, 89, 47000, True),
              (40, 90, 47000, False), (41, 60, 47000, False), (-2, 100, 43000, False),
              (0, 101, 43000, True), (39, 10, 45000, True), (40, 11, 45000, False),
              (0, 11, 45000, False), (39, 21, 50000, False))
    for rp, dp, value, hit in probes:
        k, r, d = b.aim(f, (0, 1, -1), rp, dp)
        b.det(f, f"reads ({rp}, {dp}) with k {k}, kept rows 40", r, d, value, own=False,
              expect=k if hit else "none")
    for r in (0, 39):
        r, d, _ = b.draw(f, [0], rs=[r])
        b.target(f, f"current row {r}", r, d, 0, expect=("target", 0))

    b.announce("dilation", ("no_wrap", "shift", "no_doppler"))
    for (r, d), value in (((10, 0), 45000), ((20, 127), 52000), ((0, 127), 47000),
                          ((39, 0), 49000)):
        f.map[r][d] = value
    g = b.frame(40, k_max=1, pair=pair)
    probes = ((10, 127, 45000, True), (10, 1, 45000, True), (10, 126, 45000, False),
              (20, 0, 52000, True), (20, 126, 52000, True), (20, 1, 52000, False),
              (1, 0, 47000, True), (0, 126, 47000, True), (38, 127, 49000, True),
              (39, 1, 49000, True), (38, 2, 49000, False), (2, 127, 47000, False))
    for rp, dp, value, hit in probes:
        k, r, d = b.aim(g, (0, 1, -1), rp, dp)
        b.det(g, f"reads ({rp}, {dp}) with k {k}", r, d, value, own=False,
              expect=k if hit else "none")


def group_alias(b):
    """rho 1.25 with mu 0: K 1 keeps the rule, K 2 and 4 alias hypotheses 4 apart"""
    b.announce("alias")
    for k_max, weak in ((1, ()), (2, (-2, 2)), (4, tuple(range(-4, 5)))):
        f = b.frame(48, k_max=k_max, pair=PAIR_125)
        for k in range(-k_max, k_max + 1):
            r, d, _ = b.draw(f, [k])
            b.target(f, f"K {k_max}, target at ({r}, {d})", r, d, k,
                     expect="weak" if k in weak else ("target", k))


def group_strong(b):
    """A target 10 dB stronger in the same range bin, one Doppler bin away"""
    b.announce("strong", ("noabs",))
    for weak, resolves in ((0x0100, True), (0x2000, False)):
        f = b.frame(48, weak=weak)
        placed = 0
        while placed < 4:
            k1, k2 = (int(v) for v in b.rng.choice(np.arange(-12, 13), 2, replace=False))
            r, d, _ = b.draw(f, [k1], ds=[v for v in range(BINS - 1) if v != 63])
            if not b.quiet(f, r, d + 1, [k2], allow=(k1,), claims=False):
                continue
            level = int(b.rng.integers(28000, 50000))
            b.target(f, f"strong at ({r}, {d})", r, d, k1, level + 6800,
                     expect=("target", k1) if resolves else "weak", jitter=8)
            b.det(f, f"10 dB weaker at ({r}, {d + 1}), k {k2}", r, d + 1, level,
                  echoes=[(k2, level + int(b.rng.integers(-8, 9))), (k1, level + 6800)],
                  expect=("target", k2) if resolves else "weak")
            placed += 1


def spot_map(b, f, count, low=30000, high=0x10000, values=()):
    """Spots at least 4 cells apart, over the frame's background"""
    cells = []
    values = list(values)
    while len(cells) < count:
        r = int(b.rng.integers(0, f.rows))
        d = int(b.rng.integers(0, BINS))
        if all(abs(r - r2) > 3 or min((d - d2) % BINS, (d2 - d) % BINS) > 3 for r2, d2 in cells):
            cells.append((r, d))
            f.map[r][d] = values.pop() if values else int(b.rng.integers(low, high))
    return cells


def others_below(f, kept, rows, k, r, d, limit):
    for other in range(-f.k_max, f.k_max + 1):
        rp, dp = f.where(other, r, d)
        if other != k and 0 <= rp < rows and kept[rp][dp] > limit:
            return False
    return True


def probe_margin(b, f, kept, rows):
    """Probes whose own hypothesis reads a spot, with N + C one below and at its value,
    and probes with N + C past 16 bits"""
    spots = [(r, d) for r in range(rows) for d in range(BINS) if kept[r][d] > 29000]
    for n, i in enumerate(b.rng.permutation(len(spots))[:40]):
        rp, dp = spots[i]
        value = int(kept[rp][dp])
        k, r, d = b.aim(f, (0, 1, -1), rp, dp, quiet=False)
        over = n % 2 == 0
        noise = value - f.cand - (1 if over else 0)
        if not 0 <= noise <= 0xFFFF:
            continue
        want = (k if over else "none") if others_below(f, kept, rows, k, r, d,
                                                       noise + f.cand) else None
        b.det(f, f"N + C {'one below' if over else 'at'} P {value:#06x}", r, d,
              (value + signed16(f.gain)) & 0xFFFF, noise=noise, own=False, expect=want)
    for _ in range(6):
        r = int(b.rng.integers(0, f.rows))
        d = int(b.rng.integers(0, BINS))
        b.det(f, "N + C past 0xFFFF", r, d, int(b.rng.integers(0, 1 << 16)),
              noise=0x10000 - f.cand + int(b.rng.integers(0, 4)), own=False, expect="none")


def group_margin(b):
    """Candidate margin: P equal to N + C, one above, and N + C past 16 bits"""
    b.announce("margin", ("cand16",))
    setup = b.frame(48)
    spot_map(b, setup, 30, values=(0xFFFF, 0xFFFE, 0x8000))
    pair = {"rho_even": 0x5000, "mu_even": 0, "rho_odd": 0x5000, "mu_odd": 0}
    f = b.frame(48, k_max=1, pair=pair, cand=0x1000, weak=0)
    spot_map(b, f, 30, values=(0xFFFF, 0xFFFF, 0xFFFF, 0xFFFE, 0x1001))
    f.probe = probe_margin
    g = b.frame(48, k_max=1, pair=pair, cand=0xFFFF, weak=0)
    g.probe = probe_margin
    h = b.frame(48, k_max=3, pair=pair, cand=0)
    for _ in range(10):
        r = int(b.rng.integers(0, h.rows))
        d = int(b.rng.integers(0, BINS))
        b.det(h, f"C 0 and N 0 at ({r}, {d})", r, d, int(b.rng.integers(0, 1 << 16)), noise=0,
              own=False)


def group_ties(b):
    """Equal scores, rivals exactly W and W + 1 away, and gains of both signs"""
    b.announce("ties", ("noabs", "weak_lt", "gain_unsigned"))
    for gain, weak in ((0, 0), (0, 0x0100), (0xF800, 0x0100), (0x0C00, 0), (0x8000, 0x0040),
                       (0x7FFF, 0x0040)):
        f = b.frame(64, k_max=5, gain=gain, weak=weak)
        g = signed16(gain)
        low = max(0, 20500 + g + weak)
        high = min(0xFFFF, 0xFFFF + g - 500 - weak)
        for n in range(8):
            ka, kb, kc = (int(v) for v in b.rng.choice(np.arange(-5, 6), 3, replace=False))
            if n < 2:
                ka, kb = n + 1, -(n + 1)
            entry = int(b.rng.integers(low, high))
            delta = int(b.rng.integers(1, 200))
            base = entry - g
            case = n % 4
            if case == 0:
                echoes, want, what = [(ka, base + delta), (kb, base - delta)], "weak", \
                    "equal scores above and below"
            elif case == 1:
                echoes, want, what = [(ka, base + delta), (kb, base + delta + weak)], "weak", \
                    "rival exactly W away"
            elif case == 2:
                echoes, want, what = [(ka, base - delta), (kb, base + delta + weak + 1)], ka, \
                    "rival W + 1 away"
            else:
                echoes, want, what = [(ka, base + delta), (kb, base + delta + weak + 1),
                                      (kc, base - delta - weak - 1)], ka, \
                    "two tied rivals W + 1 away"
            ks = [k for k, _ in echoes]
            r, d, _ = b.draw(f, ks)
            b.det(f, f"G {g} W {weak}: {what}, k {' and '.join(str(k) for k in ks)}", r, d,
                  entry, echoes=echoes, expect=want)


def probe_cells(b, f, kept, rows):
    """Probes of single kept cells through hypothesis 0, edges and wrap included"""
    cells = [(0, int(v)) for v in b.rng.integers(0, BINS, 6)]
    cells += [(rows - 1, int(v)) for v in b.rng.integers(0, BINS, 6)]
    cells += [(int(b.rng.integers(0, rows)), d) for d in (0, 1, 126, 127) for _ in range(3)]
    cells += [(int(b.rng.integers(0, rows)), int(b.rng.integers(0, BINS))) for _ in range(110)]
    for n, (rp, dp) in enumerate(cells):
        value = int(kept[rp][dp])
        if value <= f.cand:
            continue
        k, r, d = b.aim(f, (0, 1, -1), rp, dp, quiet=False)
        over = n % 2 == 0
        b.det(f, f"probe of kept ({rp}, {dp}), N + C {'one below' if over else 'at'} its value",
              r, d, value, noise=value - f.cand - (1 if over else 0), own=False)


def group_probe(b):
    """Kept map read back through the results of the next frame"""
    b.announce("probe", ("no_wrap", "rows_wrap", "no_range", "no_doppler", "shift",
                         "rho_floor", "mu_floor"))
    f = b.frame(64, background=False)
    f.map[:64] = b.rng.integers(0, 20000, (64, BINS))
    spot_map(b, f, 160, low=20000)
    pair = {"rho_even": 0x5A3D, "mu_even": 0x0148, "rho_odd": 0x5A3D, "mu_odd": 0x0148}
    g = b.frame(64, k_max=1, pair=pair, weak=0)
    g.probe = probe_cells


def group_tag(b):
    """Feature off, aborted frames, a gap and a repeat in the numbers, an empty list and
    slots other than the parity"""
    b.announce("tag", ("usable",))

    def plain(**kw):
        f = b.frame(32, **kw)
        b.targets(f, 6)

    plain()
    b.frame(32)
    plain()
    b.frame(32, enable=False)
    plain()
    plain()
    plain(aborted=True)
    plain()
    plain(enable=False, aborted=True)
    plain()
    plain(slot=(b.number + 2) % 2)
    plain(slot=(b.number + 2) % 2)
    plain(number=b.number + 2)
    plain(number=b.number)
    plain()

    # An aborted frame and a frame with the feature off clear the tag, so the same
    # number after them finds no map
    plain(aborted=True)
    plain(number=b.number)
    plain()
    plain(enable=False)
    plain(number=b.number)
    plain()


def group_rate(b):
    """Detections back to back at full rate, cycle count measured"""
    b.announce("rate")
    count = b.cases["rate_detections"]
    for k_max, n in ((15, count), (1, 2 * count), (7, count)):
        f = b.frame(64, k_max=k_max, rate=True)
        b.targets(f, n - 4, strict=False, tries=20)
        b.clutter(f, 4)


def group_reset(b):
    """rst_n in the disambiguation pass, in the dilation pass and between frames, each with
    a stage start in the first cycle after it"""
    b.announce("reset", ("usable",))

    def plain(count=8, **kw):
        f = b.frame(64, **kw)
        b.targets(f, count)
        return f

    plain()
    f = plain(count=20)
    f.reset = ("requests", 12, 3)
    plain(number=f.number)
    f = plain()
    f.reset = ("cells", 2000, 1)
    plain(number=f.number)
    f = plain()
    f.reset = ("idle", 0, 2)
    plain()
    f = plain(count=10)
    f.reset = ("cells", f.rows * BINS - 1, 4)
    plain(number=f.number)
    plain()


def group_small(b):
    """Two range bins, then full-size frames after a small kept map and after a full one"""
    b.announce("small", ("clamp", "stale"))
    stale = b.frame(64, background=False)
    stale.map[:64] = b.rng.integers(38000, 42000, (64, BINS))
    f = b.frame(2)
    b.targets(f, 2, strict=False, tries=50)
    f = b.frame(2, k_max=1, pair=PAIR_125)
    for r in (0, 1, 0, 1):
        b.targets(f, 1, rs=[r])
    f.map[:2] = b.rng.integers(38000, 42000, (2, BINS))
    f = b.frame(256, k_max=3)
    b.targets(f, 20, strict=False, tries=5)
    f = b.frame(256)
    b.targets(f, 12)


def group_random(b):
    """Random contexts, maps and lists"""
    b.announce("random")
    for _ in range(b.cases["random_frames"]):
        roll = b.rng.random()
        pair = {}
        for parity in ("even", "odd"):
            pair[f"rho_{parity}"] = int(b.rng.integers(0x2000, 0x8000))
            spread = 0x0800 if b.rng.random() < 0.8 else 0x8000
            pair[f"mu_{parity}"] = int(b.rng.integers(-spread, spread)) & 0xFFFF
        f = b.frame(2 * int(b.rng.integers(1, 65)), enable=roll > 0.1, aborted=0.1 < roll < 0.16,
                    k_max=int(b.rng.integers(1, 16)), pair=pair,
                    cand=int(b.rng.integers(0, 0x3000)),
                    gain=int(b.rng.integers(-4096, 4096)) & 0xFFFF,
                    weak=int(b.rng.choice([0, 1, 0x100, int(b.rng.integers(0, 0x800))])))
        b.targets(f, b.cases["random_detections"], strict=False, tries=10, meant=False)
        b.clutter(f, 4)


def tone_at(b, f, k, label):
    """Make one detection of f the tone cell, with the wrap count k"""
    det = f.dets[int(b.rng.integers(0, len(f.dets)))]
    f.check = (det["r"], det["d"])
    f.check_k = k
    det["label"] += f", tone cell with k {k} ({label})"
    det["expect"] = k


def group_stream(b):
    """Generated frames between stream frames: the tag, its adjacency and the pair follow
    the stream count, and a generated frame neither reads nor writes the kept map"""
    b.announce("stream", ("usable",))
    main = b.rng
    b.rng = np.random.default_rng(b.cases["seed"] + 1)
    number, stream = 3000, 1200

    def stream_frame(**kw):
        nonlocal number, stream
        number += 1
        stream += 1
        f = b.frame(48, number=number, stream=stream, **kw)
        b.targets(f, 8)
        return f

    def generated_frame(count=6, **kw):
        nonlocal number
        number += 1
        f = b.frame(48, number=number, stream=stream + 1, generated=True, **kw)
        # Bright map, so that a dilation pass by mistake would spoil the next frame
        f.map[:48] = b.rng.integers(38000, 42000, (48, BINS))
        for _ in range(count):
            r = int(b.rng.integers(0, f.rows))
            d = int(b.rng.integers(0, BINS))
            b.det(f, f"generated at ({r}, {d})", r, d, 40000, own=False, expect="none")
        return f

    stream_frame()
    stream_frame()
    g = generated_frame()
    tone_at(b, g, 7, "generated")
    stream_frame()
    g = generated_frame()
    tone_at(b, g, -11, "generated")
    stream_frame()
    generated_frame(enable=False)
    stream_frame()
    generated_frame(aborted=True)
    stream_frame()
    generated_frame()
    generated_frame()
    stream_frame()
    g = generated_frame(count=1)
    tone_at(b, g, 0, "generated")
    stream_frame()

    # A stream frame with the feature off still clears the tag across a generated frame
    stream_frame(enable=False)
    generated_frame()
    stream_frame()
    stream_frame()
    b.rng = main


def group_tone(b):
    """Tone added to stream frames: the tone cell takes its own k, with and without a
    usable map, and the other detections are tested as usual"""
    b.announce("tone")
    main = b.rng
    b.rng = np.random.default_rng(b.cases["seed"] + 2)
    b.frame(40, number=4000)
    for n, k in enumerate((0, 5, -5, 15, -15)):
        f = b.frame(40, number=4001 + n, tone_add=True)
        b.targets(f, 6)
        tone_at(b, f, k, "added tone, map usable")
    f = b.frame(40, number=4100, tone_add=True)
    b.targets(f, 4)
    tone_at(b, f, -3, "added tone, no map")
    f = b.frame(40, number=4101, tone_add=True, k_max=2)
    b.targets(f, 4, ks=[-2, -1, 0, 1, 2])
    tone_at(b, f, 9, "added tone, k past K")
    f = b.frame(40, number=4102, tone_add=True, check=(39, 127), check_k=4)
    b.targets(f, 6)
    b.rng = main


GROUPS = (group_first, group_chain, group_wrap, group_k, group_rho, group_extreme, group_edges,
          group_alias, group_strong, group_margin, group_ties, group_probe, group_tag,
          group_rate, group_reset, group_small, group_random, group_stream, group_tone)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True, help="reference model library")
    parser.add_argument("--out", required=True, help="folder for the testbench files")
    parser.add_argument("--cases", default=CASES)
    args = parser.parse_args()

    with open(args.cases, encoding="ascii") as handle:
        cases = json.load(handle)
    b = Builder(Model(args.model), cases)
    for build in GROUPS:
        build(b)
    b.run()
    s = b.write(args.out)
    print(f"vel-cases: {s['requests']} requests in {s['frames']} frames, {s['resolved']} "
          f"resolved, {s['weak']} weak, {s['cells']} map cells -> {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
