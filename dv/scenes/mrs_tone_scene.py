#!/usr/bin/env python3
"""Injected-tone scenes for the Motueka-RSP testbench"""

import argparse
import copy
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mrs_dml_tables  # noqa: E402
import mrs_scene  # noqa: E402

N_CH = 192
N_AZ = 64
TBL_TONE_WEIGHT = 10

TONE_OFFSETS = {
    "tone_ctrl": 0x184, "tone_alpha": 0x188, "tone_beta": 0x18C, "tone_seed": 0x190,
    "check_cell": 0x194, "check_angle": 0x198, "sig_ctrl": 0x19C, "sig_rc_expect": 0x1A0,
    "sig_dc_expect": 0x1A4, "sig_rec_expect": 0x1A8,
}

# Steering indices per beamwidth of the 64-element row, u = (s - 127.5) / 144
STEPS_PER_BEAMWIDTH = 144 * 2 / 64


def number(value):
    return mrs_scene.number(value)


# Tone settings of a configuration

def alpha_word(range_bin):
    return int(np.floor(2**24 * float(range_bin) / 256 + 0.5)) & 0xFFFFFF


def beta_word(doppler, wraps, slots):
    """Turns per chirp of Doppler bin doppler plus wraps times 128, for slots chirps per loop"""
    return int(np.floor(2**24 * (float(doppler) + 128 * wraps) / (128 * slots) + 0.5)) % 2**24


def pair_azimuths(spec):
    """Steering indices of a target or of the two targets of a pair"""
    az = float(spec.get("az", 127.5))
    if "separation" not in spec:
        return [az]
    half = float(spec["separation"]) * STEPS_PER_BEAMWIDTH / 2
    return [az - half, az + half]


def expected_az(set_spec):
    """az_index that the check expects: the target, or the lower one of a pair"""
    target = set_spec["target"]
    if "check_az" in target:
        return number(target["check_az"])
    return int(np.clip(np.floor(min(pair_azimuths(target)) + 0.5), 0, 255))


def tone_registers(cfg, tone, set_spec):
    """TONE_*, CHECK_*, SIG_* words of a configuration from its tone section"""
    ddm = bool(cfg["mimo_mode"] & 1)
    wraps = number(tone.get("q" if ddm else "k", 0))
    doppler = float(tone.get("doppler", 0))
    range_bin = float(tone.get("range", 4))
    words = {
        "tone_ctrl": (number(tone.get("add", 0)) & 1) | ((number(tone.get("noise", 0)) & 0x1F) << 8),
        "tone_alpha": alpha_word(range_bin),
        "tone_beta": beta_word(doppler, wraps, cfg["n_tx"]),
        "tone_seed": number(tone.get("seed", 0)) & 0xFFFFFFFF,
        "sig_ctrl": number(tone.get("sig", 0)) & 7,
        "sig_rc_expect": 0, "sig_dc_expect": 0, "sig_rec_expect": 0,
    }
    az = expected_az(set_spec) if set_spec and "target" in set_spec else 0
    check_k = 0 if ddm else wraps
    words["check_cell"] = (int(np.floor(range_bin + 0.5)) & 0xFF) | \
        ((int(np.floor(doppler + 0.5)) % 128) << 8) | ((check_k & 0x1F) << 16) | \
        ((number(tone.get("check", 1)) & 1) << 31)
    words["check_angle"] = (number(tone.get("az", az)) & 0xFF) | \
        ((number(tone.get("tol", 2)) & 0xFF) << 8) | ((number(tone.get("snr", 32)) & 0x1FF) << 16)
    for key in TONE_OFFSETS:
        if key in tone:
            words[key] = number(tone[key])
    return words


# Weights

def calibration_values(words):
    values = []
    for word in words:
        i = word & 0xFFFF
        q = (word >> 16) & 0xFFFF
        i = i - 65536 if i & 0x8000 else i
        q = q - 65536 if q & 0x8000 else q
        values.append(complex(i, q) / 16384)
    return np.array(values)


def window_gain(words, length):
    """Coherent over noise gain of a window table over its first length words"""
    w = np.array(words[:length], float) / 65536
    return np.sum(w) ** 2 / np.sum(w ** 2)


def noise_power(bits):
    """Complex noise power of components uniform over 2^bits values"""
    return 2 * (4.0 ** bits - 1) / 12


