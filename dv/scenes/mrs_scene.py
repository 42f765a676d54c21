#!/usr/bin/env python3
"""Scene generator for the Motueka-RSP testbench"""

import argparse
import json
import os
import struct
import sys

import numpy as np

N_RX = 16
N_TX_MAX = 12
N_CH = 192
N_AZ = 64
N_EL = 8
N_STEER = 256

CFG_OFFSETS = {
    "n_tx": 0x100, "n_loop": 0x104, "n_samp": 0x108, "n_range": 0x10C,
    "recip_ns": 0x110, "range_shift": 0x114, "doppler_shift": 0x118,
    "table_set": 0x11C, "cfar_ctrl": 0x120, "cfar_scale": 0x124,
    "dml_tau1": 0x128, "dml_tau_noise": 0x12C, "dml_tau2": 0x130,
    "dml_req_cap": 0x134, "intf_ctrl": 0x138, "intf_threshold": 0x13C,
    "rc_base0_lo": 0x140, "rc_base0_hi": 0x144, "rc_base1_lo": 0x148,
    "rc_base1_hi": 0x14C, "dc_base0_lo": 0x150, "dc_base0_hi": 0x154,
    "dc_base1_lo": 0x158, "dc_base1_hi": 0x15C, "cube_format": 0x160,
    "mimo_mode": 0x164, "n_ddm": 0x168, "ddm_weak": 0x16C,
    "dmle_ctrl": 0x170, "dmle_tau1": 0x174, "dmle_tau_noise": 0x178, "dmle_tau2": 0x17C,
    "vel_ctrl": 0x1C0, "vel_rho_even": 0x1C4, "vel_rho_odd": 0x1C8, "vel_mu_even": 0x1CC,
    "vel_mu_odd": 0x1D0, "vel_cand": 0x1D4, "vel_gain": 0x1D8, "vel_weak": 0x1DC,
}

DDM_KEYS = ("mimo_mode", "n_ddm", "ddm_weak")
DMLE_REGISTERS = ("dmle_ctrl", "dmle_tau1", "dmle_tau_noise", "dmle_tau2")
DMLE_KEYS = ("dmle", "dmle_len") + DMLE_REGISTERS
VEL_REGISTERS = ("vel_ctrl", "vel_rho_even", "vel_rho_odd", "vel_mu_even", "vel_mu_odd",
                 "vel_cand", "vel_gain", "vel_weak")
VEL_KEYS = ("vel", "vel_k") + VEL_REGISTERS

# DML_TAU_NOISE of a DDM frame, 16 channels in the formula of the TDM value 342
DDM_TAU_NOISE = 4104

CFG_DEFAULTS = {
    "n_tx": 4, "n_loop": 16, "n_samp": 32, "n_range": 16,
    "range_shift": 0xFE, "doppler_shift": 0x3F, "table_set": 0,
    "cfar_ctrl": 0x12084110, "cfar_scale": 0x0A00,
    "dml_req_cap": 2048, "intf_ctrl": 0, "intf_threshold": 0xFFFFFFFF,
    "rc_base0_lo": 0x10000000, "rc_base0_hi": 0, "rc_base1_lo": 0x12000000,
    "rc_base1_hi": 0, "dc_base0_lo": 0x14000000, "dc_base0_hi": 0,
    "dc_base1_lo": 0x16000000, "dc_base1_hi": 0, "cube_format": 0,
    "mimo_mode": 0, "n_ddm": 1, "ddm_weak": 0x0400,
    "dmle_ctrl": 0x0800, "dmle_tau1": 1311, "dmle_tau2": 16384,
    "vel_rho_even": 0x4000, "vel_rho_odd": 0x4000, "vel_mu_even": 0, "vel_mu_odd": 0,
    "vel_cand": 0x1000, "vel_gain": 0, "vel_weak": 0x0100,
}


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


# Array and calibration

