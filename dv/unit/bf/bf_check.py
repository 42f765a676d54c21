#!/usr/bin/env python3
"""Double-precision checks of the beamformer results on clean tones."""

import json
import os
import sys

import numpy as np

import bf_model as model

ELEMS = model.N_AZ + model.N_EL
MARGIN = 1.02
FRAC_TOLERANCE = 2
SNR_TOLERANCE = 3


def load_elements(path, count):
    rows = []
    with open(path) as f:
        words = [int(line, 16) for line in f if line.strip()]
    for d in range(count):
        row = []
        for word in words[d * ELEMS:(d + 1) * ELEMS]:
            i, q = model.unpack_value(word)
            row.append(complex(i, q))
        rows.append(np.array(row) / 4.0)
    return rows


def main():
    vec_dir = sys.argv[1]
    with open(os.path.join(vec_dir, "info.json")) as f:
        info = json.load(f)
    results = {}
    with open(os.path.join(vec_dir, "out.hex")) as f:
        for line in f:
            if line.strip():
                index, word = line.split()
                results[int(index)] = model.unpack_result(int(word, 16))
    rows = load_elements(os.path.join(vec_dir, "elems.hex"), len(info))

    errors = 0
    tones = 0
    az_checked = 0
    el_checked = 0
    frac_error = []
    snr_error = []
    for d, (meta, row) in enumerate(zip(info, rows)):
        if not meta.get("tone") or d not in results:
            continue
        res = results[d]
        tones += 1
        az_power = np.abs(np.fft.fft(row[:model.N_AZ])) ** 2
        el_power = np.abs(np.fft.fft(row[model.N_AZ:])) ** 2

        # Beam index of a clear peak
        order = np.argsort(az_power)[::-1]
        if az_power[order[0]] > MARGIN * az_power[order[1]]:
            az_checked += 1
            if res["az_beam"] != order[0]:
                errors += 1
                print(f"bf check: detection {d} az_beam {res['az_beam']}, double precision "
                      f"{order[0]} (tone at {meta['az_freq']:.3f})")
            if int(round(meta["az_freq"])) % 64 != order[0]:
                errors += 1
                print(f"bf check: detection {d} tone at {meta['az_freq']:.3f} peaks at {order[0]}")

        # Elevation beam and parabolic refinement
        order = np.argsort(el_power)[::-1]
        if el_power[order[0]] > MARGIN * el_power[order[1]]:
            el_checked += 1
            k0 = order[0]
            pm = el_power[(k0 + 7) % 8]
            p0 = el_power[k0]
            pp = el_power[(k0 + 1) % 8]
            vertex = 128.0 * (pp - pm) / (2 * p0 - pm - pp)
            frac = max(-128, min(127, int(np.floor(abs(vertex) + 0.5)) * int(np.sign(vertex))))
            frac_error.append(res["el_frac"] - frac)
            if res["el_beam"] != k0 or abs(res["el_frac"] - frac) > FRAC_TOLERANCE:
                errors += 1
                print(f"bf check: detection {d} el {res['el_beam']} {res['el_frac']}, double "
                      f"precision {k0} {frac} (tone at {meta['el_freq']:.3f})")

        # Beam SNR against the exact logs, the row scaled back by 2^e_d
        peak = az_power[res["az_beam"]]
        noise = model.nci_decode(meta["noise"])
        if peak > 0 and noise > 0:
            snr = 16 * (np.log2(peak) + 2 * meta.get("ddm_exp", 0) - np.log2(noise))
            if 8 < snr < 500:
                snr_error.append(res["beam_snr"] - snr)
                if abs(res["beam_snr"] - snr) > SNR_TOLERANCE:
                    errors += 1
                    print(f"bf check: detection {d} beam_snr {res['beam_snr']}, double "
                          f"precision {snr:.2f}")

    print(f"bf check: {tones} tones, {az_checked} azimuth and {el_checked} elevation peaks "
          f"checked against double precision")
    if frac_error:
        print(f"bf check: el_frac error against double precision within "
              f"[{min(frac_error)}, {max(frac_error)}] of 1/256 beam")
    if snr_error:
        print(f"bf check: beam_snr error against double precision within "
              f"[{min(snr_error):.2f}, {max(snr_error):.2f}] of 1/16 log2 unit")
    if az_checked < tones // 2 or el_checked < tones // 2:
        errors += 1
        print("bf check: too few clear peaks to check")
    if errors:
        sys.exit(f"bf check: FAIL {errors} errors")
    print("bf check: PASS")


if __name__ == "__main__":
    main()
