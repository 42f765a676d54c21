#!/usr/bin/env python3
"""Ingest, range FFT and Doppler chain unit test"""

import argparse
import json
import os
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "range_fft"))
sys.path.insert(0, os.path.join(HERE, "..", "doppler"))
import bfp_ref  # noqa: E402
import doppler_model  # noqa: E402
import range_fft_model  # noqa: E402
from test_doppler import hann, parse_unit  # noqa: E402

N_RX = 16
N_TX_MAX = 12
N_LOOP_MAX = 128


def usual_steps(n_tx):
    return np.array([int(np.floor(2 ** 24 * t / (n_tx * 128) + 0.5)) for t in range(N_TX_MAX)])


def make_tables(rng, case):
    """Range window, Doppler window and phase steps of the case's set."""
    if case.get("window") == "random":
        range_window = rng.integers(0, 65536, 256)
        doppler_window = rng.integers(0, 65536, 128)
    else:
        range_window = hann(256)
        doppler_window = hann(128)
    if case.get("steps") == "random":
        steps = rng.integers(0, 1 << 24, N_TX_MAX)
    else:
        steps = usual_steps(case["n_tx"])
    return range_window, doppler_window, steps


def make_samples(rng, case):
    """Input lines (slot, loop, receiver, sample) as integer I and Q."""
    shape = (case["n_tx"], case["n_loop"], N_RX, case["n_samp"])
    level = case.get("level", 3000)
    if case.get("kind") == "full":
        re = rng.choice([-32768, 32767], shape)
        im = rng.choice([-32768, 32767], shape)
        return re, im
    n = np.arange(case["n_samp"])[None, None, None, :]
    loops = np.arange(case["n_loop"])[None, :, None, None]
    slots = np.arange(case["n_tx"])[:, None, None, None]
    range_bin = rng.uniform(0, 256, (1, 1, N_RX, 1))
    doppler_bin = rng.uniform(-64, 64, (1, 1, N_RX, 1))
    phase = 2 * np.pi * (range_bin * n / 256 + doppler_bin * (loops + slots / case["n_tx"]) / 128)
    x = level * np.exp(1j * phase)
    x = x + rng.normal(0, level / 8, shape) + 1j * rng.normal(0, level / 8, shape)
    re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    return re, im


