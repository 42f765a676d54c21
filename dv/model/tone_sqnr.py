#!/usr/bin/env python3
"""Injected-tone SQNR against a double-precision tone"""

import argparse
import math
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

import tone_check  # noqa: E402
import tone_ref as ref  # noqa: E402

TARGET_DB = 85.0
FULL_SCALE = 32767
N_SAMP = 256

# Weight angles in degrees, one per receiver, at magnitudes that never saturate
ANGLES = (0.0, 90.0, 180.0, 270.0, 45.0, 137.5, -100.3, 11.25)


def full_scale_words():
    """Table 10 with full-scale weights, truncated towards zero so that no
    magnitude exceeds 32,767. Every slot gets the same receivers."""
    words = []
    for _ in range(ref.N_TX_MAX):
        for rx in range(ref.N_RX):
            angle = math.radians(ANGLES[rx % len(ANGLES)])
            re = int(FULL_SCALE * math.cos(angle))
            im = int(FULL_SCALE * math.sin(angle))
            words.append(ref.weight_word(re, im))
    return np.array(words, np.uint32)


def bin_alpha(range_bin):
    return int(round((1 << 24) * range_bin / 256)) & ref.PHASE_MASK


def bin_beta(doppler_bin, n_tx, wrap=0):
    return int(round((1 << 24) * (doppler_bin + 128 * wrap) / (128 * n_tx))) & ref.PHASE_MASK


# Name, alpha, beta, N_tx, N_l
CASES = (
    ("alpha and beta 0", 0, 0, 1, 4),
    ("range bin 10.3, one chirp rate", bin_alpha(10.3), 0, 1, 16),
    ("range bin 100.5, Doppler bin 17.25", bin_alpha(100.5), bin_beta(17.25, 4), 4, 64),
    ("range bin 40.5, Doppler 63.5 with wrap 3, N_tx 12", bin_alpha(40.5), bin_beta(63.5, 12, 3),
     12, 128),
    ("alpha 1, beta 1", 1, 1, 12, 128),
    ("alpha above half a turn", 0x80_0001, 0x00_0100, 2, 32),
    ("alpha and beta at 0xFFFFFF, N_tx 12", 0xFF_FFFF, 0xFF_FFFF, 12, 128),
    ("alpha 0x555555, beta 0xABCDEF, N_tx 12", 0x55_5555, 0xAB_CDEF, 12, 128),
    ("alpha 0xFEDCBA, beta 0x7FFFFF, N_tx 7", 0xFE_DCBA, 0x7F_FFFF, 7, 100),
    ("beta 0xC00001, N_tx 12", bin_alpha(3.0), 0xC0_0001, 12, 128),
)


def case_lines(n_tx, n_loop, receivers):
    """Loop, slot and receiver of every line of the case, with the sample index"""
    loop, tx, rx, n = np.meshgrid(np.arange(n_loop), np.arange(n_tx), np.arange(receivers),
                                  np.arange(N_SAMP), indexing="ij")
    return loop.ravel(), tx.ravel(), rx.ravel(), n.ravel()


def measure(name, alpha, beta, n_tx, n_loop, words, model):
    receivers = len(ANGLES)
    loop, tx, rx, n = case_lines(n_tx, n_loop, receivers)
    chirp = loop * n_tx + tx
    theta = ref.phase(alpha, beta, n, chirp)
    re, im = ref.weight_parts(words)
    channel = 16 * tx + rx
    tr, ti = ref.rotate(re[channel], im[channel], theta)
    exact = ref.rotate_double(re[channel], im[channel], theta)

    # SQNR over all lines together, and the worst single line
    error = np.abs(tr + 1j * ti - exact) ** 2
    power = np.abs(exact) ** 2
    total = 10 * np.log10(power.sum() / error.sum()) if error.sum() > 0 else math.inf
    line_error = error.reshape(-1, N_SAMP).sum(axis=1)
    line_power = power.reshape(-1, N_SAMP).sum(axis=1)
    with np.errstate(divide="ignore"):
        worst = float(np.min(10 * np.log10(line_power / line_error)))
    wraps = int((int(alpha) * (N_SAMP - 1) + int(beta) * int(chirp.max())) >> ref.PHASE_BITS)
    lines = len(n) // N_SAMP

    # The model's samples of the same lines, bit for bit
    agree = "model not checked"
    mismatches = 0
    if model is not None:
        ctx = {"n_tx": n_tx, "alpha": alpha, "beta": beta}
        mr, mi = model.tone(ctx, words, loop, tx, rx, n)
        bad = (mr != tr) | (mi != ti)
        mismatches = int(bad.sum())
        agree = "model bit-exact" if mismatches == 0 else f"{mismatches} model mismatches"
        if mismatches:
            first = int(np.flatnonzero(bad)[0])
            print(f"tone-sqnr: MISMATCH {name}: loop {loop[first]} slot {tx[first]} "
                  f"rx {rx[first]} n {n[first]}: NumPy ({tr[first]}, {ti[first]}), "
                  f"model ({mr[first]}, {mi[first]})", flush=True)

    passed = total >= TARGET_DB
    figure = "exact" if math.isinf(total) else f"{total:.2f} dB"
    worst_line = "exact" if math.isinf(worst) else f"{worst:.2f} dB"
    print(f"tone-sqnr: {name}: {figure} over {lines} lines, worst line {worst_line}, phase "
          f"{wraps} turns at the last sample, {agree} -> {'passed' if passed else 'FAILED'}",
          flush=True)
    return passed and mismatches == 0, total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("model", nargs="?", help="reference model library")
    args = parser.parse_args()

    model = tone_check.ToneModel(args.model) if args.model else None
    if model is None:
        print("tone-sqnr: no model library given, NumPy figures only", flush=True)

    words = full_scale_words()
    print(f"tone-sqnr: noise off, full-scale weights at {len(ANGLES)} angles, N_s {N_SAMP}, "
          f"target {TARGET_DB:.0f} dB", flush=True)
    failed = 0
    worst = math.inf
    for case in CASES:
        ok, figure = measure(*case, words, model)
        failed += not ok
        worst = min(worst, figure)
    print(f"tone-sqnr: lowest figure {worst:.2f} dB", flush=True)
    print(f"tone-sqnr: {len(CASES) - failed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
