"""Doppler bit-accurate model after doc/datapath/doppler.rst"""

import numpy as np

N = 128
STAGES = 7
GUARD = 4
DATA_BITS = 20
SAMPLE_BITS = 16


def round_shift(value, bits):
    """round(v, n) = (v + 2^(n-1)) >> n with an arithmetic shift."""
    return (value + (1 << (bits - 1))) >> bits


def saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(value, low, high), (value < low) | (value > high)


def half_up(value):
    return int(np.floor(value + 0.5))


TWIDDLE = np.array([[half_up(np.cos(2 * np.pi * k / N) * 65536),
                     half_up(-np.sin(2 * np.pi * k / N) * 65536)] for k in range(N)],
                   dtype=np.int64)
SINE = np.array([half_up(np.sin(np.pi * k / 512) * 65536) for k in range(257)], dtype=np.int64)
TWO_PI_Q13 = half_up(2 * np.pi * 2 ** 13)


def bitrev7(n):
    return int(format(n, "07b")[::-1], 2)


BITREV = np.array([bitrev7(n) for n in range(N)])


def window(x_re, x_im, w):
    """x: (128, T) int arrays, w: (128,) window words. Returns 4-guard-bit values."""
    w = w.astype(np.int64)[:, None]
    return round_shift(x_re.astype(np.int64) * w, 12), round_shift(x_im.astype(np.int64) * w, 12)


