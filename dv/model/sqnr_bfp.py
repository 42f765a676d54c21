#!/usr/bin/env python3
"""Range-Doppler chain SQNR in the BFP cube format, from ingest's input"""

import argparse
import ctypes
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "unit", "chain"))

import sqnr as chain  # noqa: E402

N_TX, N_LOOP, N_BINS, N_RX = 12, 128, 256, 16
BFP_TARGET = 38.0
PLAIN_TARGET = 70.0

# Sweep: amplitudes below full scale, range and Doppler bins, tone phases
AMPLITUDES_DB = (0, -3, -6, -10, -20, -30)
BINS = ((chain.RANGE_BIN, chain.DOPPLER_BIN), (40.0, 63.0), (40.5, 63.5), (100.25, -20.75),
        (7.0, 3.5))
PHASES = (0.4, 1.9)
RECEIVER_SLOPE = 0.37


def load(path):
    lib = ctypes.CDLL(path)
    pointer = ctypes.c_void_p
    lib.mrs_ingest_line.argtypes = [pointer] * 4
    lib.mrs_ingest_line.restype = None
    lib.mrs_range_fft.argtypes = [pointer] * 4
    lib.mrs_range_fft.restype = ctypes.c_uint32
    lib.mrs_doppler_fft.argtypes = [pointer, pointer, ctypes.c_uint32, pointer, pointer]
    lib.mrs_doppler_fft.restype = ctypes.c_uint32
    lib.mrs_bfp_encode.argtypes = [pointer] * 3
    lib.mrs_bfp_decode.argtypes = [pointer] * 3
    return lib


def address(array):
    return array.ctypes.data


def split(words):
    return (words & 0xFFFF).astype(np.int16), (words >> 16).astype(np.int16)


def join(i, q):
    return (i.astype(np.uint32) & 0xFFFF) | ((q.astype(np.uint32) & 0xFFFF) << 16)


def bfp_round_trip(lib, words):
    """Encode and decode every block of 16 receivers, which lie on the last axis"""
    i, q = split(np.ascontiguousarray(words))
    shape = i.shape
    i = np.ascontiguousarray(i.reshape(-1, N_RX))
    q = np.ascontiguousarray(q.reshape(-1, N_RX))
    blocks = np.zeros((len(i), 8), np.uint32)
    encode, decode = lib.mrs_bfp_encode, lib.mrs_bfp_decode
    base_i, base_q, base_b = address(i), address(q), address(blocks)
    for n in range(len(i)):
        encode(base_i + 32 * n, base_q + 32 * n, base_b + 32 * n)
    for n in range(len(i)):
        decode(base_b + 32 * n, base_i + 32 * n, base_q + 32 * n)
    return join(i, q).reshape(shape)


def tone(amplitude, range_bin, doppler_bin, phase):
    """16-bit samples (slot, loop, receiver, sample) of one tone on every receiver"""
    slots = np.arange(N_TX)[:, None, None, None]
    loops = np.arange(N_LOOP)[None, :, None, None]
    rx = np.arange(N_RX)[None, None, :, None]
    n = np.arange(N_BINS)[None, None, None, :]
    angle = 2 * np.pi * (range_bin * n / 256 + doppler_bin * (loops + slots / N_TX) / 128) + \
        phase + np.pi * RECEIVER_SLOPE * rx
    re = np.floor(amplitude * np.cos(angle) + 0.5).astype(np.int64)
    im = np.floor(amplitude * np.sin(angle) + 0.5).astype(np.int64)
    return re, im


def config(range_shift, doppler_shift):
    """Configuration image with ingest at its reset settings: DC removal on, interference
    mitigation off"""
    cfg = np.zeros(32, np.uint32)
    cfg[0:7] = (N_TX, N_LOOP, N_BINS, N_BINS, chain.RECIP_NS, range_shift, doppler_shift)
    return cfg


def doppler(lib, cfg, window, steps, cube):
    """Doppler of every column of a cube indexed (slot, loop, receiver, bin)"""
    columns = np.ascontiguousarray(np.transpose(cube, (0, 2, 3, 1)))
    out = np.zeros_like(columns)
    base_in, base_out = address(columns), address(out)
    per_slot = N_RX * N_BINS
    for t in range(N_TX):
        step = int(steps[t])
        for c in range(per_slot):
            offset = (t * per_slot + c) * 512
            lib.mrs_doppler_fft(address(cfg), address(window), step, base_in + offset,
                                base_out + offset)
    return out


def sqnr_db(exact, got, axes):
    signal = np.sum(np.abs(exact) ** 2, axis=axes)
    noise = np.sum(np.abs(got - exact) ** 2, axis=axes)
    return 10 * np.log10(signal / np.maximum(noise, 1e-30))


def complex_of(words):
    i, q = split(words)
    return i.astype(np.float64) + 1j * q.astype(np.float64)