def recip(case):
    """RECIP_NS of the case, round(65536 / N_s) as after reset unless the case sets it"""
    return case.get("recip_ns", (65536 + case["n_samp"] // 2) // case["n_samp"])


def saturate(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def dc_removal(x, r):
    """Mean-free 17-bit samples of every line (last axis), interference mitigation off"""
    total = x.sum(axis=-1, keepdims=True)
    mean = (total * r + (1 << 15)) >> 16
    return saturate(x - mean, 17)


def model(case, re, im, range_window, doppler_window, steps, codec=None):
    """Doppler cube, map and saturation counts of the frame. In the BFP format the
    range cube passes through the reference encoder and decoder."""
    n_tx, n_loop, n_range = case["n_tx"], case["n_loop"], case["n_range"]
    blocks = n_range // 2
    rc = np.zeros((blocks, N_TX_MAX, N_LOOP_MAX, N_RX, 2, 2), dtype=np.int64)
    range_sat = 0
    re = dc_removal(re, recip(case))
    im = dc_removal(im, recip(case))
    for t in range(n_tx):
        for loop in range(n_loop):
            for x in range(N_RX):
                out_re, out_im, sat = range_fft_model.range_fft_line(
                    (re[t, loop, x], im[t, loop, x]), range_window, case["range_shift"], n_range)
                range_sat += int(sat)
                rc[:, t, loop, x, :, 0] = out_re.reshape(blocks, 2)
                rc[:, t, loop, x, :, 1] = out_im.reshape(blocks, 2)
    if codec is not None:
        words = codec.encode(rc[:, :n_tx, :n_loop].transpose(0, 1, 2, 4, 3, 5))
        decoded, _ = codec.decode(words)
        rc[:, :n_tx, :n_loop] = decoded.transpose(0, 1, 2, 4, 3, 5)
    cube, nci, doppler_sat = doppler_model.frame(rc, n_tx, n_loop, n_range, case["doppler_shift"],
                                                 doppler_window, steps, set())
    return cube, nci, range_sat, doppler_sat


def parse_output(path):
    units = {}
    raw = {}
    nci = {}
    sat = None
    duplicates = 0
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "U":
                key = (int(fields[1]), int(fields[2]), int(fields[3]))
                duplicates += key in units
                units[key] = parse_unit(fields[4:8])
                raw[key] = fields[4:8]
            elif fields[0] == "NCI":
                nci[int(fields[1])] = int(fields[2])
            elif fields[0] == "SAT":
                sat = (int(fields[1]), int(fields[2]))
            else:
                raise ValueError(f"unparsed line: {line.strip()}")
    return units, raw, nci, sat, duplicates


def run_case(args, case, seed):
    name = case["name"]
    work = os.path.join(args.work, name)
    os.makedirs(work, exist_ok=True)
    rng = np.random.default_rng(seed)
    table_set = case.get("set", 0)
    range_window, doppler_window, steps = make_tables(rng, case)
    re, im = make_samples(rng, case)
    with open(os.path.join(work, "tables.txt"), "w", encoding="ascii") as handle:
        for index, value in enumerate(range_window):
            handle.write(f"0 {table_set} {index} {int(value):x}\n")
        for index, value in enumerate(doppler_window):
            handle.write(f"1 {table_set} {index} {int(value):x}\n")
        for index, value in enumerate(steps):
            handle.write(f"2 {table_set} {index} {int(value):x}\n")
    with open(os.path.join(work, "samples.hex"), "w", encoding="ascii") as handle:
        words = ((im.ravel() & 0xFFFF) << 16) | (re.ravel() & 0xFFFF)
        handle.write("\n".join(f"{int(word):08x}" for word in words) + "\n")

    command = [args.sim, f"+dir={work}", "+full", f"+receivers={N_RX}",
               f"+n_tx={case['n_tx']}", f"+n_loop={case['n_loop']}", f"+n_samp={case['n_samp']}",
               f"+n_range={case['n_range']}", f"+range_shift={case['range_shift']:x}",
               f"+doppler_shift={case['doppler_shift']:x}", f"+table_set={table_set}",
               f"+bfp={int(case.get('bfp', False))}", f"+recip_ns={recip(case)}"]
    command += [f"+{key}={value}" for key, value in case.get("knobs", {}).items()]
    command += args.run_args.split()
    print(f"chain_test: case {name}: {'BFP, ' if case.get('bfp') else ''}{case['n_tx']} slots, {case['n_loop']} loops, "
          f"{case['n_samp']} samples, {case['n_range']} range bins, RECIP_NS {recip(case)}, "
          f"RANGE_SHIFT 0x{case['range_shift']:02X}, "
          f"DOPPLER_SHIFT 0x{case['doppler_shift']:02X}, seed {seed}", flush=True)
    started = time.time()
    result = subprocess.run(command, cwd=work, capture_output=True, text=True, check=False)
    with open(os.path.join(work, "sim.log"), "w", encoding="ascii") as handle:
        handle.write(result.stdout + result.stderr)
    print(f"chain_test: case {name}: simulation took {time.time() - started:.1f} s, "
          f"exit {result.returncode}", flush=True)
    problems = []
    if result.returncode != 0:
        problems.append(f"simulation exit {result.returncode}")
        tail = (result.stdout + result.stderr).strip().splitlines()[-10:]
        print("\n".join("    " + line for line in tail))
    out_path = os.path.join(work, "cube.txt")
    if not os.path.exists(out_path):
        return problems + ["no output from the testbench"]
    units, raw, nci, sat, duplicates = parse_output(out_path)

    codec = bfp_ref.Codec(args.model) if case.get("bfp") else None
    cube, expected_nci, range_sat, doppler_sat = model(case, re, im, range_window, doppler_window,
                                                       steps, codec)
    if codec is not None:
        problems += check_bfp_units(case, raw, duplicates, cube, codec)
        units = raw
    else:
        problems += check_units(case, units, duplicates, cube)
    if nci != expected_nci:
        wrong = [a for a in expected_nci if nci.get(a) != expected_nci[a]]
        problems.append(f"map differs at {len(wrong)} of {len(expected_nci)} entries")
    if sat is None:
        problems.append("no saturation counts")
    elif sat != (range_sat, doppler_sat):
        problems.append(f"saturation events {sat}, expected {(range_sat, doppler_sat)}")
    print(f"chain_test: case {name}: {len(units)} units, {len(nci)} map entries, "
          f"{range_sat} range and {doppler_sat} Doppler saturation events expected")
    return problems


def check_bfp_units(case, raw, duplicates, cube, codec):
    """Units of four blocks, slot 4q + j in beat j, zero blocks past N_tx."""
    problems = []
    n_tx, n_range = case["n_tx"], case["n_range"]
    groups = (n_tx + 3) // 4
    expected_units = {(r, d, q) for r in range(n_range) for d in range(128) for q in range(groups)}
    if set(raw) != expected_units:
        problems.append(f"unit set differs: {len(set(raw) - expected_units)} extra, "
                        f"{len(expected_units - set(raw))} missing")
    if duplicates:
        problems.append(f"{duplicates} units written twice")
    blocks = codec.encode(cube[:, :, :16 * n_tx].reshape(n_range, 128, n_tx, 16, 2))
    zero = np.zeros(bfp_ref.BLOCK_WORDS, dtype=np.uint32)
    mismatches = 0
    for (r, d, q), beats in raw.items():
        if (r, d, q) not in expected_units:
            continue
        for j, text in enumerate(beats):
            t = 4 * q + j
            expected = blocks[r, d, t] if t < n_tx else zero
            if not np.array_equal(bfp_ref.from_hex(text), expected):
                if mismatches < 3:
                    problems.append(f"unit r={r} d={d} q={q} slot {t}: got {text} "
                                    f"expected {bfp_ref.to_hex(expected)}")
                mismatches += 1
    if mismatches:
        problems.append(f"{mismatches} blocks differ from the model")
    return problems


def check_units(case, units, duplicates, cube):
    problems = []
    groups = (case["n_tx"] + 1) // 2
    expected_units = {(r, d, g) for r in range(case["n_range"]) for d in range(128) for g in range(groups)}
    if set(units) != expected_units:
        problems.append(f"unit set differs: {len(set(units) - expected_units)} extra, "
                        f"{len(expected_units - set(units))} missing")
    if duplicates:
        problems.append(f"{duplicates} units written twice")
    mismatches = 0
    for (r, d, g), samples in units.items():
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
        problems.append(f"{mismatches} of {len(units)} units differ from the model")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--run-args", default="")
    parser.add_argument("--only")
    parser.add_argument("--model", default="build/top/libmrs_model.so",
                        help="reference model with the BFP encoder and decoder")
    args = parser.parse_args()
    args.sim = os.path.abspath(args.sim)
    args.work = os.path.abspath(args.work)
    os.makedirs(args.work, exist_ok=True)
    with open(args.cases, encoding="ascii") as handle:
        cases = json.load(handle)["cases"]
    failed = 0
    ran = 0
    for number, case in enumerate(cases):
        if args.only and case["name"] != args.only:
            continue
        ran += 1
        problems = run_case(args, case, case.get("seed", args.seed * 1000 + number))
        if problems:
            failed += 1
            for problem in problems:
                print(f"chain_test: case {case['name']}: FAIL {problem}")
        else:
            print(f"chain_test: case {case['name']}: pass")
    print(f"chain_test: {ran - failed} passed, {failed} failed")
    return 1 if failed or ran == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
