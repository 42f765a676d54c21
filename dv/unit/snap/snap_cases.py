#!/usr/bin/env python3
"""Frames, snapshots and expected elements for the snapshot fetch unit test."""

import cmath
import ctypes
import json
import math
import os
import random
import sys

import snap_model as model

BEATS = 24
FULL = 0x8000
PAGE = 4096
BEAT_BYTES = 32
BFP_SNAP_BYTES = 384
BLOCK_WORDS = 8
GROUP_SLOTS = 4


class Library:
    """BFP decoder and calibration of the reference model, through ctypes."""

    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        words = ctypes.POINTER(ctypes.c_uint32)
        shorts = ctypes.POINTER(ctypes.c_int16)
        ints = ctypes.POINTER(ctypes.c_int32)
        self.lib.mrs_bfp_decode.argtypes = [words, shorts, shorts]
        self.lib.mrs_bfp_decode.restype = ctypes.c_int
        self.lib.mrs_bfp_encode.argtypes = [shorts, shorts, words]
        self.lib.mrs_bfp_encode.restype = None
        self.lib.mrs_snap_calibrate.argtypes = [words, words, words, ints, ints]
        self.lib.mrs_snap_calibrate.restype = None
        self.lib.mrs_ddm_demux.argtypes = [ctypes.c_uint32] * 4 + [words, words, ints]
        self.lib.mrs_ddm_demux.restype = None

    def decode(self, block):
        i = (ctypes.c_int16 * model.N_RX)()
        q = (ctypes.c_int16 * model.N_RX)()
        error = self.lib.mrs_bfp_decode((ctypes.c_uint32 * BLOCK_WORDS)(*block), i, q)
        return error, [(i[x] & 0xFFFF) | (q[x] & 0xFFFF) << 16 for x in range(model.N_RX)]

    def encode(self, samples):
        i = (ctypes.c_int16 * model.N_RX)(*[v[0] for v in samples])
        q = (ctypes.c_int16 * model.N_RX)(*[v[1] for v in samples])
        block = (ctypes.c_uint32 * BLOCK_WORDS)()
        self.lib.mrs_bfp_encode(i, q, block)
        return list(block)

    def calibrate(self, tables, table_set, snapshot):
        out_i = (ctypes.c_int32 * model.ELEMS)()
        out_q = (ctypes.c_int32 * model.ELEMS)()
        self.lib.mrs_snap_calibrate(
            (ctypes.c_uint32 * model.ELEMS)(*tables.channel_map[table_set]),
            (ctypes.c_uint32 * model.N_CH)(*tables.cal[table_set]),
            (ctypes.c_uint32 * model.N_CH)(*snapshot), out_i, out_q)
        return [(out_i[m], out_q[m]) for m in range(model.ELEMS)]

    def ddm_demux(self, m, n_ddm, weak, doppler, snapshot):
        out = (ctypes.c_uint32 * model.N_CH)()
        info = (ctypes.c_int32 * 4)()
        self.lib.mrs_ddm_demux(m, n_ddm, weak, doppler, (ctypes.c_uint32 * model.N_CH)(*snapshot),
                               out, info)
        return list(out), tuple(info)


