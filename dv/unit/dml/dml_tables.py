#!/usr/bin/env python3
"""Write the direction table (table 5) and pair table (table 6) of a calibrated array."""

import argparse
import os
import sys

# One BLAS thread: the small products here run far slower on a threaded BLAS
# when the machine is shared.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

import dml_model as dm


def write_words(path, words):
    with open(path, "w", encoding="ascii") as handle:
        for word in words:
            handle.write(f"{int(word) & 0xFFFFFFFF:08x}\n")


def tables_from_phases(phase):
    """Table words from the steering phases phi[s][m] in radians (256 x 64)."""
    steer = np.exp(1j * phase)
    dirs = dm.direction_words(phase)
    bi, bq, g = dm.pair_entries(steer)
    return dm.table5_words(dirs), dm.table6_words(bi, bq, g)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--phases", help="text file of 256 x 64 steering phases in radians")
    parser.add_argument("--dir-out", required=True, help="table 5 words, one hex word a line")
    parser.add_argument("--pair-out", required=True, help="table 6 words, one hex word a line")
    args = parser.parse_args()

    if args.phases:
        phase = np.loadtxt(args.phases).reshape(dm.N_STEER, dm.M)
        print(f"tables: steering phases from {args.phases}")
    else:
        cases = dm.load_cases()
        array = dm.Array(cases["array_seed"])
        phase = array.phase(array.grid)
        print(f"tables: test array, seed {cases['array_seed']}")

    dir_words, pair_words = tables_from_phases(phase)
    write_words(args.dir_out, dir_words)
    write_words(args.pair_out, pair_words)
    print(f"tables: {len(dir_words)} direction words, {len(pair_words)} pair words")
    return 0


if __name__ == "__main__":
    sys.exit(main())
