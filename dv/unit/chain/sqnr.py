#!/usr/bin/env python3
"""Range-Doppler chain SQNR from the stream port"""

import argparse
import os
import subprocess
import sys
import time

import numpy as np

N_TX = 12
N_LOOP = 128
N_SAMP = 256
N_RANGE = 256
RANGE_BIN = 40.37
DOPPLER_BIN = 63.3
AMPLITUDE = 32767
RECIP_NS = (65536 + N_SAMP // 2) // N_SAMP


def hann(points):
    n = np.arange(points)
    return np.minimum(65535, np.floor(65536 * 0.5 * (1 - np.cos(2 * np.pi * n / points)) + 0.5)).astype(np.int64)


def phase_steps():
    return np.array([int(np.floor(2 ** 24 * t / (N_TX * 128) + 0.5)) for t in range(N_TX)])


def tone_lines(range_bin=RANGE_BIN, n_tx=N_TX, n_loop=N_LOOP, phase=0.4):
    """Samples (slot, loop, sample) of one receiver. Slot t is sent t / N_TX chirp periods
    into the loop, so the first slots and loops of a smaller frame are those of the full one."""
    loops = np.arange(n_loop)[None, :, None]
    slots = np.arange(n_tx)[:, None, None]
    n = np.arange(N_SAMP)[None, None, :]
    angle = 2 * np.pi * (range_bin * n / 256 + DOPPLER_BIN * (loops + slots / N_TX) / 128) + phase
    re = np.floor(AMPLITUDE * np.cos(angle) + 0.5).astype(np.int64)
    im = np.floor(AMPLITUDE * np.sin(angle) + 0.5).astype(np.int64)
    return re, im


def range_reference(re, im, range_shift):
    """Double precision range spectrum of every line (last axis) after ingest removed the
    exact line mean"""
    x = re + 1j * im
    x = x - x.mean(axis=-1, keepdims=True)
    w_r = hann(256) / 65536
    return np.fft.fft(x * w_r, axis=-1) * 2.0 ** -bin(range_shift).count("1")


def reference(re, im, range_shift, doppler_shift):
    """Double precision map of one receiver for every slot: (slot, range, Doppler)."""
    w_d = hann(128) / 65536
    spectrum = range_reference(re, im, range_shift)
    cube = np.fft.fft(spectrum * w_d[None, :, None], axis=1) * 2.0 ** -bin(doppler_shift).count("1")
    d = np.arange(128)
    d_s = np.where(d < 64, d, d - 128)
    rotation = np.exp(-2j * np.pi * d_s[None, :] * phase_steps()[:, None] / 2 ** 24)
    cube = cube * rotation[:, :, None]
    return np.transpose(cube, (0, 2, 1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--run-args", default="")
    parser.add_argument("--range-shift", type=lambda v: int(v, 0), default=0xFE)
    parser.add_argument("--doppler-shift", type=lambda v: int(v, 0), default=0x3F)
    args = parser.parse_args()
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)

    print("sqnr: writing the tone and the tables", flush=True)
    re, im = tone_lines()
    with open(os.path.join(work, "samples.hex"), "w", encoding="ascii") as handle:
        for value_re, value_im in zip(re.ravel(), im.ravel()):
            handle.write(f"{(int(value_im) & 0xFFFF) << 16 | (int(value_re) & 0xFFFF):08x}\n")
    with open(os.path.join(work, "tables.txt"), "w", encoding="ascii") as handle:
        for index, value in enumerate(hann(256)):
            handle.write(f"0 0 {index} {int(value):x}\n")
        for index, value in enumerate(hann(128)):
            handle.write(f"1 0 {index} {int(value):x}\n")
        for index, value in enumerate(phase_steps()):
            handle.write(f"2 0 {index} {int(value):x}\n")

    print(f"sqnr: simulating ingest (RECIP_NS {RECIP_NS}, interference mitigation and tone off), "
          "range FFT and Doppler on a full-size frame", flush=True)
    started = time.time()
    command = [os.path.abspath(args.sim), f"+dir={work}", f"+range_shift={args.range_shift:x}",
               f"+doppler_shift={args.doppler_shift:x}", f"+recip_ns={RECIP_NS}"]
    command += args.run_args.split()
    result = subprocess.run(command, cwd=work, check=False)
    print(f"sqnr: simulation took {time.time() - started:.0f} s", flush=True)
    if result.returncode != 0:
        print("sqnr: FAIL simulation exit", result.returncode)
        return 1

    got = np.zeros((N_TX, N_RANGE, 128), dtype=complex)
    seen = np.zeros((N_TX, N_RANGE, 128), dtype=bool)
    with open(os.path.join(work, "cube.txt"), encoding="ascii") as handle:
        for line in handle:
            if line.startswith("SAT"):
                continue
            r, d, t, word = line.split()
            value = int(word, 16)
            sample_re = value & 0xFFFF
            sample_im = value >> 16
            sample_re -= 65536 if sample_re >= 32768 else 0
            sample_im -= 65536 if sample_im >= 32768 else 0
            got[int(t), int(r), int(d)] = sample_re + 1j * sample_im
            seen[int(t), int(r), int(d)] = True
    if not seen.all():
        print(f"sqnr: FAIL {np.size(seen) - seen.sum()} cube samples of receiver 0 missing")
        return 1

    exact = reference(re, im, args.range_shift, args.doppler_shift)
    signal = (np.abs(exact) ** 2).sum(axis=(1, 2))
    noise = (np.abs(got - exact) ** 2).sum(axis=(1, 2))
    sqnr = 10 * np.log10(signal / noise)
    peak = np.abs(exact[11]).max()
    for t in range(N_TX):
        print(f"sqnr: channel {16 * t:3d} (slot {t:2d}, receiver 0): {sqnr[t]:.2f} dB")
    print(f"sqnr: RANGE_SHIFT 0x{args.range_shift:02X}, DOPPLER_SHIFT 0x{args.doppler_shift:02X}, "
          f"tone at range bin {RANGE_BIN}, Doppler bin {DOPPLER_BIN}, peak {peak:.0f}, "
          "reference without the line mean")
    print(f"sqnr: channel 176 SQNR {sqnr[11]:.2f} dB (target 70 dB)")
    if sqnr[11] < 70:
        print("sqnr: FAIL below target")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