def bfp_beats(n_tx):
    return GROUP_SLOTS * ((n_tx + GROUP_SLOTS - 1) // GROUP_SLOTS)


def first_burst(cell, beats):
    """Beats before the 4 KB boundary inside the snapshot, or 0 for one burst."""
    offset = cell * BFP_SNAP_BYTES % PAGE
    if offset + beats * BEAT_BYTES <= PAGE:
        return 0
    return (PAGE - offset) // BEAT_BYTES


def random_block(rng, reserved, extreme):
    """A block with any exponent from 0 to 9, scale and mantissas."""
    if extreme:
        exp, frac = rng.choice([(9, 7), (9, 6), (8, 7), (0, 0)])
        mants = [rng.choice([-64, 63, -63]) for _ in range(2 * model.N_RX)]
    else:
        exp, frac = rng.randrange(10), rng.randrange(8)
        mants = [rng.randrange(-64, 64) for _ in range(2 * model.N_RX)]
    bits = exp | frac << 4 | (rng.getrandbits(25) << 7 if reserved else 0)
    for k, m in enumerate(mants):
        bits |= (m & 0x7F) << (32 + 7 * k)
    return [bits >> (32 * w) & 0xFFFFFFFF for w in range(BLOCK_WORDS)]


def encoded_block(rng, lib):
    """A block that the reference encoder made from 16 random samples."""
    scale = rng.randrange(16)
    limit = 1 << scale
    samples = [(max(-FULL, min(FULL - 1, rng.randrange(-limit, limit))),
                max(-FULL, min(FULL - 1, rng.randrange(-limit, limit)))) for _ in range(model.N_RX)]
    return lib.encode(samples)


def snapshot_blocks(rng, lib, beats, frame):
    blocks = []
    for _ in range(beats):
        kind = rng.randrange(8)
        if kind == 0:
            blocks.append([0] * BLOCK_WORDS)
        elif kind <= 2:
            block = encoded_block(rng, lib)
            if frame.get("reserved"):
                block[0] |= rng.getrandbits(25) << 7
            blocks.append(block)
        else:
            blocks.append(random_block(rng, frame.get("reserved", False), frame.get("extremes", False)))
    return blocks


def bfp_errors(rng, kind, beats, split):
    """Error response beats, and the beats given an exponent above 9."""
    if kind is None:
        return (-1, -1), []
    if kind == "first":
        return ((0, split - 1) if split else (0, beats - 1)), []
    if kind == "second":
        return ((split, beats - 1) if split else (0, beats - 1)), []
    if kind == "all":
        return (0, beats - 1), []
    if kind == "one":
        beat = rng.randrange(beats)
        return (beat, beat), []
    if kind == "format":
        return (-1, -1), [rng.randrange(beats)]
    if kind == "format_many":
        return (-1, -1), sorted(rng.sample(range(beats), min(3, beats)))
    if kind == "format_on_error":
        # The bad exponent sits in the beat that is answered with an error
        beat = rng.randrange(beats)
        return (beat, beat), [beat]
    if kind == "format_and_error":
        beat, bad = rng.sample(range(beats), 2)
        return (beat, beat), [bad]
    sys.exit(f"snap cases: unknown error kind {kind}")


def crossing_cell(rng, beats, used):
    """A cell whose BFP snapshot runs over a 4 KB boundary."""
    while True:
        cell = rng.randrange(256 * 128)
        if first_burst(cell, beats) and cell not in used:
            return cell


def extreme_word(rng):
    return rng.choice([FULL, 0x7FFF]) | rng.choice([FULL, 0x7FFF]) << 16


def table_writes(rng, table_set, extra_channels, extreme=False, limit=0):
    """Both tables of a set; a limit draws the map from the channels below it."""
    writes = []
    if limit:
        channels = [rng.randrange(limit) for _ in range(model.ELEMS)]
    else:
        channels = rng.sample(range(model.N_CH), model.ELEMS)
    for m, v in enumerate(channels):
        writes.append((model.MAP_ID, table_set, m, v))
    for m in extra_channels:
        writes[m] = (model.MAP_ID, table_set, m, rng.choice([192, 200, 255]))
    for v in range(model.N_CH):
        if extreme or v % 16 == 5:
            word = extreme_word(rng)
        else:
            word = rng.getrandbits(32)
        writes.append((model.CAL_ID, table_set, v, word))
    return writes


def ignored_writes(rng):
    """Writes that must leave the snapshot tables alone."""
    writes = []
    for table_set in (0, 1):
        writes += [(model.MAP_ID, table_set, model.ELEMS + i, rng.getrandbits(8)) for i in range(2)]
        writes += [(model.CAL_ID, table_set, model.N_CH + i, rng.getrandbits(32)) for i in range(2)]
        writes += [(0, table_set, i, rng.getrandbits(16)) for i in range(2)]
    writes += [(5, 0, i, rng.getrandbits(32)) for i in range(2)]
    return writes


def elevation_writes(rng):
    """Words of tables 7 and 8 at the indices of both snapshot tables, which keep their contents."""
    writes = []
    for table, table_set in ((7, 0), (8, 1)):
        for index in (0, 5, 64, 71, 191):
            writes.append((table, table_set, index, rng.getrandbits(32)))
    return writes


def elevation_note(frame):
    """Elevation setting and el_elem readiness of a frame, for the progress lines."""
    note = ", elevation DML on" if frame.get("dmle") else ""
    if "el_ready" in frame:
        note += f", el_elem ready {frame['el_ready']}%"
    return note


def phase_writes(rng, table_set, setting):
    """Table 2 of a set: the usual correction of N_tx slots, arbitrary words or edge values."""
    kind = setting.get("kind", "usual")
    if kind == "usual":
        n_tx = setting["n_tx"]
        words = [math.floor((1 << 24) * t / (n_tx * 128) + 0.5) for t in range(model.N_TX_MAX)]
    elif kind == "random":
        # Bits 31:24 are not part of the word
        words = [rng.getrandbits(32) for _ in range(model.N_TX_MAX)]
    elif kind == "edge":
        # With k = 1, 0x004000 and 0x007F80 reach table indices 128 and 255
        words = [0xFFFFFF, 0x800000, 1, 0x7FFFFF, 0x010000, 0x00FFFF, 0xFF000000, 0x004000,
                 0x007F80, 0xFFFF80, 0x00007F, 0x555555]
    else:
        sys.exit(f"snap cases: unknown phase table kind {kind}")
    return [(model.PHASE_ID, table_set, t, w) for t, w in enumerate(words)]


def vel_fields(rng, frame, d):
    """Wrap result (resolved, weak, k) that the list gives detection d."""
    kinds = frame.get("wraps")
    if not kinds:
        return 0, 0, 0
    kind = kinds[d % len(kinds)]
    if kind == "random":
        return 1, 0, rng.choice([-1, 1]) * rng.randint(1, 15)
    if kind == "zero":
        return 1, 0, 0
    if kind == "weak":
        return 0, 1, 0
    if kind == "unresolved":
        # Not a result the detection stage gives: a count without the resolved flag
        return 0, rng.randrange(2), rng.choice([-1, 1]) * rng.randint(1, 15)
    if kind == "any":
        return rng.randrange(2), rng.randrange(2), rng.randint(-16, 15)
    return 1, 0, int(kind)


def vel_snapshot(tables, frame, fields, snapshot, read_error, seen):
    """The snapshot after the velocity rotation, with the cases it reached noted. A frame
    that a reset cuts short notes nothing, because its later elements are never checked."""
    resolved, _, k = fields
    if "reset_at" in frame:
        seen = {"index": set(), "quad": set(), "k": set(), "slots": set(), "sets": set(),
                "formats": set(), "clamped": 0, "skipped": 0}
    if frame.get("vel") and not frame.get("ddm") and resolved and k and read_error:
        seen["skipped"] += 1
    if not model.vel_applies(frame.get("vel"), frame.get("ddm"), resolved, k, read_error):
        return snapshot
    table_set = frame["set"]
    rotated, clamped = model.vel_rotate(tables, table_set, k, snapshot)
    seen["k"].add(k)
    seen["sets"].add(table_set)
    seen["formats"].add(bool(frame.get("bfp")))
    seen["clamped"] += sum(1 for v in tables.channel_map[table_set] if v in clamped)
    for v in tables.channel_map[table_set]:
        if v >= model.N_CH or snapshot[v] == 0:
            continue
        theta = model.vel_theta(k, tables.phase[table_set][v >> 4])
        seen["index"].add(((theta & ((1 << 22) - 1)) + (1 << 13)) >> 14)
        seen["quad"].add(theta >> 22)
        seen["slots"].add((frame.get("n_tx", 12), v >> 4))
    return rotated


def vel_coverage(seen):
    """Stop when the rotation frames miss a case that the test claims."""
    missing = []
    missing += [f"table index {i}" for i in range(model.QUARTER + 1) if i not in seen["index"]]
    missing += [f"quadrant {q}" for q in range(4) if q not in seen["quad"]]
    missing += [f"k = {k}" for k in (1, -1, 15, -15) if k not in seen["k"]]
    for n_tx in (1, 3, 12):
        missing += [f"slot {t} at N_tx {n_tx}" for t in range(n_tx) if (n_tx, t) not in seen["slots"]]
    if seen["sets"] != {0, 1}:
        missing.append("both table sets")
    if seen["formats"] != {False, True}:
        missing.append("both cube formats")
    if not seen["clamped"]:
        missing.append("a rotated sample that saturates")
    if not seen["skipped"]:
        missing.append("a resolved detection with a read error")
    if missing:
        sys.exit("snap cases: rotation frames miss " + ", ".join(missing[:12])
                 + (f" and {len(missing) - 12} more" if len(missing) > 12 else ""))


def vel_note(frame):
    """Velocity setting and wrap results of a frame, for the progress lines."""
    note = ""
    if frame.get("vel"):
        note += ", velocity rotation on"
    if frame.get("wraps"):
        note += f", wraps {'/'.join(frame['wraps'])}"
    if "phase" in frame:
        setting = frame["phase"]
        note += f", table 2 {setting.get('kind', 'usual')}"
        if "n_tx" in setting:
            note += f" for N_tx {setting['n_tx']}"
    if frame.get("no_map"):
        note += ", no kept map"
    return note


def error_beats(rng, kind):
    split = rng.randint(1, BEATS - 1)
    if kind == "first":
        return 0, split - 1
    if kind == "second":
        return split, BEATS - 1
    if kind == "all":
        return 0, BEATS - 1
    beat = rng.randrange(BEATS)
    return beat, beat


def bfp_frame(rng, lib, tables, frame, count, frame_errors, script, elements, vel_seen):
    """Detections of a BFP frame: blocks of the read groups, errors and elements."""
    beats = bfp_beats(frame["n_tx"])
    cells = []
    cross_every = frame.get("cross_every", 4)
    for d in range(count):
        if beats > GROUP_SLOTS and d % cross_every == 0:
            cells.append(crossing_cell(rng, beats, cells))
        else:
            cell = rng.randrange(256 * 128)
            while cell in cells:
                cell = rng.randrange(256 * 128)
            cells.append(cell)
    saturated = errors = format_errors = crossings = 0
    for d, cell in enumerate(cells):
        noise = rng.getrandbits(16)
        split = first_burst(cell, beats)
        crossings += split != 0
        (first, last), bad = bfp_errors(rng, frame_errors.get(d), beats, split)
        blocks = snapshot_blocks(rng, lib, beats, frame)
        for beat in bad:
            blocks[beat][0] = blocks[beat][0] & ~0xF | rng.randrange(10, 16)

        # Decode the blocks read, with the exponent checked outside error beats
        snapshot = [0] * model.N_CH
        format_error = False
        for t, block in enumerate(blocks):
            bad_exponent, samples = lib.decode(block)
            if bad_exponent != (t in bad):
                sys.exit(f"snap cases: model and generator disagree on block {t} of detection {d}")
            if bad_exponent and not first <= t <= last:
                format_error = True
            snapshot[16 * t:16 * t + 16] = samples
        read_error = first >= 0 or format_error
        errors += read_error
        format_errors += format_error

        words = [w for block in blocks for w in block]
        words += [0] * (model.N_CH - len(words))
        fields = vel_fields(rng, frame, d)
        script.append(f"D {cell >> 7} {cell & 0x7F} {rng.getrandbits(9)} {noise} {first} {last} "
                      f"{split} {int(read_error)} {int(format_error)} 0 0 0 0 "
                      f"{fields[0]} {fields[1]} {fields[2]}")
        script.append("S " + " ".join(f"{w:08x}" for w in words))
        snapshot = vel_snapshot(tables, frame, fields, snapshot, read_error, vel_seen)
        if read_error:
            values = [(0, 0)] * model.ELEMS
        else:
            values = lib.calibrate(tables, frame["set"], snapshot)
            if values != model.calibrate(tables, frame["set"], snapshot, 0):
                sys.exit("snap cases: the two calibration models disagree")
        saturated += sum(1 for v in values for p in v if p in (-(1 << 19), (1 << 19) - 1))
        for m, value in enumerate(values):
            elements.append(model.pack_element(value, m, int(read_error), noise))
    return saturated, errors, format_errors, crossings


def clip(v):
    return max(-FULL, min(FULL - 1, int(round(v))))


def pack(i, q):
    return (i & 0xFFFF) | (q & 0xFFFF) << 16


def ddm_slots(rng, kind, m, n_ddm, rotation, frame):
    """Samples x[p][r] of the m slots of a DDM snapshot, as (I, Q) pairs."""
    if kind == "zero":
        return [[(0, 0)] * model.N_RX for _ in range(m)]
    if kind == "small":
        return [[(rng.randint(-3, 3), rng.randint(-3, 3)) for _ in range(model.N_RX)]
                for _ in range(m)]
    if kind == "random":
        return [[(rng.randrange(-FULL, FULL), rng.randrange(-FULL, FULL))
                 for _ in range(model.N_RX)] for _ in range(m)]
    if kind == "corner":
        return [[(-FULL, -FULL)] * model.N_RX for _ in range(m)]
    if kind == "tie_flat":
        # Only slot 0: every band has the same power
        row = [(rng.randrange(-4096, 4096), rng.randrange(-4096, 4096)) for _ in range(model.N_RX)]
        return [row] + [[(0, 0)] * model.N_RX for _ in range(m - 1)]
    if kind == "tie_alt":
        # Slots 0 and m / 2: even bands share one power, odd bands another
        slots = [[(0, 0)] * model.N_RX for _ in range(m)]
        for p in (0, m // 2):
            slots[p] = [(rng.randrange(-4096, 4096), rng.randrange(-4096, 4096))
                        for _ in range(model.N_RX)]
        return slots
    if kind == "noise":
        sigma = frame.get("noise", 2000)
        return [[(clip(rng.gauss(0, sigma)), clip(rng.gauss(0, sigma))) for _ in range(model.N_RX)]
                for _ in range(m)]

    # Transmitter t in band (rotation + t) mod m, or one at full scale
    full = kind == "full"
    level = 32767 if full else frame.get("level", 2500)
    sigma = 0 if full else frame.get("noise", 40)
    count = 1 if full else n_ddm
    gains = [[(rng.uniform(0.5, 1.0) * level / (1 if full else count),
               rng.uniform(0, 2 * math.pi)) for _ in range(model.N_RX)] for _ in range(count)]
    slots = []
    for p in range(m):
        row = []
        for r in range(model.N_RX):
            v = complex(rng.gauss(0, sigma), rng.gauss(0, sigma))
            for t in range(count):
                band = (rotation + t) % m
                amplitude = level if full else gains[t][r][0]
                v += amplitude * cmath.exp(1j * (2 * math.pi * p * band / m + gains[t][r][1]))
            row.append((clip(v.real), clip(v.imag)))
        slots.append(row)
    return slots


def ddm_frame(rng, lib, tables, frame, count, frame_errors, script, elements, seen):
    """Detections of a DDM frame in either format, with the model's demultiplexed elements."""
    m = frame["n_tx"]
    setting = frame["ddm"]
    n_ddm = setting["n_ddm"]
    weak_factor = setting["weak"]
    kinds = setting["kinds"]
    rotations = setting.get("rotations", list(range(m)))
    bfp = frame.get("bfp", False)
    beats = bfp_beats(m) if bfp else BEATS
    cells = []
    for d in range(count):
        if bfp and beats > GROUP_SLOTS and d % 4 == 0:
            cells.append(crossing_cell(rng, beats, cells))
        else:
            cell = rng.randrange(256 * 128)
            while cell in cells:
                cell = rng.randrange(256 * 128)
            cells.append(cell)
    errors = format_errors = 0
    for d, cell in enumerate(cells):
        noise = rng.getrandbits(16)
        doppler = cell & 0x7F
        kind = kinds[d % len(kinds)]
        slots = ddm_slots(rng, kind, m, n_ddm, rotations[d % len(rotations)], frame)

        # Slots past M carry data that the demultiplexer must ignore
        if bfp:
            split = first_burst(cell, beats)
            (first, last), bad = bfp_errors(rng, frame_errors.get(d), beats, split)
            blocks = [lib.encode(slots[t]) if t < m else encoded_block(rng, lib)
                      for t in range(beats)]
            for beat in bad:
                blocks[beat][0] = blocks[beat][0] & ~0xF | rng.randrange(10, 16)
            snapshot = [0] * model.N_CH
            format_error = False
            for t, block in enumerate(blocks):
                bad_exponent, samples = lib.decode(block)
                if bad_exponent and not first <= t <= last:
                    format_error = True
                snapshot[16 * t:16 * t + 16] = samples
            words = [w for block in blocks for w in block]
            words += [0] * (model.N_CH - len(words))
        else:
            split = 0
            first, last = error_beats(rng, frame_errors[d]) if d in frame_errors else (-1, -1)
            format_error = False
            snapshot = [pack(*slots[p][r]) for p in range(m) for r in range(model.N_RX)]
            snapshot += [rng.getrandbits(32) for _ in range(model.N_CH - len(snapshot))]
            words = snapshot
        read_error = first >= 0 or format_error
        errors += read_error
        format_errors += format_error

        # Demultiplex with the reference model, and again with the independent one
        if read_error:
            values = [(0, 0)] * model.ELEMS
            info = (0, 0, 0, doppler - 128 if doppler >= 64 else doppler)
        else:
            out, info = lib.ddm_demux(m, n_ddm, weak_factor, doppler, snapshot)
            check_out, check_info, empty = model.ddm_demux(m, n_ddm, weak_factor, doppler, snapshot)
            if (out, info) != (check_out, check_info):
                sys.exit(f"snap cases: the two DDM models disagree on {kind} detection {d}, "
                         f"{info} against {check_info}")
            values = lib.calibrate(tables, frame["set"], out)
            if values != model.calibrate(tables, frame["set"], out, 0):
                sys.exit("snap cases: the two calibration models disagree")
            best = min(empty)
            seen["tie"] |= empty.count(best) > 1
            seen["rotation"].add((m, n_ddm, info[0]))
            seen["exponent"].add(info[1])
            seen["weak"].add(info[2])
            seen["kind"].add(kind)
        fields = vel_fields(rng, frame, d)
        script.append(f"D {cell >> 7} {doppler} {rng.getrandbits(9)} {noise} {first} {last} "
                      f"{split} {int(read_error)} {int(format_error)} "
                      f"{info[0]} {info[1]} {info[2]} {info[3]} {fields[0]} {fields[1]} {fields[2]}")
        script.append("S " + " ".join(f"{w:08x}" for w in words))
        for n, value in enumerate(values):
            elements.append(model.pack_element(value, n, int(read_error), noise, info[1]))
    seen["format"].add((bfp, m, n_ddm))
    seen["errors"] += errors
    seen["format_errors"] += format_errors
    return errors, format_errors


def ddm_coverage(seen):
    """Stop when the DDM frames miss a case that the test claims."""
    missing = []
    for m in range(2, 13):
        for n_ddm in (1, m - 1):
            if not any(key[1:] == (m, n_ddm) for key in seen["format"]):
                missing.append(f"M {m} N_ddm {n_ddm}")
    for m, n_ddm in ((12, 5), (7, 3)):
        for q0 in range(m):
            if (m, n_ddm, q0) not in seen["rotation"]:
                missing.append(f"rotation {q0} at M {m} N_ddm {n_ddm}")
    if not seen["tie"]:
        missing.append("a tie of rotations")
    if seen["weak"] != {0, 1}:
        missing.append("both weak flags")
    if not {-16, 5} <= seen["exponent"]:
        missing.append("exponents -16 and 5")
    if not ({False, True} <= {key[0] for key in seen["format"]}):
        missing.append("both cube formats")
    if not seen["errors"] or not seen["format_errors"]:
        missing.append("a read error and a format error")
    if missing:
        sys.exit("snap cases: DDM frames miss " + ", ".join(missing))


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: snap_cases.py <case file>... <output folder> <reference model library>")
    case_files, out_dir, library = sys.argv[1:-2], sys.argv[-2], sys.argv[-1]
    os.makedirs(out_dir, exist_ok=True)
    try:
        lib = Library(library)
    except OSError as error:
        sys.exit(f"snap cases: cannot load the reference model: {error}")
    tables = model.Tables()
    script = []
    elements = []
    saturated = 0
    errors = 0
    format_errors = 0
    crossings = 0
    bfp_detections = 0

    def apply(writes):
        for table, table_set, index, data in writes:
            tables.write(table, table_set, index, data)
            script.append(f"T {table} {table_set} {index} {data:08x}")

    seen = {"tie": False, "rotation": set(), "exponent": set(), "weak": set(), "kind": set(),
            "format": set(), "errors": 0, "format_errors": 0}
    vel_seen = {"index": set(), "quad": set(), "k": set(), "slots": set(), "sets": set(),
                "formats": set(), "clamped": 0, "skipped": 0}
    vel_frames = 0
    reload_all = False
    next_number = 0

    # The frames of every case file run in one simulation, each file from its own seed
    for case_file in case_files:
        with open(case_file) as f:
            spec = json.load(f)
        rng = random.Random(spec["seed"])
        print(f"snap cases: {case_file}, seed {spec['seed']}, {len(spec['frames'])} frames")
        apply(table_writes(rng, 0, []) + table_writes(rng, 1, [5, 40, 70]) + ignored_writes(rng))
        if "phase" in spec:
            apply(phase_writes(rng, 0, spec["phase"]) + phase_writes(rng, 1, spec["phase"]))
        for frame in spec["frames"]:
            number = next_number
            next_number += 1

            # Tables are undefined after a reset, so both sets are loaded again. A
            # frame that starts in the first cycle after the reset has no time for
            # that, and takes the unit's table arrays, which its reset leaves alone.
            if frame.get("restart") and not reload_all:
                sys.exit(f"snap cases: frame {number} restarts without a reset before it")
            if reload_all and not frame.get("restart"):
                apply(table_writes(rng, 0, [9]) + table_writes(rng, 1, [10, 71]))
                if "phase" in spec:
                    apply(phase_writes(rng, 0, spec["phase"]) + phase_writes(rng, 1, spec["phase"]))
            reload_all = False
            if frame.get("el_tables"):
                apply(elevation_writes(rng))
            if "reload" in frame:
                apply(table_writes(rng, frame["reload"], [0, 63, 64], frame.get("extremes", False),
                                   frame.get("map_limit", 0)))
            if "phase" in frame:
                apply(phase_writes(rng, frame["set"], frame["phase"]))
            vel_frames += bool(frame.get("vel"))
            count = 0 if frame.get("aborted") else frame["count"]
            total = frame.get("total", count)
            drops = frame.get("drops", 0)
            bfp = frame.get("bfp", False)
            n_tx = frame.get("n_tx", 12)
            other = frame.get("other", {})
            ddm = frame.get("ddm", {})
            script.append(
                f"F {frame['slot']} {frame['set']} {int(frame.get('aborted', False))} {count} "
                f"{total} {drops} {frame.get('bf_ready', 100)} {frame.get('dml_ready', 100)} "
                f"{frame.get('meta_ready', 100)} {frame.get('req_ready', 100)} "
                f"{frame.get('det_gap', 0)} {int(frame.get('unstalled', False))} "
                f"{frame.get('reset_at', 0)} {int(bfp)} {n_tx} {frame.get('next_gap', 20)} "
                f"{int(other.get('bfp', False))} {other.get('n_tx', 12)} {other.get('at', 0)} "
                f"{int(bool(ddm))} {ddm.get('n_ddm', 0)} {ddm.get('weak', 0)} "
                f"{int(frame.get('restart', False))} {int(other.get('ddm', False))} "
                f"{other.get('n_ddm', 1)} {frame.get('el_ready', 100)} {int(frame.get('dmle', False))} "
                f"{int(frame.get('vel', False))} {frame.get('no_map', 0)} {int(other.get('vel', False))} "
                f"{int(frame.get('generated', False))} {int(frame.get('tone_dropped', False))}")
            reload_all = "reset_at" in frame
            frame_errors = {int(k): v for k, v in frame.get("errors", {}).items()}
            if ddm:
                stats = ddm_frame(rng, lib, tables, frame, count, frame_errors, script, elements, seen)
                errors += stats[0]
                format_errors += stats[1]
                print(f"snap cases: frame {number} slot {frame['slot']} set {frame['set']} DDM "
                      f"{'BFP' if bfp else '16-bit'} M {n_tx} N_ddm {ddm['n_ddm']} weak {ddm['weak']}, "
                      f"{count} detections, {stats[0]} read errors, {stats[1]} format errors"
                      f"{' reset in traffic' if frame.get('reset_at') else ''}"
                      f"{' started after a reset' if frame.get('restart') else ''}{elevation_note(frame)}"
                      f"{vel_note(frame)}")
                continue
            if bfp:
                stats = bfp_frame(rng, lib, tables, frame, count, frame_errors, script, elements,
                                  vel_seen)
                saturated += stats[0]
                errors += stats[1]
                format_errors += stats[2]
                crossings += stats[3]
                bfp_detections += count
                print(f"snap cases: frame {number} slot {frame['slot']} set {frame['set']} BFP "
                      f"N_tx {n_tx}, {bfp_beats(n_tx)} beats, {count} detections, "
                      f"{stats[3]} across 4 KB, {stats[1]} read errors, {stats[2]} format errors"
                      f"{elevation_note(frame)}{vel_note(frame)}")
                continue
            cells = rng.sample(range(256 * 128), count)
            for d, cell in enumerate(cells):
                noise = rng.getrandbits(16)
                first, last = error_beats(rng, frame_errors[d]) if d in frame_errors else (-1, -1)
                errors += d in frame_errors
                fields = vel_fields(rng, frame, d)
                script.append(f"D {cell >> 7} {cell & 0x7F} {rng.getrandbits(9)} {noise} {first} {last} "
                              f"0 {int(first >= 0)} 0 0 0 0 0 {fields[0]} {fields[1]} {fields[2]}")
                if frame.get("extremes"):
                    snapshot = [extreme_word(rng) for _ in range(model.N_CH)]
                else:
                    snapshot = [rng.getrandbits(32) for _ in range(model.N_CH)]
                script.append("S " + " ".join(f"{w:08x}" for w in snapshot))
                read_error = 1 if first >= 0 else 0
                snapshot = vel_snapshot(tables, frame, fields, snapshot, read_error, vel_seen)
                values = model.calibrate(tables, frame["set"], snapshot, read_error)
                saturated += sum(1 for v in values for p in v if p in (-(1 << 19), (1 << 19) - 1))
                for m, value in enumerate(values):
                    elements.append(model.pack_element(value, m, read_error, noise))
            print(f"snap cases: frame {number} slot {frame['slot']} set {frame['set']} "
                  f"{count} detections{' aborted' if frame.get('aborted') else ''}"
                  f"{' reset in traffic' if frame.get('reset_at') else ''}{elevation_note(frame)}"
                  f"{vel_note(frame)}")

    if saturated == 0:
        sys.exit("snap cases: no element reaches saturation")
    if seen["format"]:
        ddm_coverage(seen)
    if vel_frames:
        vel_coverage(vel_seen)
    with open(os.path.join(out_dir, "script.txt"), "w") as f:
        f.write("\n".join(script) + "\n")
    with open(os.path.join(out_dir, "elems.hex"), "w") as f:
        for word in elements:
            f.write(f"{word:018x}\n")
    if bfp_detections and (format_errors == 0 or crossings == 0):
        sys.exit("snap cases: BFP frames without a format error or a snapshot across 4 KB")
    print(f"snap cases: {len(elements) // model.ELEMS} detections ({bfp_detections} BFP), "
          f"{errors} read errors, {format_errors} format errors, {saturated} saturated parts")
    if vel_frames:
        print(f"snap cases: {vel_frames} frames with the rotation on, {len(vel_seen['index'])} "
              f"table indices, k in {sorted(vel_seen['k'])}, {vel_seen['clamped']} clamped "
              f"elements, {vel_seen['skipped']} resolved detections left alone for a read error")


if __name__ == "__main__":
    main()
