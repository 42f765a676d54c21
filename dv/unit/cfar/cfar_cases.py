#!/usr/bin/env python3
"""Build CFAR unit test frames and their expected lists."""

import argparse
import json
import random
import sys

import cfar_model as model

N_DOPPLER = model.N_DOPPLER
CTRL_DEFAULT = 0x1208_4110
SCALE_DEFAULT = 0x0A00


def ctrl_word(os_mode=0, guard_range=1, guard_doppler=1, train_range=4,
              train_doppler=8, rank=18):
    return (os_mode | guard_range << 4 | guard_doppler << 8
            | train_range << 12 | train_doppler << 16 | rank << 24)


def noise_grid(rng, n_range, level):
    """Noise floor of encoded powers around a level."""
    return [[model.encode(int(rng.expovariate(1.0) * level) + 1)
             for _ in range(N_DOPPLER)] for _ in range(n_range)]


def put(grid, row, col, power):
    grid[row][col % N_DOPPLER] = model.encode(power)


def add_targets(rng, grid, count, level):
    n_range = len(grid)
    for _ in range(count):
        row = rng.randrange(n_range)
        col = rng.randrange(N_DOPPLER)
        peak = int(level * 10 ** rng.uniform(0.5, 4.0))
        for di in (-1, 0, 1):
            for dj in (-1, 0, 1):
                r = row + di
                if 0 <= r < n_range:
                    spread = peak >> (4 * (abs(di) + abs(dj)))
                    old = model.decode(grid[r][(col + dj) % N_DOPPLER])
                    put(grid, r, col + dj, max(old, spread))


def contains(found, row, col):
    return any(d[0] == row and d[1] == col for d in found)


def require(condition, message):
    if not condition:
        raise SystemExit("case construction failed: " + message)


# Scenarios

def strong_target(rng, spec):
    grid = noise_grid(rng, 16, 1000)
    put(grid, 8, 40, 1 << 30)
    put(grid, 8, 43, 40000)
    put(grid, 3, 90, 40000)
    frame = dict(n_range=16, ctrl=ctrl_word(), scale=SCALE_DEFAULT, grid=grid)
    found = model.detect(grid, 16, frame["ctrl"], frame["scale"])
    require(contains(found, 8, 40), "strong target missing")
    require(not contains(found, 8, 43), "weak cell beside the target found")
    require(contains(found, 3, 90), "weak cell alone missing")
    return [frame]


def plateaus(rng, spec):
    grid = noise_grid(rng, 12, 100)
    level = 1 << 20
    for row, col in ((5, 12), (6, 10), (6, 11), (6, 12)):
        put(grid, row, col, level)
    for row, col in ((2, 50), (2, 51), (3, 50), (3, 51)):
        put(grid, row, col, level)
    for col in (126, 127, 0, 1):
        put(grid, 9, col, level)
    grid[11][100] = 0xFFFF
    frame = dict(n_range=12, ctrl=ctrl_word(train_range=2, train_doppler=6),
                 scale=0x0200, grid=grid)
    found = model.detect(grid, 12, frame["ctrl"], frame["scale"])
    require(contains(found, 5, 12) and contains(found, 6, 10),
            "L-shaped plateau does not give two detections")
    require(contains(found, 2, 50) and not contains(found, 3, 51),
            "square plateau")
    require(contains(found, 9, 126), "wrapped plateau")
    require(any(d[:3] == (11, 100, model.SNR_MAX) for d in found),
            "SNR not clamped")
    return [frame]


def edges(rng, spec):
    n_range = 10
    grid = noise_grid(rng, n_range, 500)
    for row, col in ((0, 5), (n_range - 1, 70), (3, 127), (0, 0),
                     (n_range - 1, 127)):
        put(grid, row, col, 1 << 24)
    put(grid, 7, 127, 1 << 22)
    put(grid, 7, 0, 1 << 22)
    frames = []
    for os_mode in (0, 1):
        ctrl = ctrl_word(os_mode=os_mode, train_range=3, train_doppler=5,
                         rank=6)
        found = model.detect(grid, n_range, ctrl, 0x0400)
        for row, col in ((0, 5), (n_range - 1, 70), (3, 127),
                         (0, 0), (n_range - 1, 127), (7, 0)):
            require(contains(found, row, col), "edge target %d %d" % (row, col))
        require(not contains(found, 7, 127), "wrap tie")
        frames.append(dict(n_range=n_range, ctrl=ctrl, scale=0x0400,
                           grid=grid))
    return frames


