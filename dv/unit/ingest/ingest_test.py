#!/usr/bin/env python3
"""Ingest unit test: stimulus generation and result checking."""

import argparse
import json
import sys

import numpy as np

import ingest_model as model

N_RX = 16


def make_config(rng, spec):
    n_samp = spec.get("n_samp", 64)
    recip = spec.get("recip", int(round(65536 / n_samp)))
    return dict(n_tx=spec.get("n_tx", 1), n_loop=spec.get("n_loop", 1), n_samp=n_samp,
                recip=recip, intf_enable=int(spec.get("intf_enable", 0)),
                threshold=spec.get("threshold", 0xFFFFFFFF), taper=spec.get("taper", 0),
                tone_add=int(spec.get("tone_add", 0)), generated=int(spec.get("generated", 0)),
                gen_fault=spec.get("gen_fault", -1))


def line_data(rng, spec, n_samp, line=0):
    """One line of raw samples: offset, noise, a tone, bursts and clipping."""
    n = np.arange(n_samp)
    level = spec.get("level", 2000)
    offset = spec.get("offset", 0)
    if "tone_bins" in spec:
        # Off-bin tone of a 256-point transform, line k at bin k of the list
        frequency = spec["tone_bins"][line % len(spec["tone_bins"])] / 256.0
        phase = rng.uniform(0, 2 * np.pi)
        x = offset * (1 + 0.5j) + spec["amplitude"] * np.exp(1j * (2 * np.pi * frequency * n + phase))
    else:
        x = offset * (1 + 0.5j) + rng.normal(0, level, n_samp) + 1j * rng.normal(0, level, n_samp)
        x += level * np.exp(2j * np.pi * rng.uniform(0, 0.5) * n)
    re = np.round(x.real)
    im = np.round(x.imag)
    for _ in range(spec.get("bursts", 0)):
        start = int(rng.integers(0, n_samp))
        length = int(rng.integers(1, 6))
        amplitude = spec.get("burst_level", 20000)
        re[start : start + length] = rng.choice([-1, 1], len(re[start : start + length])) * amplitude
        im[start : start + length] = rng.choice([-1, 1], len(im[start : start + length])) * amplitude
    # Fixed bursts: line k takes pattern k of the list, a negative start counts from the end
    patterns = spec.get("bursts_at", [])
    if patterns:
        for start, length in patterns[line % len(patterns)]:
            first = start if start >= 0 else n_samp + start
            amplitude = spec.get("burst_level", 20000)
            re[first : first + length] = amplitude
            im[first : first + length] = -amplitude
    if rng.uniform() < spec.get("clip_rate", 0.0):
        where = int(rng.integers(0, n_samp))
        re[where] = rng.choice([-32768, 32767])
    re = np.clip(re, -32768, 32767).astype(int)
    im = np.clip(im, -32768, 32767).astype(int)
    return list(zip(re.tolist(), im.tolist()))


def word(sample):
    i, q = sample
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def frame_beats(rng, spec, cfg, lines=None):
    """Beats of one frame, with at most one violation. lines, when given,
    collects the samples of every line."""
    beats = []
    violation = spec.get("violation")
    at_line = spec.get("at_line", 0)
    at_beat = spec.get("at_beat", 0)
    n_beats = cfg["n_samp"] // 2
    line = 0
    for loop in range(cfg["n_loop"]):
        for tx in range(cfg["n_tx"]):
            for rx in range(N_RX):
                samples = line_data(rng, spec, cfg["n_samp"], line)
                if lines is not None:
                    lines.append(samples)
                count = n_beats
                if violation == "long" and line == at_line:
                    count = n_beats + 2
                for b in range(count):
                    pair = samples[2 * (b % n_beats) : 2 * (b % n_beats) + 2]
                    user = rx | (tx << 4) | (loop << 8)
                    last = int(b == n_beats - 1)
                    if line == 0 and b == 0 and violation != "nofs":
                        user |= 1 << 15
                    if line == at_line and b == at_beat:
                        if violation == "rx":
                            user ^= 0x3
                        elif violation == "tx":
                            user ^= 0x10
                        elif violation == "loop":
                            user ^= 0x100
                        elif violation == "short":
                            last = 1
                        elif violation == "fs":
                            user |= 1 << 15
                    if violation == "long" and line == at_line:
                        last = int(b == count - 1)
                    beats.append((user, last, word(pair[0]), word(pair[1])))
                    if violation == "short" and line == at_line and b == at_beat:
                        break
                line += 1
    return beats


def taper_frames(sweep):
    """One frame per taper length T = 0 to 15 with interference enabled, then the
    listed lengths with it disabled."""
    frames = []
    for taper in range(16):
        frames.append(dict(sweep["frame"], intf_enable=1, taper=taper))
    for taper in sweep.get("disabled", []):
        frames.append(dict(sweep["frame"], intf_enable=0, taper=taper))
    return frames


