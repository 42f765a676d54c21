#!/usr/bin/env python3
"""Doppler unit test"""

import argparse
import json
import os
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bfp_ref  # noqa: E402
import doppler_model as model  # noqa: E402

N_TX_MAX = 12
TILE_BEATS = 512

# Transform time of one slot over a block, and the first tile load and last drain of a
# frame at a memory latency of up to 120 cycles
SLOT_CYCLES = 1024
LOAD_AND_DRAIN = 1900
RATE_LATENCY = 120

# Tolerance on where the first cube write of a pass falls. A lost transform window
# costs 64 cycles, so keep this well below that.
RATE_ALLOWANCE = 16

# Memory under which the rate check applies
READY_KNOBS = {"tile_ready": 100, "tile_gap": 0, "dc_req_ready": 100, "dc_data_ready": 100}


def hann(points):
    n = np.arange(points)
    return np.minimum(65535, np.floor(65536 * 0.5 * (1 - np.cos(2 * np.pi * n / points)) + 0.5)).astype(np.int64)


# Phase steps at the quadrant edges and at the rounding edges of the quarter-wave table
EDGE_STEPS = [0, 1, 0x002000, 0x3FE000, 0x3FFFFF, 0x400000, 0x7FFFFF, 0x800000, 0xBFFFFF,
              0xC00000, 0xFFE000, 0xFFFFFF]


def usual_steps(n_tx):
    return [model.half_up(2 ** 24 * t / (n_tx * 128)) for t in range(n_tx)] + [0] * (12 - n_tx)


def tables(rng, scenario):
    """Window and phase-step words of both sets."""
    windows = [hann(128), rng.integers(0, 65536, 128)]
    steps = [np.array(usual_steps(scenario.get("usual_n_tx", 12))), rng.integers(0, 1 << 24, 12)]
    if scenario.get("steps1") == "edges":
        steps[1] = np.array(EDGE_STEPS)
    return windows, steps


def write_tables(path, windows, steps):
    with open(path, "w", encoding="ascii") as handle:
        for table_set in range(2):
            for index, value in enumerate(windows[table_set]):
                handle.write(f"1 {table_set} {index} {int(value):x}\n")
            for index, value in enumerate(steps[table_set]):
                handle.write(f"2 {table_set} {index} {int(value):x}\n")


def make_cube(rng, blocks, kind, amplitude):
    shape = (blocks, N_TX_MAX, 128, 16, 2)
    if kind == "noise":
        re = rng.integers(-amplitude, amplitude + 1, shape)
        im = rng.integers(-amplitude, amplitude + 1, shape)
    else:
        loops = np.arange(128)[None, None, :, None, None]
        freq = rng.uniform(0, 1, shape[:2] + (1,) + shape[3:])
        phase = rng.uniform(0, 2 * np.pi, shape[:2] + (1,) + shape[3:])
        level = amplitude * rng.uniform(0.2, 1.0, shape[:2] + (1,) + shape[3:])
        value = level * np.exp(1j * (2 * np.pi * freq * loops + phase))
        value += rng.normal(0, 2, shape) + 1j * rng.normal(0, 2, shape)
        re = np.clip(np.round(value.real), -32768, 32767)
        im = np.clip(np.round(value.imag), -32768, 32767)
    return np.stack([re, im], axis=-1).astype(np.int64)


def write_cube(path, cube):
    """One 256-bit beat per line: tile (block, slot), loop l, receivers 4k to 4k + 3."""
    blocks = cube.shape[0]
    words = (cube[..., 1] & 0xFFFF) << 16 | (cube[..., 0] & 0xFFFF)
    words = words.reshape(blocks * N_TX_MAX * 128 * 4, 8)
    with open(path, "w", encoding="ascii") as handle:
        for row in words:
            handle.write("".join(f"{int(word):08x}" for word in row[::-1]) + "\n")