class Array:
    """Virtual array of 12 x 16 channels with per-channel gain errors"""

    def __init__(self, seed, position_error=0.04, phase_error=0.1, gain_error=0.15):
        rng = np.random.default_rng(seed)
        self.az = np.zeros(N_CH)
        self.el = np.zeros(N_CH)
        self.phase = np.zeros(N_CH)
        for t in range(N_TX_MAX):
            for x in range(N_RX):
                v = 16 * t + x
                if t < 4:
                    self.az[v] = x + 16 * t
                else:
                    self.az[v] = x
                    self.el[v] = t - 3
        self.az[:N_AZ] += rng.normal(0, position_error, N_AZ)
        self.phase[:N_AZ] = rng.normal(0, phase_error, N_AZ)
        self.gain = (1 + rng.uniform(-gain_error, gain_error, N_CH)) * \
            np.exp(1j * rng.uniform(-np.pi, np.pi, N_CH))
        self.steer_u = (np.arange(N_STEER) - 127.5) / 144.0

        self.column = None

    def set_column(self, channels, heights, phases):
        """Stack the given channels in one vertical column for elevation DML

        The column takes the heights and phase errors of the elevation
        geometry, so the steering vectors of tables 7 and 8 fit it. Its
        channels must lie outside the azimuth row."""
        self.column = list(channels)
        for k, v in enumerate(self.column):
            self.az[v] = 0
            self.el[v] = heights[k]
            self.phase[v] = phases[k]

    def channel_map(self, n_tx):
        words = []
        for m in range(N_AZ):
            words.append(m if m < 16 * n_tx else 255)
        for k in range(N_EL):
            if self.column is not None and k < len(self.column):
                words.append(self.column[k])
            elif n_tx >= 12:
                words.append(16 * (4 + k))
            else:
                words.append(min(2 * k, 16 * n_tx - 1))
        return words

    def calibration(self):
        inverse = 1 / self.gain
        c_i = np.clip(np.round(inverse.real * 16384), -32768, 32767).astype(np.int64)
        c_q = np.clip(np.round(inverse.imag * 16384), -32768, 32767).astype(np.int64)
        return [int((i & 0xFFFF) | ((q & 0xFFFF) << 16)) for i, q in zip(c_i, c_q)]

    def steering_at(self, u):
        """Calibrated azimuth steering vector a(u) of the row"""
        return np.exp(1j * (np.pi * np.outer(np.atleast_1d(u), self.az[:N_AZ]) +
                            self.phase[:N_AZ]))

    def steering(self):
        """Steering grid a_s, 256 x 64"""
        return self.steering_at(self.steer_u)

    def response(self, u, w):
        return self.gain * np.exp(1j * (np.pi * (self.az * u + self.el * w) + self.phase))


# Tables

def window_words(kind, size, length=None):
    """Window over the first length samples of a table of size words"""
    length = size if length is None else length
    n = np.arange(size)
    if kind == "hann":
        w = 0.5 - 0.5 * np.cos(2 * np.pi * (n + 0.5) / length)
    elif kind == "rect":
        w = np.ones(size)
    else:
        raise ValueError(kind)
    w = np.where(n < length, w, 0)
    return [int(v) for v in np.clip(np.round(w * 65536), 0, 65535)]


def is_ddm(spec):
    return bool(number(spec.get("mimo_mode", 0)) & 1)


def phase_words(n_tx, slot_fraction=None):
    """Table 2 for slots spaced slot_fraction loop periods apart, 1 / N_tx by default"""
    fraction = 1.0 / n_tx if slot_fraction is None else float(slot_fraction)
    return [int(np.floor(2**24 * t * fraction / 128 + 0.5)) & 0xFFFFFF if t < n_tx else 0
            for t in range(N_TX_MAX)]


def small_tables(array, spec):
    n_tx = number(spec.get("n_tx", 4))
    return {
        0: window_words(spec.get("range_window", "hann"), 256, number(spec.get("n_samp", 256))),
        1: window_words(spec.get("doppler_window", "hann"), 128, number(spec.get("n_loop", 128))),
        2: phase_words(n_tx, spec.get("slot_fraction")),
        3: array.channel_map(number(spec.get("n_ddm", 1)) if is_ddm(spec) else n_tx),
        4: array.calibration(),
    }


def large_tables(array, spec):
    import mrs_dml_tables
    return mrs_dml_tables.build(array.steering(), spec)


# Elevation subarray

def elevation_geometry(case):
    """Column geometry of a case with elevation DML, or None"""
    spec = case.get("elevation")
    if spec is None:
        return None
    import mrs_dmle_tables
    return mrs_dmle_tables.dmle_geometry(spec.get("geometry", "uniform8"))


def elevation_column(array, case, geometry):
    """Channels of the column, by default the rows that the geometry names"""
    import mrs_dmle_tables
    spec = case["elevation"]
    if "channels" in spec:
        channels = [number(v) for v in spec["channels"]]
    else:
        channels = mrs_dmle_tables.channel_map_words(geometry)
    array.set_column(channels, geometry.heights, geometry.phase)
    return channels


def case_array(case):
    """Array of a case, with its elevation column when the case has one"""
    array = Array(number(case.get("array_seed", 7)))
    geometry = elevation_geometry(case)
    column = None if geometry is None else elevation_column(array, case, geometry)
    return array, geometry, column


def elevation_tables(geometry, length):
    """Tables 7 and 8 of the first length elements of the column"""
    import mrs_dmle_tables
    part = mrs_dmle_tables.dmle_geometry(geometry.name, length=length)
    return {7: mrs_dmle_tables.direction_words(part), 8: mrs_dmle_tables.pair_words(part)}