def selftest_records(frame):
    """Records of a generated frame's request. It is raised at once between
    frames, after the next stream beat (a frame start that then waits for a
    slow admission) when it overtakes, and the frame before it places the
    request of a generated frame asked for while that frame is in progress."""
    when = frame.get("when", "idle")
    records = []
    if when == "idle":
        records.append("T 0")
    elif when == "waiting":
        records.append("T 1")
    if "reset_after" in frame:
        records += [f"W {frame['reset_after']}", "R 4", "G 1"]
    return records


def numpy_condition(samples, recip, enable, threshold, taper):
    """Conditioned line in NumPy, written apart from the model, with no
    saturation of the mean-free sample."""
    x = np.array(samples, dtype=np.int64).reshape(-1, 2)
    mean = (x.sum(axis=0) * recip + (1 << 15)) >> 16
    u = x - mean
    if not enable:
        return u
    zeroed = (x * x).sum(axis=1) > threshold
    marks = np.flatnonzero(zeroed)
    if marks.size == 0:
        return u
    distance = np.abs(np.arange(len(x))[:, None] - marks[None, :]).min(axis=1)
    weight = np.floor(65536.0 * (1.0 - np.cos(np.pi * distance / (taper + 1))) / 2.0 + 0.5).astype(np.int64)
    tapered = (distance >= 1) & (distance <= taper)
    y = np.where(tapered[:, None], (u * weight[:, None] + (1 << 15)) >> 16, u)
    y[zeroed] = 0
    return y


def check_expectations(label, frame, cfg, lines):
    """Check that a frame's lines test what the case file says they test, and
    return the number of failed expectations.

    Every expectation asks that some line comes out differently under the
    16-bit saturation of the earlier specification, and a line that is never
    saturated must match NumPy. "exact" asks that every line reaches beyond 16
    bits and is never saturated, "saturated" that the 17-bit saturation acts,
    and "tapered_wide" that a tapered sample comes out differently under 16-bit
    saturation.
    """
    expect = frame.get("expect", [])
    settings = (cfg["recip"], cfg["intf_enable"], cfg["threshold"], cfg["taper"])
    failures = []
    differ = 0
    wide = 0
    saturated = 0
    tapered_wide = 0
    for number, samples in enumerate(lines):
        detail = model.condition_detail(samples, *settings)
        old = model.condition_detail(samples, *settings, width=16)
        differ += detail["out"] != old["out"]
        wide += detail["wide"]
        saturated += detail["sat_high"] + detail["sat_low"]
        tapered_wide += sum(1 for n in detail["tapered"] if detail["out"][n] != old["out"][n])
        if detail["sat_high"] + detail["sat_low"] == 0:
            reference = numpy_condition(samples, *settings)
            if [tuple(v) for v in reference.tolist()] != detail["out"]:
                failures.append(f"line {number} differs from NumPy")
        if "exact" in expect:
            if detail["sat_high"] + detail["sat_low"]:
                failures.append(f"line {number} saturates")
            if detail["out"] == old["out"]:
                failures.append(f"line {number} is the same under 16-bit saturation")
    if not differ:
        failures.append("no line differs under 16-bit saturation")
    if "saturated" in expect and not saturated:
        failures.append("the 17-bit saturation never acts")
    if "tapered_wide" in expect and not tapered_wide:
        failures.append("no tapered sample differs under 16-bit saturation")
    print(f"{label}: {len(lines)} lines, {differ} differ under 16-bit saturation, {wide} values beyond"
          f" 16 bits, {saturated} saturated at 17 bits, {tapered_wide} tapered samples differ")
    for text in failures[:5]:
        print(f"FAIL {label}: {text}")
    return len(failures)