def tone_level(set_spec, tables, calibration, channels):
    """Amplitude G of the calibrated snapshot in sample LSB. snr_db gives the
    per-channel SNR of the snapshot for the noise of the given bits"""
    tone = set_spec["tone"]
    if "amp" in tone:
        return float(tone["amp"])
    n_samp = number(set_spec.get("n_samp", 256))
    n_loop = number(set_spec.get("n_loop", 128))
    gain = window_gain(tables[0], n_samp) * window_gain(tables[1], n_loop)
    scale = np.mean(np.abs(calibration[channels]) ** 2)
    snr = 10 ** (float(tone["snr_db"]) / 10)
    return float(np.sqrt(snr * noise_power(number(tone["noise"])) * scale / gain))


def azimuth_vector(array, target):
    """Calibrated azimuth vector of the row: a target, or a coherent pair"""
    u = np.zeros(N_AZ, complex)
    phase = float(target.get("phase", 0))
    for index, az in enumerate(pair_azimuths(target)):
        turn = np.exp(1j * phase) if index else 1
        u += turn * array.steering_at((az - 127.5) / 144.0)[0]
    return u


def elevation_vector(geometry, target):
    """Calibrated vector of the column: one elevation or a coherent pair"""
    import mrs_dmle_tables
    points = target.get("el", [0.0])
    points = points if isinstance(points, list) else [points]
    phase = float(target.get("el_phase", 0))
    u = np.zeros(geometry.length, complex)
    for index, el in enumerate(points):
        turn = np.exp(1j * phase) if index else 1
        u += turn * mrs_dmle_tables.steering(geometry, float(el))[0]
    return u


def weight_words(array, geometry, column, set_spec, tables):
    """Table 10 of a set: V[v] = round(G u_v / c_v) over the mapped channels, and the
    transmit codes of a DDM frame. Returns the words, G and the largest magnitude."""
    tone = set_spec["tone"]
    target = set_spec["target"]
    calibration = calibration_values(tables[4])
    channel_map = tables[3]
    ddm = mrs_scene.is_ddm(set_spec)
    n_tx = number(set_spec.get("n_tx", 4))
    row = [(m, channel_map[m]) for m in range(N_AZ) if channel_map[m] < N_CH]
    channels = [v for _, v in row]
    level = tone_level(set_spec, tables, calibration, channels)

    # Calibrated vectors per channel, azimuth row first, then the column
    wanted = np.zeros(N_CH, complex)
    azimuth = azimuth_vector(array, target)
    for m, v in row:
        wanted[v] = azimuth[m]
    if column is not None and "el" in target:
        elevation = elevation_vector(geometry, target)
        for k, v in enumerate(column[:geometry.length]):
            wanted[v] = elevation[k]
    weights = np.where(wanted != 0, level * wanted / np.where(calibration != 0, calibration, 1), 0)

    # Code every transmitter of a DDM frame onto the sub-band chirps
    if ddm:
        n_ddm = number(set_spec.get("n_ddm", 1))
        per_tx = weights.reshape(12, 16)[:n_ddm]
        coded = np.zeros((12, 16), complex)
        for p in range(n_tx):
            codes = np.exp(2j * np.pi * p * np.arange(n_ddm) / n_tx)
            coded[p] = codes @ per_tx
        weights = coded.ravel()
    peak = float(np.max(np.abs(weights)))
    i = np.clip(np.floor(weights.real + 0.5), -32768, 32767).astype(np.int64)
    q = np.clip(np.floor(weights.imag + 0.5), -32768, 32767).astype(np.int64)
    words = [int((a & 0xFFFF) | ((b & 0xFFFF) << 16)) for a, b in zip(i, q)]
    return words, level, peak


# Noise generator and double-precision reference

def lfsr_noise(seed, beats, bits):
    """Noise components of a frame with the tone on, shape (beats, 4)"""
    s = seed & 0xFFFFFFFF
    out = np.zeros((beats, 4), np.int64)
    if bits == 0:
        return out
    mask = (1 << bits) - 1
    half = 1 << (bits - 1)
    for beat in range(beats):
        for j in range(4):
            word = 0
            for i in range(16):
                bit = ((s >> 31) ^ (s >> 21) ^ (s >> 1) ^ s) & 1
                s = ((s << 1) | bit) & 0xFFFFFFFF
                word |= bit << i
            value = word & mask
            out[beat, j] = value - 2 * half if value & half else value
    return out


