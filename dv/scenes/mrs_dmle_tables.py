#!/usr/bin/env python3
"""Elevation DML geometry and tables"""

import argparse
import json
import os
import sys
from dataclasses import dataclass

import numpy as np

N_STEER = 64
N_ELEM = 8
OFFSETS = 32
STAGES = 14
GAIN_FRAC = 13
GAIN_MAX = (1 << 18) - 1
PHASE_SIGMA = 0.1
LEN_MIN = 3

# Rows of the virtual array that form each shipped column. Row r >= 1 is transmit
# slot 3 + r at receiver 0, which sits at horizontal position 0 of the array.
ROWS = {
    "uniform8": (1, 2, 3, 4, 5, 6, 7, 8),
    "column6": (1, 2, 3, 5, 6, 7),
}

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                     "dmle.json")


@dataclass
class Geometry:
    name: str
    rows: np.ndarray
    heights: np.ndarray
    phase: np.ndarray

    @property
    def length(self):
        return len(self.heights)


def load_cases():
    with open(CASES, encoding="ascii") as handle:
        return json.load(handle)


def defaults():
    return {"dmle_tau1": 1311, "dmle_tau_noise": 304, "dmle_tau2": 16384}


def cordic_gain():
    return float(np.prod(np.sqrt(1 + 2.0 ** (-2 * np.arange(STAGES)))))


def ctrl_word(length, enable=True):
    return int(enable) | (length << 8)


def tau_noise(length, channels=192, multiple=1.5, calibration_gain=1.0):
    """DMLE_TAU_NOISE for a multiple of the expected single-target noise residual"""
    value = (4096 * multiple * length * (length - 1) * cordic_gain() ** 2 * 16 *
             calibration_gain ** 2 / (256 * channels))
    return int(np.floor(value + 0.5))


# Geometry

def dmle_geometry(name, phase_sigma=PHASE_SIGMA, seed=None, length=None):
    """Column of the given name with phase errors of phase_sigma rad drawn from a fixed
    seed. length keeps the first elements only, as a smaller DMLE_CTRL.LEN would."""
    rows = np.array(ROWS[name])
    if seed is None:
        seed = load_cases()["phase_seed"]
    phase = np.random.default_rng(seed).normal(0.0, 1.0, N_ELEM)[:len(rows)] * phase_sigma
    if length is not None:
        if not LEN_MIN <= length <= len(rows):
            raise ValueError(f"{name} has no column of {length} elements")
        rows = rows[:length]
        phase = phase[:length]
    return Geometry(name, rows, (rows - rows[0]).astype(float), phase)


def grid():
    return (np.arange(N_STEER) - 31.5) / 32


def beamwidth(geom):
    return 2.0 / (geom.heights[-1] - geom.heights[0] + 1)


def steering(geom, u):
    """Steering vectors a_k(u) of the populated elements, one row per u"""
    u = np.atleast_1d(np.asarray(u, float))
    return np.exp(1j * (np.pi * np.outer(u, geom.heights) + geom.phase))


def channel_map_words(geom, slots=12):
    """Channel map words 64 to 63 + L for a frame of the given transmit slots"""
    words = [16 * (3 + int(row)) for row in geom.rows]
    if max(words) >= 16 * slots:
        raise ValueError(f"{geom.name} needs {3 + max(geom.rows) + 1} transmit slots")
    return words


# Direction table

def element_directions(geom):
    """Direction words d[s][k] (64 x 8); words of unpopulated elements are zero"""
    phi = np.pi * np.outer(grid(), geom.heights) + geom.phase
    theta = np.angle(np.exp(-1j * phi))
    turns = np.round(-theta / (np.pi / 2)).astype(np.int64)
    rho = theta + turns * (np.pi / 2)
    words = np.mod(turns, 4) << STAGES
    for i in range(STAGES):
        step = np.arctan(2.0 ** -i)
        positive = rho >= 0
        words |= positive.astype(np.int64) << i
        rho = np.where(positive, rho - step, rho + step)
    full = np.zeros((N_STEER, N_ELEM), np.int64)
    full[:, :geom.length] = words
    return full


def direction_words(geom):
    """Table 7: word 16 s + p holds bit p of d[s][k] in bit k, 1,024 words"""
    directions = element_directions(geom)
    planes = (directions[:, None, :] >> np.arange(16)[None, :, None]) & 1
    return [int(w) for w in np.sum(planes << np.arange(N_ELEM), axis=2).ravel()]


# Pair table

def cross_terms(geom):
    """Double-precision beta of every (row, offset) entry (64 x 32)"""
    vectors = steering(geom, grid())
    rows = np.arange(N_STEER)[:, None]
    other = (rows + 1 + np.arange(OFFSETS)[None, :]) % N_STEER
    return np.einsum("ak,abk->ab", np.conj(vectors), vectors[other]) / geom.length


