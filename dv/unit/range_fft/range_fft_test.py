#!/usr/bin/env python3
"""Range FFT unit test: stimulus generation and result checking."""

import argparse
import ctypes
import json
import sys

import numpy as np

import range_fft_model as model

N_RX = 16
BLOCK_WORDS = 8


class BfpModel:
    """Block encoder and decoder of the reference model, through ctypes."""

    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        self.lib.mrs_bfp_encode.argtypes = [ctypes.POINTER(ctypes.c_int16), ctypes.POINTER(ctypes.c_int16),
                                            ctypes.POINTER(ctypes.c_uint32)]
        self.lib.mrs_bfp_encode.restype = None
        self.lib.mrs_bfp_decode.argtypes = [ctypes.POINTER(ctypes.c_uint32), ctypes.POINTER(ctypes.c_int16),
                                            ctypes.POINTER(ctypes.c_int16)]
        self.lib.mrs_bfp_decode.restype = ctypes.c_int

    def encode(self, re, im):
        """Return the block of 16 receivers as one 256-bit integer."""
        i = (ctypes.c_int16 * N_RX)(*[int(v) for v in re])
        q = (ctypes.c_int16 * N_RX)(*[int(v) for v in im])
        words = (ctypes.c_uint32 * BLOCK_WORDS)()
        self.lib.mrs_bfp_encode(i, q, words)
        return sum(int(w) << (32 * k) for k, w in enumerate(words))

    def decode(self, block):
        """Return the decoded I and Q of a block and its format-error flag."""
        words = (ctypes.c_uint32 * BLOCK_WORDS)(*[(block >> (32 * k)) & 0xFFFFFFFF for k in range(BLOCK_WORDS)])
        i = (ctypes.c_int16 * N_RX)()
        q = (ctypes.c_int16 * N_RX)()
        error = self.lib.mrs_bfp_decode(words, i, q)
        return np.array(i[:], dtype=int), np.array(q[:], dtype=int), error


def hann_window():
    n = np.arange(256)
    return np.clip(np.round(65536 * 0.5 * (1 - np.cos(2 * np.pi * n / 256))), 0, 65535).astype(int)


def beyond16(re, im):
    """Whether a line has a component outside the 16-bit range."""
    return bool(any(np.any((v < -32768) | (v > 32767)) for v in (np.asarray(re), np.asarray(im))))


def wide_samples(rng, kind, n_samp, level):
    """Make one line of 17-bit I and Q samples, as ingest can send them."""
    n = np.arange(n_samp)
    if kind == "uniform17":
        return rng.integers(-65536, 65536, n_samp), rng.integers(-65536, 65536, n_samp)
    if kind == "full17":
        return rng.choice([-65536, 65535], n_samp), rng.choice([-65536, 65535], n_samp)
    if kind == "tone17":
        freq = rng.uniform(0, 256)
        phase = rng.uniform(0, 2 * np.pi)
        x = level * np.exp(1j * (2 * np.pi * freq * n / 256 + phase))
    else:
        x = rng.normal(0, level, n_samp) + 1j * rng.normal(0, level, n_samp)
    re = np.clip(np.round(x.real), -65536, 65535).astype(int)
    im = np.clip(np.round(x.imag), -65536, 65535).astype(int)
    if kind == "extremes":
        # Both rails in both components, at a few places
        for values in (re, im):
            places = rng.choice(n_samp, min(n_samp, 8), replace=False)
            values[places[0::2]] = -65536
            values[places[1::2]] = 65535
    return re, im


