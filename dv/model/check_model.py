#!/usr/bin/env python3
"""Reference model checks against NumPy double precision"""

import argparse
import ctypes
import json
import os
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scenes"))
sys.path.insert(0, os.path.join(HERE, "..", "unit", "range_fft"))

import mrs_dml_tables  # noqa: E402
import mrs_dmle_tables  # noqa: E402
import mrs_scene  # noqa: E402
import range_fft_model  # noqa: E402

U32 = np.ctypeslib.ndpointer(np.uint32, flags="C")
U16 = np.ctypeslib.ndpointer(np.uint16, flags="C")
I32 = np.ctypeslib.ndpointer(np.int32, flags="C")
I64 = np.ctypeslib.ndpointer(np.int64, flags="C")
U64 = np.ctypeslib.ndpointer(np.uint64, flags="C")
I16 = np.ctypeslib.ndpointer(np.int16, flags="C")


class Int64OrNull(I64):
    @classmethod
    def from_param(cls, value):
        return None if value is None else I64.from_param(value)


# Words of the 32-word pending set, without the velocity block at 0x1C0
CFG = {name: (offset - 0x100) // 4 for name, offset in mrs_scene.CFG_OFFSETS.items()
       if 0x100 <= offset < 0x180}
DDM_CASE = os.path.join(HERE, "..", "tests", "cases", "model_ddm.json")
CFG_CUBE_FORMAT = 24
CFG_WORDS = 32
EL_CTRL, EL_TAU1, EL_TAU_NOISE, EL_TAU2 = 28, 29, 30, 31
EL_RESET = (0x0800, 1311, 304, 16384)
EL_STEER = 64
EL_OFFSETS = 32

# Off-bin tones (range bin, phase) of the 17-bit conditioning checks
TONES = ((40.37, 0.25), (63.48, 1.0), (58.60, 2.0), (87.61, 3.0))

failures = []
checks = 0


def check(condition, message):
    global checks
    checks += 1
    print("  %s: %s" % ("ok" if condition else "FAIL", message))
    if not condition:
        failures.append(message)


def load(path):
    lib = ctypes.CDLL(path)
    lib.mrs_range_fft.argtypes = [U32, U32, I32, U32]
    lib.mrs_range_fft.restype = ctypes.c_uint32
    lib.mrs_doppler_fft.argtypes = [U32, U32, ctypes.c_uint32, U32, U32]
    lib.mrs_doppler_fft.restype = ctypes.c_uint32
    lib.mrs_ingest_line.argtypes = [U32, U32, I32, U32]
    lib.mrs_ingest_line.restype = None
    lib.mrs_cfar.argtypes = [U32, U16, U64, U32, U32]
    lib.mrs_cfar.restype = ctypes.c_uint32
    lib.mrs_nci_encode.argtypes = [ctypes.c_uint64]
    lib.mrs_nci_encode.restype = ctypes.c_uint32
    lib.mrs_nci_decode.argtypes = [ctypes.c_uint32]
    lib.mrs_nci_decode.restype = ctypes.c_uint64
    lib.mrs_bf.argtypes = [U32, I32, I32, ctypes.c_uint32]
    lib.mrs_bf.restype = ctypes.c_uint64
    lib.mrs_dml1.argtypes = [U32, U32, I32, I32, ctypes.c_uint32, ctypes.c_uint32,
                             ctypes.c_uint32, I64, I64]
    lib.mrs_dml1.restype = ctypes.c_uint64
    lib.mrs_dml2.argtypes = [U32, U32, I64, I64]
    lib.mrs_dml2.restype = ctypes.c_uint64
    lib.mrs_bfp_encode.argtypes = [I16, I16, U32]
    lib.mrs_bfp_decode.argtypes = [U32, I16, I16]
    lib.mrs_bfp_decode.restype = ctypes.c_int
    lib.mrs_pcw_summary.argtypes = [ctypes.c_uint32] * 10 + [U32, ctypes.c_uint32]
    lib.mrs_det_pack.argtypes = [ctypes.c_uint32] * 4
    lib.mrs_det_pack.restype = ctypes.c_uint64
    lib.mrs_bf_pack.argtypes = [ctypes.c_uint32, ctypes.c_uint32, ctypes.c_int32, ctypes.c_uint32]
    lib.mrs_bf_pack.restype = ctypes.c_uint64
    lib.mrs_dml1_pack.argtypes = [ctypes.c_uint32, ctypes.c_int32] + [ctypes.c_uint32] * 3
    lib.mrs_dml1_pack.restype = ctypes.c_uint64
    lib.mrs_ddm_demux.argtypes = [ctypes.c_uint32, ctypes.c_uint32, ctypes.c_uint32,
                                  ctypes.c_uint32, U32, U32, I32]
    lib.mrs_ddm_demux.restype = None
    lib.mrs_bf_ddm.argtypes = [U32, I32, I32, ctypes.c_uint32, ctypes.c_int32]
    lib.mrs_bf_ddm.restype = ctypes.c_uint64
    lib.mrs_dml1_ddm.argtypes = [U32, U32, I32, I32, ctypes.c_uint32, ctypes.c_uint32,
                                 ctypes.c_uint32, I64, I64, ctypes.c_int32]
    lib.mrs_dml1_ddm.restype = ctypes.c_uint64
    u32, u64 = ctypes.c_uint32, ctypes.c_uint64
    lib.mrs_pcw_record_ddm.argtypes = [u32, u32, u64, u64, u64, u64, u32, u32, U32, u32, I32]
    lib.mrs_pcw_summary_ddm.argtypes = [u32] * 10 + [U32, u32, u32]
    lib.mrs_dml2.argtypes = [U32, U32, I64, I64]
    lib.mrs_dml2.restype = ctypes.c_uint64
    lib.mrs_dmle.argtypes = [U32, U32, U32, I32, I32, u32, ctypes.c_int32, u32, Int64OrNull,
                             Int64OrNull]
    lib.mrs_dmle.restype = ctypes.c_uint64
    lib.mrs_dmle_pack.argtypes = [u32, u32, ctypes.c_int32, u32, u32]
    lib.mrs_dmle_pack.restype = ctypes.c_uint64
    lib.mrs_pcw_record_full.argtypes = [u32, u32, u64, u64, u64, u64, u32, u32, U32, u32,
                                        ctypes.c_void_p, u64]
    lib.mrs_pcw_summary_full.argtypes = [u32] * 10 + [U32] + [u32] * 4
    return lib


def config(**fields):
    cfg = np.zeros(CFG_WORDS, np.uint32)
    merged = dict(mrs_scene.CFG_DEFAULTS)
    merged.update(mrs_dml_tables.defaults())
    merged.update(fields)
    for name, value in merged.items():
        if name in CFG:
            cfg[CFG[name]] = value & 0xFFFFFFFF
    cfg[EL_CTRL:EL_TAU2 + 1] = EL_RESET
    return cfg


def pack(values):
    i = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return ((i & 0xFFFF) | ((q & 0xFFFF) << 16)).astype(np.uint32)


def unpack(words):
    words = np.asarray(words, np.uint32)
    return (words & 0xFFFF).astype(np.int16) + 1j * (words >> 16).astype(np.int16)


def windows():
    return (np.array(mrs_scene.window_words("hann", 256), np.uint32),
            np.array(mrs_scene.window_words("hann", 128), np.uint32))


def components(words):
    words = np.asarray(words, np.uint32)
    return ((words & 0xFFFF).astype(np.int16).astype(np.int64),
            (words >> 16).astype(np.int16).astype(np.int64))


def interleave(i, q):
    line = np.zeros(2 * len(i), np.int32)
    line[0::2] = i
    line[1::2] = q
    return line


def hann_words(points=256):
    n = np.arange(points)
    return np.minimum(65535, np.floor(65536 * 0.5 * (1 - np.cos(2 * np.pi * n / points)) + 0.5)
                      ).astype(np.uint32)


def run_ingest(lib, cfg, words):
    out = np.zeros(2 * 256, np.int32)
    info = np.zeros(2, np.uint32)
    padded = np.zeros(256, np.uint32)
    padded[:len(words)] = words
    lib.mrs_ingest_line(cfg, padded, out, info)
    n_samp = len(words)
    return out[0:2 * n_samp:2].astype(np.int64), out[1:2 * n_samp:2].astype(np.int64), info


def ingest_reference(words, recip, enable=False, taper=0, threshold=0):
    """Conditioned I and Q, zeroed samples and the mean-free values before saturation"""
    xi, xq = components(words)
    mean_i = (int(xi.sum()) * recip + 2**15) >> 16
    mean_q = (int(xq.sum()) * recip + 2**15) >> 16
    free_i, free_q = xi - mean_i, xq - mean_q
    u_i = np.clip(free_i, -65536, 65535)
    u_q = np.clip(free_q, -65536, 65535)
    hit = (xi * xi + xq * xq > threshold) if enable else np.zeros(len(xi), bool)
    zeros = np.flatnonzero(hit)
    for n in range(len(xi)):
        if hit[n]:
            u_i[n] = u_q[n] = 0
            continue
        distance = np.min(np.abs(zeros - n)) if len(zeros) else 1 << 20
        if 1 <= distance <= taper:
            weight = round(65536 * (1 - np.cos(np.pi * distance / (taper + 1))) / 2)
            u_i[n] = (int(u_i[n]) * weight + 2**15) >> 16
            u_q[n] = (int(u_q[n]) * weight + 2**15) >> 16
    return u_i, u_q, hit, free_i, free_q


def beyond(values, bits):
    return (values < -(1 << (bits - 1))) | (values >= 1 << (bits - 1))


def range_fft_reference(y_i, y_q, window, shift, n_range):
    """Range FFT arithmetic on lines of 256 zero-padded 17-bit samples, one line per row,
    by the integer NumPy model of the range FFT unit test. Returns the kept bins and, per
    line, whether an internal value or a kept bin clamped"""
    lines = []
    for line_i, line_q in zip(y_i, y_q):
        samples = (np.asarray(line_i, np.int64), np.asarray(line_q, np.int64))
        lines.append(range_fft_model.range_fft_detail(samples, window, shift, n_range))
    x_i = np.stack([line["re"] for line in lines])
    x_q = np.stack([line["im"] for line in lines])
    internal = np.array([line["internal"] for line in lines])
    output = np.array([line["output"] for line in lines])
    return x_i, x_q, internal, output


def run_range_fft(lib, cfg, window, y_i, y_q):
    """Model bins of each line (rows of y_i and y_q) and its saturation events"""
    n_range = int(cfg[CFG["n_range"]]) & 0x1FF
    window = np.asarray(window, np.uint32)
    x_i = np.zeros((len(y_i), n_range), np.int64)
    x_q = np.zeros((len(y_i), n_range), np.int64)
    events = np.zeros(len(y_i), np.int64)
    out = np.zeros(256, np.uint32)
    for k in range(len(y_i)):
        events[k] = lib.mrs_range_fft(cfg, window, interleave(y_i[k], y_q[k]), out)
        x_i[k], x_q[k] = components(out[:n_range])
    return x_i, x_q, events


# Transforms

def check_range_fft(lib, rng):
    print("range FFT against the DFT")
    cfg = config(n_samp=256, n_range=256, range_shift=0xFF)
    window = np.full(256, 65535, np.uint32)
    line = pack((rng.standard_normal(256) + 1j * rng.standard_normal(256)) * 3000)
    out = np.zeros(256, np.uint32)
    lib.mrs_range_fft(cfg, window, interleave(*components(line)), out)
    reference = np.fft.fft(unpack(line) * 65535 / 65536) / 256
    error = np.max(np.abs(unpack(out) - reference))
    check(error < 1.5, "largest error %.2f LSB with every stage halved" % error)

    # Saturation is flagged only where a value clamps
    cfg = config(n_samp=256, n_range=256, range_shift=0x00)
    tone = pack(32000 * np.exp(2j * np.pi * 5 * np.arange(256) / 256))
    events = lib.mrs_range_fft(cfg, window, interleave(*components(tone)), out)
    check(events == 1, "unshifted full-scale tone gives one saturation event")


def check_range_fft_17bit(lib, rng):
    print("range FFT on 17-bit samples against an integer NumPy version")
    n = np.arange(256)
    hann = hann_words()
    rect = np.full(256, 65535, np.uint32)
    uneven = rng.integers(0, 65536, 256).astype(np.uint32)

    # Spread lines: uniform 17-bit values, rails among noise, random rails
    uniform = rng.integers(-65536, 65536, (2, 6, 256))
    sparse = np.round(rng.standard_normal((2, 6, 256)) * 4000).astype(np.int64)
    for line in range(6):
        places = rng.choice(256, 12, replace=False)
        sparse[0, line, places[:6]] = -65536
        sparse[0, line, places[6:]] = 65535
        sparse[1, line, places[:3]] = 65535
        sparse[1, line, places[3:9]] = -65536
    rails = np.where(rng.integers(0, 2, (2, 4, 256)) == 1, 65535, -65536)
    spread = np.concatenate([uniform, sparse, rails], axis=1)

    # Concentrated lines: 17-bit tones and rails at the Nyquist bin, all in dropped bins
    off_bin = np.round(65535 * np.exp(2j * np.pi * 200.3 * n / 256))
    on_bin = np.round(65535 * np.exp(2j * np.pi * 192 * n / 256))
    nyquist = np.where(n % 2 == 0, 65535, -65536)
    concentrated = np.stack([
        np.stack([off_bin.real, on_bin.real, nyquist, nyquist]),
        np.stack([off_bin.imag, on_bin.imag, -1 - nyquist, nyquist])]).astype(np.int64)
    spread_n_range = 256
    concentrated_n_range = 128

    for shift in (0xFE, 0xFC):
        for name, window, lines, n_range, spread_lines in (
                ("Hann", hann, spread, spread_n_range, True),
                ("uneven", uneven, spread, spread_n_range, True),
                ("rectangular", rect, concentrated, concentrated_n_range, False)):
            # The 0xFC gain of two takes rails on every sample past 16 bits at the output
            if shift == 0xFC and spread_lines:
                lines = lines[:, :12]
            cfg = config(n_samp=256, n_range=n_range, range_shift=shift)
            got_i, got_q, events = run_range_fft(lib, cfg, window, lines[0], lines[1])
            want_i, want_q, internal, output = range_fft_reference(lines[0], lines[1], window,
                                                                   shift, n_range)
            rails_seen = (np.any(lines == -65536, axis=(0, 2)) & np.any(lines == 65535, axis=(0, 2)))
            check(np.array_equal(got_i, want_i) and np.array_equal(got_q, want_q),
                  "RANGE_SHIFT 0x%02X, %s window: %d lines (%d with -65536 and 65535) agree "
                  "bin for bin" % (shift, name, len(lines[0]), int(rails_seen.sum())))
            check(not np.any(events) and not np.any(internal | output),
                  "RANGE_SHIFT 0x%02X, %s window: no saturation event (model %d, NumPy %d)"
                  % (shift, name, int(np.count_nonzero(events)),
                     int(np.count_nonzero(internal | output))))

    # Kept bins of a 17-bit DC line clamp at the output, one event
    cfg = config(n_samp=256, n_range=256, range_shift=0xFE)
    dc = np.full((1, 256), -65536)
    got_i, got_q, events = run_range_fft(lib, cfg, rect, dc, dc)
    want_i, want_q, internal, output = range_fft_reference(dc, dc, rect, 0xFE, 256)
    check(np.array_equal(got_i, want_i) and np.array_equal(got_q, want_q) and
          events[0] == 1 and output[0] and not internal[0],
          "17-bit DC line: bin 0 at %d, one event, no internal clamp" % got_i[0, 0])

    # Samples past N_s are padding, whatever the line buffer holds
    cfg = config(n_samp=200, n_range=256, range_shift=0xFE)
    line_i, line_q = uniform[0, 0].copy(), uniform[1, 0].copy()
    out = np.zeros(256, np.uint32)
    events = lib.mrs_range_fft(cfg, hann, interleave(line_i, line_q), out)
    line_i[200:] = line_q[200:] = 0
    want_i, want_q, internal, output = range_fft_reference(line_i[None], line_q[None], hann,
                                                           0xFE, 256)
    got_i, got_q = components(out)
    check(np.array_equal(got_i, want_i[0]) and np.array_equal(got_q, want_q[0]) and
          events == int(internal[0] | output[0]),
          "N_s of 200 pads the line with zeros")


def check_doppler_fft(lib, rng):
    print("Doppler FFT against the DFT")
    cfg = config(n_loop=128, doppler_shift=0x7F)
    window = np.full(128, 65535, np.uint32)
    samples = pack((rng.standard_normal(128) + 1j * rng.standard_normal(128)) * 3000)
    out = np.zeros(128, np.uint32)
    lib.mrs_doppler_fft(cfg, window, 0, samples, out)
    reference = np.fft.fft(unpack(samples) * 65535 / 65536) / 128
    error = np.max(np.abs(unpack(out) - reference))
    check(error < 1.5, "largest error %.2f LSB without phase step" % error)

    step = int(np.floor(2**24 * 11 / (12 * 128) + 0.5))
    lib.mrs_doppler_fft(cfg, window, step, samples, out)
    bins = np.arange(128)
    signed = np.where(bins < 64, bins, bins - 128)
    rotated = reference * np.exp(-2j * np.pi * signed * step / 2**24)
    error = np.max(np.abs(unpack(out) - rotated))
    check(error < 1.5, "largest error %.2f LSB with the slot 11 phase step" % error)


def check_chain_sqnr(lib):
    print("range-Doppler chain SQNR on a full-scale tone")
    range_window, doppler_window = windows()
    n_tx, slot = 12, 11
    cfg = config(n_tx=n_tx, n_loop=128, n_samp=256, n_range=256, recip_ns=0,
                 range_shift=0xFE, doppler_shift=0x3F)
    step = mrs_scene.phase_words(n_tx)[slot]
    for rbin, dbin in ((40.37, 63.4), (100.5, -20.25), (7.0, 3.0)):
        n = np.arange(256)
        loops = np.arange(128)
        chirp = loops * n_tx + slot
        tone = 32000 * np.exp(2j * np.pi * (rbin * n[None, :] / 256 +
                                            dbin * chirp[:, None] / (128 * n_tx)))
        words = pack(tone)
        cube = np.zeros((128, 256), complex)
        out = np.zeros(256, np.uint32)
        info = np.zeros(2, np.uint32)
        conditioned = np.zeros(512, np.int32)
        for loop in range(128):
            lib.mrs_ingest_line(cfg, words[loop], conditioned, info)
            lib.mrs_range_fft(cfg, range_window, conditioned, out)
            cube[loop] = unpack(out)
        result = np.zeros((256, 128), complex)
        column = np.zeros(128, np.uint32)
        for r in range(256):
            lib.mrs_doppler_fft(cfg, doppler_window, step, pack(cube[:, r]), column)
            result[r] = unpack(column)

        # Double precision from the same 16-bit input, windows and shifts
        x = unpack(words.ravel()).reshape(128, 256)
        ranged = np.fft.fft(x * range_window / 65536, axis=1) / 128
        doppler = np.fft.fft(ranged * doppler_window[:, None] / 65536, axis=0) / 64
        bins = np.arange(128)
        signed = np.where(bins < 64, bins, bins - 128)
        reference = (doppler * np.exp(-2j * np.pi * signed * step / 2**24)[:, None]).T
        sqnr = 10 * np.log10(np.sum(np.abs(reference) ** 2) /
                             np.sum(np.abs(result - reference) ** 2))
        check(sqnr >= 70, "tone at range %.2f, Doppler %.2f, slot 11: SQNR %.1f dB"
              % (rbin, dbin, sqnr))


# Ingest and beamformer

def full_scale_tones():
    """Off-bin tones of amplitude 32767 on 256 samples, packed"""
    n = np.arange(256)
    tones = []
    for rbin, phase in TONES:
        x = 32767 * np.exp(1j * (2 * np.pi * rbin * n / 256 + phase))
        tones.append(pack(np.floor(x.real + 0.5) + 1j * np.floor(x.imag + 0.5)))
    return tones


def check_ingest(lib, rng):
    print("ingest against an integer NumPy version")
    n_samp, taper, threshold = 64, 5, 20000 ** 2
    cfg = config(n_samp=n_samp, recip_ns=round(65536 / n_samp), intf_ctrl=0x1 | (taper << 8),
                 intf_threshold=threshold)
    x = (rng.standard_normal(n_samp) + 1j * rng.standard_normal(n_samp)) * 3000 + 700 - 400j
    x[20:24] *= 12
    x[50] = 32767 + 100j
    words = pack(x)
    got_i, got_q, info = run_ingest(lib, cfg, words)
    u_i, u_q, hit, _, _ = ingest_reference(words, round(65536 / n_samp), True, taper, threshold)
    check(np.array_equal(got_i, u_i) and np.array_equal(got_q, u_q),
          "DC removal, zeroing and taper agree sample for sample")
    check(info[0] == 1 and info[1] == int(hit.sum()),
          "clip flag %d and %d zeroed samples" % (info[0], info[1]))