def generate(cases, stim_path, cfg_path):
    records = []
    configs = []
    failures = 0
    for scenario in cases["scenarios"]:
        rng = np.random.default_rng(scenario["seed"])
        if "taper_sweep" in scenario:
            scenario = dict(scenario, frames=scenario.get("frames", [])
                            + taper_frames(scenario["taper_sweep"]))
        knobs = list(scenario.get("knobs", [0, 100, 0]))
        knobs += [0] * (4 - len(knobs))
        records.append("P " + " ".join(str(k) for k in knobs))
        configured = scenario.get("configured", 1)
        records.append(f"G {configured}")
        reset_after = scenario.get("reset_after")
        sent = 0
        frames = scenario["frames"]
        for index, frame in enumerate(frames):
            cfg = make_config(rng, frame)
            if frame.get("generated"):
                configs.append(cfg)
                records += selftest_records(frame)
                continue
            lines = []
            beats = frame_beats(rng, frame, cfg, lines)
            if "expect" in frame:
                failures += check_expectations(f"{scenario['name']}, frame {index}", frame, cfg, lines)
            if configured and frame.get("violation") != "nofs":
                configs.append(cfg)
            following = frames[index + 1] if index + 1 < len(frames) else {}
            request_at = None
            if following.get("generated") and following.get("when") == "mid":
                request_at = following["at"]
            for number, (user, last, w0, w1) in enumerate(beats):
                records.append(f"B {user:04x} {last} {w0:08x} {w1:08x}")
                sent += 1
                if number == request_at:
                    records.append("T 0")
                if sent == reset_after:
                    records.append("R 4")
                    records.append("G 1")
            if configured and frame.get("violation") == "fs":
                # The flagged beat starts a frame of its own, which the tags of
                # the beats after it then abort
                configs.append(cfg)
    with open(stim_path, "w") as handle:
        handle.write("\n".join(records) + "\n")
    with open(cfg_path, "w") as handle:
        for cfg in configs:
            handle.write(f"{cfg['n_tx']} {cfg['n_loop']} {cfg['n_samp']} {cfg['recip']} "
                         f"{cfg['intf_enable']} {cfg['threshold']} {cfg['taper']} "
                         f"{cfg['tone_add']} {cfg['generated']} {cfg['gen_fault']}\n")
    return failures


def taper_uses(samples, enable, threshold, taper, applied):
    """Note every taper weight C[T][d] that the line applies to an output sample."""
    if not enable:
        return
    marks = [n for n, (i, q) in enumerate(samples) if i * i + q * q > threshold]
    if not marks:
        return
    for n in range(len(samples)):
        distance = min(abs(n - z) for z in marks)
        if 1 <= distance <= taper:
            applied.add((taper, distance))


def run_model(stim_path, cfg_path, applied, stats):
    """Expected output per reset segment; applied collects the taper weights used
    and stats the lines beyond 16 bits and saturated at 17 bits."""
    configs = []
    with open(cfg_path) as handle:
        for row in handle:
            (n_tx, n_loop, n_samp, recip, enable, threshold, taper, tone_add, generated,
             gen_fault) = (int(f) for f in row.split())
            configs.append(dict(n_tx=n_tx, n_loop=n_loop, n_samp=n_samp, recip=recip,
                                intf_enable=enable, threshold=threshold, taper=taper,
                                tone_add=tone_add, generated=generated, gen_fault=gen_fault))
    m = model.IngestModel(configs)
    segments = []

    def noting(samples, recip, enable, threshold, taper):
        taper_uses(samples, enable, threshold, taper, applied)
        detail = model.condition_detail(samples, recip, enable, threshold, taper)
        stats["lines"] += 1
        stats["wide"] += detail["wide"] > 0
        stats["tapered_wide"] += detail["tapered_wide"]
        # Count saturated lines with no zeroed sample apart, because only
        # those show their saturation to the cover points
        unzeroed = (0, 0) not in detail["out"]
        for rail in ("high", "low"):
            stats[rail] += detail[f"sat_{rail}"] > 0
            stats[f"{rail}_seen"] += unzeroed and any(
                (v > 65535 if rail == "high" else v < -65536) for pair in detail["exact"] for v in pair)
        return detail["out"], detail["clip"], detail["zeroed"]

    model.condition_line = noting

    def close():
        segments.append(dict(output=m.output, discards=m.discards, aborts=m.aborts,
                             clips=m.clips, zeroed=m.zeroed, lines=m.lines))
        m.output, m.discards, m.aborts, m.clips, m.zeroed, m.lines = [], 0, [], [], 0, 0

    with open(stim_path) as handle:
        for row in handle:
            fields = row.split()
            if fields[0] == "G":
                m.set_configured(bool(int(fields[1])))
            elif fields[0] == "B":
                user = int(fields[1], 16)
                words = [int(fields[3], 16), int(fields[4], 16)]
                samples = []
                for w in words:
                    i = w & 0xFFFF
                    q = w >> 16
                    samples.append((i - 65536 if i >= 32768 else i, q - 65536 if q >= 32768 else q))
                m.beat_in(user, int(fields[2]), samples)
            elif fields[0] == "T":
                m.selftest()
            elif fields[0] == "R":
                close()
                m.reset()
    close()
    return segments


