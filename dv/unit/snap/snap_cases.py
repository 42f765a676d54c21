#!/usr/bin/env python3
"""Frames, snapshots and expected elements for the snapshot fetch unit test."""

import json
import os
import random
import sys

import snap_model as model

BEATS = 24
FULL = 0x8000


def extreme_word(rng):
    return rng.choice([FULL, 0x7FFF]) | rng.choice([FULL, 0x7FFF]) << 16


def table_writes(rng, table_set, extra_channels, extreme=False):
    writes = []
    channels = rng.sample(range(model.N_CH), model.ELEMS)
    for m, v in enumerate(channels):
        writes.append((model.MAP_ID, table_set, m, v))
    for m in extra_channels:
        writes[m] = (model.MAP_ID, table_set, m, rng.choice([192, 200, 255]))
    for v in range(model.N_CH):
        if extreme or v % 16 == 5:
            word = extreme_word(rng)
        else:
            word = rng.getrandbits(32)
        writes.append((model.CAL_ID, table_set, v, word))
    return writes


def ignored_writes(rng):
    """Writes that must leave the snapshot tables alone."""
    writes = []
    for table_set in (0, 1):
        writes += [(model.MAP_ID, table_set, model.ELEMS + i, rng.getrandbits(8)) for i in range(2)]
        writes += [(model.CAL_ID, table_set, model.N_CH + i, rng.getrandbits(32)) for i in range(2)]
        writes += [(0, table_set, i, rng.getrandbits(16)) for i in range(2)]
    writes += [(5, 0, i, rng.getrandbits(32)) for i in range(2)]
    return writes


def error_beats(rng, kind):
    split = rng.randint(1, BEATS - 1)
    if kind == "first":
        return 0, split - 1
    if kind == "second":
        return split, BEATS - 1
    if kind == "all":
        return 0, BEATS - 1
    beat = rng.randrange(BEATS)
    return beat, beat


def main():
    case_file, out_dir = sys.argv[1], sys.argv[2]
    with open(case_file) as f:
        spec = json.load(f)
    os.makedirs(out_dir, exist_ok=True)
    rng = random.Random(spec["seed"])
    tables = model.Tables()
    script = []
    elements = []
    saturated = 0
    errors = 0

    def apply(writes):
        for table, table_set, index, data in writes:
            tables.write(table, table_set, index, data)
            script.append(f"T {table} {table_set} {index} {data:08x}")

    apply(table_writes(rng, 0, []) + table_writes(rng, 1, [5, 40, 70]) + ignored_writes(rng))

    reload_all = False
    for number, frame in enumerate(spec["frames"]):
        # Tables are undefined after a reset, so both sets are loaded again
        if reload_all:
            apply(table_writes(rng, 0, [9]) + table_writes(rng, 1, [10, 71]))
            reload_all = False
        if "reload" in frame:
            apply(table_writes(rng, frame["reload"], [0, 63, 64], frame.get("extremes", False)))
        count = 0 if frame.get("aborted") else frame["count"]
        total = frame.get("total", count)
        drops = frame.get("drops", 0)
        script.append(
            f"F {frame['slot']} {frame['set']} {int(frame.get('aborted', False))} {count} "
            f"{total} {drops} {frame.get('bf_ready', 100)} {frame.get('dml_ready', 100)} "
            f"{frame.get('meta_ready', 100)} {frame.get('req_ready', 100)} "
            f"{frame.get('det_gap', 0)} {int(frame.get('unstalled', False))} "
            f"{frame.get('reset_at', 0)}")
        reload_all = "reset_at" in frame
        cells = rng.sample(range(256 * 128), count)
        frame_errors = {int(k): v for k, v in frame.get("errors", {}).items()}
        for d, cell in enumerate(cells):
            noise = rng.getrandbits(16)
            first, last = error_beats(rng, frame_errors[d]) if d in frame_errors else (-1, -1)
            errors += d in frame_errors
            script.append(f"D {cell >> 7} {cell & 0x7F} {rng.getrandbits(9)} {noise} {first} {last}")
            if frame.get("extremes"):
                snapshot = [extreme_word(rng) for _ in range(model.N_CH)]
            else:
                snapshot = [rng.getrandbits(32) for _ in range(model.N_CH)]
            script.append("S " + " ".join(f"{w:08x}" for w in snapshot))
            read_error = 1 if first >= 0 else 0
            values = model.calibrate(tables, frame["set"], snapshot, read_error)
            saturated += sum(1 for v in values for p in v if p in (-(1 << 19), (1 << 19) - 1))
            for m, value in enumerate(values):
                elements.append(model.pack_element(value, m, read_error, noise))
        print(f"snap cases: frame {number} slot {frame['slot']} set {frame['set']} "
              f"{count} detections{' aborted' if frame.get('aborted') else ''}"
              f"{' reset in traffic' if frame.get('reset_at') else ''}")

    if saturated == 0:
        sys.exit("snap cases: no element reaches saturation")
    with open(os.path.join(out_dir, "script.txt"), "w") as f:
        f.write("\n".join(script) + "\n")
    with open(os.path.join(out_dir, "elems.hex"), "w") as f:
        for word in elements:
            f.write(f"{word:017x}\n")
    print(f"snap cases: {len(elements) // model.ELEMS} detections, {errors} read errors, "
          f"{saturated} saturated parts")


if __name__ == "__main__":
    main()
