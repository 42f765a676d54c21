#!/usr/bin/env python3
"""Tone generator unit test: operations for the testbench and expected sums"""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import tone_ref as ref  # noqa: E402

TABLE_WORDS = ref.N_CH
DECOY_TABLES = (0, 1, 2, 3, 4, 5, 6, 7, 8)
CORNERS = (-32768, -32767, -16384, -1, 0, 1, 16384, 32766, 32767)

FRAME_KEYS = ("n_tx", "n_loop", "n_samp", "alpha", "beta", "noise", "seed")
FRAME_DEFAULTS = {"n_tx": 1, "n_loop": 1, "n_samp": 16, "alpha": 0x0A_0000, "beta": 0x01_2345,
                  "noise": 0, "seed": 1, "gap": 0, "ready": 100, "lag": 1, "reset": 0,
                  "scramble": 0, "mode": "add"}


def weight_pattern(rng, pattern):
    """192 table words of a named pattern"""
    if pattern == "random":
        parts = rng.integers(-32768, 32768, (TABLE_WORDS, 2))
    elif pattern == "corners":
        parts = np.array([(CORNERS[v % 9], CORNERS[(v // 9 + v) % 9]) for v in range(TABLE_WORDS)])
    elif pattern == "full":
        angle = rng.uniform(0, 2 * np.pi, TABLE_WORDS)
        parts = np.stack([np.trunc(32767 * np.cos(angle)), np.trunc(32767 * np.sin(angle))], 1)
    elif pattern == "saturating":
        signs = rng.choice([-1, 1], (TABLE_WORDS, 2))
        parts = np.where(signs > 0, 32767, -32768)
    else:
        raise SystemExit(f"tone_cases: unknown weight pattern {pattern}")
    return [ref.weight_word(re, im) for re, im in np.asarray(parts, np.int64)]


class Program:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.ops = []
        self.tables = [[0] * TABLE_WORDS, [0] * TABLE_WORDS]
        self.loaded = [False, False]
        self.beats = []
        self.frames = []
        self.labels = []
        self.count = 0
        self.summary = {"frames": 0, "add": 0, "gen": 0, "resets": 0, "writes": 0}

    # Table writes
    def weights(self, step):
        table_set = int(step["set"])
        words = weight_pattern(self.rng, step.get("pattern", "random"))
        for v in range(TABLE_WORDS):
            self.ops.append(f"W {ref.TBL_TONE_WEIGHT} {table_set} {v} {words[v]:08x}")
        self.summary["writes"] += TABLE_WORDS

        # Write the other tables of the same set at the same indices
        if step.get("decoys"):
            for table in DECOY_TABLES:
                for v in range(TABLE_WORDS):
                    data = int(self.rng.integers(0, 1 << 32))
                    self.ops.append(f"W {table} {table_set} {v} {data:08x}")
            self.summary["writes"] += TABLE_WORDS * len(DECOY_TABLES)
        if not step.get("background"):
            self.ops.append("D")
        self.tables[table_set] = words
        self.loaded[table_set] = True

    # One frame with the tone on
    def frame(self, step, label):
        f = dict(FRAME_DEFAULTS)
        f.update(step)
        slot = self.count % 2
        table_set = int(f.get("set", slot))
        if not self.loaded[table_set]:
            raise SystemExit(f"tone_cases: {label} uses table set {table_set} before it is loaded")
        ctx = {key: int(f[key]) for key in FRAME_KEYS}
        (loop, tx, rx, beat), sums = ref.frame_sums(ctx, np.array(self.tables[table_set],
                                                                  np.uint32))
        total = len(beat)
        count = int(f.get("count", total))
        if f["mode"] == "gen" and f["reset"] and not 0 < count < total:
            raise SystemExit(f"tone_cases: {label} resets outside the frame")

        index = len(self.frames)
        self.frames.append(f"{len(self.beats)} {total} {slot}")
        self.labels.append(label)
        last_beat = ctx["n_samp"] // 2 - 1
        for k in range(total):
            self.beats.append(
                f"{loop[k]} {tx[k]} {rx[k]} {beat[k]} {int(k == 0)} {int(beat[k] == last_beat)} "
                f"{sums[k, 0, 0]} {sums[k, 0, 1]} {sums[k, 1, 0]} {sums[k, 1, 1]}")

        self.ops.append(f"C {slot} {ctx['n_tx']} {ctx['n_loop']} {ctx['n_samp']} {table_set} "
                        f"{ctx['alpha']:06x} {ctx['beta']:06x} {ctx['noise']} {ctx['seed']:08x}")
        if f["mode"] == "add":
            self.ops.append(f"A {index} {slot} {count} {int(f['gap'])} {int(f['scramble'])}")
        else:
            self.ops.append(f"G {index} {slot} {count} {int(f['ready'])} {int(f['lag'])} "
                            f"{int(f['reset'])} {int(f['scramble'])}")
            if f["reset"]:
                self.reset_done()
        self.count += 1
        self.summary["frames"] += 1
        self.summary[f["mode"]] += 1

    def random_frame(self):
        rng = self.rng
        return {"mode": "gen" if rng.random() < 0.4 else "add",
                "set": int(rng.integers(0, 2)),
                "n_tx": int(rng.integers(1, 13)),
                "n_loop": int(rng.integers(1, 5)),
                "n_samp": 2 * int(rng.integers(1, 17)),
                "alpha": int(rng.integers(0, 1 << 24)),
                "beta": int(rng.integers(0, 1 << 24)),
                "noise": int(rng.integers(0, 17)),
                "seed": int(rng.integers(0, 1 << 32)),
                "gap": int(rng.choice([0, 0, 5, 30])),
                "ready": int(rng.choice([100, 90, 50, 30])),
                "lag": int(rng.integers(1, 5))}

    def reset_done(self):
        # The sequencer starts again at frame 0, and tables keep their words
        self.count = 0
        self.summary["resets"] += 1

    def step(self, step):
        kind = step["do"]
        if kind == "weights":
            self.weights(step)
        elif kind == "frame":
            sweep = step.get("sweep", {})
            if sweep:
                key, values = next(iter(sweep.items()))
                for value in values:
                    self.frame(dict(step, **{key: value}), f"{step['label']}, {key} {value}")
            else:
                self.frame(step, step["label"])
        elif kind == "reset":
            self.ops.append(f"R {int(step['cycles'])}")
            self.reset_done()
        elif kind == "random":
            for number in range(int(step["frames"])):
                self.frame(self.random_frame(), f"random frame {number}")
        elif kind == "drain":
            self.ops.append("D")
        elif kind == "idle":
            self.ops.append(f"I {int(step['cycles'])}")
        else:
            raise SystemExit(f"tone_cases: unknown step {kind}")


def write_lines(path, lines):
    with open(path, "w") as out:
        for line in lines:
            out.write(line + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.cases) as source:
        cases = json.load(source)
    program = Program(cases["seed"])
    for step in cases["steps"]:
        program.step(step)
    program.ops.append("E")

    os.makedirs(args.out, exist_ok=True)
    write_lines(os.path.join(args.out, "ops.txt"), program.ops)
    write_lines(os.path.join(args.out, "frames.txt"), program.frames)
    write_lines(os.path.join(args.out, "labels.txt"), program.labels)
    write_lines(os.path.join(args.out, "beats.txt"), program.beats)
    s = program.summary
    print(f"tone_cases: {s['frames']} frames ({s['add']} added, {s['gen']} generated), "
          f"{len(program.beats)} beats, {s['resets']} resets, {s['writes']} table writes",
          flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