def generated_samples(cfg, regs, weights):
    """Samples of a generated frame in double precision, shape (loops, slots, rx, samples).
    The tone is rounded as the generator rounds it, to within one LSB."""
    n_tx, n_loop, n_samp = cfg["n_tx"], cfg["n_loop"], cfg["n_samp"]
    n = np.arange(n_samp)
    loops = np.arange(n_loop)[:, None]
    slots = np.arange(n_tx)[None, :]
    chirp = loops * n_tx + slots
    theta = (regs["tone_alpha"] * n[None, None, :] + regs["tone_beta"] * chirp[:, :, None]) % 2**24
    turn = np.exp(2j * np.pi * theta / 2**24)
    v = (calibration_values(weights) * 16384).reshape(12, 16)[:n_tx]
    tone = v[None, :, :, None] * turn[:, :, None, :]
    tone = np.floor(tone.real + 0.5) + 1j * np.floor(tone.imag + 0.5)
    bits = (regs["tone_ctrl"] >> 8) & 0x1F
    beats = n_loop * n_tx * 16 * (n_samp // 2)
    noise = lfsr_noise(regs["tone_seed"], beats, bits).reshape(n_loop, n_tx, 16, n_samp // 2, 4)
    noise_i = noise[..., [0, 2]].reshape(n_loop, n_tx, 16, n_samp)
    noise_q = noise[..., [1, 3]].reshape(n_loop, n_tx, 16, n_samp)
    re = np.clip(tone.real + noise_i, -32768, 32767)
    im = np.clip(tone.imag + noise_q, -32768, 32767)
    return re + 1j * im


def reference_row(array, cfg, regs, tables, samples, range_bin, doppler):
    """Calibrated azimuth row of the tone cell after a double-precision chain"""
    n_tx, n_loop, n_samp = cfg["n_tx"], cfg["n_loop"], cfg["n_samp"]
    w_r = np.array(tables[0][:n_samp], float) / 65536
    w_d = np.array(tables[1][:n_loop], float) / 65536
    line = samples - samples.mean(axis=3, keepdims=True)
    spectrum = np.einsum("ltxn,n->ltx", line * w_r,
                         np.exp(-2j * np.pi * range_bin * np.arange(n_samp) / 256))
    cell = np.einsum("ltx,l->tx", spectrum, w_d * np.exp(-2j * np.pi * doppler * np.arange(n_loop) / 128))
    d_s = doppler if doppler < 64 else doppler - 128
    phi = np.array(tables[2][:n_tx], float) / 2**24
    cell = cell * np.exp(-2j * np.pi * d_s * phi)[:, None]
    channels = np.zeros(N_CH, complex)
    channels[:16 * n_tx] = cell.ravel()
    calibration = calibration_values(tables[4])
    row = np.zeros(N_AZ, complex)
    for m in range(N_AZ):
        v = tables[3][m]
        if v < 16 * n_tx:
            row[m] = channels[v] * calibration[v]
    noise_row = np.sum(w_r ** 2) * np.sum(w_d ** 2) * noise_power((regs["tone_ctrl"] >> 8) & 0x1F)
    used = [tables[3][m] for m in range(N_AZ) if tables[3][m] < 16 * n_tx]
    return row, noise_row * np.mean(np.abs(calibration[used]) ** 2)


def reference_dml(array, row, noise):
    """Double-precision DML1 argmax and two-target decision with the default thresholds"""
    steering = array.steering()
    power = np.abs(np.conj(steering) @ row) ** 2 / N_AZ
    energy = np.sum(np.abs(row) ** 2)
    best = int(np.argmax(power))
    p1 = power[best]
    if 0 < best < 255:
        pa, pc = power[best - 1], power[best + 1]
        curve = 2 * p1 - pa - pc
        p1 = p1 + (pc - pa) ** 2 / (8 * curve) if curve > 0 else p1
    residual = energy - p1
    wanted = 0 < best < 255 and residual > 0.02 * energy and residual > 1.5 * 63 * noise
    a, c, cost, _ = mrs_dml_tables.dml2_reference(row[None, :], steering)[0]
    two = bool(wanted and residual > 4.0 * (energy - cost / N_AZ))
    return best, two, a, c


# Preloaded range cube

def weaken_cell(out_dir, cfg, spec):
    """Scale the Doppler component of one grid cell of range_cube.bin to a given
    amplitude per channel, so that its detection has the lowest SNR of the frame.
    The other grid cells sit at even Doppler offsets of a rectangular window over
    128 loops, so they do not leak into it."""
    path = os.path.join(out_dir, "range_cube.bin")
    cube = np.fromfile(path, np.uint32).reshape(128, 12, 128, 16, 2)
    r, d = number(spec["range"]), number(spec["doppler"])
    n_tx, n_loop = cfg["n_tx"], cfg["n_loop"]
    words = cube[r // 2, :n_tx, :n_loop, :, r % 2].astype(np.int64)
    i = (words & 0xFFFF).astype(np.int16).astype(float)
    q = ((words >> 16) & 0xFFFF).astype(np.int16).astype(float)
    values = i + 1j * q
    carrier = np.exp(2j * np.pi * d * np.arange(n_loop) / 128)
    component = np.einsum("tlx,l->tx", values, np.conj(carrier)) / n_loop
    scale = float(spec["amp"]) / np.mean(np.abs(component))
    values += (scale - 1) * component[:, None, :] * carrier[None, :, None]
    cube[r // 2, :n_tx, :n_loop, :, r % 2] = mrs_scene.pack_words(values)
    cube.tofile(path)
    print("scene: grid cell at range %d Doppler %d scaled by %.2f" % (r, d, scale))


# Scene

def split_case(case):
    """Case for the stream generator and the plan of stream and generated frames"""
    stream = copy.deepcopy(case)
    stream["frames"] = []
    plan = []
    for frame in case["frames"]:
        config = number(frame.get("config", 0))
        if frame.get("generated"):
            for seed in frame.get("seeds", [None]):
                plan.append(("generated", config, seed))
        else:
            plan.append(("stream", len(stream["frames"]), config))
            stream["frames"].append(frame)

    # Keep one tiny silent frame when every frame is generated, on a configuration of its own
    if not stream["frames"]:
        spare = {key: value for key, value in stream["configs"][0].items() if key != "tone"}
        spare.update({"n_loop": 1, "n_samp": 2, "n_range": 2})
        stream["configs"].append(spare)
        stream["frames"].append({"config": len(stream["configs"]) - 1, "silent": True})
    return stream, plan


def read_configs(out_dir):
    blocks = []
    with open(os.path.join(out_dir, "config.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "config":
                blocks.append([])
            else:
                blocks[-1].append((int(fields[0], 16), int(fields[1], 16)))
    return blocks


def velocity_truth(out_dir):
    truth = {}
    path = os.path.join(out_dir, "velocity.txt")
    if not os.path.exists(path):
        return truth
    frame = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "frame":
                frame = int(fields[1])
                truth[frame] = []
            else:
                truth[frame].append((float(fields[1]), float(fields[2])))
    return truth


def check_clear(case, out_dir, tone_cells, clear=3.0):
    """Stop when a scene target comes within clear bins of a tone cell in both range
    and Doppler in any frame"""
    for frame, targets in velocity_truth(out_dir).items():
        for range_bin, doppler_full in targets:
            folded = (doppler_full + 64) % 128 - 64
            for cell_range, cell_doppler in tone_cells:
                near_doppler = abs((folded - cell_doppler + 64) % 128 - 64) < clear
                if abs(range_bin - cell_range) < clear and near_doppler:
                    raise ValueError("target at range %.1f Doppler %.1f of frame %d within %g bins "
                                     "of the tone cell" % (range_bin, folded, frame, clear))
    for frame in case["frames"]:
        for target in frame.get("targets", []):
            for cell_range, cell_doppler in tone_cells:
                near_doppler = abs((float(target.get("doppler", 0)) - cell_doppler + 64) % 128 - 64)
                if abs(float(target["range"]) - cell_range) < clear and near_doppler < clear:
                    raise ValueError("target %s within %g bins of the tone cell" % (target, clear))


def generate(case, out_dir):
    stream, plan = split_case(case)
    mrs_scene.generate(stream, out_dir)
    array, geometry, column = mrs_scene.case_array(case)

    # Configurations and table sets as the stream generator built them
    configs = []
    for spec in case["configs"]:
        merged = dict(mrs_dml_tables.defaults())
        if mrs_scene.is_ddm(spec):
            merged["dml_tau_noise"] = mrs_scene.DDM_TAU_NOISE
        merged.update(spec)
        configs.append(mrs_scene.config_words(merged))
    set_specs = case.get("table_sets", [{}])
    if "weak_cell" in case:
        weaken_cell(out_dir, configs[0], case["weak_cell"])
    set_tables = [mrs_scene.small_tables(array, spec) for spec in set_specs]

    # Weights of every set, zero where a set has no tone
    weights = []
    for index, spec in enumerate(set_specs):
        if "tone" in spec:
            words, level, peak = weight_words(array, geometry, column, spec, set_tables[index])
            print("scene: set %d tone amplitude G %.1f, largest weight %.0f" % (index, level, peak))
            if peak > 30000:
                raise ValueError("set %d: weights of %.0f leave no room below full scale" % (index, peak))
        else:
            words = [0] * N_CH
        weights.append(words)
    with open(os.path.join(out_dir, "tables.txt")) as handle:
        lines = handle.read().split("\n")
    out = []
    set_index = -1
    for line in lines:
        if line.startswith("set ") or line == "large":
            if set_index >= 0:
                mrs_scene.write_words(_Collector(out), TBL_TONE_WEIGHT, weights[set_index])
            set_index = int(line.split()[1]) if line.startswith("set ") else -1
        out.append(line)
    with open(os.path.join(out_dir, "tables.txt"), "w") as handle:
        handle.write("\n".join(out))

    # Tone registers of every configuration, zero where a configuration has no tone
    blocks = read_configs(out_dir)
    registers = []
    tone_cells = []
    for index, spec in enumerate(case["configs"]):
        tone = spec.get("tone")
        if tone is None:
            registers.append({key: 0 for key in TONE_OFFSETS})
            continue
        set_index = number(tone.get("tables", spec.get("table_set", 0)))
        regs = tone_registers(configs[index], tone, set_specs[set_index])
        registers.append(regs)
        if number(tone.get("add", 0)):
            tone_cells.append((float(tone.get("range", 4)), float(tone.get("doppler", 0))))
    check_clear(case, out_dir, tone_cells)
    with open(os.path.join(out_dir, "config.txt"), "w") as handle:
        for index, block in enumerate(blocks):
            handle.write("config %d\n" % index)
            for offset, value in block:
                handle.write("%03x %08x\n" % (offset, value))
            if index < len(registers):
                for key, offset in TONE_OFFSETS.items():
                    handle.write("%03x %08x\n" % (offset, registers[index][key] & 0xFFFFFFFF))

    # Plan, cells and the double-precision reference of generated frames
    with open(os.path.join(out_dir, "tone.txt"), "w") as handle:
        for index, spec in enumerate(case["configs"]):
            tone = spec.get("tone")
            if tone is None:
                continue
            set_index = number(tone.get("tables", spec.get("table_set", 0)))
            target = set_specs[set_index].get("target", {})
            azimuths = pair_azimuths(target) if target else [0.0]
            elevations = target.get("el", 0.0)
            handle.write("config %d tables %d range %d doppler %d k %d az %.3f pair %d elpair %d\n" % (
                index, set_index, registers[index]["check_cell"] & 0xFF,
                (registers[index]["check_cell"] >> 8) & 0x7F,
                number(tone.get("q" if mrs_scene.is_ddm(configs[index]) else "k", 0)),
                float(target.get("az", 0.0)), len(azimuths) == 2,
                isinstance(elevations, list) and len(elevations) == 2))
        for step in plan:
            if step[0] == "stream":
                handle.write("plan stream %d %d\n" % (step[1], step[2]))
            else:
                seed = registers[step[1]]["tone_seed"] if step[2] is None else number(step[2])
                handle.write("plan generated %d %08x\n" % (step[1], seed))
        references = 0
        for step in plan:
            if step[0] != "generated" or not case["configs"][step[1]].get("tone", {}).get("reference"):
                continue
            index = step[1]
            regs = dict(registers[index])
            if step[2] is not None:
                regs["tone_seed"] = number(step[2]) & 0xFFFFFFFF
            tone = case["configs"][index]["tone"]
            set_index = number(tone.get("tables", case["configs"][index].get("table_set", 0)))
            samples = generated_samples(configs[index], regs, weights[set_index])
            row, noise = reference_row(array, configs[index], regs, set_tables[set_index], samples,
                                       regs["check_cell"] & 0xFF, (regs["check_cell"] >> 8) & 0x7F)
            best, two, a, c = reference_dml(array, row, noise)
            handle.write("reference %d %08x %d %d %d %d\n" % (index, regs["tone_seed"], best, two, a, c))
            references += 1
        if references:
            print("scene: double-precision DML of %d generated frames" % references)
    generated = sum(1 for step in plan if step[0] == "generated")
    print("scene: %d steps, %d generated frames" % (len(plan), generated))


class _Collector:
    """File-like sink that appends the lines of mrs_scene.write_words to a list"""

    def __init__(self, lines):
        self.lines = lines

    def write(self, text):
        self.lines.extend(text.rstrip("\n").split("\n"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("out", help="output folder")
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    generate(case, args.out)


if __name__ == "__main__":
    main()