def check_ingest_17bit(lib, rng):
    print("ingest of mean-free samples past 16 bits")

    # Full-scale off-bin tones keep x[n] - m exactly
    cfg = config(n_samp=256, recip_ns=256, intf_ctrl=0)
    for (rbin, _), words in zip(TONES, full_scale_tones()):
        got_i, got_q, info = run_ingest(lib, cfg, words)
        xi, xq = components(words)
        mean_i = (int(xi.sum()) * 256 + 2**15) >> 16
        mean_q = (int(xq.sum()) * 256 + 2**15) >> 16
        wide = int(np.count_nonzero(beyond(xi - mean_i, 16)) +
                   np.count_nonzero(beyond(xq - mean_q, 16)))
        check(np.array_equal(got_i, xi - mean_i) and np.array_equal(got_q, xq - mean_q) and
              wide >= 4,
              "tone at bin %.2f, mean (%d, %d): u[n] = x[n] - m on every sample, %d components "
              "past 16 bits, largest %d" % (rbin, mean_i, mean_q, wide,
                                            max(np.abs(got_i).max(), np.abs(got_q).max())))

    # A RECIP_NS above round(65536 / N_s) saturates at 17 bits
    n_samp = 64
    x = np.round(rng.standard_normal(n_samp) * 1500) + 28000 + \
        1j * (np.round(rng.standard_normal(n_samp) * 1500) - 28000)
    x[5:9] = -32768 + 32767j
    x[40:42] = 0
    words = pack(x)
    for recip in (2 * round(65536 / n_samp), 65535):
        cfg = config(n_samp=n_samp, recip_ns=recip, intf_ctrl=0)
        got_i, got_q, _ = run_ingest(lib, cfg, words)
        u_i, u_q, _, free_i, free_q = ingest_reference(words, recip)
        saturated = int(np.count_nonzero(beyond(free_i, 17)) + np.count_nonzero(beyond(free_q, 17)))
        between = int(np.count_nonzero(beyond(free_i, 16) & ~beyond(free_i, 17)) +
                      np.count_nonzero(beyond(free_q, 16) & ~beyond(free_q, 17)))
        check(np.array_equal(got_i, u_i) and np.array_equal(got_q, u_q) and saturated > 0 and
              got_i.min() == -65536 and got_q.max() == 65535,
              "RECIP_NS %d: %d components saturated to 17 bits, %d exact between 16 and 17 bits"
              % (recip, saturated, between))

    # Taper on 17-bit values next to a zeroed run
    n_samp, taper, threshold = 96, 15, 1500000000
    x = np.round(rng.standard_normal(n_samp) * 2000) - 24000 + \
        1j * (np.round(rng.standard_normal(n_samp) * 2000) + 22000)
    x[40:44] = 32767 - 32768j
    x[24:40] = 32767 + 1000j
    x[44:60] = 32767 - 500j
    x[80] = -32768 + 32767j
    x[81:88] = -30000 + 32767j
    words = pack(x)
    cfg = config(n_samp=n_samp, recip_ns=round(65536 / n_samp), intf_ctrl=0x1 | (taper << 8),
                 intf_threshold=threshold)
    got_i, got_q, info = run_ingest(lib, cfg, words)
    u_i, u_q, hit, free_i, free_q = ingest_reference(words, round(65536 / n_samp), True, taper,
                                                     threshold)
    zeros = np.flatnonzero(hit)
    distance = np.min(np.abs(np.arange(n_samp)[:, None] - zeros[None, :]), axis=1)
    tapered = ~hit & (distance >= 1) & (distance <= taper)
    wide_tapered = int(np.count_nonzero(tapered & (beyond(free_i, 16) | beyond(free_q, 16))))
    wide_out = int(np.count_nonzero(beyond(u_i, 16) | beyond(u_q, 16)))
    check(np.array_equal(got_i, u_i) and np.array_equal(got_q, u_q) and wide_tapered >= 8 and
          wide_out > 0 and not np.any(beyond(got_i, 17) | beyond(got_q, 17)),
          "T = 15: %d tapered samples past 16 bits before the taper, %d past 16 bits after, "
          "%d zeroed" % (wide_tapered, wide_out, int(info[1])))
    check(info[1] == len(zeros), "%d zeroed samples counted" % info[1])


def check_range_cube_sqnr(lib):
    print("range cube SQNR of full-scale off-bin tones after DC removal")
    cfg = config(n_samp=256, n_range=256, recip_ns=256, intf_ctrl=0, range_shift=0xFE)
    window = hann_words()
    out = np.zeros(256, np.uint32)
    for (rbin, _), words in zip(TONES, full_scale_tones()):
        conditioned = np.zeros(512, np.int32)
        info = np.zeros(2, np.uint32)
        lib.mrs_ingest_line(cfg, words, conditioned, info)
        events = lib.mrs_range_fft(cfg, window, conditioned, out)
        xi, xq = components(words)
        x = xi + 1j * xq
        reference = np.fft.fft((x - x.mean()) * window / 65536) / 128
        error = unpack(out) - reference
        sqnr = 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))
        check(sqnr >= 70 and events == 0,
              "tone at bin %.2f: SQNR %.1f dB, %d saturation events" % (rbin, sqnr, events))


def check_beamformer(lib, rng):
    print("beamformer against the DFT")
    cfg = config()
    worst = 0.0
    for level in (2**18, 2**9, 7):
        for _ in range(50):
            beam = rng.uniform(0, 64)
            m = np.arange(64)
            row = np.exp(2j * np.pi * beam * m / 64) * level + \
                level * 0.05 * (rng.standard_normal(64) + 1j * rng.standard_normal(64))
            elev = np.exp(2j * np.pi * rng.uniform(0, 8) * np.arange(8) / 8) * level
            values = np.concatenate([row, elev])
            i = np.clip(np.round(values.real), -2**19, 2**19 - 1).astype(np.int32)
            q = np.clip(np.round(values.imag), -2**19, 2**19 - 1).astype(np.int32)
            result = int(lib.mrs_bf(cfg, i, q, 0))
            az_beam = (result >> 20) & 0x3F
            power = np.abs(np.fft.fft(i[:64] + 1j * q[:64])) ** 2
            worst = max(worst, 1 - power[az_beam] / power.max())
    check(worst < 0.05, "azimuth beam within %.1f%% of the largest DFT power" % (100 * worst))


# CFAR

def check_cfar(lib):
    print("CFAR cases")
    cfg = config(n_range=16, cfar_ctrl=0x01084110, cfar_scale=0x0A00)
    encode = lib.mrs_nci_encode
    base = np.full(16 * 128, encode(1000), np.uint16)
    list_out = np.zeros(4096, np.uint64)
    total = np.zeros(1, np.uint32)
    drops = np.zeros(1, np.uint32)

    # A single strong cell with a strong cell in its training window
    grid = base.copy()
    grid[5 * 128 + 10] = encode(1000000)
    grid[5 * 128 + 14] = encode(20000)
    count = lib.mrs_cfar(cfg, grid, list_out, total, drops)
    cells = [(int(e >> 32) & 0xFF, int(e >> 25) & 0x7F) for e in list_out[:count]]
    check((5, 10) in cells and (5, 14) not in cells,
          "strong target detected, weaker cell in its window not (%s)" % cells)

    # Doppler wrap and range bin 0
    grid = base.copy()
    grid[0 * 128 + 127] = encode(500000)
    grid[0 * 128 + 0] = encode(500000)
    count = lib.mrs_cfar(cfg, grid, list_out, total, drops)
    cells = [(int(e >> 32) & 0xFF, int(e >> 25) & 0x7F) for e in list_out[:count]]
    check(cells == [(0, 0)], "equal pair across the wrap keeps bin 0 only (%s)" % cells)

    # L-shaped plateau gives two detections
    grid = base.copy()
    for r, d in ((8, 40), (8, 41), (9, 40)):
        grid[r * 128 + d] = encode(400000)
    count = lib.mrs_cfar(cfg, grid, list_out, total, drops)
    cells = [(int(e >> 32) & 0xFF, int(e >> 25) & 0x7F) for e in list_out[:count]]
    check(cells == [(8, 40)], "L plateau with its corner first gives one detection (%s)" % cells)
    grid = base.copy()
    for r, d in ((8, 42), (9, 40), (9, 41), (9, 42)):
        grid[r * 128 + d] = encode(400000)
    count = lib.mrs_cfar(cfg, grid, list_out, total, drops)
    cells = [(int(e >> 32) & 0xFF, int(e >> 25) & 0x7F) for e in list_out[:count]]
    check(cells == [(8, 42), (9, 40)], "L plateau with two free ends gives two (%s)" % cells)

    # Overflow keeps the largest keys in scan order
    cfg = config(n_range=256, cfar_ctrl=0x01084110, cfar_scale=0x0001)
    grid = np.zeros(256 * 128, np.uint16)
    rng = np.random.default_rng(3)
    for r in range(0, 256, 2):
        for d in range(0, 128, 2):
            grid[r * 128 + d] = encode(int(rng.integers(5000, 500000)))
    count = lib.mrs_cfar(cfg, grid, list_out, total, drops)
    check(total[0] == 8192 and drops[0] == 4096 and count == 4096,
          "8,192 detections give 4,096 kept and 4,096 dropped")
    snr = (list_out[:count] >> np.uint64(16)) & np.uint64(0x1FF)
    order = (list_out[:count] >> np.uint64(32)) * 128 + ((list_out[:count] >> np.uint64(25)) & np.uint64(0x7F))
    check(bool(np.all(np.diff(order.astype(np.int64)) > 0)), "kept list is in scan order")
    check(int(snr.min()) >= 0, "lowest kept SNR %d" % int(snr.min()))


# Block floating point

BFP_RECIP = (2097152, 1864136, 1677722, 1525202, 1398102, 1290556, 1198373, 1118482)


def bfp_exact(c, e, d):
    """Mantissa floor(c / s + 1/2) in exact integers"""
    return np.floor_divide(16 * c + (d << e), d << (e + 1))


def bfp_scale(block):
    """Smallest (e, f) by the bounds U < 127 d 2^e and L <= 129 d 2^e"""
    upper = int(np.max(16 * block))
    lower = int(np.max(-16 * block))
    for e in range(10):
        for f in range(8):
            d = 8 + f
            if upper < 127 * d * 2 ** e and lower <= 129 * d * 2 ** e:
                return e, f
    raise AssertionError("no scale")


def bfp_run(lib, block):
    """Encode and decode one block of 32 components (I, Q of receiver 0, then 1...)"""
    i = np.ascontiguousarray(block[0::2], np.int16)
    q = np.ascontiguousarray(block[1::2], np.int16)
    words = np.zeros(8, np.uint32)
    lib.mrs_bfp_encode(i, q, words)
    out_i = np.zeros(16, np.int16)
    out_q = np.zeros(16, np.int16)
    error = lib.mrs_bfp_decode(words, out_i, out_q)
    decoded = np.zeros(32, np.int64)
    decoded[0::2] = out_i
    decoded[1::2] = out_q
    return words, decoded, error


def bfp_mantissas(words):
    bits = 0
    for n, word in enumerate(words):
        bits |= int(word) << (32 * n)
    values = [(bits >> (32 + 7 * k)) & 0x7F for k in range(32)]
    return np.array([v - 128 if v >= 64 else v for v in values], np.int64)


