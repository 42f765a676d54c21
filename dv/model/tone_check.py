#!/usr/bin/env python3
"""Injected-tone model against the NumPy integer version"""

import argparse
import ctypes
import os
import sys
import time
import zlib

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

import tone_ref as ref  # noqa: E402
from check_tally import Tally  # noqa: E402

RANDOM_TONES = 400
RUNS_PER_TONE = 8
RUN_SAMPLES = 32
NOISE_SEEDS = (0, 1, 0xFFFF_FFFF, 0x8000_0000, 0x1234_5678)
NOISE_BEATS = 700
RANDOM_CRCS = 300

# Weight parts at and next to the 16-bit limits
CORNERS = (-32768, -32767, -16384, -1, 0, 1, 16384, 32766, 32767)

U8 = np.ctypeslib.ndpointer(np.uint8, flags="C")
I16 = np.ctypeslib.ndpointer(np.int16, flags="C")
FUNCTIONS = ("mrs_tone_samples", "mrs_tone_noise", "mrs_crc32")


class ToneModel:
    """Tone, noise and CRC-32 of the reference model library"""

    def __init__(self, path):
        self.lib = ctypes.CDLL(os.path.abspath(path))
        missing = [name for name in FUNCTIONS if not hasattr(self.lib, name)]
        if missing:
            raise SystemExit(f"tone: {path} has no {', '.join(missing)}")
        u32, i16 = ctypes.c_uint32, ctypes.c_int16
        pointer = ctypes.c_void_p
        self.lib.mrs_tone_samples.argtypes = [u32, u32, u32, i16, i16, u32, u32, pointer, pointer]
        self.lib.mrs_tone_samples.restype = None
        self.lib.mrs_tone_noise.argtypes = [u32, u32, u32, I16]
        self.lib.mrs_tone_noise.restype = None
        self.lib.mrs_crc32.argtypes = [u32, U8, ctypes.c_uint64]
        self.lib.mrs_crc32.restype = u32

    def tone(self, ctx, words, loop, tx, rx, n):
        """Noise-free tone of samples n of the lines (loop, tx, rx), one call per run of
        consecutive samples of a line"""
        loop, tx, rx, n = (np.asarray(a, np.int64) for a in (loop, tx, rx, n))
        chirp = loop * int(ctx["n_tx"]) + tx
        channel = 16 * tx + rx
        re, im = ref.weight_parts(words)
        count = len(n)
        key = chirp * 256 + channel
        breaks = np.ones(count, bool)
        breaks[1:] = (key[1:] != key[:-1]) | (n[1:] != n[:-1] + 1)
        starts = np.flatnonzero(breaks)
        ends = np.append(starts[1:], count)
        tr = np.zeros(count, np.int16)
        ti = np.zeros(count, np.int16)
        run_i = np.zeros(256, np.int16)
        run_q = np.zeros(256, np.int16)
        address_i, address_q = run_i.ctypes.data, run_q.ctypes.data
        samples = self.lib.mrs_tone_samples
        for first, end in zip(starts.tolist(), ends.tolist()):
            v = int(channel[first])
            samples(int(ctx["alpha"]), int(ctx["beta"]), int(chirp[first]), int(re[v]), int(im[v]),
                     int(n[first]), end - first, address_i, address_q)
            tr[first:end] = run_i[:end - first]
            ti[first:end] = run_q[:end - first]
        return tr.astype(np.int64), ti.astype(np.int64)

    def noise(self, seed, width, beats):
        """Noise of the first beats of a frame, shape (beats, 4)"""
        out = np.zeros(beats * 4, np.int16)
        self.lib.mrs_tone_noise(int(seed) & 0xFFFFFFFF, int(width), int(beats), out)
        return out.astype(np.int64).reshape(beats, 4)

    def crc32(self, data, crc=0):
        # Pad by one byte, because an empty sequence still needs a valid pointer
        buffer = np.frombuffer(bytes(data) + b"\0", np.uint8).copy()
        return int(self.lib.mrs_crc32(crc, buffer, len(data)))


def random_words(rng):
    """Table 10 with random, full-scale and corner weights"""
    kind = rng.integers(0, 3)
    if kind == 0:
        parts = rng.integers(-32768, 32768, (ref.N_CH, 2))
    elif kind == 1:
        parts = rng.choice(CORNERS, (ref.N_CH, 2))
    else:
        angle = rng.uniform(0, 2 * np.pi, ref.N_CH)
        parts = np.stack([np.trunc(32767 * np.cos(angle)), np.trunc(32767 * np.sin(angle))], 1)
    return np.array([ref.weight_word(re, im) for re, im in parts.astype(np.int64)], np.uint32)


def random_phase_step(rng):
    return int(rng.choice([0, 1, 0xFF_FFFF, 0x80_0000, 0x7F_FFFF, 0x40_0000,
                           int(rng.integers(0, 1 << 24)), int(rng.integers(0, 1 << 24))]))