def bfp_blocks(codec, rng, blocks, spec):
    """Range cube of a BFP frame as block words (blocks, 12 slots, 128 loops, 2 bins, 8):
    16-bit samples through the reference encoder, or random blocks."""
    if spec["kind"] == "blocks":
        return bfp_ref.random_blocks(rng, (blocks, N_TX_MAX, 128, 2))
    samples = make_cube(rng, blocks, spec["kind"], spec["amplitude"])
    words = codec.encode(samples.transpose(0, 1, 2, 4, 3, 5))
    # Reserved bits are ignored on read: set some
    mask = rng.random(words.shape[:-1]) < 0.25
    reserved = rng.integers(0, 1 << 25, words.shape[:-1]).astype(np.uint32) << np.uint32(7)
    words[..., 0] = np.where(mask, words[..., 0] | reserved, words[..., 0])
    return words


def write_bfp_cube(path, words, bad_blocks):
    """One block per line in tile order: tile (block, pair p), loop l, beat j of slot
    2p + (j >> 1) and bin j & 1; bad_blocks maps (block, pair, beat) to an exponent."""
    blocks = words.shape[0]
    zero = "0" * 64
    with open(path, "w", encoding="ascii") as handle:
        for block in range(blocks):
            for pair in range(N_TX_MAX):
                for beat in range(TILE_BEATS):
                    if pair >= N_TX_MAX // 2:
                        handle.write(zero + "\n")
                        continue
                    loop, j = divmod(beat, 4)
                    block_words = words[block, 2 * pair + (j >> 1), loop, j & 1]
                    if (block, pair, beat) in bad_blocks:
                        block_words = bfp_ref.set_exponent(block_words, bad_blocks[(block, pair, beat)])
                    handle.write(bfp_ref.to_hex(block_words) + "\n")


def parse_unit(hex_beats):
    samples = np.zeros((32, 2), dtype=np.int64)
    for beat, text in enumerate(hex_beats):
        value = int(text, 16)
        for lane in range(8):
            word = (value >> (32 * lane)) & 0xFFFFFFFF
            re = word & 0xFFFF
            im = word >> 16
            samples[8 * beat + lane] = [re - 65536 if re >= 32768 else re,
                                        im - 65536 if im >= 32768 else im]
    return samples


def parse_output(path):
    frames = {}
    failures = []
    if not os.path.exists(path):
        return frames, ["FAIL no output from the testbench"]
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "FAIL":
                failures.append(line.strip())
                continue
            if fields[0] == "END":
                continue
            frame = frames.setdefault(int(fields[1]), {"units": {}, "raw": {}, "nci": {}, "events": {},
                                                       "dup_units": 0, "dup_nci": 0, "pass_writes": []})
            if fields[0] == "DC":
                key = (int(fields[2]), int(fields[3]), int(fields[4]))
                if key in frame["units"]:
                    frame["dup_units"] += 1
                frame["units"][key] = parse_unit(fields[5:9])
                frame["raw"][key] = fields[5:9]
            elif fields[0] == "NCI":
                address = int(fields[2])
                if address in frame["nci"]:
                    frame["dup_nci"] += 1
                frame["nci"][address] = int(fields[3])
            elif fields[0] == "EV":
                frame["events"][fields[2]] = frame["events"].get(fields[2], 0) + 1
            elif fields[0] == "WS":
                frame["pass_writes"].append((int(fields[4]), int(fields[2]), int(fields[3])))
            elif fields[0] == "DONE":
                frame["done"] = [int(value) for value in fields[2:5]]
            elif fields[0] == "RESET":
                frame["reset"] = True
    return frames, failures


def twiddle_error():
    k = np.arange(128)
    exact = np.exp(-2j * np.pi * k / 128)
    return np.abs((model.TWIDDLE[:, 0] + 1j * model.TWIDDLE[:, 1]) / 65536 - exact).max()


