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


def frame_beats(rng, spec, cfg):
    """Beats of one frame, with at most one violation."""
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


def generate(cases, stim_path, cfg_path):
    records = []
    configs = []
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
            beats = frame_beats(rng, frame, cfg)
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


def run_model(stim_path, cfg_path, applied):
    """Expected output per reset segment; applied collects the taper weights used."""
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
    condition = model.condition_line

    def noting(samples, recip, enable, threshold, taper):
        taper_uses(samples, enable, threshold, taper, applied)
        return condition(samples, recip, enable, threshold, taper)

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
    expected = run_model(stim_path, cfg_path, applied)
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
            generate(json.load(handle), args.stim, args.configs)
        print(f"stimulus written to {args.stim}")
        return 0
    return check(args.stim, args.configs, args.dump, args.cases)


if __name__ == "__main__":
    sys.exit(main())
