#!/usr/bin/env python3
"""DDM range cube of a preloaded scene"""

import argparse
import json
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scenes"))

import mrs_scene  # noqa: E402


def ddm_range_cube(array, cfg, spec, rng):
    """Range-cube image of slot 0 with a grid of DDM point targets. Each cell gets a
    random fold of its Doppler bin, so full Doppler indices cover all 128 M bins."""
    m, n_ddm = cfg["n_tx"], cfg["n_ddm"]
    n_loop, n_range = cfg["n_loop"], cfg["n_range"]
    range_step = spec.get("range_step", 2)
    doppler_step = spec.get("doppler_step", 4)
    amp = float(spec.get("amp", 600)) / 32767
    sigma = float(spec.get("noise", 20))
    spread = float(spec.get("separation", 1.2)) * 4.5
    cells = [(r, d) for r in range(0, n_range, range_step) for d in range(0, 128, doppler_step)]
    pairs = set(rng.choice(len(cells), size=min(spec.get("pairs", 0), len(cells)),
                           replace=False).tolist())
    by_range = {}
    for index, (r, d) in enumerate(cells):
        by_range.setdefault(r, []).append((index, d))

    cube = np.zeros((128, 12, 128, 16, 2), np.uint32)
    wrapped = 0
    for r in range(n_range):
        values = sigma * (rng.standard_normal((128, m, 16)) +
                          1j * rng.standard_normal((128, m, 16)))
        targets = []
        for index, d in by_range.get(r, []):
            signed = d if d < 64 else d - 128
            rotation = int(rng.integers(m))
            full = (signed + 128 * rotation + 64 * m) % (128 * m) - 64 * m
            wrapped += rotation + n_ddm > m
            centre = rng.uniform(24, 231)
            azimuths = [centre - spread / 2, centre + spread / 2] if index in pairs else [centre]
            for az in azimuths:
                targets.append({"az": az, "el": rng.uniform(-0.3, 0.3), "doppler": full,
                                "phase": rng.uniform(0, 2 * np.pi), "amp": amp})

        # Add the coded chirps of all targets at this range bin
        if targets:
            chirps = mrs_scene.ddm_chirps(array, m, n_ddm, n_loop, targets)
            values[:n_loop] += chirps.reshape(n_loop, m, 16)
        values[n_loop:] = 0
        words = mrs_scene.pack_words(values)
        cube[r // 2, :m, :, :, r % 2] = words.transpose(1, 0, 2)
        if (r + 1) % 64 == 0:
            print(f"ddm range cube: {r + 1} of {n_range} range bins", flush=True)
    return cube, len(cells), len(pairs), wrapped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("out", help="scene folder")
    args = parser.parse_args()
    with open(args.case, encoding="ascii") as handle:
        case = json.load(handle)
    spec = case["ddm_range_cube"]
    cfg = mrs_scene.config_words(case["configs"][0])
    if not mrs_scene.is_ddm(cfg):
        raise SystemExit("ddm range cube: the first configuration is not a DDM frame")
    array = mrs_scene.case_array(case)[0]
    rng = np.random.default_rng(mrs_scene.number(spec["seed"]))
    cube, cells, pairs, wrapped = ddm_range_cube(array, cfg, spec, rng)
    os.makedirs(args.out, exist_ok=True)
    cube.tofile(os.path.join(args.out, "range_cube.bin"))
    print(f"ddm range cube: M = {cfg['n_tx']}, N_ddm = {cfg['n_ddm']}, {cells} target cells, "
          f"{pairs} of them pairs, {wrapped} with copies that wrap")


if __name__ == "__main__":
    main()
