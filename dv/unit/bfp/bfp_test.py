#!/usr/bin/env python3
"""BFP encoder and decoder unit test: stimulus generation and result checking."""

import argparse
import ctypes
import json
import sys

import numpy as np

N_RX = 16
COMPONENTS = 2 * N_RX
BLOCK_WORDS = 8
EXP_MAX = 9
SCALES = (EXP_MAX + 1) * 8
TAG_MASK = (1 << 10) - 1

# Unit numbers of the testbench: encoders by their lane count, then the decoder
ENC_UNITS = {1: 0, 2: 1, 4: 2, 8: 3, 16: 4}
DEC_UNIT = 5
UNIT_LANES = {unit: lanes for lanes, unit in ENC_UNITS.items()}

# Cycles from the edge that takes a block's last beat to the edge that takes
# the result, with no gaps and no stalls. The encoder adds its beat count.
ENC_LATENCY_OVER_BEATS = 7
DEC_LATENCY = 2

INT16_MIN = -32768
INT16_MAX = 32767


def step_of(scale):
    """Sixteen times the step of scale index 8 e + f."""
    exp, frac = divmod(scale, 8)
    return (8 + frac) << exp


def bound_high(scale):
    """Upper bound of 16 c at a scale, exclusive."""
    return 127 * step_of(scale)


def bound_low(scale):
    """Upper bound of -16 c at a scale, inclusive."""
    return 129 * step_of(scale)


# Block makers. Each returns a list of 32 components, I and Q of receiver 0 first.

def filler(rng, limit):
    """Components strictly inside -limit..limit."""
    limit = max(int(limit), 0)
    return list(rng.integers(-limit, limit + 1, COMPONENTS))


def place(rng, values, fill_limit):
    """A block holding the given values at random places, the rest smaller."""
    block = filler(rng, fill_limit)
    places = rng.permutation(COMPONENTS)[: len(values)]
    for where, value in zip(places, values):
        block[where] = value
    return block


def in_range(value):
    return INT16_MIN <= value <= INT16_MAX


