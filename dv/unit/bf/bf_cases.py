#!/usr/bin/env python3
"""Detections and expected beamformer results for the beamformer unit test."""

import json
import math
import os
import random
import sys

import bf_model as model

ELEMS = model.N_AZ + model.N_EL
LIMIT = (1 << 19) - 1


def clip(v):
    return max(-LIMIT - 1, min(LIMIT, v))


def nci_encode(p):
    if p < 2048:
        return p
    k = p.bit_length() - 1
    return (k - 10) << 11 | ((p >> (k - 11)) & 0x7FF)


def random_noise(rng):
    return rng.randrange(32) << 11 | rng.randrange(2048)


def random_ddm_exp(rng):
    return rng.randint(model.DDM_EXP_MIN, model.DDM_EXP_MAX)


def raw_snr(res, noise, ddm_exp):
    """Beam SNR before the clamp, from the model's peak power and exponent."""
    p_az = res["az_power"][res["az_beam"]]
    return (model.log2_fixed(p_az) + 32 * (res["e_az"] + ddm_exp) + 128
            - model.log2_fixed(model.nci_decode(noise)))


def noise_for_snr(elements, target):
    """NCI entry that brings the TDM beam SNR of a row closest to target."""
    res = model.beamform(elements, 0)
    return min(range(1 << 16), key=lambda n: (abs(raw_snr(res, n, 0) - target), n))


def tone(rng, n, freq, amplitude, noise_lsb):
    phase = rng.uniform(0, 2 * math.pi)
    out = []
    for i in range(n):
        arg = 2 * math.pi * freq * i / n + phase
        out.append((clip(round(amplitude * math.cos(arg) + rng.gauss(0, noise_lsb))),
                    clip(round(amplitude * math.sin(arg) + rng.gauss(0, noise_lsb)))))
    return out


def random_row(rng):
    bits = rng.randrange(0, 20)
    top = (1 << bits) - 1
    return [(rng.randint(-top - 1, top), rng.randint(-top - 1, top)) for _ in range(ELEMS)]


def tone_detection(rng, az_freq, el_freq, amplitude, noise_lsb):
    elements = tone(rng, model.N_AZ, az_freq, amplitude, noise_lsb)
    elements += tone(rng, model.N_EL, el_freq, amplitude, noise_lsb)
    power = max(1, round(192 * (noise_lsb / 4) ** 2))
    return elements, nci_encode(power), {"az_freq": az_freq, "el_freq": el_freq}


def later_lower_tie(powers, bits):
    top = max(powers)
    tied = [k for k, p in enumerate(powers) if p == top]
    if top == 0 or len(tied) < 2:
        return False
    low = min(tied)
    return any(model.reverse(k, bits) < model.reverse(low, bits) for k in tied)


def sparse_group(rng, n):
    group = [(0, 0)] * n
    for _ in range(rng.randint(1, 4)):
        at = rng.choice(range(0, n, rng.choice([1, 2, 4, 8, 16][:n.bit_length() - 1])))
        mag = rng.choice([1, 2, 4]) << rng.randrange(0, 16)
        group[at] = (rng.choice([-1, 0, 1]) * mag, rng.choice([-1, 0, 1]) * mag)
    return group