def line_samples(rng, kind, n_samp, level):
    """Make one line of integer I and Q samples."""
    n = np.arange(n_samp)
    if kind in ("uniform17", "full17", "tone17", "extremes"):
        return wide_samples(rng, kind, n_samp, level)
    if kind == "tone":
        freq = rng.uniform(0, 256)
        phase = rng.uniform(0, 2 * np.pi)
        x = level * np.exp(1j * (2 * np.pi * freq * n / 256 + phase))
        x = x + rng.normal(0, 2, n_samp) + 1j * rng.normal(0, 2, n_samp)
    elif kind == "full":
        x = rng.choice([-32768, 32767], n_samp) + 1j * rng.choice([-32768, 32767], n_samp)
    elif kind == "square":
        sign = np.where((n // 4) % 2 == 0, 1, -1)
        x = level * sign * (1 + 1j)
    else:
        x = rng.normal(0, level, n_samp) + 1j * rng.normal(0, level, n_samp)
    re = np.clip(np.round(x.real), -32768, 32767).astype(int)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(int)
    return re, im


class Stimulus:
    def __init__(self):
        self.lines = []

    def add(self, text):
        self.lines.append(text)


def edge_window(rng):
    """Window words at the ends of their range, with random words between."""
    words = rng.integers(0, 65536, 256)
    words[0::4] = 65535
    words[1::4] = 0
    words[[0, 255]] = 65535
    return words


def make_window(rng, kind):
    if kind == "random":
        return rng.integers(0, 65536, 256)
    if kind == "edges":
        return edge_window(rng)
    return hann_window()


def sweep_frames(sweep):
    """Frames that take every line length, kept bin count and RANGE_SHIFT value.

    Frame k has N_s = 2 + 2 (k mod 128) and N_r = 2 + 2 ((37 k + 5) mod 128),
    so 128 frames give every even length of both, and RANGE_SHIFT = 173 k mod
    256, so 256 frames give every schedule. The window sets alternate.
    """
    frames = []
    for k in range(sweep.get("count", 256)):
        frames.append(dict(n_samp=2 + 2 * (k % 128), n_range=2 + 2 * ((37 * k + 5) % 128),
                           shift=(173 * k) % 256, n_tx=1, n_loop=1, window_set=k % 2, bfp=sweep.get("bfp", 0),
                           kinds=sweep.get("kinds", ["noise"]), levels=sweep.get("levels", [3000])))
    return frames


def check_expectations(label, frame, window, lines):
    """Check that a frame's lines saturate as the case file says, and return
    the number of failed expectations. "none" asks that no value is clamped,
    "internal none" that only the conversion of kept bins clamps, and "some"
    that at least one line saturates."""
    expect = frame["expect"]
    internal = 0
    output = 0
    for re, im in lines:
        detail = model.range_fft_detail((re, im), window, frame["shift"], frame["n_range"])
        internal += detail["internal"]
        output += detail["output"]
    wide = sum(int(beyond16(re, im)) for re, im in lines)
    print(f"{label}: RANGE_SHIFT 0x{frame['shift']:02X}, {len(lines)} lines, {wide} beyond 16 bits,"
          f" {internal} saturated inside the transform, {output} at the conversion")
    failed = {"none": internal + output > 0, "internal none": internal > 0,
              "some": internal + output == 0}.get(expect)
    if failed is None:
        print(f"FAIL {label}: unknown expectation {expect!r}")
        return 1
    if failed:
        print(f"FAIL {label}: expected {expect} saturation")
        return 1
    return 0


def generate(cases, path):
    """Write the stimulus for every scenario of the case file, and return the
    number of failed case expectations."""
    stim = Stimulus()
    failures = 0
    slot = 0
    windows = {0: hann_window(), 1: None}
    for scenario in cases["scenarios"]:
        rng = np.random.default_rng(scenario["seed"])
        knobs = scenario.get("knobs", [0, 100, 100, 0, 0, 4, 4])
        stim.add("P " + " ".join(str(k) for k in knobs))
        window_set = scenario.get("window_set", 0)
        loaded = {}
        if "windows" in scenario:
            for key, kind in scenario["windows"].items():
                windows[int(key)] = make_window(rng, kind)
                loaded[int(key)] = windows[int(key)]
        elif scenario.get("window") == "random":
            windows[window_set] = rng.integers(0, 65536, 256)
        elif scenario.get("window") == "hann" or windows[window_set] is None:
            windows[window_set] = hann_window()
        if not loaded:
            loaded[window_set] = windows[window_set]
        stim.add("W")
        for table_set, words in loaded.items():
            for index, value in enumerate(words):
                stim.add(f"T {table_set} {index} {int(value)}")
        frames = scenario.get("frames", [])
        if "sweep" in scenario:
            frames = frames + sweep_frames(scenario["sweep"])
        for number, frame in enumerate(frames):
            n_samp = frame["n_samp"]
            n_range = frame["n_range"]
            shift = frame["shift"]
            bfp = frame.get("bfp", scenario.get("bfp", 0))
            stim.add(f"C {slot} {n_samp} {n_range} {shift} {frame.get('window_set', window_set)}"
                     f" {frame['n_tx']} {bfp}")
            lines = frame["n_tx"] * frame["n_loop"] * N_RX
            sent = frame.get("lines", lines)
            reset_at = frame.get("reset_at")
            made = []
            for line in range(sent):
                if reset_at is not None and line == reset_at:
                    stim.add("R 5")
                    break
                rx = line % N_RX
                tx = (line // N_RX) % frame["n_tx"]
                loop = line // (N_RX * frame["n_tx"])
                kinds = frame.get("kinds", ["noise"])
                kind = kinds[line % len(kinds)]
                levels = frame.get("levels", [3000])
                level = levels[line % len(levels)]
                re, im = line_samples(rng, kind, n_samp, level)
                made.append((re, im))
                stim.add(f"L {rx} {tx} {loop} {slot} {n_samp}")
                for i, q in zip(re, im):
                    stim.add(f"{i} {q}")
            if reset_at is None:
                stim.add(f"E {slot} {1 if sent < lines else 0}")
            if "expect" in frame:
                window = windows[frame.get("window_set", window_set)]
                failures += check_expectations(f"{scenario['name']}, frame {number}", frame, window, made)
            slot ^= 1
    with open(path, "w") as handle:
        handle.write("\n".join(stim.lines) + "\n")
    return failures


def parse_stimulus(path):
    """Rebuild frames, lines and table contents from the stimulus."""
    with open(path) as handle:
        tokens = handle.read().split()
    pos = 0
    tables = {0: np.zeros(256, dtype=int), 1: np.zeros(256, dtype=int)}
    config = {}
    segments = [[]]
    open_frame = {}
    while pos < len(tokens):
        kind = tokens[pos]
        pos += 1
        if kind == "P":
            pos += 7
        elif kind == "W":
            pass
        elif kind == "T":
            table_set, index, value = (int(t) for t in tokens[pos : pos + 3])
            tables[table_set][index] = value
            pos += 3
        elif kind == "C":
            slot, n_samp, n_range, shift, table_set, n_tx, bfp = (int(t) for t in tokens[pos : pos + 7])
            pos += 7
            config[slot] = dict(n_samp=n_samp, n_range=n_range, shift=shift, n_tx=n_tx, bfp=bfp,
                                window=tables[table_set].copy())
            open_frame[slot] = dict(slot=slot, lines=[], aborted=None, **config[slot])
            segments[-1].append(open_frame[slot])
        elif kind == "L":
            rx, tx, loop, slot, count = (int(t) for t in tokens[pos : pos + 5])
            pos += 5
            values = np.array(tokens[pos : pos + 2 * count], dtype=int)
            pos += 2 * count
            open_frame[slot]["lines"].append(dict(rx=rx, tx=tx, loop=loop,
                                                  re=values[0::2], im=values[1::2]))
        elif kind == "E":
            slot, aborted = int(tokens[pos]), int(tokens[pos + 1])
            pos += 2
            open_frame[slot]["aborted"] = aborted
        elif kind == "R":
            pos += 1
            segments.append([])
        else:
            raise ValueError(f"bad record {kind}")
    return segments


def parse_dump(path):
    segments = [dict(units=[], overflow=[], write_errors=[], done=[])]
    finished = False
    with open(path) as handle:
        for row in handle:
            fields = row.split()
            if not fields:
                continue
            if fields[0] == "U":
                slot, block, tx, loop, err = (int(f) for f in fields[1:6])
                beats = [int(f, 16) for f in fields[6:10]]
                segments[-1]["units"].append(dict(slot=slot, block=block, tx=tx, loop=loop,
                                                  err=err, beats=beats))
            elif fields[0] == "O":
                segments[-1]["overflow"].append(int(fields[1]))
            elif fields[0] == "F":
                segments[-1]["write_errors"].append(int(fields[1]))
            elif fields[0] == "D":
                segments[-1]["done"].append((int(fields[1]), int(fields[2])))
            elif fields[0] == "X":
                segments.append(dict(units=[], overflow=[], write_errors=[], done=[]))
            elif fields[0] == "Q":
                finished = True
    return segments, finished


def to_signed16(value):
    return value - 65536 if value >= 32768 else value


def unit_samples(unit):
    """Return {(x, r): (i, q)} for one 128-byte unit."""
    samples = {}
    for beat_index, beat in enumerate(unit["beats"]):
        for s in range(8):
            word = (beat >> (32 * s)) & 0xFFFFFFFF
            x = 4 * beat_index + s // 2
            r = 2 * unit["block"] + s % 2
            samples[(x, r)] = (to_signed16(word & 0xFFFF), to_signed16(word >> 16))
    return samples


class Checker:
    def __init__(self, bfp):
        self.bfp = bfp
        self.bfp_blocks = 0
        self.bfp_zero_blocks = 0
        self.bfp_scales = set()
        self.bfp_signal = 0.0
        self.bfp_error = 0.0
        self.failures = 0
        self.max_error = 0.0
        self.max_ratio = 0.0
        self.error_energy = 0.0
        self.signal_energy = 0.0
        self.bins = 0
        self.tone_sqnr = []
        self.sat_lines = 0
        self.lines = 0
        self.by_shift = {}
        self.wide_lines = 0
        self.safe = {}

    def fail(self, text):
        self.failures += 1
        if self.failures <= 20:
            print("FAIL", text)

    def expected(self, frames):
        """Units, saturation events and done markers that the frames must give."""
        units = []
        overflow = []
        done = []
        for frame in frames:
            results = []
            for line in frame["lines"]:
                detail = model.range_fft_detail((line["re"], line["im"]), frame["window"],
                                                frame["shift"], frame["n_range"])
                x_re, x_im = detail["re"], detail["im"]
                sat = detail["internal"] or detail["output"]
                results.append((line, x_re, x_im))
                self.lines += 1
                self.note_wide(frame, line, detail)
                if sat:
                    overflow.append(frame["slot"])
                    self.sat_lines += 1
                else:
                    self.compare_reference(frame, line, x_re, x_im)
            held = None
            for start in range(0, len(results) - N_RX + 1, N_RX):
                chirp = results[start : start + N_RX]
                first = chirp[0][0]
                if frame["bfp"]:
                    held = self.bfp_chirp(frame, chirp, held, units)
                    continue
                for b in range(frame["n_range"] // 2):
                    samples = {}
                    for x, (line, x_re, x_im) in enumerate(chirp):
                        for r in (2 * b, 2 * b + 1):
                            samples[(x, r)] = (int(x_re[r]), int(x_im[r]))
                    units.append(dict(slot=frame["slot"], block=b, tx=first["tx"],
                                      loop=first["loop"], samples=samples))
            if frame["aborted"] is not None:
                done.append((frame["slot"], frame["aborted"]))
        return units, overflow, done

    def note_wide(self, frame, line, detail):
        """Count lines with 17-bit inputs, and check that no value inside the
        transform is clamped at RANGE_SHIFT 0xFE or 0xFC, for any input."""
        wide = beyond16(line["re"], line["im"])
        self.wide_lines += wide
        if frame["shift"] in (0xFE, 0xFC):
            entry = self.safe.setdefault(frame["shift"], [0, 0, 0, 0])
            entry[0] += 1
            entry[1] += wide
            entry[2] += detail["internal"]
            entry[3] += detail["output"]
            if detail["internal"]:
                self.fail(f"model clamps inside the transform at RANGE_SHIFT 0x{frame['shift']:02X}")

    def encode_chirp(self, frame, chirp):
        """Encode every kept bin of a chirp with the reference model."""
        blocks = []
        for k in range(frame["n_range"]):
            re = [int(x_re[k]) for _, x_re, _ in chirp]
            im = [int(x_im[k]) for _, _, x_im in chirp]
            block = self.bfp.encode(re, im)
            blocks.append(block)
            self.bfp_blocks += 1
            self.bfp_zero_blocks += block == 0
            self.bfp_scales.add(block & 0x7F)
            d_re, d_im, error = self.bfp.decode(block)
            if error:
                self.fail(f"model encoder gave a block with exponent {block & 0xF}")
            self.bfp_signal += float(np.sum(np.square(re)) + np.sum(np.square(im)))
            self.bfp_error += float(np.sum(np.square(d_re - re)) + np.sum(np.square(d_im - im)))
        return blocks

    def bfp_chirp(self, frame, chirp, held, units):
        """Add the units that one BFP chirp writes; return the first slot of its pair."""
        first = chirp[0][0]
        tx, loop = first["tx"], first["loop"]
        blocks = self.encode_chirp(frame, chirp)
        pairs = []
        if tx % 2 == 0:
            if tx + 1 < frame["n_tx"]:
                return (tx, loop, blocks)
            pairs = [(blocks[2 * b], blocks[2 * b + 1], 0, 0) for b in range(frame["n_range"] // 2)]
        elif held is None or held[:2] != (tx - 1, loop):
            self.fail(f"stimulus: slot {tx} loop {loop} without the first slot of its pair")
        else:
            early = held[2]
            pairs = [(early[2 * b], early[2 * b + 1], blocks[2 * b], blocks[2 * b + 1])
                     for b in range(frame["n_range"] // 2)]
        for b, beats in enumerate(pairs):
            units.append(dict(slot=frame["slot"], block=b, tx=tx // 2, loop=loop, beats=list(beats)))
        return None

    def compare_reference(self, frame, line, x_re, x_im):
        """Check one unsaturated line against double precision."""
        reference = model.reference_line((line["re"], line["im"]), frame["window"],
                                         frame["shift"], frame["n_range"])
        peak = np.max(np.abs(np.asarray(line["re"]) + 1j * np.asarray(line["im"]))) \
            * np.max(frame["window"]) / 65536.0
        bound = model.error_bound(frame["shift"], peak)
        error = np.abs((x_re + 1j * x_im) - reference)
        worst = float(np.max(error))
        self.max_error = max(self.max_error, worst)
        self.max_ratio = max(self.max_ratio, worst / bound)
        if worst > bound:
            self.fail(f"error {worst:.3f} above bound {bound:.3f}")
        self.error_energy += float(np.sum(error**2))
        self.signal_energy += float(np.sum(np.abs(reference) ** 2))
        self.bins += len(error)
        signal = float(np.sum(np.abs(reference) ** 2))
        entry = self.by_shift.setdefault(frame["shift"], [0.0, 0.0, 0, 0.0])
        entry[0] += signal
        entry[1] += float(np.sum(error**2))
        entry[2] += 1
        entry[3] = max(entry[3], worst)
        if np.max(np.abs(reference)) > 16000:
            self.tone_sqnr.append((frame["shift"],
                                   10 * np.log10(signal / max(float(np.sum(error**2)), 1e-30))))

    def check_segment(self, index, frames, dump, last):
        units, overflow, done = self.expected(frames)
        got = dump["units"]
        label = f"segment {index}"
        if last and len(got) != len(units):
            self.fail(f"{label}: {len(got)} units written, {len(units)} expected")
        if len(got) > len(units):
            self.fail(f"{label}: more units than expected")
        for k, (have, want) in enumerate(zip(got, units)):
            if (have["slot"], have["block"], have["tx"], have["loop"]) != \
               (want["slot"], want["block"], want["tx"], want["loop"]):
                self.fail(f"{label} unit {k}: header {have['slot'], have['block'], have['tx'], have['loop']}"
                          f" expected {want['slot'], want['block'], want['tx'], want['loop']}")
                continue
            if "beats" in want:
                for j, (got_beat, want_beat) in enumerate(zip(have["beats"], want["beats"])):
                    if got_beat != want_beat:
                        self.fail(f"{label} unit {k} (BFP) beat {j}: {got_beat:064x} expected {want_beat:064x}")
                        break
                continue
            samples = unit_samples(have)
            for key, value in want["samples"].items():
                if samples[key] != value:
                    self.fail(f"{label} unit {k} sample {key}: {samples[key]} expected {value}")
                    break
        if last and dump["overflow"] != overflow:
            self.fail(f"{label}: saturation events {len(dump['overflow'])}, expected {len(overflow)}")
        elif dump["overflow"] != overflow[: len(dump["overflow"])]:
            self.fail(f"{label}: saturation events out of order")
        errors = [u["slot"] for u in got if u["err"]]
        if not last:
            errors = errors[: len(dump["write_errors"])]
        if dump["write_errors"] != errors:
            self.fail(f"{label}: write error events {dump['write_errors']} expected {errors}")
        if last and dump["done"] != done:
            self.fail(f"{label}: done {dump['done']} expected {done}")
        elif dump["done"] != done[: len(dump["done"])]:
            self.fail(f"{label}: done out of order")
        print(f"{label}: {len(frames)} frames, {len(got)} units, {len(dump['overflow'])} saturation events,"
              f" {len(dump['write_errors'])} write errors, {len(dump['done'])} frames done")


def check(stim_path, dump_path, model_path):
    frames = parse_stimulus(stim_path)
    dump, finished = parse_dump(dump_path)
    try:
        bfp = BfpModel(model_path)
    except (OSError, AttributeError) as error:
        print(f"FAIL cannot load the block encoder of the reference model from {model_path}: {error}")
        print("range_fft check: 1 failures")
        return 1
    checker = Checker(bfp)
    if not finished:
        checker.fail("simulation did not finish")
    if len(dump) != len(frames):
        checker.fail(f"{len(dump)} dump segments, {len(frames)} stimulus segments")
    for index, (segment, result) in enumerate(zip(frames, dump)):
        checker.check_segment(index, segment, result, index == len(frames) - 1)
    run = [frame for segment in frames for frame in segment if frame["lines"]]
    print(f"frames with lines: {len(run)}, taking {len({f['n_samp'] for f in run})} values of N_s,"
          f" {len({f['n_range'] for f in run})} of N_r, {len({f['shift'] for f in run})} of RANGE_SHIFT")
    bfp_frames = [frame for frame in run if frame["bfp"]]
    print(f"BFP frames with lines: {len(bfp_frames)}, N_tx {sorted({f['n_tx'] for f in bfp_frames})},"
          f" {len({f['n_range'] for f in bfp_frames})} values of N_r")
    if checker.bfp_blocks:
        exponents = sorted({scale & 0xF for scale in checker.bfp_scales})
        bfp_sqnr = 10 * np.log10(checker.bfp_signal / max(checker.bfp_error, 1e-30))
        print(f"BFP blocks {checker.bfp_blocks} ({checker.bfp_zero_blocks} zero), {len(checker.bfp_scales)} of 80 scales,"
              f" exponents {exponents}, model decode against the 16-bit bins {bfp_sqnr:.2f} dB")
    sqnr = 10 * np.log10(checker.signal_energy / max(checker.error_energy, 1e-30))
    rms = np.sqrt(checker.error_energy / max(checker.bins, 1))
    print(f"lines {checker.lines}, saturated {checker.sat_lines}, with inputs beyond 16 bits {checker.wide_lines}")
    for shift, (count, wide, internal, output) in sorted(checker.safe.items()):
        print(f"  RANGE_SHIFT 0x{shift:02X}: {count} lines ({wide} beyond 16 bits), clamped inside the"
              f" transform {internal}, at the conversion {output}")
    print(f"error against double precision: max {checker.max_error:.3f} LSB,"
          f" rms {rms:.3f} LSB, worst fraction of bound {checker.max_ratio:.3f}, overall SQNR {sqnr:.2f} dB")
    for shift, (signal, noise, count, worst) in sorted(checker.by_shift.items()):
        print(f"  RANGE_SHIFT 0x{shift:02X}: {count} unsaturated lines, SQNR {10 * np.log10(signal / max(noise, 1e-30)):.2f} dB,"
              f" max error {worst:.3f} LSB")
    for shift in sorted({entry[0] for entry in checker.tone_sqnr}):
        values = [value for key, value in checker.tone_sqnr if key == shift]
        print(f"  lines peaking above half scale, RANGE_SHIFT 0x{shift:02X}: line SQNR min {min(values):.2f} dB,"
              f" mean {np.mean(values):.2f} dB over {len(values)} lines")
    if checker.failures:
        print(f"range_fft check: {checker.failures} failures")
        return 1
    print("range_fft check: passed")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("cases")
    gen.add_argument("stim")
    chk = sub.add_parser("check")
    chk.add_argument("stim")
    chk.add_argument("dump")
    chk.add_argument("model", help="reference model library with the block encoder")
    args = parser.parse_args()
    if args.command == "gen":
        with open(args.cases) as handle:
            failures = generate(json.load(handle), args.stim)
        print(f"stimulus written to {args.stim}")
        if failures:
            print(f"range_fft stimulus: {failures} case expectations not met")
            return 1
        return 0
    return check(args.stim, args.dump, args.model)


if __name__ == "__main__":
    sys.exit(main())