def accuracy_bound(x, w, shift, step, reference):
    """Per-sample bound on |cube - double| for one slot's transforms, from the L2 growth of
    the rounding errors through the flow graph (L-infinity is at most L2).
    x: (128, T) complex input, reference: (128, T) exact outputs before phase rotation."""
    signal = np.sqrt((np.abs(x * (w[:, None] / 65536)) ** 2).sum(axis=0))
    round_l2 = np.sqrt(128) * np.sqrt(2) * 2.0 ** -5
    twiddle = twiddle_error()
    error = np.full(signal.shape, round_l2)
    for stage in range(7):
        halve = (shift >> stage) & 1
        gain = np.sqrt(0.5) if halve else np.sqrt(2)
        error = error * gain + (round_l2 if halve else 0)
        signal = signal * gain
        if stage in (1, 3, 5):
            error = error * (1 + twiddle) + (signal + error) * twiddle + round_l2
    d_s = model.signed_bin(np.arange(128))
    theta = (d_s * int(step)) % (1 << 24)
    er, ei = model.rotation(theta)
    rot_error = np.abs((er + 1j * ei) / 65536 - np.exp(-2j * np.pi * theta / 2 ** 24)).max()
    return error[None, :] * (1 + rot_error) + (np.abs(reference) + error[None, :]) * rot_error + 0.5 * np.sqrt(2)