def measure(lib, cfg, windows, steps, amplitude, range_bin, doppler_bin, phase, shifts):
    re, im = tone(amplitude, range_bin, doppler_bin, phase)
    lines = np.ascontiguousarray(join(re, im))

    # Ingest and range FFT of every line, (slot, loop, receiver, bin); a conditioned line
    # is I and Q of each sample in int32
    cube = np.zeros_like(lines)
    conditioned = np.zeros(2 * N_BINS, np.int32)
    info = np.zeros(2, np.uint32)
    for n in range(N_TX * N_LOOP * N_RX):
        lib.mrs_ingest_line(address(cfg), address(lines) + 1024 * n, address(conditioned),
                            address(info))
        lib.mrs_range_fft(address(cfg), address(windows[0]), address(conditioned),
                          address(cube) + 1024 * n)

    # Both formats through the Doppler stage, (slot, receiver, range, Doppler)
    cube_bfp = bfp_round_trip(lib, np.transpose(cube, (0, 1, 3, 2))).transpose(0, 1, 3, 2)
    plain = doppler(lib, cfg, windows[1], steps, cube)
    before = doppler(lib, cfg, windows[1], steps, cube_bfp)
    after = bfp_round_trip(lib, np.transpose(before, (0, 2, 3, 1))).transpose(0, 3, 1, 2)

    # Double precision of each receiver from the same 16-bit input, line mean removed
    exact = np.zeros((N_TX, N_RX, N_BINS, 128), complex)
    for x in range(N_RX):
        exact[:, x] = chain.reference(re[:, :, x], im[:, :, x], *shifts)

    channel_axes = (2, 3)
    return {
        "plain": sqnr_db(exact, complex_of(plain), channel_axes),
        "bfp": sqnr_db(exact, complex_of(after), channel_axes),
        "bfp_all": sqnr_db(exact, complex_of(after), (0, 1, 2, 3)),
        "range_step": sqnr_db(complex_of(cube), complex_of(cube_bfp), (1, 3)),
        "doppler_step": sqnr_db(complex_of(before), complex_of(after), channel_axes),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library", help="shared library of the model")
    parser.add_argument("--range-shift", type=lambda v: int(v, 0), default=0xFE)
    parser.add_argument("--doppler-shift", type=lambda v: int(v, 0), default=0x3F)
    parser.add_argument("--quick", action="store_true", help="full-scale and -30 dB tones only")
    args = parser.parse_args()
    lib = load(args.library)
    cfg = config(args.range_shift, args.doppler_shift)
    windows = (np.ascontiguousarray(chain.hann(256), np.uint32),
               np.ascontiguousarray(chain.hann(128), np.uint32))
    steps = chain.phase_steps()
    shifts = (args.range_shift, args.doppler_shift)
    amplitudes = (0, -30) if args.quick else AMPLITUDES_DB

    print(f"sqnr-bfp: ingest at RECIP_NS {chain.RECIP_NS} with interference mitigation off, "
          f"RANGE_SHIFT 0x{args.range_shift:02X}, DOPPLER_SHIFT 0x{args.doppler_shift:02X}, "
          f"Hann windows, 192 channels, receiver phase slope {RECEIVER_SLOPE} pi", flush=True)
    print("sqnr-bfp: figures of each tone in dB, worst channel unless marked: 16-bit chain, "
          "BFP chain, BFP chain on channel 176, BFP chain over all channels together, "
          "range-cube encode, Doppler-cube encode", flush=True)
    worst = {name: (1e9, None) for name in
             ("plain", "bfp", "bfp_176", "bfp_all", "range_step", "doppler_step", "plain_full")}
    reference_tone = None
    started = time.time()
    for level in amplitudes:
        amplitude = 32767 * 10 ** (level / 20)
        for range_bin, doppler_bin in BINS:
            for phase in PHASES:
                result = measure(lib, cfg, windows, steps, amplitude, range_bin, doppler_bin,
                                 phase, shifts)
                label = f"{level:4d} dB, range {range_bin:6.2f}, Doppler {doppler_bin:6.2f}, " \
                        f"phase {phase:.1f}"
                figures = {name: float(np.min(values)) for name, values in result.items()}
                figures["bfp_176"] = float(result["bfp"][11, 0])
                print(f"sqnr-bfp: {label}: {figures['plain']:6.2f} {figures['bfp']:6.2f} "
                      f"{figures['bfp_176']:6.2f} {figures['bfp_all']:6.2f} "
                      f"{figures['range_step']:6.2f} {figures['doppler_step']:6.2f}", flush=True)
                for name, value in figures.items():
                    if value < worst[name][0]:
                        worst[name] = (value, label)
                if level == 0 and figures["plain"] < worst["plain_full"][0]:
                    worst["plain_full"] = (figures["plain"], label)
                if level == 0 and (range_bin, doppler_bin, phase) == \
                        (chain.RANGE_BIN, chain.DOPPLER_BIN, 0.4):
                    reference_tone = float(result["plain"][11, 0])
    print(f"sqnr-bfp: {len(amplitudes) * len(BINS) * len(PHASES)} tones in "
          f"{time.time() - started:.0f} s")

    if reference_tone is not None:
        print(f"sqnr-bfp: 16-bit, the tone of make sqnr, channel 176: {reference_tone:.2f} dB")
    for name, text in (("range_step", "range-cube encode"), ("doppler_step", "Doppler-cube encode"),
                       ("plain", "16-bit chain over the sweep"),
                       ("bfp_176", "BFP chain on channel 176"),
                       ("bfp_all", "BFP chain over all channels together")):
        print(f"sqnr-bfp: worst {text}: {worst[name][0]:.2f} dB ({worst[name][1]})")
    print(f"sqnr-bfp: worst 16-bit chain at full scale: {worst['plain_full'][0]:.2f} dB "
          f"(target {PLAIN_TARGET:.0f} dB, {worst['plain_full'][1]})")
    print(f"sqnr-bfp: worst BFP chain: {worst['bfp'][0]:.2f} dB (target {BFP_TARGET:.0f} dB, "
          f"{worst['bfp'][1]})")
    failed = worst["bfp"][0] < BFP_TARGET or worst["plain_full"][0] < PLAIN_TARGET
    print("sqnr-bfp: %s" % ("FAIL below target" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