def bound_blocks(rng):
    """Components just below and at every bound, on both sides."""
    blocks = []
    for scale in range(SCALES):
        high_below = -(-bound_high(scale) // 16) - 1
        low_inside = -(bound_low(scale) // 16)
        for value in (high_below, high_below + 1, low_inside, low_inside - 1):
            if in_range(value):
                blocks.append(place(rng, [value], abs(value) // 2))
        if in_range(high_below + 1):
            blocks.append(place(rng, [high_below, low_inside], abs(low_inside) // 3))
    return blocks


def tie_blocks(rng, count):
    """Blocks held at one scale by their peak, with components at rounding ties."""
    blocks = []
    for scale in range(SCALES):
        step = step_of(scale)
        peak = (60 * step) // 16
        if peak > INT16_MAX:
            continue
        ties = []
        for mant in range(-60, 61):
            value = (2 * mant - 1) * step
            if value % 32 == 0:
                ties.append(value // 32)
        if not ties:
            continue
        for _ in range(count):
            chosen = list(rng.choice(ties, min(len(ties), COMPONENTS - 1)))
            sign = 1 if rng.integers(2) else -1
            blocks.append(place(rng, [sign * peak] + chosen, peak // 2))
    return blocks


def extreme_blocks(rng):
    blocks = [
        [0] * COMPONENTS,
        [INT16_MIN] * COMPONENTS,
        [INT16_MAX] * COMPONENTS,
        [INT16_MIN, INT16_MAX] * N_RX,
        [-1] * COMPONENTS,
        [1] * COMPONENTS,
        [0] * (COMPONENTS - 1) + [1],
        [0] * (COMPONENTS - 1) + [-1],
    ]
    blocks.append(place(rng, [INT16_MIN], 100))
    blocks.append(place(rng, [INT16_MIN], 32000))
    blocks.append(place(rng, [INT16_MAX], 30000))
    blocks.append(place(rng, [INT16_MIN, INT16_MAX], 0))
    return blocks


def step_blocks(rng):
    """Blocks whose largest component sits just above 32 or just below 64 steps."""
    blocks = []
    for scale in range(SCALES):
        step = step_of(scale)
        above = (32 * step) // 16 + 1
        below = -(-(64 * step) // 16) - 1
        for value in (above, below):
            for sign in (1, -1):
                if in_range(sign * value):
                    blocks.append(place(rng, [sign * value], value))
    return blocks


def scale_blocks(rng, count):
    """Random blocks whose peak falls between the bounds of a scale and the one below."""
    blocks = []
    for scale in range(SCALES):
        top = -(-bound_high(scale) // 16) - 1
        bottom = 0 if scale == 0 else -(-bound_high(scale - 1) // 16)
        top = min(top, INT16_MAX)
        if bottom > top:
            continue
        for _ in range(count):
            peak = int(rng.integers(bottom, top + 1))
            sign = 1 if rng.integers(2) else -1
            blocks.append(place(rng, [sign * peak], peak))
    return blocks


def random_blocks(rng, count):
    """Blocks of random size, from a few steps of one to full scale."""
    blocks = []
    for _ in range(count):
        limit = int(2 ** rng.uniform(0, 15.01))
        block = filler(rng, min(limit, INT16_MAX))
        blocks.append([max(INT16_MIN, min(INT16_MAX, v)) for v in block])
    return blocks


def format_blocks(rng, count):
    """Coded blocks of every exponent and fraction, some with reserved bits set."""
    blocks = []
    for _ in range(count):
        for exp in range(16):
            for frac in range(8):
                mants = list(rng.integers(-64, 64, COMPONENTS))
                mants[int(rng.integers(COMPONENTS))] = 63
                mants[int(rng.integers(COMPONENTS))] = -64
                reserved = int(rng.integers(1 << 25)) if rng.integers(2) else 0
                blocks.append(pack_block(exp, frac, reserved, mants))
    return blocks


def pack_block(exp, frac, reserved, mants):
    value = exp | (frac << 4) | (reserved << 7)
    for index, mant in enumerate(mants):
        value |= (int(mant) & 0x7F) << (32 + 7 * index)
    return value


def enc_blocks(rng, cases):
    makers = {
        "random": lambda n: random_blocks(rng, n),
        "bounds": lambda n: [b for _ in range(n) for b in bound_blocks(rng)],
        "ties": lambda n: tie_blocks(rng, n),
        "extremes": lambda n: [b for _ in range(n) for b in extreme_blocks(rng)],
        "steps": lambda n: [b for _ in range(n) for b in step_blocks(rng)],
        "scales": lambda n: scale_blocks(rng, n),
    }
    blocks = []
    for name, count in cases.items():
        blocks += makers[name](count)
    return blocks


def dec_blocks(rng, cases):
    blocks = []
    for name, count in cases.items():
        if name == "formats":
            blocks += format_blocks(rng, count)
        elif name == "zero":
            blocks += [0] * count
        else:
            raise ValueError(f"unknown decoder case {name}")
    return blocks


def with_resets(rng, blocks, resets, beats):
    """Records of a stream, with resets part-way through chosen blocks."""
    records = [("B", block) for block in blocks]
    if resets:
        picks = sorted(rng.choice(np.arange(2, len(records)), resets, replace=False), reverse=True)
        for pick in picks:
            records.insert(int(pick), ("R", int(rng.integers(beats))))
    return records


def generate(case_path, stim_path):
    with open(case_path) as handle:
        cases = json.load(handle)
    lines = []
    for scenario in cases["scenarios"]:
        rng = np.random.default_rng(scenario["seed"])
        gap = scenario.get("gap_pct", 0)
        stall = scenario.get("stall_pct", 0)
        if scenario["unit"] == "enc":
            blocks = enc_blocks(rng, scenario["cases"])
            for lanes in scenario["lanes"]:
                records = with_resets(rng, blocks, scenario.get("resets", 0), N_RX // lanes)
                lines.append(f"S {ENC_UNITS[lanes]} {gap} {stall} {scenario['name']}")
                tag = 0
                for kind, item in records:
                    if kind == "R":
                        lines.append(f"R {item}")
                        continue
                    lines.append(f"B {tag} " + " ".join(str(int(v)) for v in item))
                    tag = (tag + 1) & TAG_MASK
                lines.append("F")
        else:
            blocks = dec_blocks(rng, scenario["cases"])
            records = with_resets(rng, blocks, scenario.get("resets", 0), 1)
            lines.append(f"S {DEC_UNIT} {gap} {stall} {scenario['name']}")
            tag = 0
            for kind, item in records:
                if kind == "R":
                    lines.append("R 0")
                    continue
                lines.append(f"D {tag} {item:064x}")
                tag = (tag + 1) & TAG_MASK
            lines.append("F")
    with open(stim_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def parse_stimulus(path):
    """Scenarios, each a list of segments split at resets, of complete blocks."""
    scenarios = []
    partial = False
    with open(path) as handle:
        for row in handle:
            fields = row.split()
            if fields[0] == "S":
                scenarios.append(dict(unit=int(fields[1]), gap=int(fields[2]), stall=int(fields[3]),
                                      name=fields[4], segments=[[]]))
            elif fields[0] == "R":
                partial = True
            elif fields[0] in ("B", "D"):
                if partial:
                    scenarios[-1]["segments"].append([])
                    partial = False
                    continue
                tag = int(fields[1])
                if fields[0] == "B":
                    item = [int(v) for v in fields[2:]]
                else:
                    item = int(fields[2], 16)
                scenarios[-1]["segments"][-1].append((tag, item))
    return scenarios


def parse_dump(path):
    scenarios = []
    finished = False
    with open(path) as handle:
        for row in handle:
            fields = row.split()
            if not fields:
                continue
            if fields[0] == "S":
                scenarios.append(dict(segments=[dict(accepts=[], outputs=[])]))
            elif fields[0] == "R":
                scenarios[-1]["segments"].append(dict(accepts=[], outputs=[]))
            elif fields[0] == "A":
                scenarios[-1]["segments"][-1]["accepts"].append(int(fields[1]))
            elif fields[0] == "O":
                scenarios[-1]["segments"][-1]["outputs"].append(
                    (int(fields[1]), int(fields[2]), int(fields[3], 16)))
            elif fields[0] == "X":
                scenarios[-1]["segments"][-1]["outputs"].append(
                    (int(fields[1]), int(fields[2]), (int(fields[3]), int(fields[4], 16))))
            elif fields[0] == "Q":
                finished = True
    return scenarios, finished


class Model:
    """The reference model's encoder and decoder, through ctypes."""

    def __init__(self, path):
        try:
            lib = ctypes.CDLL(path)
            self.encode_fn = lib.mrs_bfp_encode
            self.decode_fn = lib.mrs_bfp_decode
        except (OSError, AttributeError) as error:
            raise SystemExit(f"bfp check: FAIL: reference model not usable: {error}")
        int16_p = ctypes.POINTER(ctypes.c_int16)
        uint32_p = ctypes.POINTER(ctypes.c_uint32)
        self.encode_fn.argtypes = [int16_p, int16_p, uint32_p]
        self.encode_fn.restype = None
        self.decode_fn.argtypes = [uint32_p, int16_p, int16_p]
        self.decode_fn.restype = ctypes.c_int

    def encode(self, components):
        i = (ctypes.c_int16 * N_RX)(*components[0::2])
        q = (ctypes.c_int16 * N_RX)(*components[1::2])
        words = (ctypes.c_uint32 * BLOCK_WORDS)()
        self.encode_fn(i, q, words)
        return sum(int(w) << (32 * k) for k, w in enumerate(words))

    def decode(self, block):
        words = (ctypes.c_uint32 * BLOCK_WORDS)(*[(block >> (32 * k)) & 0xFFFFFFFF
                                                  for k in range(BLOCK_WORDS)])
        i = (ctypes.c_int16 * N_RX)()
        q = (ctypes.c_int16 * N_RX)()
        error = self.decode_fn(words, i, q)
        samples = 0
        for x in range(N_RX):
            samples |= (i[x] & 0xFFFF) << (32 * x)
            samples |= (q[x] & 0xFFFF) << (32 * x + 16)
        return int(error != 0), samples


class Checker:
    def __init__(self, model):
        self.model = model
        self.failures = 0
        self.blocks = 0
        self.scales_seen = {}
        self.formats_seen = set()
        self.reserved_seen = 0
        self.errors_seen = 0
        self.ties = 0
        self.tie_scales = set()

    def fail(self, text):
        self.failures += 1
        if self.failures <= 20:
            print("FAIL", text)

    def expected(self, unit, item):
        if unit == DEC_UNIT:
            return self.model.decode(item)
        return self.model.encode(item)

    def cover_encoder(self, lanes, components, block):
        exp, frac = block & 0xF, (block >> 4) & 0x7
        self.scales_seen.setdefault(lanes, set()).add(8 * exp + frac)
        step = (8 + frac) << exp
        for value in components:
            if (16 * value + step) % (2 * step) == 0:
                self.ties += 1
                self.tie_scales.add(8 * exp + frac)

    def cover_decoder(self, block, error):
        self.formats_seen.add(block & 0x7F)
        self.reserved_seen += ((block >> 7) & ((1 << 25) - 1)) != 0
        self.errors_seen += error

    def check_timing(self, name, unit, segment, outputs):
        """Fixed latency and one beat per cycle, in runs without gaps or stalls."""
        if unit == DEC_UNIT:
            latency, spacing = DEC_LATENCY, 1
        else:
            spacing = N_RX // UNIT_LANES[unit]
            latency = spacing + ENC_LATENCY_OVER_BEATS
        accepts = segment["accepts"]
        for index, (_, cycle, _) in enumerate(outputs):
            if cycle - accepts[index] != latency:
                self.fail(f"{name}: block {index} took {cycle - accepts[index]} cycles, not {latency}")
                break
        gaps = {b - a for a, b in zip(accepts, accepts[1:])}
        if gaps and gaps != {spacing}:
            self.fail(f"{name}: blocks taken {sorted(gaps)} cycles apart, not {spacing}")
        print(f"  {name}: latency {latency} cycles, a block every {spacing} cycles")

    def check_scenario(self, stim, dump):
        unit, name = stim["unit"], stim["name"]
        label = f"{name} {'decoder' if unit == DEC_UNIT else f'encoder, {UNIT_LANES[unit]} lanes'}"
        if len(dump["segments"]) != len(stim["segments"]):
            self.fail(f"{label}: {len(dump['segments'])} reset segments, stimulus has {len(stim['segments'])}")
            return
        total = 0
        for number, (sent, got) in enumerate(zip(stim["segments"], dump["segments"])):
            last = number == len(stim["segments"]) - 1
            outputs = got["outputs"]
            if len(outputs) > len(sent) or (last and len(outputs) != len(sent)):
                self.fail(f"{label}: segment {number}: {len(outputs)} results for {len(sent)} blocks")
            if len(got["accepts"]) < len(outputs):
                self.fail(f"{label}: segment {number}: more results than blocks taken")
            for position, ((tag, item), (out_tag, _, value)) in enumerate(zip(sent, outputs)):
                want = self.expected(unit, item)
                if out_tag != tag:
                    self.fail(f"{label}: block {position} of segment {number}: tag {out_tag}, expected {tag}")
                if value != want:
                    if unit == DEC_UNIT:
                        self.fail(f"{label}: block {position} ({item:064x}): got error {value[0]} "
                                  f"{value[1]:0128x}, expected error {want[0]} {want[1]:0128x}")
                    else:
                        self.fail(f"{label}: block {position} {item}: got {value:064x}, "
                                  f"expected {want:064x}")
                if unit == DEC_UNIT:
                    self.cover_decoder(item, want[0])
                else:
                    self.cover_encoder(UNIT_LANES[unit], item, want)
                total += 1
            if stim["gap"] == 0 and stim["stall"] == 0 and len(stim["segments"]) == 1:
                self.check_timing(label, unit, got, outputs)
        self.blocks += total
        resets = len(stim["segments"]) - 1
        print(f"  {label}: {total} blocks checked" + (f", {resets} resets" if resets else ""))

    def coverage(self):
        # Scales above that of a full-scale block are out of reach of 16-bit samples
        full = self.model.encode([INT16_MIN, INT16_MAX] * N_RX)
        reachable = set(range(8 * (full & 0xF) + ((full >> 4) & 0x7) + 1))
        for lanes in ENC_UNITS:
            seen = self.scales_seen.get(lanes, set())
            print(f"encoder, {lanes} lanes: {len(seen)} of the {len(reachable)} reachable scales produced")
            if seen != reachable:
                self.fail(f"encoder, {lanes} lanes: scales never produced: {sorted(reachable - seen)}")
        print(f"rounding ties: {self.ties} components at {len(self.tie_scales)} scales")
        if self.ties == 0:
            self.fail("no rounding tie was encoded")
        print(f"decoder: {len(self.formats_seen)} of 128 exponent and fraction pairs, "
              f"{self.reserved_seen} blocks with reserved bits, {self.errors_seen} format errors")
        if len(self.formats_seen) != 128 or self.reserved_seen == 0 or self.errors_seen == 0:
            self.fail("decoder cases do not cover every exponent, fraction and reserved bits")


def check(stim_path, dump_path, library):
    model = Model(library)
    checker = Checker(model)
    stim = parse_stimulus(stim_path)
    dump, finished = parse_dump(dump_path)
    if not finished:
        checker.fail("testbench did not finish")
    if len(dump) != len(stim):
        checker.fail(f"{len(dump)} scenarios in the dump, {len(stim)} in the stimulus")
    for scenario, result in zip(stim, dump):
        checker.check_scenario(scenario, result)
    checker.coverage()
    if checker.failures or checker.blocks == 0:
        print(f"bfp check: {checker.failures} failures in {checker.blocks} blocks")
        return 1
    print(f"bfp check: {checker.blocks} blocks passed")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("cases")
    gen.add_argument("stim")
    chk = sub.add_parser("check")
    chk.add_argument("stim")
    chk.add_argument("dump")
    chk.add_argument("library")
    args = parser.parse_args()
    if args.command == "gen":
        generate(args.cases, args.stim)
        print(f"stimulus written to {args.stim}")
        return 0
    return check(args.stim, args.dump, args.library)


if __name__ == "__main__":
    sys.exit(main())