def scenario(rng, case):
    """Yield (elements, noise, read_error, info) for one case entry."""
    kind = case["scenario"]
    count = case.get("count", 1)
    if kind == "random":
        for _ in range(count):
            yield random_row(rng), random_noise(rng), 0, {}
    elif kind == "tones":
        for _ in range(count):
            az = rng.randrange(64) + rng.uniform(-0.45, 0.45)
            el = rng.randrange(8) + rng.uniform(-0.45, 0.45)
            amplitude = 2.0 ** rng.uniform(6, 17.5)
            yield (*tone_detection(rng, az, el, amplitude, amplitude * 1e-4 + 0.3)[:2], 0,
                   {"tone": True, "az_freq": az, "el_freq": el})
    elif kind == "el_edges":
        for edge in (0.0, 7.0):
            for delta in (-0.45, -0.3, -0.1, 0.0, 0.1, 0.3, 0.45):
                el = (edge + delta) % 8
                az = rng.randrange(64)
                amplitude = 2.0 ** rng.uniform(8, 16)
                yield (*tone_detection(rng, az, el, amplitude, 0.3)[:2], 0,
                       {"tone": True, "az_freq": az, "el_freq": el})
    elif kind == "ties":
        az_found = 0
        el_found = 0
        tries = 0
        while (az_found < count or el_found < count) and tries < 200000:
            tries += 1
            az = sparse_group(rng, model.N_AZ)
            el = sparse_group(rng, model.N_EL)
            res = model.beamform(az + el, 0)
            az_tie = later_lower_tie(res["az_power"], 6)
            el_tie = later_lower_tie(res["el_power"], 3)
            if (az_tie and az_found < count) or (el_tie and el_found < count):
                az_found += az_tie
                el_found += el_tie
                yield az + el, random_noise(rng), 0, {"tie": True}
        if az_found < count or el_found < count:
            sys.exit(f"bf cases: found only {az_found} azimuth and {el_found} elevation ties")
        print(f"bf cases: {az_found} azimuth and {el_found} elevation ties won by a later "
              f"lower beam")
    elif kind == "zeros":
        for read_error in (1, 0, 1):
            yield [(0, 0)] * ELEMS, random_noise(rng), read_error, {}
    elif kind == "extremes":
        top = LIMIT
        rows = [
            [(-top - 1, -top - 1)] * ELEMS,
            [(top, top)] * ELEMS,
            [((-1) ** i * top, (-1) ** (i // 2) * (-top - 1)) for i in range(ELEMS)],
            [(-1, -1)] * ELEMS,
            [(-1, 0) if i % 3 else (0, 0) for i in range(ELEMS)],
            [(1, 0)] + [(0, 0)] * (ELEMS - 1),
            [(top if i in (0, 64) else 0, 0) for i in range(ELEMS)],
        ]
        for row in rows:
            yield [(clip(i), clip(q)) for i, q in row], random_noise(rng), 0, {}
    elif kind == "ddm_random":
        extremes = [model.DDM_EXP_MIN, model.DDM_EXP_MAX]
        for n in range(count):
            ddm_exp = extremes[n] if n < len(extremes) else random_ddm_exp(rng)
            yield random_row(rng), random_noise(rng), 0, {"ddm_exp": ddm_exp}
    elif kind == "ddm_tones":
        for n in range(count):
            ddm_exp = model.DDM_EXP_MIN + n % (model.DDM_EXP_MAX - model.DDM_EXP_MIN + 1)
            az = rng.randrange(64) + rng.uniform(-0.45, 0.45)
            el = rng.randrange(8) + rng.uniform(-0.45, 0.45)
            amplitude = 2.0 ** rng.uniform(6, 17.5)
            noise_lsb = amplitude * 1e-4 + 0.3
            elements, _, _ = tone_detection(rng, az, el, amplitude, noise_lsb)
            # A DDM cell sums 16 channels per row channel, scaled by 2^(2 e_d)
            power = max(1, round(16 * (noise_lsb / 4) ** 2 * 2.0 ** (2 * ddm_exp)))
            yield (elements, nci_encode(power), 0,
                   {"tone": True, "az_freq": az, "el_freq": el, "ddm_exp": ddm_exp})
    elif kind == "ddm_clamp":
        strong, _, _ = tone_detection(rng, 12.0, 4.0, 300000.0, 0.0)
        weak, _, _ = tone_detection(rng, 40.0, 6.0, 40.0, 0.0)
        # (row, TDM SNR before the clamp, e_d, clamp expected at e_d = 0, at e_d)
        targets = [
            (strong, 400, model.DDM_EXP_MIN, None, 0),
            (strong, 400, model.DDM_EXP_MAX, None, 511),
            (strong, 700, model.DDM_EXP_MIN, 511, None),
            (weak, -100, model.DDM_EXP_MAX, 0, None),
            (weak, -20, 1, 0, None),
            (strong, 500, -1, None, None),
        ]
        for row, target, ddm_exp, tdm_clamp, ddm_clamp in targets:
            noise = noise_for_snr(row, target)
            tdm = model.beamform(row, noise)["beam_snr"]
            ddm = model.beamform(row, noise, ddm_exp)["beam_snr"]
            raw = raw_snr(model.beamform(row, noise), noise, ddm_exp)
            if ((tdm_clamp is None) != (0 < tdm < 511) or (tdm_clamp not in (None, tdm))
                    or (ddm_clamp is None) != (0 < ddm < 511) or (ddm_clamp not in (None, ddm))):
                sys.exit(f"bf cases: SNR target {target} with e_d {ddm_exp} gives {tdm} in TDM "
                         f"and {ddm} in DDM")
            print(f"bf cases: e_d {ddm_exp:3d} moves the beam SNR from {tdm} to {ddm} "
                  f"(unclamped {raw})")
            yield row, noise, 0, {"ddm_exp": ddm_exp}
        yield [(0, 0)] * ELEMS, random_noise(rng), 0, {"ddm_exp": model.DDM_EXP_MIN}
    elif kind == "snr_clamp":
        strong, _, _ = tone_detection(rng, 5.0, 3.0, 400000.0, 0.0)
        weak, _, _ = tone_detection(rng, 9.0, 2.0, 3.0, 0.0)
        yield strong, 0, 0, {}
        yield strong, 1, 0, {}
        yield weak, 31 << 11 | 0x7FF, 0, {}
        yield weak, 5, 0, {}
    else:
        sys.exit(f"bf cases: unknown scenario {kind}")


def main():
    case_file, out_dir = sys.argv[1], sys.argv[2]
    with open(case_file) as f:
        spec = json.load(f)
    os.makedirs(out_dir, exist_ok=True)
    detections = []
    for case in spec["cases"]:
        rng = random.Random(case["seed"])
        for elements, noise, read_error, info in scenario(rng, case):
            res = model.beamform(elements, noise, info.get("ddm_exp", 0))
            detections.append((elements, noise, read_error, res, info))
    digits = (model.ELEM_BITS + 3) // 4
    with open(os.path.join(out_dir, "elems.hex"), "w") as f:
        for elements, noise, read_error, _, info in detections:
            for index, value in enumerate(elements):
                word = model.pack_element(value, index, read_error, noise, info.get("ddm_exp", 0))
                f.write(f"{word:0{digits}x}\n")
    with open(os.path.join(out_dir, "expect.hex"), "w") as f:
        for _, _, _, res, _ in detections:
            f.write(f"{model.pack_result(res):07x}\n")
    with open(os.path.join(out_dir, "info.json"), "w") as f:
        json.dump([dict(info, noise=noise) for _, noise, _, _, info in detections], f)
    with open(os.path.join(out_dir, "params.txt"), "w") as f:
        f.write(f"{len(detections)} {spec['burst']} {spec['gap_pct']} {spec['ready_pct']} "
                f"{spec.get('reset_at', 0)}\n")
    print(f"bf cases: {len(detections)} detections written to {out_dir}")


if __name__ == "__main__":
    main()
