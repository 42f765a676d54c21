#!/usr/bin/env python3
"""Values and expected logs for the log2 table test, from the beamformer model."""

import os
import random
import sys

import bf_model as model

NARROW_W = 12
WIDE_W = 32
RANDOM_WIDE = 20000
SEED = 12


def wide_values(rng):
    # Edges of every leading-one position, each fraction pattern, then random lengths
    values = {0, (1 << WIDE_W) - 1}
    for p in range(WIDE_W):
        values.update({1 << p, (2 << p) - 1, (1 << p) + 1})
        for f in range(32):
            values.add((1 << p) | (f << p) >> 5)
    for _ in range(RANDOM_WIDE):
        values.add(rng.getrandbits(rng.randrange(1, WIDE_W + 1)))
    return sorted(values)


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = random.Random(SEED)
    rows = [(NARROW_W, v) for v in range(1 << NARROW_W)]
    rows += [(WIDE_W, v) for v in wide_values(rng)]
    with open(os.path.join(out_dir, "log2.txt"), "w") as f:
        for width, value in rows:
            f.write(f"{width} {value:x} {model.log2_fixed(value):x}\n")
    print(f"log2 cases: {len(rows)} values written to {out_dir}/log2.txt")


if __name__ == "__main__":
    main()