def pair_entries(geom):
    """beta_I, beta_Q and g of every (row, offset) entry as integers; g = 0 marks a
    degenerate pair"""
    beta = cross_terms(geom)
    beta_i = np.clip(np.floor(beta.real * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    beta_q = np.clip(np.floor(beta.imag * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    magnitude2 = np.abs(beta) ** 2
    with np.errstate(divide="ignore"):
        exact = np.where(magnitude2 < 1, 2.0**GAIN_FRAC / (1 - magnitude2), np.inf)
    gain = np.floor(np.minimum(exact, 2.0**40) + 0.5)
    gain = np.where((magnitude2 < 1) & (gain <= GAIN_MAX), gain, 0).astype(np.int64)
    return beta_i, beta_q, gain


def pair_words(geom):
    """Table 8: entry e in words 2 e (beta_I, beta_Q) and 2 e + 1 (g), 4,096 words"""
    beta_i, beta_q, gain = pair_entries(geom)
    words = np.zeros(2 * N_STEER * OFFSETS, np.int64)
    words[0::2] = ((beta_i & 0xFFFF) | ((beta_q & 0xFFFF) << 16)).ravel()
    words[1::2] = gain.ravel()
    return [int(w) for w in words]


def tables(geom):
    return {7: direction_words(geom), 8: pair_words(geom)}


def evaluated(row, offset):
    return offset < OFFSETS - 1 or row < N_STEER // 2


def degenerate_pairs(geom):
    """Evaluated (row, partner) pairs whose gain is 0"""
    gain = pair_entries(geom)[2]
    return [(a, (a + 1 + t) % N_STEER) for a, t in zip(*np.nonzero(gain == 0))
            if evaluated(a, t)]


# Scenes

def elements(geom, targets, sigma2, rng):
    """Complex elements of targets (u, amplitude) in complex noise of power sigma2"""
    x = np.zeros(geom.length, complex)
    for u, amplitude in targets:
        x += amplitude * steering(geom, u)[0]
    if sigma2 > 0:
        x += np.sqrt(sigma2 / 2) * (rng.standard_normal(geom.length) +
                                    1j * rng.standard_normal(geom.length))
    return x


def quantize(x):
    """20-bit I and Q parts of complex elements"""
    part_i = np.clip(np.floor(x.real + 0.5), -(1 << 19), (1 << 19) - 1).astype(np.int64)
    part_q = np.clip(np.floor(x.imag + 0.5), -(1 << 19), (1 << 19) - 1).astype(np.int64)
    return part_i, part_q


def bridge_targets(geom, rng, level, separation=1.0, ratio=2.0):
    """A car near u = 0 and a bridge above it, separation beamwidths higher and ratio
    times stronger, with an independent phase"""
    car = rng.uniform(-0.1, 0.1)
    above = car + separation * beamwidth(geom)
    return [(car, level * np.exp(1j * rng.uniform(0, 2 * np.pi))),
            (above, ratio * level * np.exp(1j * rng.uniform(0, 2 * np.pi)))]


def mirror_targets(geom, rng, level, u=None, reflection=-0.7):
    """A target at +u and its road image at -u. The image carries the reflection
    coefficient and the phase of its longer path, which is drawn at random."""
    if u is None:
        u = rng.uniform(0.5 * beamwidth(geom), 0.6)
    direct = level * np.exp(1j * rng.uniform(0, 2 * np.pi))
    return [(u, direct), (-u, reflection * direct * np.exp(1j * rng.uniform(0, 2 * np.pi)))]


# Command line

def write_words(path, words):
    with open(path, "w", encoding="ascii") as handle:
        handle.writelines(f"{int(w) & 0xFFFFFFFF:08x}\n" for w in words)


def report(geom):
    beta_i, beta_q, gain = pair_entries(geom)
    mask = np.array([[evaluated(a, t) for t in range(OFFSETS)] for a in range(N_STEER)])
    used = gain[mask]
    magnitude = np.abs(cross_terms(geom))[mask]
    degenerate = degenerate_pairs(geom)
    print(f"dmle-tables: {geom.name}, L = {geom.length}, heights "
          f"{' '.join(str(int(h)) for h in geom.heights)}, beamwidth {beamwidth(geom):.4f}")
    print(f"dmle-tables: {geom.name}, largest g {int(used.max())} "
          f"({used.max() / 2**GAIN_FRAC:.2f}), largest |beta| of a non-degenerate pair "
          f"{magnitude[used > 0].max():.4f}, degenerate pairs {len(degenerate)} of "
          f"{int(mask.sum())}")
    if degenerate:
        shown = ", ".join(f"({a}, {c})" for a, c in degenerate[:6])
        print(f"dmle-tables: {geom.name}, degenerate pairs {shown}"
              f"{' ...' if len(degenerate) > 6 else ''}")
    return len(degenerate)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", default=sorted(ROWS), help="columns to report")
    parser.add_argument("--length", type=int, help="populated elements (DMLE_CTRL.LEN)")
    parser.add_argument("--phase-sigma", type=float, default=PHASE_SIGMA)
    parser.add_argument("--out", help="folder for tbl7.txt and tbl8.txt of the first column")
    args = parser.parse_args()

    for n, name in enumerate(args.names):
        geom = dmle_geometry(name, args.phase_sigma, length=args.length)
        report(geom)
        if args.out and n == 0:
            os.makedirs(args.out, exist_ok=True)
            write_words(os.path.join(args.out, "tbl7.txt"), direction_words(geom))
            write_words(os.path.join(args.out, "tbl8.txt"), pair_words(geom))
            print(f"dmle-tables: tables 7 and 8 of {name} written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