def check_double(spec, cube, rc, windows, steps, got_units, stats):
    """Compare the cube with double precision within the derived bound."""
    n_tx, n_loop, n_range = spec["n_tx"], spec["n_loop"], spec["n_range"]
    shift, table_set = spec["shift"], spec["set"]
    w = windows[table_set].astype(float)
    scale = 2.0 ** -bin(shift).count("1")
    errors = []
    worst = 0.0
    for block in range(n_range // 2):
        for t in range(n_tx):
            x = rc[block, t, ..., 0] + 1j * rc[block, t, ..., 1]
            x = x.astype(complex)
            x[n_loop:] = 0
            if (block, t) in spec["error_tiles"]:
                x[:] = 0
            x = x.reshape(128, -1)
            exact = np.fft.fft(x * (w[:, None] / 65536), axis=0) * scale
            d_s = model.signed_bin(np.arange(128))
            rotated = exact * np.exp(-2j * np.pi * d_s * int(steps[table_set][t]) / 2 ** 24)[:, None]
            bound = accuracy_bound(x, w, shift, steps[table_set][t], exact)
            got = np.zeros((128, 32), dtype=complex)
            for bin_index in range(2):
                r = 2 * block + bin_index
                for d in range(128):
                    unit = got_units.get((r, d, t // 2))
                    if unit is None:
                        continue
                    lanes = unit[16 * (t % 2):16 * (t % 2) + 16]
                    got[d, bin_index::2] = lanes[:, 0] + 1j * lanes[:, 1]
            difference = np.abs(got - rotated)
            errors.append(difference.ravel())
            worst = max(worst, float((difference / bound).max()))
    errors = np.concatenate(errors)
    stats["rms"] = float(np.sqrt((errors ** 2).mean()))
    stats["max"] = float(errors.max())
    stats["worst_vs_bound"] = worst
    return worst <= 1.0


def check_map(got, nci, problems):
    """Compare the NCI map entries written with the model's."""
    if got["nci"] != nci:
        wrong = [a for a in nci if got["nci"].get(a) != nci[a]]
        extra = [a for a in got["nci"] if a not in nci]
        problems.append(f"map differs at {len(wrong)} entries, {len(extra)} extra"
                        + (f", first {wrong[0]}: got {got['nci'].get(wrong[0])} expected {nci[wrong[0]]}"
                           if wrong else ""))
    if got["dup_nci"]:
        problems.append(f"{got['dup_nci']} map entries written twice")


def check_bfp_frame(spec, got, words, windows, steps, codec):
    """BFP frame: tiles decoded by the reference decoder, the 16-bit Doppler model, and
    cube blocks from the reference encoder."""
    problems = []
    n_tx, n_loop, n_range = spec["n_tx"], spec["n_loop"], spec["n_range"]
    blocks = n_range // 2
    pairs = (n_tx + 1) // 2
    groups = (n_tx + 3) // 4
    tiles = blocks * pairs
    if not spec.get("check", True):
        units = len(got["units"])
        if units != n_range * 128 * groups or got["done"][1] != tiles:
            return [f"{units} units and {got['done'][1]} tiles written"], {}
        return [], {}
    samples, _ = codec.decode(words[:, :2 * pairs])
    rc = np.zeros((blocks, N_TX_MAX, 128, 16, 2, 2), dtype=np.int64)
    rc[:, :2 * pairs] = samples.transpose(0, 1, 2, 4, 3, 5)
    format_tiles = {(b, p) for b, p, beat, _ in spec["format_beats"]
                    if (b, p, beat) not in spec["error_beat_set"]}
    zero_tiles = set(spec["error_tiles"]) | format_tiles
    zero_slots = {(b, 2 * p + s) for b, p in zero_tiles for s in range(2)}
    cube, nci, events = model.frame(rc, n_tx, n_loop, n_range, spec["shift"], windows[spec["set"]],
                                    steps[spec["set"]], zero_slots)
    outputs = cube[:, :, :16 * n_tx].reshape(n_range, 128, n_tx, 16, 2)
    expected_blocks = codec.encode(outputs)
    expected_units = {(r, d, q) for r in range(n_range) for d in range(128) for q in range(groups)}
    if set(got["raw"]) != expected_units:
        problems.append(f"unit set differs: {len(set(got['raw']) - expected_units)} extra, "
                        f"{len(expected_units - set(got['raw']))} missing")
    if got["dup_units"]:
        problems.append(f"{got['dup_units']} units written twice")
    mismatches = 0
    zero_block = np.zeros(bfp_ref.BLOCK_WORDS, dtype=np.uint32)
    for (r, d, q), beats in got["raw"].items():
        if (r, d, q) not in expected_units:
            continue
        for j, text in enumerate(beats):
            t = 4 * q + j
            expected = expected_blocks[r, d, t] if t < n_tx else zero_block
            block = bfp_ref.from_hex(text)
            if not np.array_equal(block, expected):
                if mismatches < 3:
                    problems.append(f"unit r={r} d={d} q={q} slot {t}: got {bfp_ref.to_hex(block)} "
                                    f"expected {bfp_ref.to_hex(expected)}")
                mismatches += 1
    if mismatches:
        problems.append(f"{mismatches} blocks differ from the model")
    check_map(got, nci, problems)
    expected_events = {"OVF": events, "TRE": len(zero_tiles), "TFE": len(format_tiles),
                       "DWE": len(set(spec["error_cells"]))}
    for kind, count in expected_events.items():
        if got["events"].get(kind, 0) != count:
            problems.append(f"{kind} events: got {got['events'].get(kind, 0)} expected {count}")
    if got["done"][1] != tiles:
        problems.append(f"read {got['done'][1]} tiles, expected {tiles}")
    return problems, {"events": events, "blocks": len(got["raw"]) * 4,
                      "tile_errors": (len(zero_tiles), len(format_tiles))}


def check_frame(index, spec, got, rc, windows, steps, codec=None):
    problems = []
    if "done" not in got:
        return ["no done"], {}
    if spec["aborted"]:
        if got["units"] or got["nci"]:
            problems.append("aborted frame wrote memory or the map")
        return problems, {}
    if spec["bfp"]:
        return check_bfp_frame(spec, got, rc, windows, steps, codec)
    n_tx, n_loop, n_range = spec["n_tx"], spec["n_loop"], spec["n_range"]
    groups = (n_tx + 1) // 2
    tiles = (n_range // 2) * n_tx
    if not spec.get("check", True):
        units = len(got["units"])
        if units != n_range * 128 * groups or got["done"][1] != tiles:
            return [f"{units} units and {got['done'][1]} tiles written"], {}
        return [], {}
    cube, nci, events = model.frame(rc, n_tx, n_loop, n_range, spec["shift"],
                                    windows[spec["set"]], steps[spec["set"]],
                                    set(spec["error_tiles"]))
    expected_units = {(r, d, g) for r in range(n_range) for d in range(128) for g in range(groups)}
    if set(got["units"]) != expected_units:
        problems.append(f"unit set differs: {len(set(got['units']) - expected_units)} extra, "
                        f"{len(expected_units - set(got['units']))} missing")
    if got["dup_units"]:
        problems.append(f"{got['dup_units']} units written twice")
    mismatches = 0
    for (r, d, g), samples in got["units"].items():
        if (r, d, g) not in expected_units:
            continue
        expected = cube[r, d, 32 * g:32 * g + 32]
        if not np.array_equal(samples, expected):
            if mismatches < 3:
                lane = int(np.nonzero((samples != expected).any(axis=1))[0][0])
                problems.append(f"unit r={r} d={d} g={g} channel {32 * g + lane}: "
                                f"got {samples[lane].tolist()} expected {expected[lane].tolist()}")
            mismatches += 1
    if mismatches:
        problems.append(f"{mismatches} units differ from the model")
    check_map(got, nci, problems)
    expected_events = {"OVF": events, "TRE": len(spec["error_tiles"]),
                       "DWE": len(set(spec["error_cells"]))}
    for kind, count in expected_events.items():
        if got["events"].get(kind, 0) != count:
            problems.append(f"{kind} events: got {got['events'].get(kind, 0)} expected {count}")
    tiles = (n_range // 2) * n_tx
    if got["done"][1] != tiles:
        problems.append(f"read {got['done'][1]} tiles, expected {tiles}")
    stats = {"events": events}
    if spec.get("accuracy", True) and events == 0:
        if not check_double(spec, cube, rc, windows, steps, got["units"], stats):
            problems.append(f"error beyond the double-precision bound ({stats['worst_vs_bound']:.2f} of it)")
    return problems, stats


def pass_cycles(spec, group):
    """Transform time of a pass: two slots in the 16-bit format, the slots of its group
    below N_tx in the BFP format."""
    if spec["bfp"]:
        return SLOT_CYCLES * min(4, spec["n_tx"] - 4 * group)
    return 2 * SLOT_CYCLES


def check_rate(spec, got):
    """Cycles between the first cube writes of consecutive passes, and the whole frame,
    against the specified transform rate."""
    problems = []
    groups = (spec["n_tx"] + 3) // 4 if spec["bfp"] else (spec["n_tx"] + 1) // 2
    passes = [(block, group) for block in range(spec["n_range"] // 2) for group in range(groups)]
    writes = sorted(got["pass_writes"])
    order = [(block, group) for _, block, group in writes]
    if order != passes:
        return [f"passes written in the order {order[:8]}, expected {passes[:8]}"], {}

    # The first write of a pass is at a fixed place after its last slot starts, so the
    # gap between two passes is bounded by the transform time of the later one
    worst = 0
    slow = []
    for (previous, _, _), (cycle, block, group) in zip(writes, writes[1:]):
        limit = pass_cycles(spec, group) + RATE_ALLOWANCE
        worst = max(worst, cycle - previous - pass_cycles(spec, group))
        if cycle - previous > limit:
            slow.append(f"block {block} group {group} {cycle - previous} cycles after the one "
                        f"before (limit {limit})")
    if slow:
        problems.append(f"{len(slow)} passes late, first {slow[0]}")

    total = sum(pass_cycles(spec, group) for _, group in passes)
    if got["done"][0] > total + LOAD_AND_DRAIN:
        problems.append(f"frame took {got['done'][0]} cycles, limit {total + LOAD_AND_DRAIN} "
                        f"({total} of transforms)")
    return problems, {"worst_gap": worst, "overhead": got["done"][0] - total}


def sweep_frames(sweep):
    """Frame k has N_l = k + 1 and N_tx = 1 + k mod slots, so 128 frames take every chirp
    count; the table sets and slots alternate."""
    slots = sweep.get("slots", 12)
    frames = []
    for k in range(sweep.get("count", 128)):
        frames.append({"slot": k % 2, "n_tx": 1 + k % slots, "n_loop": 1 + k % 128,
                       "n_range": sweep.get("n_range", 2), "shift": sweep.get("shift", 0x7F),
                       "set": (k // 2) % 2, "kind": ("noise", "tone")[k % 2],
                       "amplitude": sweep.get("amplitude", 8000)})
    return frames


def build_frames(rng, scenario):
    specs = []
    entries = list(scenario.get("frames", []))
    if "sweep" in scenario:
        entries += sweep_frames(scenario["sweep"])
    for entry in entries:
        spec = {"aborted": False, "bfp": False, "reset_at": 0, "shift": 0x7F, "set": 0, "kind": "noise",
                "amplitude": 8000, "tile_errors": 0, "write_errors": 0, "format_errors": 0,
                "format_on_error": False}
        spec.update(entry)
        blocks = spec["n_range"] // 2
        spec["error_tiles"] = []
        spec["error_beats"] = []
        spec["format_beats"] = []
        if spec["bfp"]:
            # A BFP tile is a slot pair of 4 N_l beats. A format error on a beat that
            # is also answered with an error is not one. The last beat of a tile is
            # checked after the others, so it can be chosen for every error.
            pairs = (spec["n_tx"] + 1) // 2
            beats = 4 * spec["n_loop"]
            for kind, count in (("error", spec["tile_errors"]), ("format", spec["format_errors"])):
                if not count:
                    continue
                choices = rng.choice(blocks * pairs, size=count, replace=False)
                for choice in choices:
                    block, pair = divmod(int(choice), pairs)
                    beat = int(rng.integers(0, beats))
                    if spec.get("last_beats"):
                        beat = beats - 1
                    if kind == "error":
                        spec["error_tiles"].append((block, pair))
                        spec["error_beats"].append((block, pair, beat))
                    else:
                        spec["format_beats"].append((block, pair, beat, int(rng.integers(10, 16))))
            if spec["format_on_error"] and spec["error_beats"]:
                block, pair, beat = spec["error_beats"][0]
                spec["format_beats"].append((block, pair, beat, 15))
            spec["error_beat_set"] = set(spec["error_beats"])
        elif spec["tile_errors"]:
            choices = rng.choice(blocks * spec["n_tx"], size=spec["tile_errors"], replace=False)
            for choice in choices:
                block, tx = divmod(int(choice), spec["n_tx"])
                spec["error_tiles"].append((block, tx))
                spec["error_beats"].append((block, tx, int(rng.integers(0, TILE_BEATS))))
        spec["error_cells"] = []
        groups = (spec["n_tx"] + (3 if spec["bfp"] else 1)) // (4 if spec["bfp"] else 2)
        for _ in range(spec["write_errors"]):
            spec["error_cells"].append((int(rng.integers(0, spec["n_range"])), int(rng.integers(0, 128)),
                                        int(rng.integers(0, groups))))
        specs.append(spec)
    return specs


def run_scenario(args, scenario, seed):
    name = scenario["name"]
    work = os.path.join(args.work, name)
    os.makedirs(work, exist_ok=True)
    rng = np.random.default_rng(seed)
    windows, steps = tables(rng, scenario)
    write_tables(os.path.join(work, "tables.txt"), windows, steps)
    specs = build_frames(rng, scenario)
    cubes = []
    if args.codec is None and any(spec["bfp"] and (spec.get("check", True) or spec["kind"] != "blocks")
                                  for spec in specs):
        args.codec = bfp_ref.Codec(args.model)
    with open(os.path.join(work, "frames.txt"), "w", encoding="ascii") as handle:
        for index, spec in enumerate(specs):
            blocks = spec["n_range"] // 2
            rc_name = f"rc{index}.hex"
            if spec["bfp"]:
                cube = bfp_blocks(args.codec, rng, blocks, spec)
                bad = {(b, p, beat): exponent for b, p, beat, exponent in spec["format_beats"]}
                write_bfp_cube(os.path.join(work, rc_name), cube, bad)
            else:
                cube = make_cube(rng, blocks, spec["kind"], spec["amplitude"])
                write_cube(os.path.join(work, rc_name), cube)
            cubes.append(cube)
            for block, tx, beat in spec["error_beats"]:
                handle.write(f"TE {block} {tx} {beat}\n")
            for r, d, g in spec["error_cells"]:
                handle.write(f"WE {r} {d} {g}\n")
            handle.write(f"F {spec['slot']} {int(spec['aborted'])} {int(spec['bfp'])} {spec['n_tx']} {spec['n_loop']} "
                         f"{spec['n_range']} {spec['shift']} {spec['set']} {spec['reset_at']} {rc_name}\n")
    knobs = [f"+{key}={value}" for key, value in scenario.get("knobs", {}).items()]
    command = [args.sim, f"+dir={work}"] + knobs + args.run_args.split()
    if scenario.get("shared_bw"):
        command.append("+shared_bw")
    print(f"test_doppler: scenario {name}: {len(specs)} frames, seed {seed}", flush=True)
    started = time.time()
    result = subprocess.run(command, cwd=work, capture_output=True, text=True, check=False)
    with open(os.path.join(work, "sim.log"), "w", encoding="ascii") as handle:
        handle.write(result.stdout + result.stderr)
    print(f"test_doppler: scenario {name}: simulation took {time.time() - started:.1f} s, "
          f"exit {result.returncode}", flush=True)
    failed = result.returncode != 0
    if failed:
        tail = (result.stdout + result.stderr).strip().splitlines()[-15:]
        print("\n".join("    " + line for line in tail))
    frames, tb_failures = parse_output(os.path.join(work, "out.txt"))
    for line in tb_failures:
        print(f"test_doppler: scenario {name}: testbench {line}")
        failed = True
    rates = []
    knobs = scenario.get("knobs", {})
    rate_check = scenario.get("rate", False)
    if rate_check and (any(knobs.get(key) != value for key, value in READY_KNOBS.items())
                       or scenario.get("shared_bw")
                       or max(knobs.get("lat_max", 40), knobs.get("rsp_lat_max", 60)) > RATE_LATENCY):
        print(f"test_doppler: scenario {name}: FAIL rate check needs a memory that is always ready "
              f"on a bus of its own, with a latency of at most {RATE_LATENCY} cycles")
        failed = True
        rate_check = False
    for index, spec in enumerate(specs):
        got = frames.get(index, {"units": {}, "nci": {}, "events": {}, "dup_units": 0, "dup_nci": 0,
                                 "pass_writes": []})
        label = (f"scenario {name} frame {index} ({'BFP, ' if spec['bfp'] else ''}n_tx {spec['n_tx']}, "
                 f"n_loop {spec['n_loop']}, n_range {spec['n_range']})")
        if spec["reset_at"]:
            print(f"test_doppler: {label}: reset mid-frame, not checked")
            continue
        problems, stats = check_frame(index, spec, got, cubes[index], windows, steps, args.codec)
        if not spec["aborted"]:
            args.checked.add((spec["n_tx"], spec["n_loop"]))
        if problems:
            failed = True
            for problem in problems:
                print(f"test_doppler: {label}: FAIL {problem}")
        else:
            detail = ""
            if "rms" in stats:
                detail = (f", error rms {stats['rms']:.3f} max {stats['max']:.3f} LSB "
                          f"({stats['worst_vs_bound']:.2f} of bound)")
            elif stats.get("events"):
                detail = f", {stats['events']} saturated transforms"
            if "blocks" in stats:
                detail += f", {stats['blocks']} blocks bit-exact"
                if stats["tile_errors"][0]:
                    detail += (f", {stats['tile_errors'][0]} tile read errors of which "
                               f"{stats['tile_errors'][1]} format errors")
            print(f"test_doppler: {label}: pass{detail}")
        if rate_check and not spec["aborted"]:
            if "done" in got:
                problems, stats = check_rate(spec, got)
            else:
                problems = ["no done, so no rate"]
            if problems:
                failed = True
                for problem in problems:
                    print(f"test_doppler: {label}: rate FAIL {problem}")
            else:
                print(f"test_doppler: {label}: rate pass, passes at most {stats['worst_gap']} cycles "
                      f"over their transform time, {stats['overhead']} cycles of first load and drain")
        if "done" in got and not spec["aborted"]:
            tiles = (spec["n_range"] // 2) * spec["n_tx"]
            rates.append((got["done"][0], tiles))
    return failed, rates


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--cases")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--run-args", default="")
    parser.add_argument("--rate", action="store_true")
    parser.add_argument("--only")
    parser.add_argument("--rate-range", type=int, default=256)
    parser.add_argument("--bus", choices=["shared", "split"], default="shared",
                        help="rate memory model: one beat per cycle for reads and writes "
                             "together, or one of each")
    parser.add_argument("--format", choices=["16", "bfp"], default="16",
                        help="cube format of the rate frames")
    parser.add_argument("--model", default="build/top/libmrs_model.so",
                        help="reference model with the BFP encoder and decoder")
    args = parser.parse_args()
    args.codec = None
    args.sim = os.path.abspath(args.sim)
    args.work = os.path.abspath(args.work)
    os.makedirs(args.work, exist_ok=True)

    if args.rate:
        knobs = {"lat_min": 80, "lat_max": 120, "tile_ready": 100, "dc_req_ready": 100,
                 "rsp_lat_min": 80, "rsp_lat_max": 120}
        if args.bus == "split":
            knobs.update({"tile_gap": 0, "dc_data_ready": 100})
        sizes = [args.rate_range] + ([args.rate_range // 4 * 2] if args.rate_range >= 4 else [])
        bfp = args.format == "bfp"
        scenarios = [{
            "name": f"rate_{args.bus}" + ("_bfp" if bfp else ""),
            "shared_bw": args.bus == "shared",
            "knobs": knobs,
            "frames": [{"slot": 0, "bfp": bfp, "n_tx": 12, "n_loop": 128, "n_range": n_range,
                        "shift": 0x7F, "set": 0, "kind": "blocks" if bfp else "tone",
                        "amplitude": 12000, "check": False} for n_range in sizes],
        }]
    else:
        with open(args.cases, encoding="ascii") as handle:
            scenarios = json.load(handle)["scenarios"]
    failed = False
    passed = 0
    args.checked = set()
    for number, scenario in enumerate(scenarios):
        if args.only and scenario["name"] != args.only:
            continue
        scenario_failed, rates = run_scenario(args, scenario, args.seed * 1000 + number)
        failed |= scenario_failed
        passed += 0 if scenario_failed else 1
        if args.rate and args.format == "bfp":
            # A BFP tile holds two slots, so count in 16-bit tiles of 4,096 samples
            for cycles, units in rates:
                print(f"test_doppler: {args.bus} bus, BFP: {units * 4096} samples in {cycles} cycles, "
                      f"{cycles / units:.1f} cycles per 4,096 samples (target 1024)")
            if len(rates) == 2 and rates[0][1] != rates[1][1]:
                added = (rates[0][0] - rates[1][0]) / (rates[0][1] - rates[1][1])
                print(f"test_doppler: {args.bus} bus, BFP: {added:.1f} cycles per 4,096 samples "
                      f"without the first load and the last drain")
        elif args.rate:
            for cycles, tiles in rates:
                print(f"test_doppler: {args.bus} bus: {tiles} tiles in {cycles} cycles, "
                      f"{cycles / tiles:.1f} cycles per tile (target 1024)")
            # Leave out the first tile load and the last drain
            if len(rates) == 2 and rates[0][1] != rates[1][1]:
                added = (rates[0][0] - rates[1][0]) / (rates[0][1] - rates[1][1])
                print(f"test_doppler: {args.bus} bus: {added:.1f} cycles per tile without the "
                      f"first load and the last drain")
    print(f"test_doppler: frames checked over {len({n_loop for _, n_loop in args.checked})} values of N_l"
          f" and {len({n_tx for n_tx, _ in args.checked})} of N_tx")
    print(f"{passed} passed, {len(scenarios) - passed if not args.only else int(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