def check_tone(model, rng, tally):
    print(f"tone-model-check: tone, {RANDOM_TONES} random settings of {RUNS_PER_TONE} runs of "
          f"{RUN_SAMPLES} samples", flush=True)
    for trial in range(RANDOM_TONES):
        n_tx = int(rng.integers(1, 13))
        ctx = {"n_tx": n_tx, "alpha": random_phase_step(rng), "beta": random_phase_step(rng)}
        words = random_words(rng)

        # Runs of consecutive samples from a random start, odd or even
        shape = (RUNS_PER_TONE, RUN_SAMPLES)
        loop = np.broadcast_to(rng.integers(0, 128, (RUNS_PER_TONE, 1)), shape).ravel()
        tx = np.broadcast_to(rng.integers(0, n_tx, (RUNS_PER_TONE, 1)), shape).ravel()
        rx = np.broadcast_to(rng.integers(0, ref.N_RX, (RUNS_PER_TONE, 1)), shape).ravel()
        n = (rng.integers(0, 256 - RUN_SAMPLES + 1, (RUNS_PER_TONE, 1)) +
             np.arange(RUN_SAMPLES)).ravel()
        theta = ref.phase(ctx["alpha"], ctx["beta"], n, loop * n_tx + tx)
        re, im = ref.weight_parts(words)
        want_r, want_i = ref.rotate(re[16 * tx + rx], im[16 * tx + rx], theta)
        got_r, got_i = model.tone(ctx, words, loop, tx, rx, n)
        bad = np.flatnonzero((got_r != want_r) | (got_i != want_i))
        detail = ""
        if len(bad):
            k = int(bad[0])
            detail = (f"{len(bad)} samples, first loop {loop[k]} slot {tx[k]} rx {rx[k]} "
                      f"n {n[k]}, N_tx {n_tx} alpha {ctx['alpha']:#08x} beta {ctx['beta']:#08x}, "
                      f"V ({re[16 * tx[k] + rx[k]]}, {im[16 * tx[k] + rx[k]]}): "
                      f"NumPy ({want_r[k]}, {want_i[k]}), model ({got_r[k]}, {got_i[k]})")
        tally.check(len(bad) == 0, f"tone trial {trial}", detail)

    # Whole lines at both limits of the geometry
    for n_tx, alpha, beta in ((1, 0, 0), (12, 0xFF_FFFF, 0xFF_FFFF), (12, 0x80_0000, 0x00_0001)):
        ctx = {"n_tx": n_tx, "alpha": alpha, "beta": beta}
        words = np.array([ref.weight_word(CORNERS[v % 9], CORNERS[(v // 9) % 9])
                          for v in range(ref.N_CH)], np.uint32)
        loop, tx, rx, n = (a.ravel() for a in np.meshgrid(
            [0, 127], np.arange(n_tx), np.arange(ref.N_RX), np.arange(256), indexing="ij"))
        re, im = ref.weight_parts(words)
        theta = ref.phase(alpha, beta, n, loop * n_tx + tx)
        want_r, want_i = ref.rotate(re[16 * tx + rx], im[16 * tx + rx], theta)
        got_r, got_i = model.tone(ctx, words, loop, tx, rx, n)
        bad = int(((got_r != want_r) | (got_i != want_i)).sum())
        tally.check(bad == 0, f"lines of loops 0 and 127, N_tx {n_tx}, alpha {alpha:#x}, "
                    f"beta {beta:#x}", f"{bad} samples differ")


def check_noise(model, rng, tally):
    print(f"tone-model-check: noise, widths 0 to {ref.NOISE_MAX}, {len(NOISE_SEEDS) + 3} seeds, "
          f"{NOISE_BEATS} beats", flush=True)
    seeds = list(NOISE_SEEDS) + [int(s) for s in rng.integers(0, 1 << 32, 3, dtype=np.uint64)]
    for seed in seeds:
        words = ref.noise_words(seed, NOISE_BEATS)
        for width in range(ref.NOISE_MAX + 1):
            want = ref.noise_values(words, width)
            got = model.noise(seed, width, NOISE_BEATS)
            bad = np.argwhere(got != want)
            detail = ""
            if len(bad):
                beat, part = (int(v) for v in bad[0])
                detail = (f"{len(bad)} values, first beat {beat} component {part}: "
                          f"NumPy {want[beat, part]}, model {got[beat, part]}")
            tally.check(len(bad) == 0, f"noise seed {seed:#010x} width {width}", detail)

    # The register itself, one step at a time, for the block recurrence of the reference
    for seed in (1, 0xDEAD_BEEF):
        fast = ref.lfsr_bits(seed, 40_000)
        slow = ref.lfsr_bits_slow(seed, 40_000)
        tally.check(np.array_equal(fast, slow), f"NumPy register blocks, seed {seed:#x}")


def check_crc(model, rng, tally):
    print(f"tone-model-check: CRC-32 against zlib, {RANDOM_CRCS} random sequences", flush=True)
    samples = [b"", b"\x00", b"123456789", bytes(32), bytes([0xFF]) * 64]
    for _ in range(RANDOM_CRCS):
        length = int(rng.choice([int(rng.integers(1, 64)), 32 * int(rng.integers(1, 40))]))
        samples.append(rng.integers(0, 256, length, dtype=np.uint8).tobytes())
    for data in samples:
        want = zlib.crc32(data) & 0xFFFFFFFF
        got = model.crc32(data)
        tally.check(got == want, f"CRC-32 of {len(data)} bytes", f"zlib {want:#010x}, "
                    f"model {got:#010x}")

    # Beats in two pieces, the second continuing from the first
    for data in samples[5:45]:
        cut = int(rng.integers(0, len(data) + 1))
        want = zlib.crc32(data) & 0xFFFFFFFF
        got = model.crc32(data[cut:], model.crc32(data[:cut]))
        tally.check(got == want, f"CRC-32 of {len(data)} bytes continued after {cut}",
                    f"zlib {want:#010x}, model {got:#010x}")
    tally.check(ref.crc32_bitwise(b"123456789") == 0xCBF43926, "NumPy bitwise CRC-32 check value")
    tally.check(ref.signature([]) == 0, "signature over no beats")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("model", help="reference model library")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    start = time.time()
    model = ToneModel(args.model)
    rng = np.random.default_rng(args.seed)
    tally = Tally("tone-model-check")
    check_tone(model, rng, tally)
    check_noise(model, rng, tally)
    check_crc(model, rng, tally)
    print(f"tone-model-check: {tally.passed} passed, {tally.failed} failed in "
          f"{time.time() - start:.1f} s", flush=True)
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