def fft(a_re, a_im, shift):
    """In-place radix-2^2 DIF flow graph over axis 0; returns z in natural order and a
    per-transform saturation flag."""
    a_re = a_re.astype(np.int64).copy()
    a_im = a_im.astype(np.int64).copy()
    sat = np.zeros(a_re.shape[1:], dtype=bool)
    positions = np.arange(N)
    for s in range(STAGES):
        h = 64 >> s
        for base in range(0, N, 2 * h):
            for i in range(h):
                top = base + i
                bottom = base + i + h
                u_re = a_re[top] + a_re[bottom]
                u_im = a_im[top] + a_im[bottom]
                v_re = a_re[top] - a_re[bottom]
                v_im = a_im[top] - a_im[bottom]
                if (shift >> s) & 1:
                    u_re, u_im = round_shift(u_re, 1), round_shift(u_im, 1)
                    v_re, v_im = round_shift(v_re, 1), round_shift(v_im, 1)
                if s in (0, 2, 4) and i >= h // 2:
                    v_re, v_im = v_im, -v_re
                for index, (part_re, part_im) in ((top, (u_re, u_im)), (bottom, (v_re, v_im))):
                    a_re[index], flag_re = saturate(part_re, DATA_BITS)
                    a_im[index], flag_im = saturate(part_im, DATA_BITS)
                    sat |= flag_re | flag_im
        if s in (1, 3, 5):
            g = 128 >> (s - 1)
            c = positions % g
            b = c // (g // 2)
            r1 = (c % (g // 2)) // (g // 4)
            r2 = c % (g // 4)
            k = (r2 * (b + 2 * r1) * (128 // g)) % 128
            cr = TWIDDLE[k, 0][:, None]
            ci = TWIDDLE[k, 1][:, None]
            new_re = round_shift(a_re * cr - a_im * ci, 16)
            new_im = round_shift(a_re * ci + a_im * cr, 16)
            a_re, flag_re = saturate(new_re, DATA_BITS)
            a_im, flag_im = saturate(new_im, DATA_BITS)
            sat |= flag_re.any(axis=0) | flag_im.any(axis=0)
    z_re = np.empty_like(a_re)
    z_im = np.empty_like(a_im)
    z_re[BITREV] = a_re
    z_im[BITREV] = a_im
    return z_re, z_im, sat


def rotation(theta):
    """Rotation (cos, -sin) of 2 pi theta / 2^24 with 16 fraction bits."""
    theta = np.asarray(theta, dtype=np.int64)
    quad = (theta >> 22) & 3
    alpha = theta & ((1 << 22) - 1)
    k = (alpha + (1 << 13)) >> 14
    f = alpha - (k << 14)
    beta = round_shift(f * TWO_PI_Q13, 19)
    sn = SINE[k] + round_shift(beta * SINE[256 - k], 18)
    cs = SINE[256 - k] - round_shift(beta * SINE[k], 18)
    cos_value = np.select([quad == 0, quad == 1, quad == 2, quad == 3], [cs, -sn, -cs, sn])
    sin_value = np.select([quad == 0, quad == 1, quad == 2, quad == 3], [sn, cs, -sn, -cs])
    return cos_value, -sin_value


def signed_bin(d):
    d = np.asarray(d)
    return np.where(d < 64, d, d - 128)


def phase_correct(z_re, z_im, phase_step):
    """z: (128, T) FFT outputs of one slot; returns 16-bit samples and saturation."""
    d_s = signed_bin(np.arange(N)).astype(np.int64)
    theta = (d_s * int(phase_step)) % (1 << 24)
    er, ei = rotation(theta)
    er = er[:, None]
    ei = ei[:, None]
    y_re, flag_re = saturate(round_shift(z_re * er - z_im * ei, 20), SAMPLE_BITS)
    y_im, flag_im = saturate(round_shift(z_re * ei + z_im * er, 20), SAMPLE_BITS)
    return y_re, y_im, flag_re.any(axis=0) | flag_im.any(axis=0)


def encode_power(power):
    """NCI map entry of an unsigned power."""
    power = int(power)
    if power >= 1 << 42:
        return 0xFFFF
    if power < 2048:
        return power
    k = power.bit_length() - 1
    return ((k - 10) << 11) | ((power >> (k - 11)) & 0x7FF)


def decode_power(code):
    e = code >> 11
    m = code & 0x7FF
    return m if e == 0 else (2048 + m) << (e - 1)


def slot_transforms(tile, n_loop, zero, w, shift, phase_step):
    """tile: (128 loops, 16 receivers, 2 bins, 2) int16 I/Q. Returns cube samples
    (128 d, 16 receivers, 2 bins) complex int pairs and the saturated transform count."""
    x = tile.astype(np.int64).copy()
    x[n_loop:] = 0
    if zero:
        x[:] = 0
    x_re = x[..., 0].reshape(N, -1)
    x_im = x[..., 1].reshape(N, -1)
    a_re, a_im = window(x_re, x_im, w)
    z_re, z_im, sat_fft = fft(a_re, a_im, shift)
    y_re, y_im, sat_rot = phase_correct(z_re, z_im, phase_step)
    sat = sat_fft | sat_rot
    return (y_re.reshape(N, 16, 2), y_im.reshape(N, 16, 2)), int(sat.sum())


def frame(rc, n_tx, n_loop, n_range, shift, w, phase_steps, error_tiles):
    """rc: (blocks, 12, 128, 16, 2, 2) range cube. Returns the Doppler cube
    (n_range, 128, 16 * n_groups, 2), the NCI map {address: code} and the number
    of saturation events."""
    groups = (n_tx + 1) // 2
    cube = np.zeros((n_range, N, 32 * groups, 2), dtype=np.int64)
    events = 0
    for block in range(n_range // 2):
        for t in range(n_tx):
            (y_re, y_im), count = slot_transforms(rc[block, t], n_loop, (block, t) in error_tiles,
                                                  w, shift, phase_steps[t])
            events += count
            for bin_index in range(2):
                cube[2 * block + bin_index, :, 16 * t:16 * t + 16, 0] = y_re[:, :, bin_index]
                cube[2 * block + bin_index, :, 16 * t:16 * t + 16, 1] = y_im[:, :, bin_index]
    power = (cube[:, :, :16 * n_tx, 0] ** 2 + cube[:, :, :16 * n_tx, 1] ** 2).sum(axis=2)
    nci = {r * N + d: encode_power(power[r, d]) for r in range(n_range) for d in range(N)}
    return cube, nci, events