def expand_targets(targets, geometry, rng):
    """Point targets, with each bridge or mirror entry split into its two reflectors"""
    import mrs_dmle_tables
    points = []
    for target in targets:
        kind = target.get("kind", "point")
        if kind == "point":
            points.append(target)
            continue
        amp = float(target.get("amp", 0.1))
        if kind == "bridge":
            pair = mrs_dmle_tables.bridge_targets(geometry, rng, amp,
                                                  float(target.get("separation", 1.0)),
                                                  float(target.get("ratio", 2.0)))
        elif kind == "mirror":
            pair = mrs_dmle_tables.mirror_targets(geometry, rng, amp, target.get("el"),
                                                  float(target.get("reflection", -0.7)))
        else:
            raise ValueError(kind)
        for u, value in pair:
            point = {key: item for key, item in target.items()
                     if key in ("range", "doppler", "az")}
            point.update({"el": float(u), "amp": float(abs(value)),
                          "phase": float(np.angle(value))})
            points.append(point)
    return points


# Stream

def random_targets(spec, rng, doppler=(-60, 60)):
    """Targets drawn from ranges given in the case, pairs 1.2 beamwidths apart by default"""
    if not spec:
        return []
    targets = []
    spread = float(spec.get("separation", 1.2)) * 4.5
    for _ in range(spec["count"]):
        target = {
            "range": float(rng.uniform(*spec.get("range", [2, 30]))),
            "doppler": float(rng.uniform(*spec.get("doppler", doppler))),
            "az": float(rng.uniform(*spec.get("az", [20, 235]))),
            "amp": float(rng.uniform(*spec.get("amp", [0.02, 0.05]))),
            "phase": float(rng.uniform(0, 2 * np.pi)),
        }
        if "el" in spec:
            target["el"] = float(rng.uniform(*spec["el"]))
        if rng.uniform() < spec.get("pairs", 0):
            second = dict(target)
            second["az"] = target["az"] + spread
            second["phase"] = float(rng.uniform(0, 2 * np.pi))
            targets.append(second)
        targets.append(target)
    return targets


def ddm_codes(n_tx, n_ddm, chirps):
    """Phase code exp(j 2 pi c t / M) of transmitter t on chirp c, shape chirps + (n_ddm,)"""
    t = np.arange(n_ddm)
    return np.exp(2j * np.pi * np.multiply.outer(chirps % n_tx, t) / n_tx)


def ddm_chirps(array, n_tx, n_ddm, n_loop, targets):
    """Receiver values of a DDM frame at one range bin, shape (n_loop * M, 16)

    A target's doppler is its full index in 128 M bins, and transmitter t adds
    the code of sub-band t on top of it."""
    chirps = np.arange(n_loop * n_tx)
    values = np.zeros((n_loop * n_tx, N_RX), complex)
    for target in targets:
        u = (float(target.get("az", 127.5)) - 127.5) / 144.0
        resp = array.response(u, float(target.get("el", 0))).reshape(N_TX_MAX, N_RX)[:n_ddm]
        carrier = np.exp(1j * (2 * np.pi * float(target.get("doppler", 0)) * chirps /
                               (128 * n_tx) + float(target.get("phase", 0))))
        values += float(target.get("amp", 0.1)) * 32767 * carrier[:, None] * \
            (ddm_codes(n_tx, n_ddm, chirps) @ resp)
    return values


def frame_samples(array, cfg, frame, rng, geometry=None):
    """Complex samples of one frame, shape (loops, slots, receivers, samples)"""
    n_tx, n_loop, n_samp = cfg["n_tx"], cfg["n_loop"], cfg["n_samp"]
    loops = np.arange(n_loop)[:, None, None, None]
    slots = np.arange(n_tx)[None, :, None, None]
    rx = np.arange(N_RX)[None, None, :, None]
    n = np.arange(n_samp)[None, None, None, :]
    data = np.zeros((n_loop, n_tx, N_RX, n_samp), complex)
    ddm = is_ddm(cfg)
    doppler = (-64 * n_tx, 64 * n_tx) if ddm else (-60, 60)
    for target in expand_targets(frame.get("targets", []), geometry, rng) + \
            random_targets(frame.get("random_targets"), rng, doppler):
        amp = float(target.get("amp", 0.1)) * 32767
        rbin = float(target["range"])
        dbin = float(target.get("doppler", 0))
        u = (float(target.get("az", 127.5)) - 127.5) / 144.0
        w = float(target.get("el", 0))
        phase0 = float(target.get("phase", 0))
        chirp = loops * n_tx + slots

        # Give every chirp of a DDM frame all transmitters, each with its code
        if ddm:
            resp = array.response(u, w).reshape(N_TX_MAX, N_RX)[:cfg["n_ddm"]]
            resp = (ddm_codes(n_tx, cfg["n_ddm"], chirp[..., 0, 0]) @ resp)[..., None]
        else:
            resp = array.response(u, w).reshape(N_TX_MAX, N_RX)[:n_tx][None, :, :, None]
        data += amp * np.exp(1j * (2 * np.pi * rbin * n / 256 +
                                   2 * np.pi * dbin * chirp / (128 * n_tx) + phase0)) * resp
    sigma = float(frame.get("noise", 0))
    if sigma:
        data += sigma * (rng.standard_normal(data.shape) + 1j * rng.standard_normal(data.shape))
    for burst in frame.get("interference", []):
        loop, slot = burst["loop"], burst["slot"]
        receivers = burst.get("rx", list(range(N_RX)))
        start, length = burst["start"], burst["length"]
        amp = float(burst.get("amp", 0.9)) * 32767
        k = np.arange(length)
        data[loop, slot, receivers, start:start + length] += \
            amp * np.exp(1j * np.pi * 0.37 * k * k / length)
    offset = frame.get("dc", 0)
    data += offset
    return pack_words(data)