def threshold_tie(rng, spec):
    """Cells exactly at the threshold are not detections."""
    n_range = 8
    frames = []
    for os_mode in (0, 1):
        grid = [[0] * N_DOPPLER for _ in range(n_range)]
        level = 1 << rng.randint(4, 30)
        put(grid, 4, 40, level)
        put(grid, 4, 42, level)
        put(grid, 2, 90, level)
        put(grid, 2, 92, level // 2)
        ctrl = ctrl_word(os_mode=os_mode, guard_range=1, guard_doppler=1,
                         train_range=2, train_doppler=2, rank=31)
        settings = model.Settings(ctrl, 0)
        count = len(model.training_cells(grid, n_range, 4, 40, settings))
        scale = 0x0100 if os_mode else count * 256
        found = model.detect(grid, n_range, ctrl, scale)
        require(not contains(found, 4, 40), "tie detected")
        require(contains(found, 2, 90), "cell above the threshold missing")
        frames.append(dict(n_range=n_range, ctrl=ctrl, scale=scale, grid=grid))
    return frames


def window_sizes(grid, n_range, ctrl):
    settings = model.Settings(ctrl, 0)
    return {len(model.training_cells(grid, n_range, row, col, settings))
            for row in range(n_range) for col in range(N_DOPPLER)}


def two_cells(rng, spec):
    """One training cell each side along Doppler and none along range."""
    frames = []
    for n_range, guard_range, train_range, train_doppler, os_mode, rank in (
            (2, 1, 1, 1, 0, 18), (2, 3, 8, 0, 0, 18), (4, 3, 2, 1, 1, 2),
            (2, 2, 0, 1, 1, 0)):
        level = 2 ** rng.randint(4, 20)
        grid = noise_grid(rng, n_range, level)
        add_targets(rng, grid, 2 * n_range, level)
        ctrl = ctrl_word(os_mode=os_mode, guard_range=guard_range,
                         guard_doppler=rng.randint(0, 3),
                         train_range=train_range, train_doppler=train_doppler,
                         rank=rank)
        require(window_sizes(grid, n_range, ctrl) == {2},
                "window of other than two cells")
        found = model.detect(grid, n_range, ctrl, 0x0300)
        require(len(found) > 0, "no detection")
        frames.append(dict(n_range=n_range, ctrl=ctrl, scale=0x0300,
                           grid=grid))
    return frames


def clamped(rng, spec):
    """Training fields of 0 and 9 to 15 in both modes."""
    n_range = 24
    frames = []
    for os_mode, train_range, train_doppler in (
            (0, 0, 9), (0, 15, 0), (1, 12, 0), (1, 0, 15)):
        grid = noise_grid(rng, n_range, 300)
        add_targets(rng, grid, n_range, 300)
        ctrl = ctrl_word(os_mode=os_mode, train_range=train_range,
                         train_doppler=train_doppler, rank=rng.randint(1, 31))
        used = ctrl_word(os_mode=os_mode,
                         train_range=min(max(train_range, 1), 8),
                         train_doppler=min(max(train_doppler, 1), 8),
                         rank=(ctrl >> 24) & 31)
        settings = model.Settings(ctrl, 0)
        count = len(model.training_cells(grid, n_range, n_range // 2, 0,
                                         settings))
        require(count == 2 * (settings.train_range + settings.train_doppler),
                "window size %d" % count)
        require(model.detect(grid, n_range, ctrl, 0x0600)
                == model.detect(grid, n_range, used, 0x0600),
                "clamped field differs from its value in range")
        frames.append(dict(n_range=n_range, ctrl=ctrl, scale=0x0600,
                           grid=grid))
    return frames


def random_frames(rng, spec):
    frames = []
    for _ in range(spec.get("frames", 1)):
        n_range = spec.get("n_range") or 2 * rng.randint(1, 16)
        level = 2 ** rng.randint(0, 24)
        grid = noise_grid(rng, n_range, level)
        add_targets(rng, grid, rng.randint(1, 2 * n_range), level)
        if spec.get("wide"):
            for _ in range(n_range * 8):
                grid[rng.randrange(n_range)][rng.randrange(N_DOPPLER)] = \
                    rng.randrange(1 << 16)
        os_mode = spec.get("os", rng.randint(0, 1))
        ctrl = ctrl_word(os_mode=os_mode,
                         guard_range=rng.randint(0, 3),
                         guard_doppler=rng.randint(0, 3),
                         train_range=rng.choice(spec.get("train", range(1, 9))),
                         train_doppler=rng.choice(spec.get("train", range(1, 9))),
                         rank=rng.choice(spec.get("rank", range(1, 32))))
        scale = rng.choice(spec.get("scales", (0, 0x0080, 0x0100, 0x0300,
                                               0x0A00, 0x2000,
                                               rng.getrandbits(16))))
        frames.append(dict(n_range=n_range, ctrl=ctrl, scale=scale, grid=grid))
    return frames


def overflow(rng, spec):
    """Equal peaks on a lattice, so that many detections share one SNR."""
    n_range = spec["n_range"]
    grid = [[model.encode(64) for _ in range(N_DOPPLER)]
            for _ in range(n_range)]
    for row in range(0, n_range, 2):
        for col in range(0, N_DOPPLER, 2):
            put(grid, row, col, 1 << 16)
    for _ in range(spec.get("strong", 0)):
        row = 2 * rng.randrange(n_range // 2)
        col = 2 * rng.randrange(N_DOPPLER // 2)
        put(grid, row, col, 1 << rng.randint(17, 20))
    if spec.get("last_cell"):
        put(grid, n_range - 1, N_DOPPLER - 1, 1 << 18)
    ctrl = ctrl_word(guard_range=0, guard_doppler=0, train_range=1,
                     train_doppler=1)
    frame = dict(n_range=n_range, ctrl=ctrl, scale=0x0100, grid=grid)
    found = model.detect(grid, n_range, ctrl, 0x0100)
    require(len(found) > model.LIST_MAX, "no overflow (%d)" % len(found))
    if spec.get("last_cell"):
        require(contains(found, n_range - 1, N_DOPPLER - 1), "no detection in the last cell")
    return [frame]


def tone_cell(rng, spec):
    """Overflowing lattice with the tone cell placed by the case: a detection that
    the selection drops, one that it keeps, or a cell that is no detection."""
    frame = overflow(rng, spec)[0]
    grid, n_range = frame["grid"], frame["n_range"]
    place = spec["place"]
    found = model.detect(grid, n_range, frame["ctrl"], frame["scale"])
    listed, _, drops = model.detection_list(grid, n_range, frame["ctrl"], frame["scale"])
    require(drops > 0, "tone case without overflow")
    kept = {(d[0], d[1]) for d in listed}
    if place == "dropped":
        cells = [(d[0], d[1]) for d in found if (d[0], d[1]) not in kept]
    elif place == "kept":
        cells = sorted(kept)
    else:
        cells = [(r, c) for r in range(1, n_range, 2) for c in range(1, N_DOPPLER, 2)
                 if not contains(found, r, c)]
    require(cells, "no cell for the tone placed " + place)
    frame["check"] = cells[rng.randrange(len(cells))]
    return [frame]


def tone_small(rng, spec):
    """Tone at a detection of a frame that does not overflow."""
    n_range = spec.get("n_range", 16)
    grid = noise_grid(rng, n_range, 1000)
    add_targets(rng, grid, n_range // 2, 1000)
    row, col = rng.randrange(n_range), rng.randrange(N_DOPPLER)
    put(grid, row, col, 1 << 28)
    frame = dict(n_range=n_range, ctrl=CTRL_DEFAULT, scale=SCALE_DEFAULT, grid=grid)
    found = model.detect(grid, n_range, CTRL_DEFAULT, SCALE_DEFAULT)
    require(contains(found, row, col), "tone cell not detected")
    frame["check"] = (row, col)
    return [frame]


def aborted(rng, spec):
    frame = random_frames(rng, {"frames": 1})[0]
    frame["aborted"] = 1
    return [frame]


def flat(rng, spec):
    """Equal entries everywhere, so that no cell passes the threshold."""
    n_range = spec.get("n_range", 6)
    level = model.encode(1 << rng.randint(4, 30))
    grid = [[level] * N_DOPPLER for _ in range(n_range)]
    frame = dict(n_range=n_range, ctrl=CTRL_DEFAULT, scale=SCALE_DEFAULT, grid=grid)
    require(not model.detect(grid, n_range, CTRL_DEFAULT, SCALE_DEFAULT), "flat map detects")
    return [frame]


SCENARIOS = {
    "strong_target": strong_target,
    "plateaus": plateaus,
    "edges": edges,
    "threshold_tie": threshold_tie,
    "two_cells": two_cells,
    "clamped": clamped,
    "random": random_frames,
    "overflow": overflow,
    "aborted": aborted,
    "flat": flat,
    "tone_cell": tone_cell,
    "tone_small": tone_small,
}

# Velocity pass settings of a case: feature, the unit's no_map, link timing and
# the pass in which a reset comes (0 none, 1 requests, 2 dilation cells, 3 the
# wait for dilate_done)
VEL_KEYS = (("vel", 0), ("no_map", 0), ("vel_ready", 70), ("res_delay", 8),
            ("dilate_delay", 6), ("vel_reset", 0))

# Self-test settings of a case: the tone added to a stream frame, a generated
# frame, and the tone cell when the scenario does not place it
TONE_KEYS = (("tone_add", 0), ("generated", 0))


def write_frames(frames, out):
    out.write("%d\n" % len(frames))
    for index, frame in enumerate(frames):
        n_range = frame["n_range"]
        is_aborted = frame.get("aborted", 0)
        found, total, drops = model.detection_list(
            frame["grid"], n_range, frame["ctrl"], frame["scale"], is_aborted)
        vel = frame["vel"]
        generated = frame["generated"]
        tone = frame["tone_add"] or generated
        check = frame.get("check", (0, 0))
        dropped = model.tone_dropped(frame["grid"], n_range, frame["ctrl"], frame["scale"],
                                     is_aborted, tone, check)
        passes = model.velocity_passes(vel, is_aborted)
        no_map = model.end_no_map(vel, is_aborted, frame["no_map"])
        cells = model.scan_cells(frame["grid"], n_range)
        if frame["vel_reset"]:
            require(passes, "reset in a velocity pass of a frame without the passes")
            require(frame["vel_reset"] != 1 or found, "reset among the requests of an empty list")
        out.write("frame %d %08x %04x %d %d %d %d %d %d" % (
            n_range, frame["ctrl"], frame["scale"], is_aborted,
            frame["ready"], frame["reset_at"], len(found), total, drops))
        out.write(" %d %d %d %d %d %d %d %d %d" % (
            vel, frame["no_map"], passes, no_map, len(cells), frame["vel_ready"],
            frame["res_delay"], frame["dilate_delay"], frame["vel_reset"]))
        out.write(" %d %d %d %d %d\n" % (
            frame["tone_add"], generated, check[0], check[1], dropped))
        for row in frame["grid"]:
            out.write(" ".join("%04x" % v for v in row) + "\n")
        for det, entry in zip(found, model.own_entries(frame["grid"], found)):
            out.write("%d %d %d %04x %04x\n" % (det + (entry,)))
        print("cfar_cases: frame %d: %s N_r %d ctrl %08x scale %04x -> %d listed,"
              " total %d, drops %d%s" % (index, frame["name"], n_range,
                                         frame["ctrl"], frame["scale"],
                                         len(found), total, drops,
                                         ", velocity passes" if passes else ""))
        if tone:
            print("cfar_cases: frame %d: tone on%s at (%d, %d), tone_dropped %d" % (
                index, ", generated" if generated else "", check[0], check[1], dropped))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", help="case list (JSON)")
    parser.add_argument("output", help="frame file for the testbench")
    args = parser.parse_args()

    with open(args.cases) as handle:
        specs = json.load(handle)

    frames = []
    for spec in specs:
        rng = random.Random(spec["seed"])
        built = SCENARIOS[spec["scenario"]](rng, spec)
        for frame in built:
            frame["name"] = spec["scenario"]
            frame["ready"] = spec.get("ready", 70)
            frame["reset_at"] = spec.get("reset_at", 0)
            for key, default in VEL_KEYS + TONE_KEYS:
                frame[key] = spec.get(key, default)
            if "check" in spec:
                frame["check"] = tuple(spec["check"])
        frames.extend(built)

    with open(args.output, "w") as out:
        write_frames(frames, out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