def parse_dump(path):
    segments = [dict(output=[], counts={})]
    finished = False
    totals = {}
    with open(path) as handle:
        for row in handle:
            fields = row.split()
            if not fields:
                continue
            if fields[0] == "S":
                segments[-1]["output"].append(("S",) + tuple(int(f) for f in fields[1:]))
            elif fields[0] == "M":
                segments[-1]["output"].append(("M", int(fields[1]), int(fields[2])))
            elif fields[0] == "N":
                segments[-1]["counts"] = dict(discards=int(fields[1]), lines=int(fields[2]),
                                              zeroed=int(fields[3]),
                                              aborts=[int(f) for f in fields[5:5 + int(fields[4])]])
            elif fields[0] == "C":
                segments[-1]["counts"]["clips"] = [int(f) for f in fields[1:]]
            elif fields[0] == "X":
                segments.append(dict(output=[], counts={}))
            elif fields[0] == "K":
                totals = dict(overtakes=int(fields[1]), held=int(fields[2]))
            elif fields[0] == "Q":
                finished = True
    return segments, finished, totals


def check(stim_path, cfg_path, dump_path, cases_path):
    applied = set()
    stats = dict(lines=0, wide=0, tapered_wide=0, high=0, low=0, high_seen=0, low_seen=0)
    expected = run_model(stim_path, cfg_path, applied, stats)
    got, finished, totals = parse_dump(dump_path)
    failures = 0

    def fail(text):
        nonlocal failures
        failures += 1
        if failures <= 20:
            print("FAIL", text)

    if not finished:
        fail("simulation did not finish")
    if len(got) != len(expected):
        fail(f"{len(got)} dump segments, {len(expected)} expected")
    for index, (want, have) in enumerate(zip(expected, got)):
        last = index == len(expected) - 1
        out_want = want["output"]
        out_have = have["output"]
        if last and len(out_have) != len(out_want):
            fail(f"segment {index}: {len(out_have)} items out, {len(out_want)} expected")
        for k, (a, b) in enumerate(zip(out_have, out_want)):
            if a != b:
                fail(f"segment {index} item {k}: {a} expected {b}")
                break
        counts = have["counts"]
        for key in ("discards", "lines", "zeroed", "aborts", "clips"):
            if key not in counts:
                fail(f"segment {index}: no {key} count")
            elif last and counts[key] != want[key]:
                fail(f"segment {index}: {key} {counts[key]} expected {want[key]}")
        samples = sum(1 for item in out_have if item[0] == "S")
        markers = [item for item in out_have if item[0] == "M"]
        print(f"segment {index}: {samples} samples, {len(markers)} frame ends"
              f" ({sum(m[2] for m in markers)} aborted), {counts.get('discards')} discards,"
              f" {counts.get('lines')} lines, {counts.get('zeroed')} zeroed,"
              f" {len(counts.get('clips', []))} clip events")
    print(f"conditioned lines {stats['lines']}: {stats['wide']} beyond 16 bits,"
          f" {stats['high']} saturated high and {stats['low']} low at 17 bits"
          f" ({stats['high_seen']} and {stats['low_seen']} with no zeroed sample),"
          f" {stats['tapered_wide']} tapered samples beyond 16 bits")
    entries = 15 * 16 // 2
    print(f"taper weights applied to output samples: {len(applied)} of the {entries} table entries")
    with open(cases_path) as handle:
        scenarios = json.load(handle)["scenarios"]
    sweeps = any("taper_sweep" in scenario for scenario in scenarios)
    generated = [f for scenario in scenarios for f in scenario["frames"] if f.get("generated")]
    waiting = sum(1 for f in generated if f.get("when") == "waiting")
    print(f"generated frames: {totals.get('overtakes')} overtook a waiting frame start"
          f" ({waiting} planned), stream held for {totals.get('held')} cycles")
    if totals.get("overtakes", 0) < waiting:
        fail("a generated frame planned to overtake a waiting frame start did not")
    if generated and not totals.get("held"):
        fail("no stream beat was offered while the generator owned the input")
    if sweeps and len(applied) != entries:
        missing = sorted({(t, d) for t in range(1, 16) for d in range(1, t + 1)} - applied)
        fail(f"taper sweep leaves entries unused: {missing[:10]}")
    if failures:
        print(f"ingest check: {failures} failures")
        return 1
    print("ingest check: passed")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("cases")
    gen.add_argument("stim")
    gen.add_argument("configs")
    chk = sub.add_parser("check")
    chk.add_argument("stim")
    chk.add_argument("configs")
    chk.add_argument("dump")
    chk.add_argument("cases")
    args = parser.parse_args()
    if args.command == "gen":
        with open(args.cases) as handle:
            failures = generate(json.load(handle), args.stim, args.configs)
        print(f"stimulus written to {args.stim}")
        if failures:
            print(f"ingest stimulus: {failures} case expectations not met")
            return 1
        return 0
    return check(args.stim, args.configs, args.dump, args.cases)


if __name__ == "__main__":
    sys.exit(main())