def check_bfp_reciprocal():
    print("BFP reciprocal divide against exact rounding, every 16-bit value and scale")
    c = np.arange(-32768, 32768, dtype=np.int64)
    wrong = 0
    t_low = t_high = product = 0
    for e in range(10):
        for f in range(8):
            d = 8 + f
            t = (16 * c + (d << e)) >> (e + 1)
            t_low, t_high = min(t_low, int(t.min())), max(t_high, int(t.max()))
            product = max(product, int(np.max(np.abs(t * BFP_RECIP[f]))))
            m = (t * BFP_RECIP[f] + 2 ** 19) >> 24
            wrong += int(np.count_nonzero(m != bfp_exact(c, e, d)))
    check(wrong == 0, "%d of %d cases differ from floor(c / s + 1/2)" % (wrong, 65536 * 80))
    check(t_low >= -2 ** 18 and t_high < 2 ** 18, "T from %d to %d fits 19 signed bits"
          % (t_low, t_high))
    check(product < 2 ** 40, "largest |T R_d| %d fits 41 signed bits" % product)
    check(all(r == -(-2 ** 24 // (8 + f)) for f, r in enumerate(BFP_RECIP)),
          "reciprocals are ceil(2^24 / d)")


def bfp_boundary_blocks(rng):
    blocks = [np.zeros(32, np.int64), np.full(32, 32767), np.full(32, -32768),
              np.tile([32767, -32768], 16)]
    for e in range(10):
        for f in range(8):
            d = 8 + f
            top = -(-127 * d * 2 ** e // 16) - 1
            bottom = -(129 * d * 2 ** e // 16)
            for value in (top, top + 1, bottom, bottom - 1):
                if -32768 <= value <= 32767:
                    block = rng.integers(-abs(value), abs(value) + 1, 32) // 3
                    block[rng.integers(32)] = value
                    blocks.append(block)
    return blocks


def check_bfp(lib, rng):
    print("BFP encoder and decoder")
    blocks = bfp_boundary_blocks(rng)
    for _ in range(4000):
        level = int(2 ** rng.uniform(0, 15))
        blocks.append(np.clip(np.round(rng.standard_normal(32) * level), -32768, 32767)
                      .astype(np.int64))
    for _ in range(500):
        block = np.zeros(32, np.int64)
        block[rng.integers(32)] = rng.integers(-32768, 32768)
        blocks.append(block)

    scale_wrong = mant_wrong = bound_wrong = decode_wrong = 0
    worst = 0.0
    for block in blocks:
        words, decoded, error = bfp_run(lib, block)
        e, f = int(words[0]) & 0xF, (int(words[0]) >> 4) & 7
        d = 8 + f
        step = d * 2.0 ** (e - 3)
        scale_wrong += (e, f) != bfp_scale(block) or (int(words[0]) >> 7) != 0 or error != 0
        m = bfp_mantissas(words)
        mant_wrong += not np.array_equal(m, bfp_exact(block, e, d))
        expected = np.clip((m * d * 2 ** e + 4) >> 3, -32768, 32767)
        decode_wrong += not np.array_equal(decoded, expected)
        limit = step / 2 if e >= 3 else (step + 1) / 2
        gap = np.max(np.abs(decoded - block))
        bound_wrong += gap > limit
        worst = max(worst, gap / step)
    n = len(blocks)
    check(scale_wrong == 0, "%d blocks: scale is the smallest within the bounds (%d wrong)"
          % (n, scale_wrong))
    check(mant_wrong == 0, "mantissas equal exact rounding (%d wrong)" % mant_wrong)
    check(decode_wrong == 0, "decoder gives sat16((m d 2^e + 4) >> 3) (%d wrong)" % decode_wrong)
    check(bound_wrong == 0, "|x - c| within s / 2, or (s + 1) / 2 below e = 3 (%d outside, "
          "largest %.3f steps)" % (bound_wrong, worst))

    # Zero block, bad exponents and reserved bits
    words, decoded, error = bfp_run(lib, np.zeros(32, np.int64))
    check(not words.any() and not decoded.any() and error == 0, "zero block is an all-zero beat")
    out_i = np.zeros(16, np.int16)
    out_q = np.zeros(16, np.int16)
    bad = 0
    for e in range(10, 16):
        words = np.full(8, 0x5A5A5A5A, np.uint32)
        words[0] = (words[0] & ~np.uint32(0xF)) | np.uint32(e)
        out_i[:] = 1
        out_q[:] = 1
        bad += lib.mrs_bfp_decode(words, out_i, out_q) != 1 or out_i.any() or out_q.any()
    check(bad == 0, "exponents 10 to 15 decode as zeros with a format error")
    words, decoded, _ = bfp_run(lib, blocks[10])
    words[0] |= np.uint32(0xFFFFFF80)
    lib.mrs_bfp_decode(words, out_i, out_q)
    check(np.array_equal(out_i, decoded[0::2]) and np.array_equal(out_q, decoded[1::2]),
          "reserved bits are ignored")


# Block model in the BFP format

RC_BASE, DC_BASE = 0x10000000, 0x14000000
BLOCK_SPEC = {"n_tx": 5, "n_loop": 40, "n_samp": 32, "n_range": 16, "recip_ns": 0,
              "range_shift": 0xF8, "doppler_shift": 0x20, "cfar_ctrl": 0x12083330,
              "cfar_scale": 0x0180, "dml_tau_noise": 1026}
BLOCK_TARGETS = [{"range": 3, "doppler": 5, "az": 60, "amp": 0.06},
                 {"range": 8.4, "doppler": -20.5, "az": 140, "amp": 0.05},
                 {"range": 12, "doppler": 40, "az": 100, "amp": 0.05, "phase": 1.1},
                 {"range": 6, "doppler": -50, "az": 190, "amp": 0.04}]


def load_block(lib):
    vp, u32, u64 = ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint64
    lib.mrs_model_new.restype = vp
    lib.mrs_model_free.argtypes = [vp]
    lib.mrs_model_apb_write.argtypes = [vp, u32, u32, u32]
    lib.mrs_model_apb_read.argtypes = [vp, u32, ctypes.POINTER(u32)]
    lib.mrs_model_stream_beat.argtypes = [vp, u64, u32, u32]
    lib.mrs_model_entry_count.argtypes = [vp]
    lib.mrs_model_entry_count.restype = u32
    lib.mrs_model_entry.argtypes = [vp, u32, U32]
    lib.mrs_model_mem_read.argtypes = [vp, u64, ctypes.c_char_p, u64]
    lib.mrs_model_error_range.argtypes = [vp, u64, u64, u32]
    lib.mrs_model_corrupt_range.argtypes = [vp, u64, u64]
    lib.mrs_model_frame_config.argtypes = [vp, u32, U32]
    lib.mrs_model_frame_done.argtypes = [vp, u32]
    lib.mrs_model_register.argtypes = [vp, u32]
    lib.mrs_model_register.restype = u32
    lib.mrs_snap_calibrate.argtypes = [U32, U32, U32, I32, I32]
    lib.mrs_nci_cell.argtypes = [U32, u32]
    lib.mrs_nci_cell.restype = u32
    lib.mrs_pcw_record.argtypes = [u32, u32, u64, u64, u64, u64, u32, u32, U32, u32]


class BlockModel:
    """One instance of the block model, configured as the testbench does"""

    def __init__(self, lib, cfg, small, large):
        self.lib = lib
        self.handle = ctypes.c_void_p(lib.mrs_model_new())
        self.refused = 0
        self.released = 0
        self.write(0x02C, 13)
        self.write(0x024, 0x20000000)
        self.tables(small, 0)
        self.write(0x004, 2)
        self.tables(large, 0)
        self.write(0x004, 0)
        self.configure(cfg)

    def __del__(self):
        self.lib.mrs_model_free(self.handle)

    def write(self, addr, data):
        self.refused += self.lib.mrs_model_apb_write(self.handle, addr, data & 0xFFFFFFFF, 0xF)

    def read(self, addr):
        data = ctypes.c_uint32()
        error = self.lib.mrs_model_apb_read(self.handle, addr, ctypes.byref(data))
        return data.value, error

    def tables(self, tables, table_set):
        for table_id, words in tables.items():
            self.write(0x038, table_id | (table_set << 8))
            self.write(0x03C, 0)
            for word in words:
                self.write(0x040, word)

    def configure(self, cfg):
        for k, word in enumerate(cfg):
            self.write(0x100 + 4 * k, int(word))
        self.write(0x004, 1)

    def stream(self, beats):
        for data, user, last in beats:
            if user >> 15:
                self.release()
            self.lib.mrs_model_stream_beat(self.handle, data, user, last)

    def release(self):
        """Report every summary written so far as done, as its write response would"""
        for words in self.entries()[self.released:]:
            if words[0] >> 30 == 2:
                self.lib.mrs_model_frame_done(self.handle, int(words[0]) & 0xFFFF)
        self.released = self.lib.mrs_model_entry_count(self.handle)

    def memory(self, addr, count):
        buffer = ctypes.create_string_buffer(count)
        self.lib.mrs_model_mem_read(self.handle, addr, buffer, count)
        return np.frombuffer(buffer.raw, np.uint8)

    def entries(self):
        words = np.zeros(8, np.uint32)
        result = []
        for k in range(self.lib.mrs_model_entry_count(self.handle)):
            self.lib.mrs_model_entry(self.handle, k, words)
            result.append(words.copy())
        return result

    def register(self, addr):
        return self.lib.mrs_model_register(self.handle, addr)


def block_setup():
    spec = dict(mrs_dml_tables.defaults())
    spec.update(BLOCK_SPEC)
    fields = mrs_scene.config_words(spec)
    cfg = np.zeros(CFG_WORDS, np.uint32)
    for name, value in fields.items():
        if name in CFG:
            cfg[CFG[name]] = value & 0xFFFFFFFF
    cfg[EL_CTRL:EL_TAU2 + 1] = EL_RESET
    array = mrs_scene.Array(7)
    small = mrs_scene.small_tables(array, BLOCK_SPEC)
    large = mrs_scene.large_tables(array, {})
    words = mrs_scene.frame_samples(array, fields, {"noise": 20, "targets": BLOCK_TARGETS},
                                    np.random.default_rng(5))
    beats = mrs_scene.frame_beats(fields, words)
    return cfg, small, large, beats


def bfp_encode_words(lib, words):
    """Block of 16 sample words"""
    words = np.asarray(words, np.uint32)
    block = np.zeros(8, np.uint32)
    lib.mrs_bfp_encode(np.ascontiguousarray((words & 0xFFFF).astype(np.int16)),
                       np.ascontiguousarray((words >> 16).astype(np.int16)), block)
    return block


def bfp_decode_words(lib, block):
    i = np.zeros(16, np.int16)
    q = np.zeros(16, np.int16)
    lib.mrs_bfp_decode(np.ascontiguousarray(block, np.uint32), i, q)
    return (i.astype(np.int64) & 0xFFFF | (q.astype(np.int64) & 0xFFFF) << 16).astype(np.uint32)


def expected_bfp_frame(lib, cfg, small, large, rc16):
    """Cube images and records of a BFP frame, built from the 16-bit range cube"""
    n_tx, n_loop, n_range = int(cfg[0]), int(cfg[1]), int(cfg[3])
    pairs, groups = (n_tx + 1) // 2, (n_tx + 3) // 4
    rc16 = rc16.view(np.uint32)

    # Range cube: unit (b, p, l), beat 2 (t & 1) + (k & 1)
    rc = np.zeros((n_range // 2 * 6 * 128 * 4, 8), np.uint32)
    for b in range(n_range // 2):
        for t in range(n_tx):
            for l in range(n_loop):
                unit = rc16[((b * 12 + t) * 128 + l) * 32:][:32]
                for r in range(2):
                    beat = ((b * 6 + t // 2) * 128 + l) * 4 + 2 * (t & 1) + r
                    rc[beat] = bfp_encode_words(lib, unit[r::2])

    # Doppler from the decoded tiles, then the Doppler cube per slot and cell
    y = np.zeros((n_range, 128, 192), np.uint32)
    column = np.zeros(128, np.uint32)
    window = np.array(small[1], np.uint32)
    for b in range(n_range // 2):
        for p in range(pairs):
            for j in range(4):
                t, r = 2 * p + (j >> 1), 2 * b + (j & 1)
                if t >= n_tx:
                    continue
                samples = np.zeros((128, 16), np.uint32)
                for l in range(n_loop):
                    samples[l] = bfp_decode_words(lib, rc[((b * 6 + p) * 128 + l) * 4 + j])
                for x in range(16):
                    lib.mrs_doppler_fft(cfg, window, small[2][t],
                                        np.ascontiguousarray(samples[:, x]), column)
                    y[r, :, 16 * t + x] = column
    dc = np.zeros((n_range * 128 * 12, 8), np.uint32)
    nci = np.zeros(256 * 128, np.uint16)
    for r in range(n_range):
        for d in range(128):
            for t in range(n_tx):
                dc[(r * 128 + d) * 12 + t] = bfp_encode_words(lib, y[r, d, 16 * t:16 * t + 16])
            nci[r * 128 + d] = lib.mrs_nci_cell(np.ascontiguousarray(y[r, d]), 16 * n_tx)

    # Detections and records from the decoded snapshots
    detections = np.zeros(4096, np.uint64)
    total = np.zeros(1, np.uint32)
    drops = np.zeros(1, np.uint32)
    count = lib.mrs_cfar(cfg, nci, detections, total, drops)
    records = []
    direction = np.array(large[5], np.uint32)
    pair = np.array(large[6], np.uint32)
    requests = 0
    for seq in range(count):
        det = int(detections[seq])
        r, d, noise = (det >> 32) & 0xFF, (det >> 25) & 0x7F, det & 0xFFFF
        snapshot = np.zeros(192, np.uint32)
        for t in range(4 * groups):
            snapshot[16 * t:16 * t + 16] = bfp_decode_words(lib, dc[(r * 128 + d) * 12 + t])
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        lib.mrs_snap_calibrate(np.array(small[3], np.uint32), np.array(small[4], np.uint32),
                               snapshot, elem_i, elem_q)
        bf = lib.mrs_bf(cfg, elem_i, elem_q, noise)
        products = np.zeros(512, np.int64)
        scalars = np.zeros(4, np.int64)
        dml1 = lib.mrs_dml1(cfg, direction, elem_i[:64].copy(), elem_q[:64].copy(), noise, 0,
                            requests, products, scalars)
        dml2 = 0
        if (dml1 >> 1) & 1:
            requests += 1
            dml2 = lib.mrs_dml2(cfg, pair, products, scalars)
        words = np.zeros(8, np.uint32)
        lib.mrs_pcw_record(0, seq, det, bf, dml1, dml2, 0, 0, words, 0)
        records.append(words)
    return rc, dc, records


def records_of(entries):
    return [e for e in entries if e[0] >> 30 == 1], [e for e in entries if e[0] >> 30 == 2]


def check_block_registers(lib, cfg, small, large):
    print("block model: CUBE_FORMAT, CNT_FORMAT_ERRORS and ID registers")
    model = BlockModel(lib, cfg, small, large)
    value, error = model.read(0x000)
    check(value == 0x4D520105 and not error, "ID reads 0x%08X" % value)
    fresh = BlockModel.__new__(BlockModel)
    fresh.lib, fresh.handle, fresh.refused = lib, ctypes.c_void_p(lib.mrs_model_new()), 0
    check(fresh.read(0x160) == (0, 0), "CUBE_FORMAT resets to 0")
    fresh.write(0x160, 0xFFFFFFFF)
    check(fresh.read(0x160) == (1, 0) and fresh.refused == 0, "CUBE_FORMAT keeps bit 0 only")
    check(model.read(0x160)[0] == 0 and model.lib.mrs_model_apb_write(model.handle, 0x160, 1, 0xF)
          == 1, "CUBE_FORMAT write refused while the set is armed")
    check(fresh.read(0x0B0) == (0, 0) and lib.mrs_model_apb_write(fresh.handle, 0x0B0, 1, 0xF)
          == 1, "CNT_FORMAT_ERRORS reads 0 and refuses writes")


def check_block_bfp(lib):
    cfg, small, large, beats = block_setup()
    check_block_registers(lib, cfg, small, large)
    n_tx, n_range = int(cfg[0]), int(cfg[3])

    print("block model: a BFP frame against the 16-bit frame of the same stream")
    plain = BlockModel(lib, cfg, small, large)
    plain.stream(beats)
    cfg_bfp = cfg.copy()
    cfg_bfp[CFG_CUBE_FORMAT] = 1
    bfp = BlockModel(lib, cfg_bfp, small, large)
    bfp.stream(beats)
    frame_cfg = np.zeros(CFG_WORDS, np.uint32)
    lib.mrs_model_frame_config(bfp.handle, 0, frame_cfg)
    check(frame_cfg[24] == 1 and bfp.refused == 0, "frame context holds CUBE_FORMAT")

    rc16 = plain.memory(RC_BASE, n_range // 2 * 12 * 16384)
    rc, dc, records = expected_bfp_frame(lib, cfg_bfp, small, large, rc16)
    got_rc = bfp.memory(RC_BASE, rc.nbytes).view(np.uint32).reshape(-1, 8)
    check(np.array_equal(got_rc, rc), "range cube: %d blocks at the BFP layout, zero blocks for "
          "slot %d, nothing past loop %d or pair %d" % (len(rc), n_tx, cfg[1], (n_tx + 1) // 2))
    check(not bfp.memory(RC_BASE + rc.nbytes, 65536).any(), "range cube: next range block empty")
    got_dc = bfp.memory(DC_BASE, dc.nbytes).view(np.uint32).reshape(-1, 8)
    check(np.array_equal(got_dc, dc), "Doppler cube: %d blocks, zero blocks for slots %d to 7, "
          "group 2 not written" % (len(dc), n_tx))
    got_records, summaries = records_of(bfp.entries())
    check(len(records) >= 3 and len(got_records) == len(records) and
          all(np.array_equal(a, b) for a, b in zip(got_records, records)),
          "%d records from CFAR, calibration, beamformer and DML on decoded snapshots"
          % len(records))
    flags = (int(summaries[0][3]) >> 16) & 0x1FF if summaries else -1
    check(flags == 0 and bfp.register(0x0B0) == 0, "summary flags 0x%03X, no format error" % flags)

    print("block model: format errors in tile reads")
    tiles = BlockModel(lib, cfg_bfp, small, large)

    def tile_beat(b, p, loop, j):
        return RC_BASE + ((b * 6 + p) * 128 + loop) * 128 + 32 * j

    for addr in (tile_beat(1, 1, 3, 1), tile_beat(1, 1, 7, 2)):
        lib.mrs_model_corrupt_range(tiles.handle, addr, addr + 32)
    addr = tile_beat(2, 0, 5, 0)
    lib.mrs_model_corrupt_range(tiles.handle, addr, addr + 32)
    lib.mrs_model_error_range(tiles.handle, addr, addr + 32, 1)
    lib.mrs_model_corrupt_range(tiles.handle, tile_beat(3, 2, 0, 0), tile_beat(3, 2, 0, 1))
    lib.mrs_model_error_range(tiles.handle, tile_beat(3, 2, 9, 0), tile_beat(3, 2, 9, 1), 1)
    lib.mrs_model_corrupt_range(tiles.handle, tile_beat(4, 0, int(cfg[1]), 0),
                                tile_beat(4, 0, 127, 4))
    tiles.stream(beats)
    count = tiles.register(0x0B0)
    check(count == 2, "CNT_FORMAT_ERRORS %d: a tile with two bad blocks and one beside a read "
          "error count once each" % count)
    err = tiles.register(0x014)
    check(err & 0x202 == 0x202, "ERR_STATUS 0x%03X has TILE_READ and FORMAT" % err)
    cells = tiles.memory(DC_BASE, dc.nbytes).view(np.uint32).reshape(n_range, 128, 12, 8)
    check(not cells[2:4, :, 2:4].any() and not cells[4:6, :, 0:2].any() and
          not cells[6:8, :, 4:6].any() and cells[2:4, :, 0:2].any(),
          "both slots of every failed tile are zero, their neighbours are not")
    got_records, summaries = records_of(tiles.entries())
    flags = (int(summaries[0][3]) >> 16) & 0x1FF
    check(flags & 0x102 == 0x102 and all((r[1] >> 24) & 0x60 == 0x20 for r in got_records),
          "summary flags 0x%03X, records carry flag 5 and not flag 6" % flags)

    print("block model: format errors in snapshot reads")
    snaps = BlockModel(lib, cfg_bfp, small, large)

    def snap_beat(record, beat):
        r, d = int(record[1]) & 0xFF, (int(record[1]) >> 8) & 0x7F
        return DC_BASE + (r * 128 + d) * 384 + 32 * beat

    bad, masked, unread = records[0], records[1], records[2]
    lib.mrs_model_corrupt_range(snaps.handle, snap_beat(bad, 1), snap_beat(bad, 3))
    lib.mrs_model_corrupt_range(snaps.handle, snap_beat(masked, 4), snap_beat(masked, 5))
    lib.mrs_model_error_range(snaps.handle, snap_beat(masked, 4), snap_beat(masked, 5), 1)
    lib.mrs_model_corrupt_range(snaps.handle, snap_beat(unread, 8), snap_beat(unread, 12))
    snaps.stream(beats)
    got_records, summaries = records_of(snaps.entries())
    check(snaps.register(0x0B0) == 1 and snaps.register(0x0A4) == 2,
          "CNT_FORMAT_ERRORS %d, CNT_SNAP_ERRORS %d" % (snaps.register(0x0B0),
                                                        snaps.register(0x0A4)))
    first = got_records[0]
    check((first[1] >> 24) == 0x42 and (first[1] >> 16) & 3 == 1 and first[2] == 0 and
          first[3] == 0, "bad snapshot: flags 0x%02X, count 1, angles zero" % (first[1] >> 24))
    check((got_records[1][1] >> 24) == 0x02, "beat answered with an error is not format-checked")
    check(np.array_equal(got_records[2], records[2]), "blocks of groups not read are not checked")
    flags = (int(summaries[0][3]) >> 16) & 0x1FF
    check(flags == 0x180 and int(summaries[0][5]) & 0xFFFF == 2 and
          snaps.register(0x014) & 0x210 == 0x210,
          "summary flags 0x%03X, read_errors 2, ERR_STATUS SNAP_READ and FORMAT" % flags)
    snaps.write(0x014, 0x200)
    check(snaps.register(0x014) & 0x210 == 0x010 and snaps.refused == 0,
          "writing 1 to ERR_STATUS bit 9 clears FORMAT alone")

    print("block model: corrupted beats of a 16-bit frame are data")
    odd = BlockModel(lib, cfg, small, large)
    lib.mrs_model_corrupt_range(odd.handle, RC_BASE, RC_BASE + 16384)
    odd.stream(beats)
    check(odd.register(0x0B0) == 0 and odd.register(0x014) & 0x200 == 0,
          "no format error in the 16-bit format")

    print("block model: formats change from frame to frame")
    mixed = BlockModel(lib, cfg, small, large)
    mixed.stream(beats)
    mixed.write(0x160, 1)
    mixed.write(0x004, 1)
    mixed.stream(beats)
    mixed.write(0x160, 0)
    mixed.write(0x004, 1)
    mixed.stream(beats)
    frames = [records_of(mixed.entries())[0]]
    plain_records = records_of(plain.entries())[0]
    same = True
    for number, expected in ((0, plain_records), (1, records), (2, plain_records)):
        got = [r for r in frames[0] if r[0] & 0xFFFF == number]
        same &= len(got) == len(expected) and all(
            np.array_equal(a[1:], b[1:]) for a, b in zip(got, expected))
    check(same and mixed.refused == 0, "16-bit, BFP and 16-bit frames give their own records")
    base1 = DC_BASE + 0x2000000
    check(np.array_equal(mixed.memory(base1, dc.nbytes).view(np.uint32).reshape(-1, 8), dc),
          "BFP frame in slot 1 writes its own Doppler cube")


# DML

def row_words(rows, level):
    """Scale complex rows to 20-bit elements"""
    scaled = rows * level
    i = np.clip(np.round(scaled.real), -2**19, 2**19 - 1).astype(np.int32)
    q = np.clip(np.round(scaled.imag), -2**19, 2**19 - 1).astype(np.int32)
    return i, q


def run_dml(lib, cfg, tables, i, q, noise=0, requests=0):
    products = np.zeros(512, np.int64)
    scalars = np.zeros(4, np.int64)
    result = lib.mrs_dml1(cfg, tables[5], np.ascontiguousarray(i), np.ascontiguousarray(q),
                          noise, 0, requests, products, scalars)
    return result, products, scalars


def check_dml(lib, rng, trials):
    array = mrs_scene.Array(7)
    steering = array.steering()
    tables = {k: np.array(v, np.uint32) for k, v in mrs_dml_tables.build(steering).items()}
    k_gain = mrs_dml_tables.cordic_gain()
    cfg = config()

    print("DML1 scalar product PSNR")
    error = 0.0
    count = 0
    for _ in range(20):
        i = rng.integers(-2**19, 2**19, 64).astype(np.int32)
        q = rng.integers(-2**19, 2**19, 64).astype(np.int32)
        _, products, scalars = run_dml(lib, cfg, tables, i, q)
        b = int(scalars[0])
        r = (products[0::2] + 1j * products[1::2]) * 2.0 ** (-b)
        reference = k_gain / 64 * (np.conj(steering) @ (i + 1j * q))
        error += np.sum(np.abs(r - reference) ** 2)
        count += 256
    psnr = 10 * np.log10((k_gain * 2**19) ** 2 / (error / count))
    check(psnr >= 90, "PSNR %.1f dB" % psnr)

    print("DML1 argmax at 10 dB per channel")
    for level in (2**17, 2**10, 24):
        same = near = 0
        for _ in range(trials):
            u = rng.uniform(-0.8, 0.8)
            x = array.steering_at(u)[0]
            noise = np.sqrt(0.1 / 2) * (rng.standard_normal(64) + 1j * rng.standard_normal(64))
            rows = (x + noise) * np.exp(2j * np.pi * rng.uniform())
            i, q = row_words(rows, level / 1.5)
            result, _, _ = run_dml(lib, cfg, tables, i, q)
            index = int(result >> np.uint64(11)) & 0xFF
            reference, _ = mrs_dml_tables.dml1_reference((i + 1j * q)[None, :], steering)
            same += index == reference[0]
            near += abs(index - int(reference[0])) <= 1
        check(same >= 0.99 * trials and near == trials,
              "amplitude %d LSB: %d of %d equal, %d within one" % (level / 1.5, same, trials, near))

    print("DML2 decisions, equal-power coherent pairs 0.7 beamwidths apart at 20 dB")
    pairs = max(trials * 4, 200)
    agree = two_model = two_reference = 0
    tau1, tau2 = 1311 / 65536, 16384 / 4096
    for _ in range(pairs):
        centre = rng.uniform(-0.7, 0.7)
        spacing = 0.7 * 2 / 64
        u1, u2 = centre - spacing / 2, centre + spacing / 2
        rows = array.steering_at(u1)[0] + np.exp(2j * np.pi * rng.uniform()) * array.steering_at(u2)[0]
        rows = rows + np.sqrt(0.01 / 2) * (rng.standard_normal(64) + 1j * rng.standard_normal(64))
        level = 2**16
        i, q = row_words(rows, level)
        result, products, scalars = run_dml(lib, cfg, tables, i, q)
        requested = (int(result) >> 1) & 1
        decision = lib.mrs_dml2(cfg, tables[6], products, scalars) if requested else 0
        model_two = requested and (decision >> 16) & 1
        model_pair = ((decision >> 8) & 0xFF, decision & 0xFF)

        # Double-precision decision with the same thresholds
        x = (i + 1j * q).astype(complex)
        power = np.abs(np.conj(steering) @ x) ** 2 / 64
        energy = np.sum(np.abs(x) ** 2)
        best = int(np.argmax(power))
        p1 = power[best]
        if 0 < best < 255:
            pa, pc = power[best - 1], power[best + 1]
            d = 2 * p1 - pa - pc
            p1 = p1 + (pc - pa) ** 2 / (8 * d) if d > 0 else p1
        wanted = (energy - p1) > tau1 * energy
        a, c, cost, _ = mrs_dml_tables.dml2_reference(x[None, :], steering)[0]
        cost = cost / 64
        reference_two = wanted and (energy - p1) > tau2 * (energy - cost)
        two_model += bool(model_two)
        two_reference += bool(reference_two)
        agree += (bool(model_two) == bool(reference_two)) and \
            (not reference_two or model_pair == (a, c))
    check(agree >= 0.98 * pairs, "%d of %d decisions and pairs agree" % (agree, pairs))
    print("  double precision decides two targets in %d of %d trials, the model in %d"
          % (two_reference, pairs, two_model))
    check(two_reference >= 0.9 * pairs, "double precision takes the two-target hypothesis")


# Elevation DML

class Column:
    """Elevation subarray, heights in half wavelengths with position and phase errors"""

    def __init__(self, seed, position_error=0.04, phase_error=0.1, heights=None, phase=None):
        rng = np.random.default_rng(seed)
        self.heights = np.arange(8) + rng.normal(0, position_error, 8)
        self.phase = rng.normal(0, phase_error, 8)
        if heights is not None:
            self.heights, self.phase = np.asarray(heights, float), np.asarray(phase, float)
        self.grid = (np.arange(EL_STEER) - 31.5) / 32

    def steering_at(self, u, length=8):
        return np.exp(1j * (np.pi * np.outer(np.atleast_1d(u), self.heights[:length]) +
                            self.phase[:length]))

    def steering(self, length=8):
        return self.steering_at(self.grid, length)

    def beamwidth(self, length):
        return 2 / (self.heights[length - 1] - self.heights[0] + 1)


def el_direction_table(steering):
    """Table 7: bit p of d[s][k] in bit k of word 16 s + p"""
    words = mrs_dml_tables.direction_words(steering)
    planes = (words[:, None, :] >> np.arange(16)[None, :, None]) & 1
    return np.sum(planes << np.arange(8), axis=2).astype(np.uint32).ravel()


def el_pair_grid():
    rows = np.arange(EL_STEER)[:, None]
    offsets = np.arange(EL_OFFSETS)[None, :]
    other = (rows + 1 + offsets) % EL_STEER
    read = (offsets < EL_OFFSETS - 1) | (rows < EL_STEER // 2)
    return np.broadcast_to(rows, other.shape), other, read


def el_cross_terms(steering):
    _, other, _ = el_pair_grid()
    return np.einsum("ak,abk->ab", np.conj(steering), steering[other]) / steering.shape[1]


def el_pair_table(steering):
    """Table 8 for the L elements of steering: beta word and gain word of entry 32 a + t"""
    cross = el_cross_terms(steering)
    beta_i = np.clip(np.floor(cross.real * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    beta_q = np.clip(np.floor(cross.imag * 2**15 + 0.5), -32768, 32767).astype(np.int64)
    with np.errstate(divide="ignore", invalid="ignore", over="ignore"):
        gain = np.floor(2**13 / (1 - np.abs(cross) ** 2) + 0.5)
    gain = np.where((np.abs(cross) < 1) & (gain <= 2**18 - 1), gain, 0).astype(np.int64)
    table = np.zeros(2 * EL_STEER * EL_OFFSETS, np.uint32)
    table[0::2] = ((beta_i & 0xFFFF) | ((beta_q & 0xFFFF) << 16)).ravel()
    table[1::2] = gain.ravel()
    return table


def el_tables(column, length):
    return {7: el_direction_table(column.steering()), 8: el_pair_table(column.steering(length))}


def el_config(length, enable=1, tau1=1311, tau_noise=304, tau2=16384):
    cfg = config()
    cfg[EL_CTRL] = (enable & 1) | (length << 8)
    cfg[EL_TAU1], cfg[EL_TAU_NOISE], cfg[EL_TAU2] = tau1, tau_noise, tau2
    return cfg


def el_elements(rng, sub_i, sub_q):
    """72 elements with the subarray at 64 on, and unrelated values everywhere else"""
    elem_i = rng.integers(-2**19, 2**19, 72).astype(np.int32)
    elem_q = rng.integers(-2**19, 2**19, 72).astype(np.int32)
    elem_i[64:64 + len(sub_i)] = sub_i
    elem_q[64:64 + len(sub_q)] = sub_q
    return elem_i, elem_q


def run_dmle(lib, cfg, tables, elem_i, elem_q, noise=0, ddm_exp=0, read_error=0):
    products = np.zeros(2 * EL_STEER, np.int64)
    scalars = np.zeros(11, np.int64)
    result = lib.mrs_dmle(cfg, tables[7], tables[8], np.ascontiguousarray(elem_i, np.int32),
                          np.ascontiguousarray(elem_q, np.int32), noise, ddm_exp, read_error,
                          products, scalars)
    return int(result), products, scalars


def el_fields(result):
    frac = (result >> 7) & 0xFF
    return {"count": (result >> 21) & 3, "index": (result >> 15) & 0x3F,
            "frac": frac - 256 if frac >= 128 else frac, "index2": (result >> 1) & 0x3F,
            "edge": result & 1}


def el_pack(count, index, frac, index2, edge):
    return (count << 21) | (index << 15) | ((frac & 0xFF) << 7) | (index2 << 1) | edge


def el_integer(cfg, tables, elem_i, elem_q, noise=0, ddm_exp=0):
    """Elevation DML in integers, step by step from the datapath description"""
    length = (int(cfg[EL_CTRL]) >> 8) & 0xF
    i = np.zeros(8, np.int64)
    q = np.zeros(8, np.int64)
    i[:length] = elem_i[64:64 + length]
    q[:length] = elem_q[64:64 + length]

    # Block exponent and energy
    u = 0
    for v in np.concatenate([i, q]):
        u |= (int(v) ^ (int(v) >> 19)) & 0x7FFFF
    b = 15 - u.bit_length()
    x, y = (i << b, q << b) if b >= 0 else (i >> -b, q >> -b)
    e_raw = int(np.sum(i * i + q * q))
    e_norm = e_raw << (2 * b) if b >= 0 else e_raw >> (-2 * b)
    energy = (e_norm * length * 88861) >> 23

    # Direction words and CORDIC
    planes = np.asarray(tables[7], np.int64).reshape(EL_STEER, 16)
    d = np.zeros((EL_STEER, 8), np.int64)
    for p in range(16):
        d |= ((planes[:, p:p + 1] >> np.arange(8)) & 1) << p
    quadrant = (d >> 14) & 3
    a = np.choose(quadrant, [4 * x, 4 * y, -4 * x, -4 * y])
    c = np.choose(quadrant, [4 * y, -4 * x, -4 * y, 4 * x])
    for stage in range(14):
        up = ((d >> stage) & 1).astype(bool)
        a_shift, c_shift = a >> stage, c >> stage
        a, c = np.where(up, a - c_shift, a + c_shift), np.where(up, c + a_shift, c - a_shift)
    r_i = (a.sum(axis=1) + 16) >> 5
    r_q = (c.sum(axis=1) + 16) >> 5
    power = [int(v) for v in (r_i * r_i >> 2) + (r_q * r_q >> 2)]

    # Argmax and refinement
    best = int(np.argmax(power))
    edge = best in (0, EL_STEER - 1)
    frac, p1 = 0, power[best]
    if not edge:
        pa, pb, pc = power[best - 1], power[best], power[best + 1]
        big_d, nm = 2 * pb - pa - pc, abs(pc - pa)
        mag = 0
        if big_d:
            h = max(0, big_d.bit_length() - 16)
            mag = ((256 * (nm >> h)) // (big_d >> h) + 1) >> 1
        frac = min(mag, 127) if pc > pa else -mag
        p1 = pb + nm * mag // 1024

    # Residual test
    r1 = max(energy - p1, 0)
    exponent, mantissa = (noise >> 11) & 0x1F, noise & 0x7FF
    n = mantissa if exponent == 0 else (2048 + mantissa) << (exponent - 1)
    shift = 2 * (b - ddm_exp) - 12
    t_n = (int(cfg[EL_TAU_NOISE]) * n) << shift if shift >= 0 else \
        (int(cfg[EL_TAU_NOISE]) * n) >> -shift
    rejected = not edge and (r1 << 16) > int(cfg[EL_TAU1]) * energy and r1 > t_n

    # Pair costs over the read entries
    rows, other, read = el_pair_grid()
    words = np.asarray(tables[8], np.int64).reshape(EL_STEER, EL_OFFSETS, 2)
    beta_i = ((words[..., 0] & 0xFFFF) ^ 0x8000) - 0x8000
    beta_q = ((words[..., 0] >> 16) ^ 0x8000) - 0x8000
    gain = words[..., 1] & 0x3FFFF
    rc_i, rc_q = r_i[other], r_q[other]
    v_i = np.clip((beta_i * rc_i - beta_q * rc_q + 2**14) >> 15, -2**17, 2**17 - 1)
    v_q = np.clip((beta_i * rc_q + beta_q * rc_i + 2**14) >> 15, -2**17, 2**17 - 1)
    w = r_i[rows] * v_i + r_q[rows] * v_q
    p = np.array(power, np.int64)
    sigma = np.maximum(p[rows] + p[other] - (w >> 1), 0)
    cost = np.minimum((sigma * gain) >> 13, 2**32 - 1)
    cost = np.where(read, cost, -1)
    k = int(np.argmax(cost))
    c2 = int(cost.ravel()[k])
    low, high = sorted((k // EL_OFFSETS, int(other.ravel()[k])))
    two = rejected and (r1 << 12) > int(cfg[EL_TAU2]) * max(energy - c2, 0)

    if two:
        result = el_pack(2, low, 0, high, 0)
    else:
        result = el_pack(1, best, frac, 0, int(edge))
    scalars = [b, energy, p1, best, r1, min(t_n, 2**63 - 1), c2, low, high, int(rejected),
               int(two)]
    products = np.stack([r_i, r_q], axis=1).ravel()
    return result, products, scalars


def el_double(x, steering, gain_words, tau1=1311 / 65536, tau2=4.0):
    """Double-precision DML on the same integer elements: argmax, refined P1, best pair
    among the entries with a gain, and the decision without the noise term"""
    length = steering.shape[1]
    y = np.conj(steering) @ x[:length]
    power = np.abs(y) ** 2 / length
    energy = float(np.sum(np.abs(x[:length]) ** 2))
    best = int(np.argmax(power))
    edge = best in (0, EL_STEER - 1)
    p1 = power[best]
    if not edge:
        pa, pb, pc = power[best - 1:best + 2]
        curve = 2 * pb - pa - pc
        p1 = pb + (pc - pa) ** 2 / (8 * curve) if curve > 0 else pb
    rejected = not edge and energy - p1 > tau1 * energy
    rows, other, read = el_pair_grid()
    beta = el_cross_terms(steering)
    with np.errstate(divide="ignore", invalid="ignore"):
        cost = (np.abs(y[rows]) ** 2 + np.abs(y[other]) ** 2 -
                2 * np.real(beta * np.conj(y[rows]) * y[other]))
        cost = cost / (length * (1 - np.abs(beta) ** 2))
    usable = read & (np.asarray(gain_words).reshape(EL_STEER, EL_OFFSETS) > 0)
    cost = np.where(usable, cost, 0)
    k = int(np.argmax(cost))
    c2 = float(cost.ravel()[k])
    pair = tuple(sorted((k // EL_OFFSETS, int(other.ravel()[k]))))
    two = rejected and energy - p1 > tau2 * (energy - c2)
    return best, pair, two


def el_scene(column, rng, targets, level, noise=0.0):
    """Integer subarray of targets (u, amplitude) with random phases and complex noise"""
    x = np.zeros(8, complex)
    for u, amplitude in targets:
        x += amplitude * np.exp(2j * np.pi * rng.uniform()) * column.steering_at(u)[0]
    x += np.sqrt(noise / 2) * (rng.standard_normal(8) + 1j * rng.standard_normal(8))
    sub_i, sub_q = row_words(x, level)
    return sub_i, sub_q


def el_entry(a, c):
    """Table 8 entry of the pair (a, c) as the schedule reads it"""
    rows, other, read = el_pair_grid()
    hit = read & (((rows == a) & (other == c)) | ((rows == c) & (other == a)))
    return int(np.flatnonzero(hit.ravel())[0])


def check_dmle(lib, rng, trials):
    column = Column(19)
    k_gain = mrs_dml_tables.cordic_gain()
    tables = {length: el_tables(column, length) for length in range(3, 9)}

    print("elevation DML tables against the scene tables")
    for name in ("uniform8", "column6"):
        geom = mrs_dmle_tables.dmle_geometry(name)
        padding = (0, 8 - geom.length)
        shipped = Column(0, heights=np.pad(geom.heights, padding),
                         phase=np.pad(geom.phase, padding))
        want = mrs_dmle_tables.tables(geom)
        used = (1 << geom.length) - 1
        direction = el_direction_table(shipped.steering()) & used
        check(np.array_equal(direction, np.array(want[7]) & used) and
              np.array_equal(el_pair_table(shipped.steering(geom.length)), want[8]),
              "%s: tables 7 and 8 equal on the %d populated elements" % (name, geom.length))

    print("elevation DML scalar product PSNR at L = 8")
    cfg = el_config(8)
    steering = column.steering()
    error = 0.0
    for _ in range(20):
        sub_i = rng.integers(-2**19, 2**19, 8).astype(np.int32)
        sub_q = rng.integers(-2**19, 2**19, 8).astype(np.int32)
        elem_i, elem_q = el_elements(rng, sub_i, sub_q)
        _, products, scalars = run_dmle(lib, cfg, tables[8], elem_i, elem_q)
        r = (products[0::2] + 1j * products[1::2]) * 2.0 ** (-int(scalars[0]))
        reference = k_gain / 8 * (np.conj(steering) @ (sub_i + 1j * sub_q))
        error += np.sum(np.abs(r - reference) ** 2)
    psnr = 10 * np.log10((k_gain * 2**19) ** 2 / (error / (20 * EL_STEER)))
    check(psnr >= 90, "PSNR %.1f dB" % psnr)

    print("elevation DML against its integer steps")
    same = 0
    kinds = {"one": 0, "edge": 0, "two": 0}
    count = max(trials, 30)
    for n in range(count):
        length = 3 + n % 6
        cfg = el_config(length, tau1=int(rng.integers(300, 3000)),
                        tau_noise=int(rng.integers(0, 1000)), tau2=int(rng.integers(4096, 40000)))
        targets = [(rng.uniform(-1, 1), 1.0) for _ in range(1 + n % 2)]
        level = 10 ** rng.uniform(1, 5.3)
        sub_i, sub_q = el_scene(column, rng, targets, level, noise=rng.uniform(0, 0.1))
        elem_i, elem_q = el_elements(rng, sub_i, sub_q)
        noise = 0 if n % 3 == 0 else noise_word(int(rng.integers(0, 32)),
                                                int(rng.integers(0, 2048)))
        ddm_exp = 0 if n % 4 else int(rng.integers(-16, 7))
        result, products, scalars = run_dmle(lib, cfg, tables[length], elem_i, elem_q, noise,
                                             ddm_exp)
        want, want_products, want_scalars = el_integer(cfg, tables[length], elem_i, elem_q,
                                                       noise, ddm_exp)
        same += (result == want and np.array_equal(products, want_products) and
                 [int(v) for v in scalars] == want_scalars)
        fields = el_fields(result)
        kinds["two" if fields["count"] == 2 else "edge" if fields["edge"] else "one"] += 1
    check(same == count, "%d of %d detections equal in result, products and scalars, L = 3 to 8"
          % (same, count))
    check(min(kinds.values()) > 0, "one target, edge and two targets all occur (%s)" % kinds)

    print("elevation DML: noiseless single targets on the grid")
    for length in (3, 4, 5, 6, 8):
        cfg = el_config(length)
        vectors = rng.choice(np.arange(2, EL_STEER - 2), 8, replace=False)
        same = ones = 0
        for s in vectors:
            sub_i, sub_q = el_scene(column, rng, [(column.grid[s], 1.0)], 2 ** rng.uniform(8, 18.5))
            elem_i, elem_q = el_elements(rng, sub_i, sub_q)
            fields = el_fields(run_dmle(lib, cfg, tables[length], elem_i, elem_q)[0])
            best, _, _ = el_double(sub_i + 1j * sub_q, column.steering(length),
                                   tables[length][8][1::2])
            same += fields["index"] == best == s
            ones += fields["count"] == 1 and fields["edge"] == 0
        check(same == len(vectors) and ones == len(vectors),
              "L = %d: s* equals the double-precision argmax in %d of %d, count 1 in %d"
              % (length, same, len(vectors), ones))

    print("elevation DML: noiseless pairs off the grid, 1.5 to 2.5 beamwidths apart")
    pair_cases = []
    for length in (4, 6, 8):
        cfg = el_config(length)
        width = column.beamwidth(length)
        cases = max(trials // 5, 8)
        twos = agree = 0
        for _ in range(cases):
            spacing = rng.uniform(1.5, 2.5) * width
            centre = rng.uniform(-0.9 + spacing / 2, 0.9 - spacing / 2)
            targets = [(centre - spacing / 2, 1.0), (centre + spacing / 2, 1.0)]
            sub_i, sub_q = el_scene(column, rng, targets, 2**16)
            elem_i, elem_q = el_elements(rng, sub_i, sub_q)
            result, _, scalars = run_dmle(lib, cfg, tables[length], elem_i, elem_q)
            fields = el_fields(result)
            _, pair, two = el_double(sub_i + 1j * sub_q, column.steering(length),
                                     tables[length][8][1::2])
            twos += fields["count"] == 2 and bool(two)
            agree += (fields["index"], fields["index2"]) == pair
            pair_cases.append((length, elem_i, elem_q, result, int(scalars[6])))
        check(twos == cases and agree == cases,
              "L = %d: count 2 in %d of %d, the double-precision pair in %d"
              % (length, twos, cases, agree))

    print("elevation DML: degenerate pair entries")
    moved = 0
    for length, elem_i, elem_q, result, c2 in pair_cases[-8:]:
        fields = el_fields(result)
        table = {7: tables[length][7], 8: tables[length][8].copy()}
        table[8][2 * el_entry(fields["index"], fields["index2"]) + 1] = 0
        _, _, scalars = run_dmle(lib, el_config(length), table, elem_i, elem_q)
        moved += (int(scalars[7]), int(scalars[8])) != (fields["index"], fields["index2"]) and \
            0 < int(scalars[6]) < c2
    check(moved == 8, "the winning entry with g = 0 loses to the next pair (%d of 8)" % moved)
    length, elem_i, elem_q, result, _ = pair_cases[0]
    table = {7: tables[length][7], 8: tables[length][8].copy()}
    table[8][1::2] = 0
    got, _, scalars = run_dmle(lib, el_config(length), table, elem_i, elem_q)
    check(el_fields(got)["count"] == 1 and scalars[6] == 0 and scalars[9] == 1,
          "a pair scene with every gain 0 keeps one target (C2 %d)" % scalars[6])
    gains = tables[3][8][1::2]
    cfg = el_config(3)
    tried = degenerate_wins = 0
    for n in range(max(trials, 30)):
        targets = [(rng.uniform(-0.9, 0.9), 1.0) for _ in range(1 + n % 2)]
        sub_i, sub_q = el_scene(column, rng, targets, 2**14, noise=0.05)
        elem_i, elem_q = el_elements(rng, sub_i, sub_q)
        _, _, scalars = run_dmle(lib, cfg, tables[3], elem_i, elem_q)
        if scalars[6] > 0:
            tried += 1
            degenerate_wins += gains[el_entry(int(scalars[7]), int(scalars[8]))] == 0
    check(tried > 0 and degenerate_wins == 0 and np.sum(gains == 0) > 0,
          "L = 3: %d of %d entries degenerate, none of them wins in %d scenes"
          % (np.sum(gains == 0), len(gains), tried))

    print("elevation DML: skipped detections")
    length, elem_i, elem_q, result, _ = pair_cases[-1]
    _, products, scalars = run_dmle(lib, el_config(length), tables[length], elem_i, elem_q)
    failed, failed_products, failed_scalars = run_dmle(lib, el_config(length), tables[length],
                                                       elem_i, elem_q, read_error=1)
    off, _, off_scalars = run_dmle(lib, el_config(length, enable=0), tables[length], elem_i,
                                   elem_q)
    idle = run_dmle(lib, el_config(0, enable=0), tables[length], elem_i, elem_q)[0]
    check(result != 0 and failed == 0 and np.array_equal(products, failed_products) and
          np.array_equal(scalars, failed_scalars), "read error gives 0, the steps still run")
    check(off == 0 and np.array_equal(scalars, off_scalars) and idle == 0,
          "ENABLE 0 gives 0, also with LEN 0")
    check(lib.mrs_table_words(7) == 1024 and lib.mrs_table_words(8) == 4096 and
          lib.mrs_table_words(9) == 0, "tables 7 and 8 have 1,024 and 4,096 words")


def check_dmle_fields(lib):
    print("elevation DML record and summary fields")
    det = lib.mrs_det_pack(77, 100, 300, 0x1234)
    bf = lib.mrs_bf_pack(10, 3, -5, 200)
    dml1 = lib.mrs_dml1_pack(130, -7, 0, 0, 0)
    info = np.array([11, -3, 1, -700], np.int32)
    ok = True
    for count, index, frac, index2, edge in ((1, 5, -128, 0, 0), (2, 0, 0, 63, 0), (1, 63, 0, 0, 1),
                                             (1, 42, 127, 0, 0)):
        dmle = lib.mrs_dmle_pack(count, index, frac, index2, edge)
        ok &= dmle == el_pack(count, index, frac, index2, edge)
        for error, format_error in ((0, 0), (1, 0), (0, 1)):
            plain = np.zeros(8, np.uint32)
            words = np.zeros(8, np.uint32)
            lib.mrs_pcw_record_ddm(4, 9, det, bf, dml1, 0, 0x10, error, plain, format_error, info)
            lib.mrs_pcw_record_full(4, 9, det, bf, dml1, 0, 0x10, error, words, format_error,
                                    info.ctypes.data, dmle)
            bits = sum(int(w) << (32 * k) for k, w in enumerate(words))
            base = sum(int(w) << (32 * k) for k, w in enumerate(plain))
            fields = (count | edge << 2 | index << 8 | (frac & 0xFF) << 16 | index2 << 24) << 192
            ok &= bits == base | (0 if error or format_error else fields)
    plain = np.zeros(8, np.uint32)
    words = np.zeros(8, np.uint32)
    lib.mrs_pcw_record(4, 9, det, bf, dml1, 0, 0x10, 0, plain, 0)
    lib.mrs_pcw_record_full(4, 9, det, bf, dml1, 0, 0x10, 0, words, 0, None, 0)
    ok &= np.array_equal(plain, words)
    check(ok, "bits 193:192, 194, 205:200, 215:208 and 221:216 hold the result, zero on a read "
          "or format error, the rest as before")
    plain = np.zeros(8, np.uint32)
    words = np.zeros(8, np.uint32)
    lib.mrs_pcw_summary_ddm(3, 5, 6, 0, 0, 1, 0x81, 0, 0, 1, plain, 1, 1)
    lib.mrs_pcw_summary_full(3, 5, 6, 0, 0, 1, 0x81, 0, 0, 1, words, 1, 1, 1, 4097)
    bits = sum(int(w) << (32 * k) for k, w in enumerate(words))
    base = sum(int(w) << (32 * k) for k, w in enumerate(plain))
    check(bits == base | (1 << 122) | (4097 << 176), "summary flag 10 at bit 122, el_pairs in "
          "bits 188:176")


def fresh_model(lib):
    model = BlockModel.__new__(BlockModel)
    model.lib, model.handle, model.refused = lib, ctypes.c_void_p(lib.mrs_model_new()), 0
    model.released = 0
    return model


def el_snapshot_elements(lib, model, cfg, small, record):
    """Calibrated elements of a record's cell from the model's Doppler cube"""
    r, d = int(record[1]) & 0xFF, (int(record[1]) >> 8) & 0x7F
    if cfg[CFG_CUBE_FORMAT] & 1:
        blocks = model.memory(DC_BASE + (r * 128 + d) * 384, 384).view(np.uint32).reshape(12, 8)
        groups = (int(cfg[CFG["n_tx"]]) + 3) // 4
        snapshot = np.zeros(192, np.uint32)
        for t in range(4 * groups):
            snapshot[16 * t:16 * t + 16] = bfp_decode_words(lib, blocks[t])
    else:
        snapshot = model.memory(DC_BASE + (r * 128 + d) * 768, 768).view(np.uint32).copy()
    elem_i = np.zeros(72, np.int32)
    elem_q = np.zeros(72, np.int32)
    lib.mrs_snap_calibrate(np.array(small[3], np.uint32), np.array(small[4], np.uint32),
                           snapshot, elem_i, elem_q)
    return elem_i, elem_q


def el_word(result):
    fields = el_fields(result)
    return (fields["count"] | fields["edge"] << 2 | fields["index"] << 8 |
            (fields["frac"] & 0xFF) << 16 | fields["index2"] << 24)


def check_block_dmle_registers(lib):
    print("block model: elevation DML registers, commit rule and tables")
    model = fresh_model(lib)
    addresses = (0x170, 0x174, 0x178, 0x17C)
    check([model.read(a) for a in addresses] == [(v, 0) for v in EL_RESET],
          "DMLE_CTRL, DMLE_TAU1, DMLE_TAU_NOISE, DMLE_TAU2 reset to 0x0800, 1311, 304, 16384")
    for addr in addresses:
        model.write(addr, 0xFFFFFFFF)
    check([model.read(a)[0] for a in addresses] == [0xF01, 0xFFFF, 0xFFFF, 0xFFFF] and
          model.refused == 0, "fields ENABLE and LEN, and 16-bit thresholds")

    def commit(ctrl):
        trial = fresh_model(lib)
        trial.write(0x170, ctrl)
        error = lib.mrs_model_apb_write(trial.handle, 0x004, 1, 0xF)
        return error, lib.mrs_model_armed(trial.handle)

    accepted = [length for length in range(16) if commit(1 | length << 8) == (0, 1)]
    refused = [length for length in range(16) if commit(1 | length << 8) == (1, 0)]
    check(accepted == list(range(3, 9)) and refused == [0, 1, 2] + list(range(9, 16)),
          "ENABLE 1 commits with LEN 3 to 8 only, PSLVERR and not armed otherwise")
    check(all(commit(length << 8) == (0, 1) for length in range(16)),
          "LEN is not checked when ENABLE is 0")
    armed = fresh_model(lib)
    armed.write(0x004, 1)
    check(all(lib.mrs_model_apb_write(armed.handle, a, 5, 0xF) == 1 for a in addresses) and
          armed.read(0x174)[0] == 1311, "writes refused while the set is armed")

    model = fresh_model(lib)
    model.write(0x038, 0xFFFFFFFF)
    check(model.read(0x038)[0] == 0x10F, "TBL_SEL keeps ID bits 3:0 and SET")

    def table_write(table_id, index, hold):
        model.write(0x004, 2 if hold else 0)
        model.write(0x038, table_id)
        model.write(0x03C, index)
        return lib.mrs_model_apb_write(model.handle, 0x040, 0x12345678, 0xF)

    model.refused = 0
    results = [table_write(7, 0, False), table_write(8, 0, False), table_write(7, 1023, True),
               table_write(7, 1024, True), table_write(8, 4095, True), table_write(8, 4096, True),
               table_write(9, 0, True), table_write(15, 0, True)]
    check(results == [1, 1, 0, 1, 0, 1, 1, 1] and model.refused == 0,
          "tables 7 and 8 take writes under ANGLE_HOLD up to words 1,023 and 4,095, IDs 9 to 15 "
          "are refused (%s)" % results)


# Two targets in one cell 2.2 elevation beamwidths apart, seen by a subarray that
# takes the first 8 azimuth channels as its column
EL_BLOCK_TARGETS = [{"range": 10, "doppler": 20, "az": 80, "amp": 0.05},
                    {"range": 10, "doppler": 20, "az": 160, "amp": 0.05, "phase": 2.0}]


def el_block_setup():
    spec = dict(mrs_dml_tables.defaults())
    spec.update(BLOCK_SPEC)
    fields = mrs_scene.config_words(spec)
    cfg, small, large, _ = block_setup()
    array = mrs_scene.Array(7)
    small = dict(small)
    small[3] = list(small[3][:64]) + list(range(8))
    words = mrs_scene.frame_samples(array, fields, {"noise": 20,
                                                    "targets": BLOCK_TARGETS + EL_BLOCK_TARGETS},
                                    np.random.default_rng(5))
    column = Column(0, heights=array.az[:8], phase=array.phase[:8])
    return cfg, small, large, mrs_scene.frame_beats(fields, words), column


def check_block_dmle(lib):
    check_block_dmle_registers(lib)
    cfg, small, large, beats, column = el_block_setup()
    length = 6
    el = el_tables(column, length)
    large = dict(large)
    large[7], large[8] = [int(w) for w in el[7]], [int(w) for w in el[8]]
    cfg_on = cfg.copy()
    cfg_on[EL_CTRL] = 1 | length << 8
    cfg_on[EL_TAU1:EL_TAU2 + 1] = EL_RESET[1:]

    for bfp in (0, 1):
        print("block model: a %s frame with elevation DML against the units"
              % ("BFP" if bfp else "16-bit"))
        cfg_off = cfg.copy()
        cfg_off[CFG_CUBE_FORMAT] = bfp
        cfg_el = cfg_on.copy()
        cfg_el[CFG_CUBE_FORMAT] = bfp
        plain = BlockModel(lib, cfg_off, small, large)
        plain.stream(beats)
        model = BlockModel(lib, cfg_el, small, large)
        model.stream(beats)
        plain_records, plain_summaries = records_of(plain.entries())
        records, summaries = records_of(model.entries())
        same = want_pairs = 0
        counts = set()
        for got, base in zip(records, plain_records):
            elem_i, elem_q = el_snapshot_elements(lib, model, cfg_el, small, got)
            result = lib.mrs_dmle(cfg_el, el[7], el[8], elem_i, elem_q, int(got[4]) >> 16, 0, 0,
                                  None, None)
            want = base.copy()
            want[6] = el_word(result)
            same += np.array_equal(got, want)
            want_pairs += el_fields(result)["count"] == 2
            counts.add(el_fields(result)["count"])
        check(model.refused == 0 and len(records) == len(plain_records) >= 3 and
              same == len(records) and not any(r[6] for r in plain_records) and 2 in counts,
              "%d records: the frame without it plus the unit's result in bits 221:192 (counts %s)"
              % (len(records), sorted(counts)))
        if not bfp:
            tdm_records = records
        want = plain_summaries[0].copy()
        want[3] |= 1 << 26
        want[5] |= want_pairs << 16
        check(np.array_equal(summaries[0], want) and not plain_summaries[0][3] >> 26 & 1,
              "summary: flag 10 and el_pairs %d, the rest as without it" % want_pairs)

    print("block model: elevation DML with failed snapshot reads")
    model = BlockModel(lib, cfg_on, small, large)
    r, d = int(records[0][1]) & 0xFF, (int(records[0][1]) >> 8) & 0x7F
    address = DC_BASE + (r * 128 + d) * 768
    lib.mrs_model_error_range(model.handle, address, address + 768, 1)
    model.stream(beats)
    failed, failed_summaries = records_of(model.entries())
    check(failed[0][6] == 0 and (failed[0][1] >> 24) & 2 and
          all(np.array_equal(a[6], b[6]) for a, b in zip(failed[1:], tdm_records[1:])),
          "read error: elevation fields zero, later records unchanged")
    cfg_bfp = cfg_on.copy()
    cfg_bfp[CFG_CUBE_FORMAT] = 1
    model = BlockModel(lib, cfg_bfp, small, large)
    address = DC_BASE + (r * 128 + d) * 384
    lib.mrs_model_corrupt_range(model.handle, address + 32, address + 64)
    model.stream(beats)
    bad = records_of(model.entries())[0][0]
    check(bad[6] == 0 and (bad[1] >> 24) & 0x42 == 0x42, "format error: elevation fields zero")

    print("block model: frames with elevation DML off, on and off")
    mixed = BlockModel(lib, cfg, small, large)
    mixed.stream(beats)
    mixed.write(0x170, int(cfg_on[EL_CTRL]))
    mixed.write(0x004, 1)
    mixed.stream(beats)
    mixed.write(0x170, 0x0F00)
    mixed.write(0x004, 1)
    mixed.stream(beats)
    plain = BlockModel(lib, cfg, small, large)
    plain.stream(beats)
    on = BlockModel(lib, cfg_on, small, large)
    on.stream(beats)
    entries = mixed.entries()
    same = mixed.refused == 0
    for number, expected in ((0, plain.entries()), (1, on.entries()), (2, plain.entries())):
        got = [e for e in entries if e[0] & 0xFFFF == number]
        same &= len(got) == len(expected) and all(
            np.array_equal(a[1:], b[1:]) for a, b in zip(got, expected))
    check(same, "each frame gives the entries of its own setting, LEN 15 unused when off")


# DDM demultiplexer

def ddm_run(lib, m, n_ddm, weak, doppler, snapshot):
    out = np.zeros(192, np.uint32)
    info = np.zeros(4, np.int32)
    lib.mrs_ddm_demux(m, n_ddm, weak, doppler, np.ascontiguousarray(snapshot, np.uint32),
                      out, info)
    return out, [int(v) for v in info]


def ddm_snapshot(slots):
    """Pack an M x 16 array of complex slot samples into a 192-word snapshot"""
    words = np.zeros(192, np.uint32)
    words[:slots.size] = pack(slots.reshape(-1))
    return words


def ddm_reference(m, n_ddm, weak, doppler, snapshot):
    """Integer demultiplexer in Python integers, from the arithmetic as written"""
    x = unpack(snapshot)[:16 * m].reshape(m, 16)
    x_i = [[int(v) for v in row] for row in x.real.astype(np.int64)]
    x_q = [[int(v) for v in row] for row in x.imag.astype(np.int64)]
    w_i = [int(round(65536 * np.cos(2 * np.pi * k / m))) for k in range(m)]
    w_q = [int(round(-65536 * np.sin(2 * np.pi * k / m))) for k in range(m)]
    a_i = [[sum(x_i[p][r] * w_i[p * q % m] - x_q[p][r] * w_q[p * q % m] for p in range(m))
            for r in range(16)] for q in range(m)]
    a_q = [[sum(x_i[p][r] * w_q[p * q % m] + x_q[p][r] * w_i[p * q % m] for p in range(m))
            for r in range(16)] for q in range(m)]
    parts = [a for rows in (a_i, a_q) for row in rows for a in row]
    assert all(-2**36 <= a < 2**36 for a in parts)
    u = 0
    for a in parts:
        u |= a if a >= 0 else -a - 1
    s = max(u.bit_length() - 14, 0)

    def rnd(v):
        return (v + (1 << (s - 1))) >> s if s else v

    big_i = [[rnd(a) for a in row] for row in a_i]
    big_q = [[rnd(a) for a in row] for row in a_q]
    power = [sum(big_i[q][r] ** 2 + big_q[q][r] ** 2 for r in range(16)) for q in range(m)]
    empty = [sum(power[(c + t) % m] for t in range(n_ddm, m)) for c in range(m)]
    q0 = min(range(m), key=lambda c: (empty[c], c))
    second = min(empty[c] for c in range(m) if c != q0)
    out = np.zeros(192, np.uint32)
    for t in range(n_ddm):
        q = (q0 + t) % m
        for r in range(16):
            out[16 * t + r] = (big_i[q][r] & 0xFFFF) | ((big_q[q][r] & 0xFFFF) << 16)
    d_s = doppler if doppler < 64 else doppler - 128
    full = d_s + 128 * q0
    if full >= 64 * m:
        full -= 128 * m
    info = [q0, s - 16, int(second * 256 <= weak * empty[q0]), full]
    return out, info, {"s": s, "u": u, "power": power, "empty": empty, "a_i": a_i, "a_q": a_q}


def ddm_random_slots(rng, m, n_ddm, q0, level, noise):
    """Slot samples of one snapshot with transmitters on sub-bands q0 + t"""
    bands = np.zeros((m, 16), complex)
    for t in range(n_ddm):
        bands[(q0 + t) % m] = level * np.exp(2j * np.pi * rng.random(16))
    bands += noise * (rng.standard_normal((m, 16)) + 1j * rng.standard_normal((m, 16)))
    slots = np.fft.ifft(bands, axis=0)
    peak = np.max(np.abs(np.concatenate([slots.real.ravel(), slots.imag.ravel()])))
    return slots * min(1.0, 32000 / max(peak, 1e-9)) if level or noise else slots


def check_ddm_demux(lib, rng, trials):
    print("DDM demultiplexer against Python integers and the float DFT")
    exact = 0
    total = 0
    worst = 0.0
    cases = []
    for m in range(2, 13):
        for n_ddm in sorted({1, m // 2, m - 1}):
            for _ in range(max(trials // 10, 2)):
                q0 = int(rng.integers(m))
                level = float(10 ** rng.uniform(0.3, 4.5))
                noise = level * float(rng.uniform(0.0, 0.3))
                slots = ddm_random_slots(rng, m, n_ddm, q0, level, noise)
                cases.append((m, n_ddm, int(rng.integers(0, 1024)), int(rng.integers(128)),
                              ddm_snapshot(slots)))
    # Full-scale random words in every slot channel, including -32768
    for _ in range(trials):
        m = int(rng.integers(2, 13))
        words = rng.integers(0, 2**32, 192, dtype=np.uint64).astype(np.uint32)
        cases.append((m, int(rng.integers(1, m)), int(rng.integers(0, 65536)),
                      int(rng.integers(128)), words))

    for m, n_ddm, weak, doppler, words in cases:
        out, info = ddm_run(lib, m, n_ddm, weak, doppler, words)
        ref_out, ref_info, inner = ddm_reference(m, n_ddm, weak, doppler, words)
        total += 1
        if np.array_equal(out, ref_out) and info == ref_info:
            exact += 1
        elif total - exact <= 3:
            print("  mismatch at M %d N_ddm %d: model %s, reference %s" % (m, n_ddm, info,
                                                                        ref_info))

        # Compare with the double-precision DFT across the slots
        x = unpack(words)[:16 * m].reshape(m, 16)
        spectrum = np.fft.fft(x, axis=0)
        s = inner["s"]
        scale = 2.0 ** (16 - s)
        bound = 0.5 + np.sum(np.abs(x.real) + np.abs(x.imag), axis=0).max() * 0.5 / 2.0 ** s
        got = unpack(out)[:16 * n_ddm].reshape(n_ddm, 16)
        want = np.array([spectrum[(info[0] + t) % m] for t in range(n_ddm)]) * scale
        error = max(np.max(np.abs(got.real - want.real)), np.max(np.abs(got.imag - want.imag)))
        worst = max(worst, error / bound)
    check(exact == total, "%d of %d snapshots bit-exact with the integer arithmetic"
          % (exact, total))
    check(worst <= 1.0, "float DFT within the twiddle and rounding bound (worst %.2f of it)"
          % worst)

    # Exponent rule on the model outputs of every case
    ok = True
    for m, n_ddm, weak, doppler, words in cases:
        out, info = ddm_run(lib, m, n_ddm, weak, doppler, words)
        _, _, inner = ddm_reference(m, n_ddm, weak, doppler, words)
        s = info[1] + 16
        parts = [a for rows in (inner["a_i"], inner["a_q"]) for row in rows for a in row]
        largest = max(abs(a) for a in parts)
        outputs = [(a + (1 << (s - 1))) >> s if s else a for a in parts]
        biggest = max(abs(v) for v in outputs)
        ok &= -16 <= info[1] <= 6 and biggest <= 16384 and (s == 0 or biggest >= 8192)
        ok &= (s == 0 and largest < 2**14 + 1) or (s > 0 and largest >= 2**(s + 13))
        ok &= all(-(2**(s + 14)) <= a < 2**(s + 14) for a in parts)
    check(ok, "exponent from -16 to 6, outputs within 16,384 and at least 8,192 when shifted")

    # Zero snapshot
    out, info = ddm_run(lib, 5, 2, 0x400, 3, np.zeros(192, np.uint32))
    check(info == [0, -16, 1, 3] and not out.any(),
          "zero snapshot gives rotation 0, exponent -16, weak, index d_s")
    out, info = ddm_run(lib, 5, 2, 0, 3, np.zeros(192, np.uint32))
    check(info[2] == 1, "zero snapshot is weak even for a factor of 0")

    # Largest band power reaches 2^33
    slots = np.zeros((2, 16), complex)
    slots[:] = -32768 - 32768j
    _, _, inner = ddm_reference(2, 1, 0x400, 0, ddm_snapshot(slots))
    out, info = ddm_run(lib, 2, 1, 0x400, 0, ddm_snapshot(slots))
    check(max(inner["power"]) == 2**33 and info[1] == 2,
          "equal full-scale slots give a band power of exactly 2^33 at exponent 2")

    # Equal empty-band powers resolve to the lowest rotation
    slots = np.zeros((2, 16), complex)
    slots[0] = 1000 + 200j
    ties = []
    for weak in (255, 256):
        _, info = ddm_run(lib, 2, 1, weak, 10, ddm_snapshot(slots))
        ties.append(info)
    check(ties[0][0] == 0 and ties[0][2] == 0 and ties[1][2] == 1,
          "equal powers: rotation 0, weak at 256 and not at 255")

    # Weak threshold exactly at S2 * 256 = w * S1
    boundary = 0
    tried = 0
    for m in (3, 4, 7, 12):
        for _ in range(20):
            slots = ddm_random_slots(rng, m, 1, 0, 0.0, 3000.0)
            words = ddm_snapshot(slots)
            _, ref_info, inner = ddm_reference(m, 1, 0, 0, words)
            best = inner["empty"][ref_info[0]]
            second = sorted(inner["empty"])[1]
            if best == 0:
                continue
            w = -(-second * 256 // best)
            if w > 65535:
                continue
            tried += 1
            below = ddm_run(lib, m, 1, w - 1, 0, words)[1][2]
            at = ddm_run(lib, m, 1, w, 0, words)[1][2]
            boundary += below == 0 and at == 1
    check(tried > 40 and boundary == tried,
          "weak flag turns on exactly at the least w with S2 * 256 <= w * S1 (%d of %d)"
          % (boundary, tried))

    # Channel order and full Doppler index wrap
    order = 0
    wraps = 0
    count = 0
    for m in range(2, 13):
        for q0 in range(m):
            n_ddm = m - 1
            bands = np.zeros((m, 16), complex)
            for t in range(n_ddm):
                bands[(q0 + t) % m] = (t + 1) * 1000 * (1 + 0.5j) + np.arange(16) * 10
            words = ddm_snapshot(np.fft.ifft(bands, axis=0))
            for doppler in (0, 63, 64, 127):
                out, info = ddm_run(lib, m, n_ddm, 0x400, doppler, words)
                got = unpack(out).reshape(12, 16)
                count += 1
                ratios = [np.mean(np.abs(got[t])) for t in range(n_ddm)]
                order += (info[0] == q0 and not got[n_ddm:].any()
                          and all(ratios[t] < ratios[t + 1] for t in range(n_ddm - 1)))
                d_s = doppler if doppler < 64 else doppler - 128
                full = (d_s + 128 * q0 + 64 * m) % (128 * m) - 64 * m
                wraps += info[3] == full and -64 * m <= info[3] < 64 * m
    check(order == count, "transmitter t on channels 16 t to 16 t + 15 for every rotation"
          " (%d of %d)" % (order, count))
    check(wraps == count, "full Doppler index d_s + 128 q0 wrapped to -64 M to 64 M - 1"
          " (%d of %d)" % (wraps, count))
    edge = []
    for m, q0, doppler, want in ((2, 1, 63, -65), (2, 0, 127, -1), (12, 11, 0, -128),
                                 (12, 6, 0, 768 - 1536), (12, 5, 127, 639), (3, 2, 64, -192)):
        bands = np.zeros((m, 16), complex)
        bands[q0] = 5000
        _, info = ddm_run(lib, m, 1, 0x400, doppler, ddm_snapshot(np.fft.ifft(bands, axis=0)))
        edge.append(info[0] == q0 and info[3] == want)
    check(all(edge), "full Doppler index at the wrap edges %s" % edge)


def noise_word(exponent, mantissa):
    return (exponent << 11) | mantissa


def check_ddm_exponent_rules(lib, rng):
    print("DDM exponent in the beamformer SNR and the DML1 noise term")
    array = mrs_scene.Array(7)
    tables = {k: np.array(v, np.uint32) for k, v in
              mrs_dml_tables.build(array.steering()).items()}
    cfg = config()

    # Scaling the noise by 4^k must equal an exponent of -k
    same_bf = same_dml = tried = 0
    requested = 0
    for _ in range(60):
        level = 10 ** rng.uniform(2, 5)
        i = np.round(rng.standard_normal(72) * level).astype(np.int32)
        q = np.round(rng.standard_normal(72) * level).astype(np.int32)
        i[:64] += np.round(level * 3 * np.cos(np.arange(64) * 0.7)).astype(np.int32)
        exponent = int(rng.integers(13, 18))
        mantissa = int(rng.integers(0, 2048))
        for k in (-6, -3, -1, 1, 4, 8):
            if not 1 <= exponent + 2 * k <= 31:
                continue
            tried += 1
            base = noise_word(exponent, mantissa)
            moved = noise_word(exponent + 2 * k, mantissa)
            same_bf += (lib.mrs_bf_ddm(cfg, i, q, base, -k) == lib.mrs_bf(cfg, i, q, moved))
            products = np.zeros(512, np.int64)
            scalars = np.zeros(4, np.int64)
            got = lib.mrs_dml1_ddm(cfg, tables[5], i[:64].copy(), q[:64].copy(), base, 0, 0,
                                   products, scalars, -k)
            want = lib.mrs_dml1(cfg, tables[5], i[:64].copy(), q[:64].copy(), moved, 0, 0,
                                products, scalars)
            same_dml += got == want
            requested += (got >> 1) & 1
    check(tried > 200 and same_bf == tried,
          "beam SNR with e_d equals the SNR with the noise times 4^-e_d (%d of %d)"
          % (same_bf, tried))
    check(same_dml == tried and 0 < requested < tried,
          "DML1 with e_d equals DML1 with the noise times 4^-e_d (%d of %d, %d requests)"
          % (same_dml, tried, requested))

    # Exponent 0 is the TDM result, and the SNR clamps at both ends
    i = np.round(rng.standard_normal(72) * 3000).astype(np.int32)
    q = np.round(rng.standard_normal(72) * 3000).astype(np.int32)
    noise = next(noise_word(e, m) for e in range(31, -1, -1) for m in (1024, 64, 4, 1)
                 if 330 < lib.mrs_bf(cfg, i, q, noise_word(e, m)) & 0x1FF < 479)
    plain = lib.mrs_bf(cfg, i, q, noise)
    snr = plain & 0x1FF
    shifted = [(lib.mrs_bf_ddm(cfg, i, q, noise, e) & 0x1FF) for e in (-16, -1, 0, 1, 6)]
    want = [min(max(snr + 32 * e, 0), 511) for e in (-16, -1, 0, 1, 6)]
    check(shifted[0] == 0 and shifted[-1] == 511 and shifted == want and
          lib.mrs_bf_ddm(cfg, i, q, noise, 0) == plain,
          "beam SNR %d moves by 32 e_d and clamps: %s" % (snr, shifted))


def check_ddm_fields(lib):
    print("DDM record and summary fields")
    det = lib.mrs_det_pack(77, 100, 300, 0x1234)
    bf = lib.mrs_bf_pack(10, 3, -5, 200)
    dml1 = lib.mrs_dml1_pack(130, -7, 0, 0, 0)
    cases = ((0, 0, 0, 0), (11, 6, 1, -768), (3, -16, 0, 767), (5, -1, 1, -28))
    ok = True
    for rotation, exponent, weak, full in cases:
        plain = np.zeros(8, np.uint32)
        words = np.zeros(8, np.uint32)
        lib.mrs_pcw_record(4, 9, det, bf, dml1, 0, 0x10, 0, plain, 0)
        info = np.array([rotation, exponent, weak, full], np.int32)
        lib.mrs_pcw_record_ddm(4, 9, det, bf, dml1, 0, 0x10, 0, words, 0, info)
        bits = sum(int(w) << (32 * k) for k, w in enumerate(words))
        ok &= signed((bits >> 160) & 0xFFF, 12) == full
        ok &= (bits >> 176) & 0xF == rotation
        ok &= signed((bits >> 184) & 0x1F, 5) == exponent
        ok &= (bits >> 63) & 1 == weak
        ok &= bits >> 189 == 0 and (bits >> 172) & 0xF == 0 and (bits >> 180) & 0xF == 0
        mask = ~((0xFFF << 160) | (0xF << 176) | (0x1F << 184) | (1 << 63))
        ok &= bits & mask == sum(int(w) << (32 * k) for k, w in enumerate(plain))
    check(ok, "bits 171:160, 179:176, 188:184 and flag 7 hold the result, the rest as TDM")
    plain = np.zeros(8, np.uint32)
    words = np.zeros(8, np.uint32)
    lib.mrs_pcw_summary(3, 5, 6, 0, 0, 1, 0x81, 0, 0, 1, plain, 1)
    lib.mrs_pcw_summary_ddm(3, 5, 6, 0, 0, 1, 0x81, 0, 0, 1, words, 1, 1)
    bits = sum(int(w) << (32 * k) for k, w in enumerate(words))
    base = sum(int(w) << (32 * k) for k, w in enumerate(plain))
    check(bits == base | (1 << 121) and (base >> 120) & 1,
          "summary flag 9 at bit 121 beside flag 8")


def check_ddm_registers(lib):
    print("block model: DDM registers and commit rule")
    model = BlockModel.__new__(BlockModel)
    model.lib, model.handle, model.refused = lib, ctypes.c_void_p(lib.mrs_model_new()), 0
    check(model.read(0x000) == (0x4D520105, 0), "ID 0x4D520105")
    check([model.read(a) for a in (0x164, 0x168, 0x16C)] == [(0, 0), (1, 0), (0x400, 0)],
          "MIMO_MODE, N_DDM, DDM_WEAK reset to 0, 1, 0x0400")
    for addr in (0x164, 0x168, 0x16C):
        model.write(addr, 0xFFFFFFFF)
    check([model.read(a)[0] for a in (0x164, 0x168, 0x16C)] == [1, 0xF, 0xFFFF] and
          model.read(0x180)[1] == 1, "field widths 1, 4 and 16 bits, 0x180 unmapped")

    def commit(n_tx, mode, n_ddm):
        fresh = BlockModel.__new__(BlockModel)
        fresh.lib, fresh.refused = lib, 0
        fresh.handle = ctypes.c_void_p(lib.mrs_model_new())
        fresh.write(0x100, n_tx)
        fresh.write(0x164, mode)
        fresh.write(0x168, n_ddm)
        error = lib.mrs_model_apb_write(fresh.handle, 0x004, 1, 0xF)
        armed = fresh.read(0x008)[0] >> 1 & 1
        return error == 0 and armed == 1

    accepted = [(m, n) for m in range(0, 16) for n in range(0, 16) if commit(m, 1, n)]
    check(accepted == [(m, n) for m in range(2, 13) for n in range(1, m)],
          "DDM commit accepted exactly for M 2 to 12 and N_ddm 1 to M - 1 (%d pairs)"
          % len(accepted))
    check(all(commit(m, 0, n) for m in (1, 5, 12) for n in (0, 13, 15)) and
          not commit(13, 0, 1), "TDM commit does not check N_DDM")


def check_block_admission(lib):
    print("block model: a frame start waits for the slot of frame n - 2")
    cfg, small, large, beats = block_setup()
    lib.mrs_model_frame_count.argtypes = [ctypes.c_void_p]
    lib.mrs_model_frame_count.restype = ctypes.c_uint32
    start = [k for k, (_, user, _) in enumerate(beats) if user >> 15]
    check(start == [0], "scene frame has one frame start")
    tau = np.zeros(CFG_WORDS, np.uint32)

    # Stream frames 0 and 1, then the start of frame 2 and the beat behind it
    model = BlockModel(lib, cfg, small, large)
    model.stream(beats)
    for data, user, last in beats:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    for data, user, last in beats[:2]:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    frames = lib.mrs_model_frame_count(model.handle)
    check(frames == 2 and model.register(0x018) == 2 and len(model.entries()) % 2 == 0,
          "frame 2 not admitted while frame 0 is not done (%d frames)" % frames)

    # Commit while it waits, then release frame 0
    model.write(0x100 + 4 * CFG["dml_tau1"], 777)
    model.write(0x004, 1)
    armed = model.read(0x008)[0] >> 1 & 1
    lib.mrs_model_frame_done(model.handle, 0)
    lib.mrs_model_frame_config(model.handle, 2, tau)
    check(armed == 1 and lib.mrs_model_frame_count(model.handle) == 3 and
          tau[CFG["dml_tau1"]] == 777 and model.read(0x008)[0] >> 1 & 1 == 0 and
          model.refused == 0,
          "frame 2 admitted when frame 0 is done, with the set committed while it waited")

    # The rest of frame 2 gives the records of frame 0 under the new DML_TAU1
    for data, user, last in beats[2:]:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    records, summaries = records_of(model.entries())
    first = [r for r in records if r[0] & 0xFFFF == 0]
    third = [r for r in records if r[0] & 0xFFFF == 2]
    check(len(summaries) == 3 and len(third) == len(first) and
          all(np.array_equal(a[1:], b[1:]) for a, b in zip(first, third)),
          "frame 2 completes with %d records like frame 0" % len(third))

    # A frame start that aborts frame n - 1 still waits for frame n - 2
    model = BlockModel(lib, cfg, small, large)
    model.stream(beats)
    for data, user, last in beats[:1000]:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    for data, user, last in beats[:1]:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    summaries = records_of(model.entries())[1]
    aborted = len(summaries) == 2 and (int(summaries[1][3]) >> 16) & 1 == 1
    waiting = lib.mrs_model_frame_count(model.handle) == 2
    lib.mrs_model_frame_done(model.handle, 1)
    still = lib.mrs_model_frame_count(model.handle) == 2
    lib.mrs_model_frame_done(model.handle, 0)
    check(aborted and waiting and still and lib.mrs_model_frame_count(model.handle) == 3,
          "frame start aborts frame 1 at once and waits for frame 0, not frame 1")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def wrap_full(index, m):
    return (index + 64 * m) % (128 * m) - 64 * m


def ddm_fields(words):
    """Full Doppler index, rotation, exponent and weak flag of a record"""
    return (signed(int(words[5]), 12), (int(words[5]) >> 16) & 0xF,
            signed(int(words[5]) >> 24, 5), int(words[1]) >> 31)


def ddm_block_setup(case):
    spec = dict(mrs_dml_tables.defaults())
    spec["dml_tau_noise"] = mrs_scene.DDM_TAU_NOISE
    spec.update(case["configs"][0])
    fields = mrs_scene.config_words(spec)
    cfg = np.zeros(CFG_WORDS, np.uint32)
    for name, value in fields.items():
        if name in CFG:
            cfg[CFG[name]] = value & 0xFFFFFFFF
    cfg[EL_CTRL:EL_TAU2 + 1] = EL_RESET
    array = mrs_scene.Array(7)
    small = mrs_scene.small_tables(array, case["table_sets"][0])
    large = mrs_scene.large_tables(array, {})
    words = mrs_scene.frame_samples(array, fields, case["frames"][0],
                                    np.random.default_rng(case["seed"]))
    return cfg, small, large, mrs_scene.frame_beats(fields, words)


def expected_ddm_records(lib, model, cfg, small, large, records):
    """Records rebuilt from the detections and the model's Doppler cube, one unit at a time"""
    m, n_ddm, weak = int(cfg[CFG["n_tx"]]), int(cfg[CFG["n_ddm"]]), int(cfg[CFG["ddm_weak"]])
    direction = np.array(large[5], np.uint32)
    pair = np.array(large[6], np.uint32)
    requests = 0
    expected = []
    for seq, record in enumerate(records):
        r, d = int(record[1]) & 0xFF, (int(record[1]) >> 8) & 0x7F
        det = lib.mrs_det_pack(r, d, int(record[4]) & 0x1FF, int(record[4]) >> 16)
        snapshot = model.memory(DC_BASE + (r * 128 + d) * 768, 768).view(np.uint32).copy()
        demuxed = np.zeros(192, np.uint32)
        info = np.zeros(4, np.int32)
        lib.mrs_ddm_demux(m, n_ddm, weak, d, snapshot, demuxed, info)
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        lib.mrs_snap_calibrate(np.array(small[3], np.uint32), np.array(small[4], np.uint32),
                               demuxed, elem_i, elem_q)
        noise = int(record[4]) >> 16
        bf = lib.mrs_bf_ddm(cfg, elem_i, elem_q, noise, int(info[1]))
        products = np.zeros(512, np.int64)
        scalars = np.zeros(4, np.int64)
        dml1 = lib.mrs_dml1_ddm(cfg, direction, elem_i[:64].copy(), elem_q[:64].copy(), noise,
                                0, requests, products, scalars, int(info[1]))
        dml2 = 0
        if (dml1 >> 1) & 1:
            requests += 1
            dml2 = lib.mrs_dml2(cfg, pair, products, scalars)
        dmle = 0
        if cfg[EL_CTRL] & 1:
            dmle = lib.mrs_dmle(cfg, np.array(large[7], np.uint32), np.array(large[8], np.uint32),
                                elem_i, elem_q, noise, int(info[1]), 0, None, None)
        words = np.zeros(8, np.uint32)
        lib.mrs_pcw_record_full(0, seq, det, bf, dml1, dml2, 0, 0, words, 0,
                                info.ctypes.data, dmle)
        expected.append(words)
    return expected


def check_block_ddm(lib, case):
    print("block model: a DDM frame against the units and the targets")
    cfg, small, large, beats = ddm_block_setup(case)
    m = int(cfg[CFG["n_tx"]])
    model = BlockModel(lib, cfg, small, large)
    model.stream(beats)
    records, summaries = records_of(model.entries())
    expected = expected_ddm_records(lib, model, cfg, small, large, records)
    check(model.refused == 0 and len(records) >= 4 and
          all(np.array_equal(a, b) for a, b in zip(records, expected)),
          "%d records equal demultiplexer, calibration, beamformer, DML and writer units"
          % len(records))
    flags = (int(summaries[0][3]) >> 16) & 0x3FF
    check(len(summaries) == 1 and flags == 0x200, "summary flags 0x%03X: flag 9 alone" % flags)

    # Every target is found at its full Doppler index
    found = []
    for target in case["frames"][0]["targets"]:
        full = int(round(target["doppler"]))
        d_s = (full + 64) % 128 - 64
        hits = [ddm_fields(r) for r in records
                if int(r[1]) & 0xFF == round(target["range"]) and (int(r[1]) >> 8) & 0x7F
                == d_s % 128]
        found.append(bool(hits) and hits[0][:2] == (full, (full - d_s) // 128 % m) and
                     hits[0][3] == 0)
    check(all(found), "targets at full Doppler %s found with their rotation, none weak"
          % [t["doppler"] for t in case["frames"][0]["targets"]])

    # A failed snapshot read gives rotation 0, exponent 0, no weak flag and d_s
    failed = BlockModel(lib, cfg, small, large)
    r, d = int(records[0][1]) & 0xFF, (int(records[0][1]) >> 8) & 0x7F
    address = DC_BASE + (r * 128 + d) * 768
    lib.mrs_model_error_range(failed.handle, address, address + 768, 1)
    failed.stream(beats)
    bad = records_of(failed.entries())[0][0]
    check((int(bad[1]) >> 24) & 0x82 == 0x02 and ddm_fields(bad) == (signed(d, 7), 0, 0, 0),
          "read error: flags 0x%02X, fields %s for bin %d" % (int(bad[1]) >> 24, ddm_fields(bad), d))

    # The BFP format finds the same rotations and indices
    cfg_bfp = cfg.copy()
    cfg_bfp[CFG_CUBE_FORMAT] = 1
    bfp = BlockModel(lib, cfg_bfp, small, large)
    bfp.stream(beats)
    bfp_records = records_of(bfp.entries())[0]
    check([ddm_fields(r)[:2] for r in bfp_records] == [ddm_fields(r)[:2] for r in records],
          "BFP frame: same full indices and rotations")

    # Elevation DML after the demultiplexer, with the detection's exponent
    print("block model: a DDM frame with elevation DML")
    large = dict(large)
    tables = el_tables(Column(19), 8)
    large[7], large[8] = [int(w) for w in tables[7]], [int(w) for w in tables[8]]
    cfg_el = cfg.copy()
    cfg_el[EL_CTRL:EL_TAU2 + 1] = (0x0801, 1311, 304 * 12, 16384)
    model = BlockModel(lib, cfg_el, small, large)
    model.stream(beats)
    records, summaries = records_of(model.entries())
    expected = expected_ddm_records(lib, model, cfg_el, small, large, records)
    check(model.refused == 0 and len(records) >= 4 and
          all(np.array_equal(a, b) for a, b in zip(records, expected)) and
          all(r[6] for r in records),
          "%d records equal the units with mrs_dmle on the demultiplexed elements" % len(records))
    flags = (int(summaries[0][3]) >> 16) & 0x7FF
    check(flags == 0x600, "summary flags 0x%03X: flags 9 and 10" % flags)

    # With DMLE_TAU1 and DMLE_TAU2 at 0 a record has two targets exactly when R1 > T_n, so
    # a DMLE_TAU_NOISE between the two noise terms shows which exponent the block took
    chosen = None
    for seq, record in enumerate(records):
        r, d = int(record[1]) & 0xFF, (int(record[1]) >> 8) & 0x7F
        snapshot = model.memory(DC_BASE + (r * 128 + d) * 768, 768).view(np.uint32).copy()
        demuxed = np.zeros(192, np.uint32)
        info = np.zeros(4, np.int32)
        lib.mrs_ddm_demux(m, int(cfg[CFG["n_ddm"]]), int(cfg[CFG["ddm_weak"]]), d, snapshot,
                          demuxed, info)
        elem_i = np.zeros(72, np.int32)
        elem_q = np.zeros(72, np.int32)
        lib.mrs_snap_calibrate(np.array(small[3], np.uint32), np.array(small[4], np.uint32),
                               demuxed, elem_i, elem_q)
        probe = cfg_el.copy()
        probe[EL_TAU1:EL_TAU2 + 1] = (0, 4096, 0)
        noise = int(record[4]) >> 16
        own = run_dmle(lib, probe, tables, elem_i, elem_q, noise, int(info[1]))[2]
        zero = run_dmle(lib, probe, tables, elem_i, elem_q, noise, 0)[2]
        terms = sorted((own[5] / 4096, zero[5] / 4096))
        if info[1] != 0 and own[4] > 0 and 0 < own[3] < EL_STEER - 1:
            tau = int(np.sqrt(own[4] / max(terms[1], 1e-30) * own[4] / max(terms[0], 1e-30)))
            if 0 < tau < 65536 and terms[0] * tau < own[4] < terms[1] * tau:
                chosen = (seq, tau)
                break
    found = chosen is not None
    if found:
        cfg_el[EL_TAU1:EL_TAU2 + 1] = (0, chosen[1], 0)
        model = BlockModel(lib, cfg_el, small, large)
        model.stream(beats)
        records = records_of(model.entries())[0]
        expected = expected_ddm_records(lib, model, cfg_el, small, large, records)
        found = all(np.array_equal(a, b) for a, b in zip(records, expected))
    check(found, "noise term of record %s decided with the DDM exponent (DMLE_TAU_NOISE %s)"
          % ((chosen[0], chosen[1]) if chosen else ("none", "not found")))


# Error of a Doppler output near half scale against the exact phase step. The
# window, twiddles and phase rotation are 16-bit, which gives up to about 1.7 LSB.
SLOT_ERROR = 2.0


def ddm_slot_reference(z, window, m, n_loop, d):
    """Doppler bin d of every slot: windowed DFT over loops with the exact phase step"""
    d_s = d if d < 64 else d - 128
    loops = np.arange(n_loop)
    kernel = window[:n_loop] * np.exp(-2j * np.pi * loops * d / 128)
    slots = np.array([kernel @ z[p::m][:n_loop] for p in range(m)])
    steps = np.exp(-2j * np.pi * np.arange(m) * d_s / (128 * m))
    return slots * steps[:, None]


def check_ddm_reference(lib, case, trials):
    print("DDM chain against the double-precision 128 M-point FFT of every receiver")
    spec = case["reference"]
    rng = np.random.default_rng(spec["seed"])
    array = mrs_scene.Array(7)
    repeats = max(1, trials // 25)
    counts = dict(cases=0, rotation=0, index=0, slots=0, channels=0, weak=0, wraps=0, far=0)
    worst_slot = worst_ratio = 0.0
    squares = 0.0
    parts = 0
    for m in spec["m"]:
        phase = mrs_scene.phase_words(m)
        for n_ddm in sorted({1, m - 1}):
            for n_loop in spec["n_loop"]:
                window_words = np.array(mrs_scene.window_words("hann", 128, n_loop), np.uint32)
                window = window_words / 65536.0
                for grid in (0.0, float(spec["off_grid"])):
                    for _ in range(repeats):
                        # Draw a target anywhere in the 128 M bins
                        q_true = int(rng.integers(m))
                        d_true = int(rng.integers(-60, 60))
                        full = wrap_full(d_true + 128 * q_true, m)
                        target = {"doppler": full + float(rng.uniform(-grid, grid)),
                                  "az": float(rng.uniform(20, 235)), "amp": spec["amp"],
                                  "phase": float(rng.uniform(0, 2 * np.pi))}
                        chirps = mrs_scene.ddm_chirps(array, m, n_ddm, n_loop, [target])
                        words = mrs_scene.pack_words(chirps)
                        z = unpack(words.ravel()).reshape(words.shape)
                        d = d_true % 128

                        # Halve the first stages so that the peak lands near half scale
                        slots_ref = ddm_slot_reference(z, window, m, n_loop, d)
                        peak = np.max(np.abs(np.concatenate([slots_ref.real, slots_ref.imag])))
                        halved = min(max(int(np.ceil(np.log2(peak / 16384))), 0), 7)
                        slots_ref /= 2 ** halved
                        cfg = config(n_tx=m, n_loop=n_loop, doppler_shift=(1 << halved) - 1)

                        # Run every slot column through the Doppler model
                        snapshot = np.zeros(192, np.uint32)
                        clamps = 0
                        for p in range(m):
                            for x in range(16):
                                column = np.zeros(128, np.uint32)
                                column[:n_loop] = words[p::m, x][:n_loop]
                                out = np.zeros(128, np.uint32)
                                clamps += lib.mrs_doppler_fft(cfg, window_words, phase[p], column,
                                                              out)
                                snapshot[16 * p + x] = out[d]
                        slot_error = unpack(snapshot[:16 * m]).reshape(m, 16) - slots_ref
                        slot_error = max(np.max(np.abs(slot_error.real)),
                                         np.max(np.abs(slot_error.imag)))
                        worst_slot = max(worst_slot, slot_error)
                        counts["slots"] += slot_error <= SLOT_ERROR and clamps == 0

                        # Demultiplex, and take the long FFT of every receiver
                        demuxed = np.zeros(192, np.uint32)
                        info = np.zeros(4, np.int32)
                        lib.mrs_ddm_demux(m, n_ddm, 0x400, d, snapshot, demuxed, info)
                        q0, e, weak, index = (int(v) for v in info)
                        weights = np.repeat(window[:n_loop], m)[:, None]
                        spectrum = np.fft.fft(weights * z, 128 * m, axis=0) / 2 ** halved
                        bins = (d_true + 128 * np.arange(m)) % (128 * m)
                        power = np.sum(np.abs(spectrum[bins]) ** 2, axis=1)
                        empty = [sum(power[(c + t) % m] for t in range(n_ddm, m))
                                 for c in range(m)]
                        counts["cases"] += 1
                        counts["rotation"] += q0 == q_true == int(np.argmin(empty))
                        counts["index"] += index == full
                        counts["weak"] += weak == 0
                        counts["wraps"] += q_true + n_ddm > m
                        counts["far"] += abs(full) >= 64

                        # Compare the channels within the rounding of the chain
                        got = unpack(demuxed).reshape(12, 16)
                        want = np.array([spectrum[(d_true + 128 * (q0 + t)) % (128 * m)]
                                         for t in range(n_ddm)]) * 2.0 ** -e
                        bound = 0.5 * np.sqrt(2) + 2.0 ** -e * (
                            m * SLOT_ERROR * np.sqrt(2) +
                            np.sum(np.abs(slots_ref), axis=0) * 0.5 * np.sqrt(2) / 65536)
                        error = np.abs(got[:n_ddm] - want)
                        worst_ratio = max(worst_ratio, float(np.max(error / bound)))
                        squares += float(np.sum(error ** 2))
                        parts += error.size
                        counts["channels"] += bool(np.all(error <= bound)) and \
                            not got[n_ddm:].any()
    total = counts["cases"]
    print("  %d snapshots at M %s, N_ddm 1 and M - 1, N_l %s, on and off the grid; "
          "%d with copies past sub-band M - 1, %d beyond the folded range"
          % (total, spec["m"], spec["n_loop"], counts["wraps"], counts["far"]))
    check(counts["wraps"] > 0 and counts["far"] > total // 2, "copies wrap in %d snapshots"
          % counts["wraps"])
    check(counts["slots"] == total, "slot outputs unclamped and within %.1f LSB a part of the "
          "exact-phase DFT over loops (worst %.2f LSB)" % (SLOT_ERROR, worst_slot))
    check(counts["rotation"] == total, "rotation equals the true sub-band and the long FFT's "
          "least empty-band power (%d of %d)" % (counts["rotation"], total))
    check(counts["index"] == total, "full Doppler index equals the target's bin in 128 M "
          "(%d of %d)" % (counts["index"], total))
    check(counts["weak"] == total, "no noiseless rotation is weak (%d of %d)"
          % (counts["weak"], total))
    check(counts["channels"] == total,
          "channels within 0.71 + 2^-e (2.83 M + 0.71 |Y| / 65536) LSB of the long FFT, "
          "the rest zero (%d of %d, worst %.2f of the bound, RMS error %.2f LSB)"
          % (counts["channels"], total, worst_ratio, np.sqrt(squares / max(parts, 1))))


# Injected-tone self-test

TONE_BASE = 0x184
TONE_WORDS = 10
TONE_CTRL, TONE_ALPHA, TONE_BETA, TONE_SEED, CHECK_CELL, CHECK_ANGLE, SIG_CTRL = range(7)
SIG_EXPECT = 7
STT_STATUS, STT_SIG = 0x0C0, (0x0C4, 0x0C8, 0x0CC)
REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_FRAME_NEXT = 0x004, 0x008, 0x00C, 0x018
REG_CNT_FRAMES, REG_CNT_LINES = 0x080, 0x094
IRQ_SELFTEST = 1 << 5
TONE_SPEC = {"n_tx": 2, "n_loop": 32, "n_samp": 32, "n_range": 16, "recip_ns": 0,
             "range_shift": 0xF8, "doppler_shift": 0x20, "cfar_ctrl": 0x12083330,
             "cfar_scale": 0x0180, "dml_tau_noise": 1026}
TONE_RANGE, TONE_DOPPLER, TONE_AZ = 5, 10, 90
QUARTER_WAVE = np.floor(np.sin(np.pi * np.arange(257) / 512) * 65536 + 0.5).astype(np.int64)


def load_selftest(lib):
    vp, u32, u64 = ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint64
    lib.mrs_crc32.argtypes = [u32, ctypes.c_char_p, u64]
    lib.mrs_crc32.restype = u32
    lib.mrs_tone_samples.argtypes = [u32, u32, u32, ctypes.c_int16, ctypes.c_int16, u32, u32,
                                     I16, I16]
    lib.mrs_tone_noise.argtypes = [u32, u32, u32, I16]
    lib.mrs_tone_cell_match.argtypes = [U32, u32, u32]
    lib.mrs_table_words.argtypes = [u32]
    lib.mrs_table_words.restype = u32
    lib.mrs_model_frame_count.argtypes = [vp]
    lib.mrs_model_frame_count.restype = u32
    lib.mrs_model_frame_info.argtypes = [vp, u32, U32]
    lib.mrs_model_frame_tone_config.argtypes = [vp, u32, U32]
    lib.mrs_model_frame_signatures.argtypes = [vp, u32, U32]
    lib.mrs_model_keep_writes.argtypes = [vp, ctypes.c_int]
    lib.mrs_model_frame_writes.argtypes = [vp, u32, u32, ctypes.c_char_p, u64]
    lib.mrs_model_frame_writes.restype = u64
    lib.mrs_model_selftest_pending.argtypes = [vp]
    lib.mrs_model_reset.argtypes = [vp]
    lib.mrs_model_protect_range.argtypes = [vp, u64, u64]
    lib.mrs_model_vel_tag.argtypes = [vp, ctypes.POINTER(u32), ctypes.POINTER(u32)]


def tone_cos_sin(theta):
    """cos and sin of 2 pi theta / 2^24 with 16 fraction bits, from the quarter-wave table"""
    theta = np.asarray(theta, np.int64) & 0xFFFFFF
    quad = theta >> 22
    alpha = theta & 0x3FFFFF
    k = (alpha + (1 << 13)) >> 14
    f = alpha - (k << 14)
    beta = (f * 51472 + (1 << 18)) >> 19
    sn = QUARTER_WAVE[k] + ((beta * QUARTER_WAVE[256 - k] + (1 << 17)) >> 18)
    cs = QUARTER_WAVE[256 - k] - ((beta * QUARTER_WAVE[k] + (1 << 17)) >> 18)
    cosine = np.select([quad == 0, quad == 1, quad == 2], [cs, -sn, -cs], sn)
    sine = np.select([quad == 0, quad == 1, quad == 2], [sn, cs, -sn], -cs)
    return cosine, sine


def sat16(value):
    return np.clip(value, -32768, 32767)


def tone_reference(alpha, beta, chirp, vi, vq, n):
    cosine, sine = tone_cos_sin((alpha * np.asarray(n, np.int64) + beta * chirp) % (1 << 24))
    ti = sat16((vi * cosine - vq * sine + (1 << 15)) >> 16)
    tq = sat16((vi * sine + vq * cosine + (1 << 15)) >> 16)
    return ti, tq


def noise_reference(seed, bits, beats):
    """Noise of each beat after a reload: (beats, 4) signed components"""
    state = seed & 0xFFFFFFFF
    out = np.zeros((beats, 4), np.int64)
    for k in range(beats):
        for j in range(4):
            word = 0
            for i in range(16):
                bit = ((state >> 31) ^ (state >> 21) ^ (state >> 1) ^ state) & 1
                state = ((state << 1) | bit) & 0xFFFFFFFF
                word |= bit << i
            if bits:
                word &= (1 << bits) - 1
                out[k, j] = word - (1 << bits) if word >> (bits - 1) else word
    return out


def check_tone_helpers(lib, rng):
    print("self-test: CRC-32, tone and noise helpers against independent versions")
    import zlib
    data = rng.integers(0, 256, 4099, dtype=np.uint8).tobytes()
    chained = lib.mrs_crc32(lib.mrs_crc32(0, data[:1000], 1000), data[1000:], len(data) - 1000)
    check(lib.mrs_crc32(0, data, len(data)) == zlib.crc32(data) and
          chained == zlib.crc32(data) and lib.mrs_crc32(0, b"", 0) == 0,
          "mrs_crc32 equals zlib.crc32, chained and over no bytes (0x%08X)" % zlib.crc32(data))

    worst, exact, total = 0.0, True, 0
    for trial in range(40):
        alpha, beta = int(rng.integers(0, 1 << 24)), int(rng.integers(0, 1 << 24))
        chirp = int(rng.integers(0, 1536))
        vi, vq = (int(v) for v in rng.integers(-32768, 32768, 2))
        if trial == 0:
            vi, vq = -32768, -32768
        first, count = int(rng.integers(0, 200)), 56
        ti, tq = np.zeros(count, np.int16), np.zeros(count, np.int16)
        lib.mrs_tone_samples(alpha, beta, chirp, vi, vq, first, count, ti, tq)
        n = np.arange(first, first + count)
        ref_i, ref_q = tone_reference(alpha, beta, chirp, vi, vq, n)
        exact &= np.array_equal(ti, ref_i) and np.array_equal(tq, ref_q)
        phase = 2 * np.pi * ((alpha * n + beta * chirp) % (1 << 24)) / 2**24
        ideal = (vi + 1j * vq) * np.exp(1j * phase)
        ideal = np.clip(ideal.real, -32768, 32767) + 1j * np.clip(ideal.imag, -32768, 32767)
        worst = max(worst, float(np.max(np.abs(ti + 1j * tq.astype(float) - ideal))))
        total += count
    check(exact, "mrs_tone_samples equals the integer reference on %d samples" % total)
    check(worst < 2.5, "tone within %.2f LSB of the exact phasor" % worst)
    ti, tq = np.zeros(4, np.int16), np.zeros(4, np.int16)
    lib.mrs_tone_samples(0, 0, 7, 1234, -4321, 0, 4, ti, tq)
    check(np.all(ti == 1234) and np.all(tq == -4321), "theta zero gives the weight itself")

    same = True
    for seed, bits in ((0x12345678, 16), (0xDEADBEEF, 5), (1, 1), (0x80000001, 0)):
        noise = np.zeros(4 * 300, np.int16)
        lib.mrs_tone_noise(seed, bits, 300, noise)
        same &= np.array_equal(noise.reshape(300, 4), noise_reference(seed, bits, 300))
    check(same, "mrs_tone_noise equals the shift-register reference for 0, 1, 5 and 16 bits")
    noise = np.zeros(4 * 20000, np.int16)
    lib.mrs_tone_noise(0xACE1ACE1, 4, 20000, noise)
    counts = np.bincount(noise.astype(np.int64) + 8, minlength=16)
    check(noise.min() == -8 and noise.max() == 7 and counts.min() > 4500 and
          abs(float(np.var(noise)) - 255 / 12) < 0.6,
          "4-bit noise spans -8 to 7 uniformly, variance %.2f against 255 / 12"
          % float(np.var(noise)))
    lib.mrs_tone_noise(0, 16, 100, noise)
    check(not np.any(noise[:400]), "seed 0 gives no noise")


def tone_tables():
    spec = dict(mrs_dml_tables.defaults())
    spec.update(TONE_SPEC)
    fields = mrs_scene.config_words(spec)
    cfg = np.zeros(CFG_WORDS, np.uint32)
    for name, value in fields.items():
        if name in CFG:
            cfg[CFG[name]] = value & 0xFFFFFFFF
    cfg[EL_CTRL:EL_TAU2 + 1] = EL_RESET
    array = mrs_scene.Array(7)
    small = mrs_scene.small_tables(array, TONE_SPEC)
    large = mrs_scene.large_tables(array, {})
    u = (TONE_AZ - 127.5) / 144.0
    weight = 0.05 * 32767 * array.response(u, 0)
    weight[16 * TONE_SPEC["n_tx"]:] = 0
    small[10] = [int(w) for w in mrs_scene.pack_words(weight)]
    return cfg, small, large, fields


def tone_words(add=0, noise=4, seed=0x1F2E3D4C, check_cell=None, check_angle=None, sig_ctrl=0,
               expect=(0, 0, 0), n_tx=2):
    words = [0] * TONE_WORDS
    words[TONE_CTRL] = (add & 1) | (noise << 8)
    words[TONE_ALPHA] = round(2**24 * TONE_RANGE / 256)
    words[TONE_BETA] = round(2**24 * TONE_DOPPLER / (128 * n_tx)) % (1 << 24)
    words[TONE_SEED] = seed
    words[CHECK_CELL] = (1 << 31 | TONE_RANGE | TONE_DOPPLER << 8 if check_cell is None
                         else check_cell)
    words[CHECK_ANGLE] = TONE_AZ | (3 << 8) if check_angle is None else check_angle
    words[SIG_CTRL] = sig_ctrl
    words[SIG_EXPECT:SIG_EXPECT + 3] = expect
    return words


def tone_model(lib, cfg, small, large, tone, vel=None, keep=True):
    """Block model with both table sets, the tone words and a commit"""
    model = BlockModel.__new__(BlockModel)
    model.lib, model.handle = lib, ctypes.c_void_p(lib.mrs_model_new())
    model.refused, model.released = 0, 0
    lib.mrs_model_keep_writes(model.handle, 1 if keep else 0)
    model.write(0x02C, 13)
    model.write(0x024, 0x20000000)
    model.tables(small, 0)
    model.tables(small, 1)
    model.write(REG_CTRL, 2)
    model.tables(large, 0)
    model.write(REG_CTRL, 0)
    for k, word in enumerate(tone):
        model.write(TONE_BASE + 4 * k, word)
    for k, word in enumerate(vel or []):
        model.write(0x1C0 + 4 * k, word)
    model.configure(cfg)
    return model


def frame_info(model, frame):
    info = np.zeros(4, np.uint32)
    known = model.lib.mrs_model_frame_info(model.handle, frame, info)
    return [int(v) for v in info] if known else None


def frame_signatures(model, frame):
    sig = np.zeros(3, np.uint32)
    known = model.lib.mrs_model_frame_signatures(model.handle, frame, sig)
    return [int(v) for v in sig] if known else None


def frame_writes(model, frame, kind):
    size = model.lib.mrs_model_frame_writes(model.handle, frame, kind, None, 0)
    buffer = ctypes.create_string_buffer(max(size, 1))
    model.lib.mrs_model_frame_writes(model.handle, frame, kind, buffer, size)
    return buffer.raw[:size]


def frame_entries(model, frame):
    return [e for e in model.entries() if int(e[0]) & 0xFFFF == frame]


def summary_of(entries):
    return [e for e in entries if e[0] >> 30 == 2][-1]


def summary_selftest(words):
    """Flags 13 to 15, the three signature outcomes and the cell check"""
    flags = (int(words[3]) >> 29) & 7
    return (flags & 1, flags >> 1 & 1, flags >> 2 & 1,
            [(int(words[6]) >> (16 + 2 * n)) & 3 for n in range(3)], (int(words[6]) >> 24) & 7)


def cube_order_bytes(model, cfg, slot):
    """Range-cube and Doppler-cube units from memory in the order of the signatures"""
    n_tx, n_loop, n_range = int(cfg[0]), int(cfg[1]), int(cfg[3])
    bfp = int(cfg[CFG_CUBE_FORMAT]) & 1
    rc_base = int(cfg[16 + 2 * slot])
    dc_base = int(cfg[20 + 2 * slot])
    rc, dc = [], []
    for loop in range(n_loop):
        for unit in range((n_tx + 1) // 2 if bfp else n_tx):
            for block in range(n_range // 2):
                offset = ((block * (6 if bfp else 12) + unit) * 128 + loop) * 128
                rc.append(model.memory(rc_base + offset, 128).tobytes())
    groups = (n_tx + 3) // 4 if bfp else (n_tx + 1) // 2
    for block in range(n_range // 2):
        for group in range(groups):
            for r in (2 * block, 2 * block + 1):
                for d in range(128):
                    cell = (r * 128 + d) * (384 if bfp else 768)
                    dc.append(model.memory(dc_base + cell + 128 * group, 128).tobytes())
    return b"".join(rc), b"".join(dc)


def tone_stream(lib, fields, small, tone, base_words=None):
    """Beats of a stream frame that carries the tone and noise itself, so that a frame with
    the tone off sees what ingest makes of a frame with the tone on"""
    n_tx, n_loop, n_samp = fields["n_tx"], fields["n_loop"], fields["n_samp"]
    beats_per_line = n_samp // 2
    noise = noise_reference(tone[TONE_SEED], (tone[TONE_CTRL] >> 8) & 0x1F,
                            n_loop * n_tx * 16 * beats_per_line)
    noise = noise.reshape(n_loop, n_tx, 16, beats_per_line, 2, 2)
    weights = np.array(small[10], np.uint32)
    words = np.zeros((n_loop, n_tx, 16, n_samp), np.uint32)
    n = np.arange(n_samp)
    for loop in range(n_loop):
        for slot in range(n_tx):
            for rx in range(16):
                w = int(weights[16 * slot + rx])
                vi, vq = signed(w & 0xFFFF, 16), signed(w >> 16, 16)
                ti, tq = tone_reference(tone[TONE_ALPHA], tone[TONE_BETA], loop * n_tx + slot,
                                        vi, vq, n)
                xi = xq = np.zeros(n_samp, np.int64)
                if base_words is not None:
                    line = base_words[loop, slot, rx]
                    xi = (line & 0xFFFF).astype(np.int16).astype(np.int64)
                    xq = (line >> 16).astype(np.int16).astype(np.int64)
                yi = sat16(xi + ti + noise[loop, slot, rx, :, :, 0].reshape(-1))
                yq = sat16(xq + tq + noise[loop, slot, rx, :, :, 1].reshape(-1))
                words[loop, slot, rx] = ((yi & 0xFFFF) | ((yq & 0xFFFF) << 16)).astype(np.uint32)
    return mrs_scene.frame_beats(fields, words)


def check_selftest_registers(lib, cfg, small, large):
    print("self-test: registers, commit checks, CTRL.SELFTEST and table 10")
    model = tone_model(lib, cfg, small, large, [0] * TONE_WORDS)
    fresh = BlockModel.__new__(BlockModel)
    fresh.lib, fresh.handle, fresh.refused = lib, ctypes.c_void_p(lib.mrs_model_new()), 0
    resets = [fresh.read(TONE_BASE + 4 * k) for k in range(TONE_WORDS)]
    results = [fresh.read(a) for a in (STT_STATUS,) + STT_SIG]
    check(all(r == (0, 0) for r in resets + results), "self-test registers reset to 0")
    masks = [0x1F01, 0xFFFFFF, 0xFFFFFF, 0xFFFFFFFF, 0x801F7FFF, 0x01FFFFFF, 0x7,
             0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF]
    kept = []
    for k in range(TONE_WORDS):
        fresh.write(TONE_BASE + 4 * k, 0xFFFFFFFF)
        kept.append(fresh.read(TONE_BASE + 4 * k)[0])
    check(kept == masks and fresh.refused == 0, "pending words keep their fields only")
    refused = [lib.mrs_model_apb_write(fresh.handle, a, 1, 0xF) for a in
               (0x180, 0x1AC, 0x1BC, STT_STATUS) + STT_SIG]
    unmapped = [fresh.read(a)[1] for a in (0x180, 0x1AC, 0x1BC)]
    check(refused == [1] * 7 and unmapped == [1] * 3,
          "0x180 and 0x1AC to 0x1BC unmapped, STT registers refuse writes")
    check(lib.mrs_model_apb_write(model.handle, TONE_BASE, 1, 0xF) == 1,
          "TONE_CTRL write refused while the set is armed")

    # Commit checks
    def commit(words):
        probe = BlockModel.__new__(BlockModel)
        probe.lib, probe.handle = lib, ctypes.c_void_p(lib.mrs_model_new())
        for k, word in enumerate(cfg):
            lib.mrs_model_apb_write(probe.handle, 0x100 + 4 * k, int(word), 0xF)
        for k, word in enumerate(words):
            lib.mrs_model_apb_write(probe.handle, TONE_BASE + 4 * k, word, 0xF)
        return lib.mrs_model_apb_write(probe.handle, REG_CTRL, 1, 0xF)
    n_range = int(cfg[3])
    cases = [((1 << 31) | (n_range - 1), 0, 0), ((1 << 31) | n_range, 0, 1), (n_range, 0, 0),
             (0x10 << 16, 0, 1), (0x11 << 16, 0, 0), (0x0F << 16, 0, 0), (0, 16 << 8, 0),
             (0, 17 << 8, 1), (0, 31 << 8, 1)]
    outcome = []
    for cell, ctrl, expected in cases:
        words = [0] * TONE_WORDS
        words[CHECK_CELL], words[TONE_CTRL] = cell, ctrl
        outcome.append(commit(words) == expected)
    check(all(outcome), "commit refused for RANGE at N_r with ENABLE, K of -16 and NOISE above "
          "16, accepted otherwise (%d cases)" % len(cases))

    # SELFTEST pending before a commit, reads back, a write of 0 does nothing
    probe = BlockModel.__new__(BlockModel)
    probe.lib, probe.handle, probe.refused, probe.released = lib, \
        ctypes.c_void_p(lib.mrs_model_new()), 0, 0
    probe.write(REG_CTRL, 0)
    idle = probe.read(REG_CTRL)[0]
    probe.write(REG_CTRL, 4 | 2)
    pending = probe.read(REG_CTRL)[0] | lib.mrs_model_selftest_pending(probe.handle) << 8
    probe.write(REG_CTRL, 2)
    still = probe.read(REG_CTRL)[0]
    frames_before = lib.mrs_model_frame_count(probe.handle)
    probe.tables(small, 0)
    for k, word in enumerate(cfg):
        probe.write(0x100 + 4 * k, int(word))
    probe.write(REG_CTRL, 1)
    served = lib.mrs_model_frame_count(probe.handle)
    after = probe.read(REG_CTRL)[0]
    check(idle == 0 and pending == 0x106 and still == 6 and frames_before == 0 and served == 1 and
          after == 0 and frame_info(probe, 0)[0] == 1,
          "SELFTEST reads 1 while pending, waits for the first commit, then makes frame 0")

    # Table 10: two sets of 192 words, table 9 refused, in-use rule
    check(lib.mrs_table_words(10) == 192 and lib.mrs_table_words(9) == 0 and
          lib.mrs_table_words(11) == 0, "table 10 has 192 words, tables 9 and 11 none")
    probe2 = BlockModel.__new__(BlockModel)
    probe2.lib, probe2.handle = lib, ctypes.c_void_p(lib.mrs_model_new())
    def table_write(table_id, table_set, index):
        lib.mrs_model_apb_write(probe2.handle, 0x038, table_id | (table_set << 8), 0xF)
        lib.mrs_model_apb_write(probe2.handle, 0x03C, index, 0xF)
        return lib.mrs_model_apb_write(probe2.handle, 0x040, 0x12345678, 0xF)
    results = [table_write(10, 0, 191), table_write(10, 1, 0), table_write(10, 0, 192),
               table_write(9, 0, 0), table_write(11, 1, 0), table_write(15, 0, 0)]
    check(results == [0, 0, 1, 1, 1, 1], "table 10 takes words 0 to 191 in both sets, "
          "index 192 and tables 9, 11 and 15 refused")
    busy = lib.mrs_model_apb_write(probe.handle, 0x038, 10, 0xF) + \
        lib.mrs_model_apb_write(probe.handle, 0x03C, 0, 0xF)
    in_use = lib.mrs_model_apb_write(probe.handle, 0x040, 1, 0xF)
    lib.mrs_model_apb_write(probe.handle, 0x038, 10 | 0x100, 0xF)
    other = lib.mrs_model_apb_write(probe.handle, 0x040, 1, 0xF)
    probe.release()
    lib.mrs_model_apb_write(probe.handle, 0x038, 10, 0xF)
    free = lib.mrs_model_apb_write(probe.handle, 0x040, 1, 0xF)
    check(busy == 0 and in_use == 1 and other == 0 and free == 0,
          "table 10 write refused while its set is in use, and allowed in the other set and "
          "after the frame is done")
    lib.mrs_model_reset(probe.handle)
    check(probe.read(REG_CTRL)[0] == 0 and probe.read(STT_STATUS)[0] == 0,
          "reset clears the request and the self-test registers")


def check_selftest_frames(lib, cfg, small, large, fields):
    print("self-test: generated frame against a stream that carries the tone")
    tone = tone_words()
    generated = tone_model(lib, cfg, small, large, tone)
    generated.write(REG_CTRL, 4)
    lines = 16 * fields["n_tx"] * fields["n_loop"]
    taken = np.zeros(TONE_WORDS, np.uint32)
    lib.mrs_model_frame_tone_config(generated.handle, 0, taken)
    check(list(taken) == tone, "generated frame 0 takes the committed self-test words")
    check(lib.mrs_model_frame_count(generated.handle) == 1 and frame_info(generated, 0)[:3] ==
          [1, 0, 1] and generated.register(REG_CNT_LINES) == lines and
          generated.register(REG_CNT_FRAMES) == 1 and generated.register(REG_FRAME_NEXT) == 1 and
          generated.read(REG_CTRL)[0] == 0,
          "request at a frame boundary makes generated frame 0 of %d lines at once" % lines)
    beats = tone_stream(lib, fields, small, tone)
    plain = tone_model(lib, cfg, small, large, [0] * TONE_WORDS)
    plain.stream(beats)
    gen_entries, plain_entries = frame_entries(generated, 0), frame_entries(plain, 0)
    gen_records, plain_records = gen_entries[:-1], plain_entries[:-1]
    tone_record = [r for r in gen_records if (int(r[1]) & 0x7FFF) == TONE_RANGE | TONE_DOPPLER << 8]
    same_records = len(gen_records) == len(plain_records) and all(
        np.array_equal(a[:7], b[:7]) and int(a[7]) == 1 and int(b[7]) == 0
        for a, b in zip(gen_records, plain_records))
    check(same_records and len(tone_record) == 1,
          "%d records equal those of the stream frame, each with bit 224 set, one at the tone "
          "cell" % len(gen_records))
    if tone_record:
        az = int(tone_record[0][2]) & 0xFF
        check(abs(az - TONE_AZ) <= 3, "tone cell az_index %d for a tone at %d" % (az, TONE_AZ))
    g_summary, p_summary = summary_of(gen_entries), summary_of(plain_entries)
    tone_on, is_generated, failed, outcomes, cell = summary_selftest(g_summary)
    check(tone_on == 1 and is_generated == 1 and failed == 0 and outcomes == [0, 0, 0] and
          cell == 1 and summary_selftest(p_summary) == (0, 0, 0, [0, 0, 0], 0),
          "summary flags 13 and 14, cell check passed, outcomes off; stream frame all zero")
    check(np.array_equal(g_summary[:3], p_summary[:3]) and
          (int(g_summary[3]) & 0x1FFFFFFF) == int(p_summary[3]) and
          np.array_equal(g_summary[4:6], p_summary[4:6]),
          "summary otherwise equals that of the stream frame")

    rc, dc = cube_order_bytes(generated, cfg, 0)
    rc_plain, dc_plain = cube_order_bytes(plain, cfg, 0)
    sig = frame_signatures(generated, 0)
    records = b"".join(np.where(np.arange(8) == 0, r & np.uint32(0xE0000000), r)
                       .astype("<u4").tobytes() for r in gen_records)
    check(rc == rc_plain and dc == dc_plain, "cube memory equals that of the stream frame")
    check(sig == [zlib.crc32(rc), zlib.crc32(dc), zlib.crc32(records)],
          "signatures 0x%08X 0x%08X 0x%08X equal zlib.crc32 of the memory in write order and of "
          "the records with frame and seq zero" % tuple(sig))
    kept = [frame_writes(generated, 0, kind) for kind in range(3)]
    check(kept == [rc, dc, records] and frame_signatures(plain, 0)[:2] == sig[:2],
          "kept write data equals that order, and the stream frame has the same cube signatures")

    # Determinism and compares in a second instance
    expect = tuple(sig)
    for wrong, label in ((None, "all pass"), (2, "records signature wrong")):
        values = list(expect)
        if wrong is not None:
            values[wrong] ^= 1
        second = tone_model(lib, cfg, small, large, tone_words(sig_ctrl=7, expect=values))
        second.write(REG_CTRL, 4)
        summary = summary_of(frame_entries(second, 0))
        tone_on, is_generated, failed, outcomes, cell = summary_selftest(summary)
        before = (second.register(STT_STATUS), second.register(REG_IRQ_STATUS) & IRQ_SELFTEST)
        second.release()
        status = second.register(STT_STATUS)
        expected_outcomes = [2 if n == wrong else 1 for n in range(3)]
        expected_status = (expected_outcomes[0] << 16 | expected_outcomes[1] << 18 |
                           expected_outcomes[2] << 20 | 1 << 24 | 1 << 27 |
                           (1 << 28 if wrong is not None else 0))
        check(frame_signatures(second, 0) == sig and outcomes == expected_outcomes and
              failed == (wrong is not None) and before == (0, 0) and
              status == expected_status and frame_info(second, 0)[3] == expected_status and
              [second.register(a) for a in STT_SIG] == sig and
              bool(second.register(REG_IRQ_STATUS) & IRQ_SELFTEST) == (wrong is not None),
              "compares with %s: outcomes %s, STT_STATUS 0x%08X and SELFTEST interrupt only at "
              "the summary's response" % (label, outcomes, status))

    # Cell check outcomes at the edges of the tolerance and the SNR
    az = int(tone_record[0][2]) & 0xFF if tone_record else TONE_AZ
    snr = (int(tone_record[0][3]) >> 16) & 0x1FF if tone_record else 0
    cases = (((az + 3) % 256 | 3 << 8, "az_index at the tolerance", 1),
             ((az + 4) % 256 | 3 << 8, "az_index one step beyond it", 2),
             (az | snr << 16, "beam_snr at the threshold", 1),
             (az | (snr + 1) << 16, "beam_snr one below it", 2),
             (az | 255 << 8, "another cell", 2))
    for angle, label, expected in cases:
        cell_word = tone[CHECK_CELL] + (1 if label == "another cell" else 0)
        probe = tone_model(lib, cfg, small, large, tone_words(check_cell=cell_word,
                                                              check_angle=angle), keep=False)
        probe.write(REG_CTRL, 4)
        entries = frame_entries(probe, 0)
        matches = [lib.mrs_tone_cell_match(np.ascontiguousarray(r, np.uint32), cell_word, angle)
                   for r in entries[:-1]]
        cell = summary_selftest(summary_of(entries))[4]
        probe.release()
        check(cell == expected and (1 if any(matches) else 2) == expected and
              bool(probe.register(REG_IRQ_STATUS) & IRQ_SELFTEST) == (cell == 2),
              "cell check with %s gives %d" % (label, cell))

    print("self-test: add mode against a stream that carries the tone")
    scene_words, scene_beats = scene_frame(fields)
    added = tone_model(lib, cfg, small, large, tone_words(add=1))
    added.stream(scene_beats)
    summed = tone_model(lib, cfg, small, large, [0] * TONE_WORDS)
    summed.stream(tone_stream(lib, fields, small, tone, scene_words))
    a_entries, s_entries = frame_entries(added, 0), frame_entries(summed, 0)
    check(len(a_entries) == len(s_entries) and all(np.array_equal(a, b) for a, b in
                                                   zip(a_entries[:-1], s_entries[:-1])) and
          summary_selftest(a_entries[-1])[:3] == (1, 0, 0) and
          cube_order_bytes(added, cfg, 0) == cube_order_bytes(summed, cfg, 0) and
          frame_info(added, 0)[:3] == [0, 0, 1],
          "add mode gives the records and cubes of the summed stream, flag 13 without 14 "
          "(%d records)" % (len(a_entries) - 1))

    print("self-test: BFP signatures in write order")
    cfg_bfp = cfg.copy()
    cfg_bfp[CFG_CUBE_FORMAT] = 1
    for n_tx in (2, 3):
        cfg_odd = cfg_bfp.copy()
        cfg_odd[0] = n_tx
        bfp = tone_model(lib, cfg_odd, small, large, tone_words(n_tx=n_tx))
        bfp.write(REG_CTRL, 4)
        rc, dc = cube_order_bytes(bfp, cfg_odd, 0)
        check(frame_signatures(bfp, 0)[:2] == [zlib.crc32(rc), zlib.crc32(dc)] and
              frame_writes(bfp, 0, 0) == rc and frame_writes(bfp, 0, 1) == dc,
              "BFP frame of %d slots: signatures over %d and %d bytes in write order"
              % (n_tx, len(rc), len(dc)))


def scene_frame(fields):
    """Samples and beats of a frame with real targets in the self-test geometry"""
    array = mrs_scene.Array(7)
    targets = [{"range": 3, "doppler": -20, "az": 60, "amp": 0.05},
               {"range": 11, "doppler": 30, "az": 170, "amp": 0.05}]
    words = mrs_scene.frame_samples(array, fields, {"noise": 20, "targets": targets},
                                    np.random.default_rng(9))
    return words, mrs_scene.frame_beats(fields, words)


def check_selftest_sequencing(lib, cfg, small, large, fields):
    print("self-test: generated frames in the frame sequence")
    tone = tone_words()
    _, beats = scene_frame(fields)

    def count(m):
        return lib.mrs_model_frame_count(m.handle)

    # Request during a stream frame: served after its last line
    model = tone_model(lib, cfg, small, large, tone, keep=False)
    half = len(beats) // 2
    for data, user, last in beats[:half]:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    model.write(REG_CTRL, 4)
    during = (count(model), model.read(REG_CTRL)[0])
    for data, user, last in beats[half:]:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    check(during == (1, 4) and count(model) == 2 and frame_info(model, 1)[0] == 1 and
          model.read(REG_CTRL)[0] == 0,
          "request during stream frame 0 is pending, then generated frame 1 follows its last line")

    # Request while a frame start waits for its slot
    for data, user, last in beats[:2]:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    waits = count(model)
    model.write(REG_CTRL, 4)
    model.write(REG_CTRL, 4)
    held = (count(model), model.read(REG_CTRL)[0])
    lib.mrs_model_frame_done(model.handle, 0)
    after_zero = count(model)
    lib.mrs_model_frame_done(model.handle, 1)
    for data, user, last in beats[2:]:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    kinds = [frame_info(model, n)[0] for n in range(count(model))]
    stream_records = [r for r in frame_entries(model, 3)[:-1]]
    first_records = [r for r in frame_entries(model, 0)[:-1]]
    check(waits == 2 and held == (2, 4) and after_zero == 3 and kinds == [0, 1, 1, 0] and
          len(stream_records) == len(first_records) and
          all(np.array_equal(a[1:], b[1:]) for a, b in zip(stream_records, first_records)),
          "a waiting frame start lets the generated frame take slot 0 as frame 2 and becomes "
          "frame 3; a second request while pending makes no frame")
    frames_made = model.register(REG_CNT_FRAMES)
    lines = model.register(REG_CNT_LINES)
    check(frames_made == 4 and lines == 4 * 16 * fields["n_tx"] * fields["n_loop"] and
          model.register(REG_FRAME_NEXT) == 4,
          "CNT_FRAMES, CNT_LINES and FRAME_NEXT count the generated frames")

    # A commit with the request takes the armed set; reset clears a waiting request
    model.release()
    cfg_two = cfg.copy()
    cfg_two[CFG["dml_tau1"]] = 777
    for k, word in enumerate(cfg_two):
        model.write(0x100 + 4 * k, int(word))
    model.write(REG_CTRL, 5)
    taken = np.zeros(CFG_WORDS, np.uint32)
    lib.mrs_model_frame_config(model.handle, 4, taken)
    check(count(model) == 5 and frame_info(model, 4)[0] == 1 and
          int(taken[CFG["dml_tau1"]]) == 777,
          "COMMIT and SELFTEST in one write: generated frame 4 takes the committed set")
    for data, user, last in beats:
        lib.mrs_model_stream_beat(model.handle, data, user, last)
    model.write(REG_CTRL, 4)
    pending = model.read(REG_CTRL)[0]
    lib.mrs_model_reset(model.handle)
    check(pending == 4 and model.read(REG_CTRL)[0] == 0 and count(model) == 0,
          "reset clears a request that waits for its slot")


def check_selftest_velocity(lib, cfg, small, large, fields):
    print("self-test: velocity disambiguation with generated frames")
    vel = [0x0301, 0x5000, 0x5000, 0, 0, 0x1000, 0, 0x0100]
    k_tone = -2
    check_cell = TONE_RANGE | TONE_DOPPLER << 8 | (k_tone & 0x1F) << 16
    tone = tone_words(check_cell=check_cell)
    _, beats = scene_frame(fields)
    model = tone_model(lib, cfg, small, large, tone, vel=vel, keep=False)
    model.stream(beats)
    model.write(REG_CTRL, 4)
    tag = (ctypes.c_uint32(), ctypes.c_uint32())
    valid_after_generated = lib.mrs_model_vel_tag(model.handle, ctypes.byref(tag[0]),
                                                  ctypes.byref(tag[1]))
    tag_generated = tag[0].value
    for k, word in enumerate(tone_words(add=1, check_cell=check_cell)):
        model.write(TONE_BASE + 4 * k, word)
    model.write(REG_CTRL, 1)
    model.stream(beats)
    model.release()
    lib.mrs_model_vel_tag(model.handle, ctypes.byref(tag[0]), ctypes.byref(tag[1]))
    infos = [frame_info(model, n) for n in range(3)]
    entries = [frame_entries(model, n) for n in range(3)]
    no_map = [int(summary_of(e)[3]) >> 28 & 1 for e in entries]
    check([i[:3] for i in infos] == [[0, 0, 0], [1, 1, 1], [0, 1, 1]] and
          no_map == [1, 1, 0] and valid_after_generated == 1 and tag_generated == 0 and
          tag[0].value == 1,
          "stream frame counts 0, -, 1: the generated frame keeps the tag of count 0 and has "
          "flag 12, stream frame 2 uses the map and leaves the tag at count 1")

    def vel_fields(record):
        full = int(record[5]) & 0xFFF
        full = full - 4096 if full >> 11 else full
        return full, int(record[6]) >> 30 & 1, int(record[6]) >> 31 & 1
    cell = TONE_RANGE | TONE_DOPPLER << 8
    tone_records = [[r for r in e[:-1] if int(r[1]) & 0x7FFF == cell] for e in entries[1:]]
    others = [r for r in entries[1][:-1] if int(r[1]) & 0x7FFF != cell]
    check(all(len(t) == 1 and vel_fields(t[0]) == (TONE_DOPPLER + 128 * k_tone, 1, 0)
              for t in tone_records) and
          all(vel_fields(r)[1:] == (0, 0) for r in others) and
          int(summary_of(entries[1])[6]) & 0x1FFF == 1,
          "tone cell resolved with k = %d in the generated and the add-mode frame, the other "
          "%d entries of the generated frame unresolved" % (k_tone, len(others)))


def check_selftest_dropped(lib, small, large):
    print("self-test: tone cell dropped by the list overflow")
    spec = dict(mrs_dml_tables.defaults())
    spec.update({"n_tx": 1, "n_loop": 80, "n_samp": 2, "n_range": 256, "recip_ns": 0,
                 "doppler_shift": 0, "cfar_ctrl": 0x01011001, "cfar_scale": 0x0200,
                 "dml_req_cap": 0})
    fields = mrs_scene.config_words(spec)
    cfg = np.zeros(CFG_WORDS, np.uint32)
    for name, value in fields.items():
        if name in CFG:
            cfg[CFG[name]] = value & 0xFFFFFFFF
    cfg[EL_CTRL:EL_TAU2 + 1] = EL_RESET
    flat = dict(small)
    flat[1] = [0xFFFF] * 128
    flat[2] = [0] * 12
    rc_base = int(cfg[16])
    cell = 200 | 10 << 8
    tone = tone_words(add=1, noise=0, check_cell=(1 << 31) | cell, check_angle=0 | 255 << 8)
    model = tone_model(lib, cfg, flat, large, tone, keep=False)

    # Loops 0 and 64 of every even range bin give a peak at every even Doppler bin, and
    # OS rank 1 takes a zero neighbour as the noise, so 8,192 cells of equal SNR pass
    lib.mrs_model_protect_range(model.handle, rc_base, rc_base + 25165824)
    unit = np.zeros(32, np.uint32)
    unit[0::2] = 1000
    for block in range(128):
        for loop in (0, 64):
            addr = rc_base + ((block * 12) * 128 + loop) * 128
            lib.mrs_model_mem_write(model.handle, addr, unit.tobytes(), 128)
    beats = [(0, rx | loop << 8 | (0x8000 if loop == 0 and rx == 0 else 0), 1)
             for loop in range(80) for rx in range(16)]
    model.stream(beats)
    entries = frame_entries(model, 0)
    summary = summary_of(entries)
    total, drops = int(summary[1]) >> 16, int(summary[2]) & 0xFFFF
    listed = [int(r[1]) & 0x7FFF for r in entries[:-1]]
    model.release()
    outcome = summary_selftest(summary)
    check(total == 8192 and drops == 4096 and max(v & 0xFF for v in listed) < 128 and
          cell not in listed and outcome[4] == 4 and outcome[2] == 0 and
          not model.register(REG_IRQ_STATUS) & IRQ_SELFTEST and
          model.register(STT_STATUS) >> 24 & 7 == 4,
          "tone cell (200, 10) detected and dropped among %d detections: outcome 4, no failure "
          "and no interrupt" % total)


def check_selftest(lib):
    load_selftest(lib)
    check_tone_helpers(lib, np.random.default_rng(47))
    cfg, small, large, fields = tone_tables()
    check_selftest_registers(lib, cfg, small, large)
    check_selftest_frames(lib, cfg, small, large, fields)
    check_selftest_sequencing(lib, cfg, small, large, fields)
    check_selftest_velocity(lib, cfg, small, large, fields)
    check_selftest_dropped(lib, small, large)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library", help="shared library of the model")
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--only", choices=["ddm", "admission", "dmle", "selftest"],
                        help="run one group of checks")
    args = parser.parse_args()
    lib = load(args.library)
    if args.only == "ddm":
        load_block(lib)
        check_ddm_demux(lib, np.random.default_rng(37), args.trials)
        check_ddm_exponent_rules(lib, np.random.default_rng(41))
        check_ddm_fields(lib)
        check_ddm_registers(lib)
        with open(DDM_CASE) as handle:
            case = json.load(handle)
        check_block_ddm(lib, case)
        check_ddm_reference(lib, case, args.trials)
    if args.only == "admission":
        load_block(lib)
        check_block_admission(lib)
    if args.only == "selftest":
        load_block(lib)
        check_selftest(lib)
    if args.only == "dmle":
        load_block(lib)
        check_dmle(lib, np.random.default_rng(43), args.trials)
        check_dmle_fields(lib)
        check_block_dmle(lib)
    if args.only:
        passed = checks - len(failures)
        print("%d passed, %d failed" % (passed, len(failures)))
        return 1 if failures else 0
    rng = np.random.default_rng(11)
    check_range_fft(lib, rng)
    check_range_fft_17bit(lib, np.random.default_rng(53))
    check_doppler_fft(lib, rng)
    check_chain_sqnr(lib)
    check_ingest(lib, rng)
    check_ingest_17bit(lib, np.random.default_rng(59))
    check_range_cube_sqnr(lib)
    check_beamformer(lib, rng)
    check_cfar(lib)
    check_dml(lib, rng, args.trials)
    check_dmle(lib, np.random.default_rng(43), args.trials)
    check_bfp_reciprocal()
    check_bfp(lib, np.random.default_rng(23))
    load_block(lib)
    check_block_bfp(lib)
    check_ddm_demux(lib, np.random.default_rng(37), args.trials)
    check_ddm_exponent_rules(lib, np.random.default_rng(41))
    check_ddm_fields(lib)
    check_dmle_fields(lib)
    check_ddm_registers(lib)
    with open(DDM_CASE) as handle:
        case = json.load(handle)
    check_block_ddm(lib, case)
    check_ddm_reference(lib, case, args.trials)
    check_block_admission(lib)
    check_block_dmle(lib)
    check_selftest(lib)
    passed = checks - len(failures)
    print("%d passed, %d failed" % (passed, len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