def frame_beats(cfg, words, defect=None):
    """Beats (data, user, last) in stream order, with an optional line defect"""
    n_tx, n_loop, n_samp = cfg["n_tx"], cfg["n_loop"], cfg["n_samp"]
    beats = []
    line_index = 0
    for loop in range(n_loop):
        for slot in range(n_tx):
            for rx in range(N_RX):
                line = words[loop, slot, rx]
                user = rx | (slot << 4) | (loop << 8)
                count = n_samp // 2
                line_beats = []
                for b in range(count):
                    data = int(line[2 * b]) | (int(line[2 * b + 1]) << 32)
                    line_beats.append([data, user, int(b == count - 1)])
                if defect and defect.get("line") == line_index:
                    kind = defect["kind"]
                    if kind == "short_line":
                        line_beats = line_beats[:max(1, count // 2)]
                        line_beats[-1][2] = 1
                    elif kind == "long_line":
                        line_beats[-1][2] = 0
                        line_beats.append([0, user, 1])
                    elif kind == "bad_marker":
                        line_beats[0][1] = user ^ 0x1
                    elif kind == "missing_start":
                        pass
                beats.extend(line_beats)
                line_index += 1
    if beats and not (defect and defect.get("kind") == "missing_start"):
        beats[0][1] |= 0x8000
    if defect and defect.get("kind") == "truncate":
        beats = beats[:defect["beats"]]
    return beats


def write_beats(path, beats):
    with open(path, "wb") as handle:
        for data, user, last in beats:
            handle.write(struct.pack("<QHB5x", data, user, last))


def write_words(handle, table_id, words):
    handle.write("table %d %d\n" % (table_id, len(words)))
    for k in range(0, len(words), 8):
        handle.write(" ".join("%08x" % (w & 0xFFFFFFFF) for w in words[k:k + 8]) + "\n")


def range_cube(array, cfg, spec, rng):
    """Range-cube image of slot 0 with a grid of point targets, as the cube layout holds it"""
    n_tx, n_loop, n_range = cfg["n_tx"], cfg["n_loop"], cfg["n_range"]
    range_step = spec.get("range_step", 2)
    doppler_step = spec.get("doppler_step", 4)
    amp = float(spec.get("amp", 2000))
    amp_spread = float(spec.get("amp_spread", 1))
    sigma = float(spec.get("noise", 20))
    spread = float(spec.get("separation", 1.2)) * 4.5
    cells = [(r, d) for r in range(0, n_range, range_step) for d in range(0, 128, doppler_step)]
    pairs = set(rng.choice(len(cells), size=min(spec.get("pairs", 0), len(cells)),
                           replace=False).tolist())
    channels = np.arange(16 * n_tx)
    slot = channels // 16
    loops = np.arange(128)
    cube = np.zeros((128, 12, 128, 16, 2), np.uint32)
    by_range = {}
    for index, (r, d) in enumerate(cells):
        by_range.setdefault(r, []).append((index, d))
    for r in range(n_range):
        values = sigma * (rng.standard_normal((128, 16 * n_tx)) +
                          1j * rng.standard_normal((128, 16 * n_tx)))
        for index, d in by_range.get(r, []):
            signed = d if d < 64 else d - 128
            centre = rng.uniform(24, 231)
            azimuths = [centre - spread / 2, centre + spread / 2] if index in pairs else [centre]
            for az in azimuths:
                u = (az - 127.5) / 144.0
                resp = array.response(u, rng.uniform(-0.3, 0.3))[:16 * n_tx]
                tdm = np.exp(2j * np.pi * signed * slot / (128 * n_tx))
                doppler = np.exp(2j * np.pi * d * loops / 128)
                phase = np.exp(2j * np.pi * rng.uniform()) * rng.uniform(1, amp_spread)
                values += amp * phase * np.outer(doppler, resp * tdm)
        values[n_loop:] = 0
        words = pack_words(values).reshape(128, n_tx, 16)
        cube[r // 2, :n_tx, :, :, r % 2] = words.transpose(1, 0, 2)
    return cube, len(cells), len(pairs)


def pack_words(values):
    i = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return ((i & 0xFFFF) | ((q & 0xFFFF) << 16)).astype(np.uint32)


# Scene

def config_words(spec):
    cfg = dict(CFG_DEFAULTS)
    for key, value in spec.items():
        if key in CFG_OFFSETS:
            cfg[key] = number(value)
    if "recip_ns" not in spec:
        cfg["recip_ns"] = int(round(65536 / cfg["n_samp"])) & 0xFFFF
    cfg.setdefault("dml_tau1", 0)
    if "dmle_ctrl" not in spec:
        cfg["dmle_ctrl"] = (number(spec.get("dmle", 0)) & 1) | \
            ((number(spec.get("dmle_len", 8)) & 0xF) << 8)
    if "dmle_tau_noise" not in spec:
        cfg["dmle_tau_noise"] = dmle_tau_noise(cfg)
    if "vel_ctrl" not in spec:
        cfg["vel_ctrl"] = (number(spec.get("vel", 0)) & 1) | \
            ((number(spec.get("vel_k", 15)) & 0xF) << 8)
    return cfg


def dmle_tau_noise(cfg):
    """DMLE_TAU_NOISE for the element count and channel count of a configuration"""
    import mrs_dmle_tables
    length = min(max((cfg["dmle_ctrl"] >> 8) & 0xF, 2), 8)
    channels = 16 if is_ddm(cfg) else 16 * cfg["n_tx"]
    return mrs_dmle_tables.tau_noise(length, channels)


# Velocity disambiguation

def velocity_timing(case, configs, index=None):
    """Interleaved frame timing of a case's velocity section, or None, with the
    loop count of the given configuration or of the section's"""
    spec = case.get("velocity")
    if spec is None:
        return None
    import mrs_vel_scene
    cfg = configs[number(spec.get("config", 0)) if index is None else index]
    return mrs_vel_scene.Interleave(n_tx=cfg["n_tx"], ratio=float(spec.get("ratio", 0.9)),
                                    migration=float(spec.get("migration", 0.004)),
                                    slot_fraction=spec.get("slot_fraction"),
                                    duty=float(spec.get("duty", 0.1)), n_loop=cfg["n_loop"])


def velocity_targets(case, rng):
    """Targets of the sequence, each with its range bin in frame 0 and its velocity
    in Doppler bins of the even frames"""
    import mrs_vel_scene
    return [mrs_vel_scene.target(item["range"], item["velocity"], item.get("az", 127.5),
                                 item.get("el", 0.0), item.get("amp", 0.05),
                                 item.get("phase", float(rng.uniform(0, 2 * np.pi))))
            for item in case["velocity"].get("targets", [])]


def velocity_rule(cfg):
    """Smallest alias distance a(n) among the n whose range offset b(n) is below 3 bins,
    for each parity, from the register words of a configuration with the feature on"""
    k_max = (cfg["vel_ctrl"] >> 8) & 0xF
    worst = []
    for name in ("even", "odd"):
        rho = cfg["vel_rho_" + name] / 16384.0
        mu = cfg["vel_mu_" + name] & 0xFFFF
        mu = (mu - 65536 if mu & 0x8000 else mu) / 65536.0
        smallest = 128.0
        for n in range(1, 2 * k_max + 1):
            shift = 128 * rho * n
            alias = abs(shift - 128 * round(shift / 128))
            if 128 * abs(mu) * n < 3:
                smallest = min(smallest, alias)
        worst.append(smallest)
    return worst


def velocity_cubes(array, configs, case, targets, rng):
    """Range cubes of frames 0 and 1 of the sequence, in the 16-bit layout, each
    with the geometry of its frame's configuration, and the filler cells of a
    dense grid. Fillers sit exactly on one range bin and one Doppler bin, away
    from the sequence targets."""
    import mrs_vel_scene
    spec = case["velocity_cubes"]
    cubes = []
    for frame in (0, 1):
        index = number(case["frames"][frame].get("config", 0))
        timing = velocity_timing(case, configs, index)
        n_tx, n_range = configs[index]["n_tx"], configs[index]["n_range"]
        rows = np.arange(n_range)
        values = mrs_vel_scene.range_cube(array, timing, frame, targets, rows, rng,
                                          float(spec.get("noise", 10)),
                                          number(spec.get("n_samp", 256)))
        fillers = spec.get("fillers")
        if fillers and number(fillers.get("frame", 1)) == frame:
            clear = float(fillers.get("clear", 3))
            near = [mrs_vel_scene.truth(timing, frame, item) for item in targets]
            loops = np.arange(timing.n_loop)
            slot = np.arange(16 * n_tx) // 16
            amp = float(fillers.get("amp", 300))
            spread = float(fillers.get("amp_spread", 8))
            count = 0
            range_step = number(fillers.get("range_step", 2))
            doppler_step = number(fillers.get("doppler_step", 2))
            for r in range(0, n_range, range_step):
                # Shift every other row by half a step, so that the rows can be adjacent
                first = doppler_step // 2 if fillers.get("stagger") and (r // range_step) % 2 else 0
                for d in range(first, 128, doppler_step):
                    if any(abs(r - item["range"]) < clear and
                           abs((d - item["doppler"] + 64) % 128 - 64) < clear for item in near):
                        continue
                    signed = d if d < 64 else d - 128
                    resp = array.response((rng.uniform(24, 231) - 127.5) / 144.0, 0.0)[:16 * n_tx]
                    tdm = np.exp(2j * np.pi * signed * slot / (128 * n_tx))
                    doppler = np.exp(2j * np.pi * d * loops / 128)
                    scale = amp * rng.uniform(1, spread) * np.exp(2j * np.pi * rng.uniform())
                    values[r] += scale * np.outer(doppler, resp * tdm)
                    count += 1
            print("scene: %d filler cells in frame %d" % (count, frame))
        words = mrs_vel_scene.pack_words(values)
        cube = np.zeros((128, 12, 128, 16, 2), np.uint32)
        for r in range(n_range):
            cube[r // 2, :n_tx, :timing.n_loop, :, r % 2] = \
                words[r].reshape(timing.n_loop, n_tx, 16).transpose(1, 0, 2)
        cubes.append(cube)
    return cubes


def velocity_grid(array, cfg, spec, rng):
    """Range cubes of a measured frame and of the frame before it, for the latency
    runs with velocity disambiguation. The measured frame holds a grid of target
    cells as range_cube gives it, each row with one wrap count and every cell of a
    row at its own power, and the frame before holds the same cells where the
    disambiguation pass of the measured frame reads its true hypothesis."""
    n_tx, n_loop, n_range = cfg["n_tx"], cfg["n_loop"], cfg["n_range"]
    range_step = spec.get("range_step", 2)
    doppler_step = spec.get("doppler_step", 4)
    amp = float(spec.get("amp", 2000))
    levels = float(spec.get("level_spread", 4))
    classes = number(spec.get("level_classes", 1))
    sigma = float(spec.get("noise", 20))
    spread = float(spec.get("separation", 1.2)) * 4.5
    k_max = (cfg["vel_ctrl"] >> 8) & 0xF
    rho = cfg["vel_rho_even"] if number(spec.get("measured", 2)) % 2 == 0 else cfg["vel_rho_odd"]
    if cfg["vel_mu_even"] or cfg["vel_mu_odd"]:
        raise ValueError("velocity grid needs mu of 0, so that every row keeps its cells")
    cells = [(r, d) for r in range(0, n_range, range_step) for d in range(0, 128, doppler_step)]
    pairs = set(rng.choice(len(cells), size=min(spec.get("pairs", 0), len(cells)),
                           replace=False).tolist())
    slot = np.arange(16 * n_tx) // 16
    loops = np.arange(128)
    cubes = [np.zeros((128, 12, 128, 16, 2), np.uint32) for _ in range(2)]
    truth = []
    by_range = {}
    for index, (r, d) in enumerate(cells):
        by_range.setdefault(r, []).append((index, d))
    for r in range(n_range):
        rows = [sigma * (rng.standard_normal((128, 16 * n_tx)) +
                         1j * rng.standard_normal((128, 16 * n_tx))) for _ in range(2)]
        row_cells = by_range.get(r, [])
        wraps = int(rng.integers(-k_max, k_max + 1))

        # Give each class of cells its own ladder. With classes of 2 the cells
        # that a detection's hypotheses read in a dense row are those of its own
        # class, so the ladder steps can be twice as large.
        group = [((d if d < 64 else d - 128) + 64) // doppler_step % classes for _, d in row_cells]
        ladder = np.zeros(len(row_cells))
        for member in range(classes):
            places = [k for k, g in enumerate(group) if g == member]
            order = rng.permutation(len(places))
            for place, rank in zip(places, order):
                ladder[place] = rank / max(len(places) - 1, 1)
        for (index, d), step in zip(row_cells, ladder):
            signed = d if d < 64 else d - 128
            centre = rng.uniform(24, 231)
            azimuths = [centre - spread / 2, centre + spread / 2] if index in pairs else [centre]
            channels = np.zeros(16 * n_tx, complex)
            for az in azimuths:
                u = (az - 127.5) / 144.0
                resp = array.response(u, rng.uniform(-0.3, 0.3))[:16 * n_tx]
                channels += np.exp(2j * np.pi * rng.uniform()) * resp

            # Scale the cell to its power on the row's ladder
            level = amp * levels ** (step - 0.5)
            channels *= level * np.sqrt(16 * n_tx / np.sum(np.abs(channels) ** 2))

            # Measured frame at D, the frame before at round(rho D) in its own bins
            big_d = signed + 128 * wraps
            before = (rho * big_d + 8192) >> 14
            for values, index_d in zip(rows, (big_d, before)):
                tdm = np.exp(2j * np.pi * index_d * slot / (128 * n_tx))
                doppler = np.exp(2j * np.pi * (index_d % 128) * loops / 128)
                values += np.outer(doppler, channels * tdm)
            truth.append((r, big_d, azimuths[0], level))
        for cube, values in zip(cubes, rows):
            values[n_loop:] = 0
            words = pack_words(values).reshape(128, n_tx, 16)
            cube[r // 2, :n_tx, :, :, r % 2] = words.transpose(1, 0, 2)
    return cubes[0], cubes[1], truth, len(pairs)


def write_truth(handle, timing, index, number_, targets):
    import mrs_vel_scene
    handle.write("frame %d %d\n" % (index, number_))
    for item in targets:
        fact = mrs_vel_scene.truth(timing, number_, item)
        handle.write("target %.3f %.3f %.3f %.5f\n" % (fact["range"], fact["doppler_full"],
                                                       item["az"], item["amp"]))


def generate(case, out_dir):
    os.makedirs(out_dir, exist_ok=True)
    seed = number(case.get("seed", 1))
    rng = np.random.default_rng(seed)
    array, geometry, column = case_array(case)

    import mrs_dml_tables
    defaults = mrs_dml_tables.defaults()
    configs = []
    for spec in case["configs"]:
        merged = dict(defaults)
        if is_ddm(spec):
            merged["dml_tau_noise"] = DDM_TAU_NOISE
        merged.update(spec)
        configs.append(config_words(merged))

    # Take the VEL registers from the sequence timing where a configuration gives none
    timing = velocity_timing(case, configs)
    if timing is not None:
        for spec, cfg in zip(case["configs"], configs):
            words = timing.registers(k_max=(cfg["vel_ctrl"] >> 8) & 0xF)
            for key in VEL_REGISTERS[1:]:
                if key not in spec:
                    cfg[key] = words[key]
        aliasing = case["velocity"].get("aliasing", False)
        for index, cfg in enumerate(configs):
            if not cfg["vel_ctrl"] & 1:
                continue
            worst = velocity_rule(cfg)
            print("scene: configuration %d, K %d, rho 0x%04x and 0x%04x, mu 0x%04x and 0x%04x, "
                  "smallest alias distance without a range offset %.2f and %.2f bins"
                  % (index, (cfg["vel_ctrl"] >> 8) & 0xF, cfg["vel_rho_even"], cfg["vel_rho_odd"],
                     cfg["vel_mu_even"], cfg["vel_mu_odd"], worst[0], worst[1]))
            if min(worst) < 3 and not aliasing:
                raise ValueError("configuration %d breaks the rule for rho, mu and K" % index)

    # Keep the column inside the channels that each frame carries
    if geometry is not None:
        for cfg in configs:
            channels = 16 * (cfg["n_ddm"] if is_ddm(cfg) else cfg["n_tx"])
            if max(column) >= channels:
                raise ValueError("elevation column %s outside the %d channels of a configuration"
                                 % (column, channels))

    # Configurations and tables. CUBE_FORMAT, the DDM and the DMLE registers
    # are written only by cases that set them, so the older cases keep their
    # register writes.
    formats = any("cube_format" in spec for spec in case["configs"])
    modes = any(key in spec for spec in case["configs"] for key in DDM_KEYS)
    elevation = geometry is not None or \
        any(key in spec for spec in case["configs"] for key in DMLE_KEYS)
    velocity = timing is not None or \
        any(key in spec for spec in case["configs"] for key in VEL_KEYS)
    with open(os.path.join(out_dir, "config.txt"), "w") as handle:
        for index, cfg in enumerate(configs):
            handle.write("config %d\n" % index)
            for key, offset in CFG_OFFSETS.items():
                if key == "cube_format" and not formats:
                    continue
                if key in DDM_KEYS and not modes:
                    continue
                if key in DMLE_REGISTERS and not elevation:
                    continue
                if key in VEL_REGISTERS and not velocity:
                    continue
                handle.write("%03x %08x\n" % (offset, cfg[key] & 0xFFFFFFFF))
    with open(os.path.join(out_dir, "tables.txt"), "w") as handle:
        for index, spec in enumerate(case.get("table_sets", [{}])):
            handle.write("set %d\n" % index)
            for table_id, words in small_tables(array, spec).items():
                write_words(handle, table_id, words)
        handle.write("large\n")
        for table_id, words in large_tables(array, case.get("dml", {})).items():
            write_words(handle, table_id, words)
        if geometry is not None:
            length = number(case["elevation"].get("len", geometry.length))
            for table_id, words in elevation_tables(geometry, length).items():
                write_words(handle, table_id, words)

    # Table 8 of every further element count that the case's frames use
    if geometry is not None and "lengths" in case["elevation"]:
        with open(os.path.join(out_dir, "dmle_tables.txt"), "w") as handle:
            for length in case["elevation"]["lengths"]:
                handle.write("length %d\n" % length)
                write_words(handle, 8, elevation_tables(geometry, length)[8])

    # Frames
    targets = velocity_targets(case, rng) if timing is not None else []
    truth = open(os.path.join(out_dir, "velocity.txt"), "w") if timing is not None else None
    with open(os.path.join(out_dir, "scene.txt"), "w") as handle:
        for index, frame in enumerate(case["frames"]):
            cfg = configs[frame.get("config", 0)]

            # Give a frame of a velocity case the sequence targets at its number,
            # unless it sets sequence to false
            in_sequence = timing is not None and frame.get("sequence", True)
            frame_number = number(frame.get("number", index))
            if in_sequence:
                write_truth(truth, timing, index, frame_number, targets)
            if frame.get("silent"):
                words = np.zeros((cfg["n_loop"], cfg["n_tx"], N_RX, cfg["n_samp"]), np.uint32)
            elif in_sequence:
                import mrs_vel_scene
                words = mrs_vel_scene.frame_words(array, cfg, timing, frame_number, targets, rng,
                                                  float(frame.get("noise", 0)))
            else:
                words = frame_samples(array, cfg, frame, rng, geometry)
            beats = frame_beats(cfg, words, frame.get("defect"))
            name = "frame%03d.bin" % index
            write_beats(os.path.join(out_dir, name), beats)
            handle.write("frame %d %d %s %d\n" % (index, frame.get("config", 0), name, len(beats)))
    if truth is not None:
        truth.close()
        print("scene: %d sequence targets" % len(targets))
    if "range_cube" in case:
        cube, cells, pairs = range_cube(array, configs[0], case["range_cube"], rng)
        cube.tofile(os.path.join(out_dir, "range_cube.bin"))
        print("scene: range cube with %d target cells, %d of them pairs" % (cells, pairs))
    if "velocity_cubes" in case:
        for slot, cube in enumerate(velocity_cubes(array, configs, case, targets, rng)):
            cube.tofile(os.path.join(out_dir, "range_cube%d.bin" % slot))
        print("scene: range cubes of frames 0 and 1")
    if "velocity_grid" in case:
        spec = case["velocity_grid"]
        measured = number(spec.get("measured", 2))
        cfg = configs[case["frames"][measured].get("config", 0)]
        worst = velocity_rule(cfg)
        if min(worst) < 3:
            raise ValueError("velocity grid configuration breaks the rule for rho, mu and K")
        current, before, cells, pairs = velocity_grid(array, cfg, spec, rng)

        # Write the measured cube for the even slot and the one before it for the odd
        slots = (current, before) if measured % 2 == 0 else (before, current)
        for slot, cube in enumerate(slots):
            cube.tofile(os.path.join(out_dir, "range_cube%d.bin" % slot))
        with open(os.path.join(out_dir, "velocity.txt"), "w") as handle:
            handle.write("frame %d %d\n" % (measured, measured))
            for r, big_d, az, level in cells:
                handle.write("target %d %d %.3f %.1f\n" % (r, big_d, az, level))
        print("scene: velocity grid of %d cells, %d of them pairs, measured in frame %d, "
              "smallest alias distance %.2f and %.2f bins" % (len(cells), pairs, measured,
                                                             worst[0], worst[1]))
    print("scene: %s, %d frames" % (out_dir, len(case["frames"])))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("out", help="output folder")
    args = parser.parse_args()
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    with open(args.case) as handle:
        case = json.load(handle)
    generate(case, args.out)


if __name__ == "__main__":
    main()
