#!/usr/bin/env python3
"""Range-cube SQNR of full-scale off-bin tones through ingest at its reset settings"""

import argparse
import os
import subprocess
import sys
import time

import numpy as np

import sqnr as chain

N_TX = 4
N_LOOP = 2
N_RX = 16
N_SAMP = chain.N_SAMP
N_RANGE = 256
RANGE_SHIFT = 0xFE
TARGET = 70.0

# The first is the tone of make sqnr; receiver x carries tone x mod 4
TONES = (chain.RANGE_BIN, 63.48, 58.60, 87.61)
RECEIVER_SLOPE = 0.37


def frame():
    """Samples (slot, loop, receiver, sample); receiver 0 holds the lines of make sqnr"""
    re = np.zeros((N_TX, N_LOOP, N_RX, N_SAMP), np.int64)
    im = np.zeros_like(re)
    for x in range(N_RX):
        re[:, :, x], im[:, :, x] = chain.tone_lines(TONES[x % len(TONES)], N_TX, N_LOOP,
                                                    0.4 + np.pi * RECEIVER_SLOPE * x)
    return re, im


def read_range_cube(path):
    """Range cube of the 16-bit format as (slot, loop, receiver, bin); None where missing"""
    got = np.zeros((N_TX, N_LOOP, N_RX, N_RANGE), complex)
    seen = np.zeros((N_TX, N_LOOP, N_RANGE // 2), bool)
    with open(path, encoding="ascii") as handle:
        for line in handle:
            block, slot, loop, text = line.split()
            block, slot, loop = int(block), int(slot), int(loop)
            unit = int(text, 16)
            for word in range(2 * N_RX):
                value = (unit >> (32 * word)) & 0xFFFFFFFF
                sample_re = value & 0xFFFF
                sample_im = value >> 16
                sample_re -= 65536 if sample_re >= 32768 else 0
                sample_im -= 65536 if sample_im >= 32768 else 0
                got[slot, loop, word // 2, 2 * block + word % 2] = sample_re + 1j * sample_im
            seen[slot, loop, block] = True
    return got, seen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--run-args", default="")
    args = parser.parse_args()
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)

    # Write the tones and the tables
    print(f"range_sqnr: {N_TX} slots, {N_LOOP} loops, {N_RX} receivers, amplitude "
          f"{chain.AMPLITUDE}, range bins {', '.join(f'{b:.2f}' for b in TONES)}", flush=True)
    re, im = frame()
    words = ((im.ravel() & 0xFFFF) << 16) | (re.ravel() & 0xFFFF)
    with open(os.path.join(work, "samples.hex"), "w", encoding="ascii") as handle:
        handle.write("\n".join(f"{int(word):08x}" for word in words) + "\n")
    with open(os.path.join(work, "tables.txt"), "w", encoding="ascii") as handle:
        for index, value in enumerate(chain.hann(256)):
            handle.write(f"0 0 {index} {int(value):x}\n")
        for index, value in enumerate(chain.hann(128)):
            handle.write(f"1 0 {index} {int(value):x}\n")
        for index, value in enumerate(chain.phase_steps()):
            handle.write(f"2 0 {index} {int(value):x}\n")

    # Run ingest and the range FFT
    print(f"range_sqnr: simulating ingest at its reset settings (RECIP_NS {chain.RECIP_NS}) and "
          f"the range FFT, RANGE_SHIFT 0x{RANGE_SHIFT:02X}", flush=True)
    for name in ("range_cube.txt", "cube.txt"):
        if os.path.exists(os.path.join(work, name)):
            os.remove(os.path.join(work, name))
    command = [os.path.abspath(args.sim), f"+dir={work}", "+range_only", f"+receivers={N_RX}",
               f"+n_tx={N_TX}", f"+n_loop={N_LOOP}", f"+n_samp={N_SAMP}", f"+n_range={N_RANGE}",
               f"+range_shift={RANGE_SHIFT:x}", f"+recip_ns={chain.RECIP_NS}"]
    command += args.run_args.split()
    started = time.time()
    result = subprocess.run(command, cwd=work, capture_output=True, text=True, check=False)
    with open(os.path.join(work, "sim.log"), "w", encoding="ascii") as handle:
        handle.write(result.stdout + result.stderr)
    print(f"range_sqnr: simulation took {time.time() - started:.1f} s, exit {result.returncode}",
          flush=True)
    if result.returncode != 0:
        tail = (result.stdout + result.stderr).strip().splitlines()[-10:]
        print("\n".join("    " + line for line in tail))
        print("range_sqnr: FAIL simulation exit", result.returncode)
        return 1
    path = os.path.join(work, "range_cube.txt")
    if not os.path.exists(path):
        print("range_sqnr: FAIL no range cube from the testbench")
        return 1
    got, seen = read_range_cube(path)
    if not seen.all():
        print(f"range_sqnr: FAIL {seen.size - seen.sum()} of {seen.size} range cube units missing")
        return 1
    with open(os.path.join(work, "cube.txt"), encoding="ascii") as handle:
        saturation = handle.read().split()
    if len(saturation) != 3 or saturation[0] != "SAT":
        print("range_sqnr: FAIL no saturation count from the testbench")
        return 1

    # Compare with double precision on the same samples, line mean removed
    exact = chain.range_reference(re, im, RANGE_SHIFT)
    signal = np.abs(exact) ** 2
    noise = np.abs(got - exact) ** 2
    line_db = 10 * np.log10(signal.sum(axis=-1) / noise.sum(axis=-1))
    failed = 0
    for k, range_bin in enumerate(TONES):
        receivers = np.arange(k, N_RX, len(TONES))
        tone_db = 10 * np.log10(signal[:, :, receivers].sum() / noise[:, :, receivers].sum())
        worst = line_db[:, :, receivers].min()
        verdict = "pass" if tone_db >= TARGET else "FAIL below target"
        failed += tone_db < TARGET
        print(f"range_sqnr: range bin {range_bin:6.2f}, receivers "
              f"{', '.join(str(x) for x in receivers)}: {tone_db:.2f} dB over "
              f"{N_TX * N_LOOP * len(receivers)} lines, worst line {worst:.2f} dB "
              f"(target {TARGET:.0f} dB): {verdict}")
    mean = np.abs(re.mean(axis=-1) + 1j * im.mean(axis=-1))
    print(f"range_sqnr: line means {mean.min():.0f} to {mean.max():.0f} LSB, "
          f"{saturation[1]} range saturation events")
    print(f"range_sqnr: receiver 0, the tone of make sqnr: {line_db[:, :, 0].min():.2f} dB worst line")
    if failed:
        print(f"range_sqnr: FAIL {failed} of {len(TONES)} tones below {TARGET:.0f} dB")
        return 1
    print(f"range_sqnr: passed, {len(TONES)} tones")
    return 0


if __name__ == "__main__":
    sys.exit(main())
