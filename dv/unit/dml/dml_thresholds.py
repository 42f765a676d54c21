#!/usr/bin/env python3
"""Residual and decision statistics behind the default DML thresholds, in double precision."""

import os
import sys

# One BLAS thread: the small products here run far slower on a threaded BLAS
# when the machine is shared.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

import dml_model as dm

TRIALS = 400


def main():
    cases = dm.load_cases()
    cfg = dm.default_cfg(cases)
    array = dm.Array(cases["array_seed"])
    ref = dm.Reference(array.matrix())
    rng = np.random.default_rng(cases["sweep_seed"] + 100)
    noise_scale = cfg["tau_n"] / (16.0 * dm.K_GAIN ** 2)
    print(f"thresholds: tau1 {cfg['tau1'] / 65536:.4f}, tau_noise {cfg['tau_n'] / 4096:.4f}, "
          f"tau2 {cfg['tau2'] / 4096:.2f}, {TRIALS} trials a case")

    def trial(us, amps, sigma2):
        x = np.zeros(dm.M, dtype=complex)
        for u, amp in zip(us, amps):
            x += amp * array.steer(u)[0]
        x += (rng.normal(size=dm.M) + 1j * rng.normal(size=dm.M)) * np.sqrt(sigma2 / 2)
        energy = float(np.sum(np.abs(x) ** 2))
        _, _, p1 = ref.single(x)
        _, _, c2 = ref.pair(x)
        noise = dm.nci_decode(dm.noise_word_for(sigma2)) if sigma2 > 0 else 0
        residual = energy - p1
        return (residual / energy, residual / max(noise * noise_scale, 1e-30),
                residual / max(energy - c2, 1e-30))

    # Single targets: largest residual fraction, noise ratio and decision ratio
    for snr in (10, 15, 20, 30, 40):
        rows = np.array([trial([rng.uniform(-0.85, 0.85)], [1000.0], 1e6 / 10 ** (snr / 10))
                         for _ in range(TRIALS)])
        wanted = (rows[:, 0] > cfg["tau1"] / 65536) & (rows[:, 1] > 1.0)
        print(f"thresholds: single {snr:2d} dB: residual/E' max {rows[:, 0].max():.4f}, "
              f"residual/noise term max {rows[:, 1].max():.2f}, requests {wanted.mean():.3f}, "
              f"ratio of requested max {rows[wanted, 2].max() if wanted.any() else 0:.2f}")

    # Equal-power pairs 0.7 beamwidths apart
    sep = 0.7 * dm.BEAMWIDTH
    for snr in (10, 15, 20):
        rows = []
        for _ in range(TRIALS):
            uc = rng.uniform(-0.8, 0.8)
            phase = rng.uniform(0, 2 * np.pi)
            rows.append(trial([uc - sep / 2, uc + sep / 2], [1000.0, 1000.0 * np.exp(1j * phase)],
                              1e6 / 10 ** (snr / 10)))
        rows = np.array(rows)
        print(f"thresholds: pair {snr:2d} dB: residual/E' min {rows[:, 0].min():.4f}, "
              f"residual/noise term min {rows[:, 1].min():.2f}, decision ratio min "
              f"{rows[:, 2].min():.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
