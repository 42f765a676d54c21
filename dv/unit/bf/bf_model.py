"""Bit-accurate model of the coarse beamformer, from its datapath section."""

import math

N_AZ = 64
N_EL = 8
CAL_W = 20
DDM_EXP_W = 5
DDM_EXP_MIN = -16
DDM_EXP_MAX = 6
ELEM_BITS = 2 * CAL_W + 7 + 1 + 1 + 16 + DDM_EXP_W

# Twiddles W[t] = round(16384 * exp(-2 pi i t / 64)), t = 0 to 31
TWIDDLE = [(round(16384 * math.cos(2 * math.pi * t / 64)),
            round(-16384 * math.sin(2 * math.pi * t / 64))) for t in range(32)]

# round(16 * log2(1 + f / 32))
LOG_TABLE = [round(16 * math.log2(1 + f / 32)) for f in range(32)]


def bit_length(value):
    return value.bit_length()


def block_exponent(parts):
    """Exponent e = B - 15 of a group from the OR of its magnitudes."""
    acc = 0
    for v in parts:
        acc |= v if v >= 0 else -v - 1
    return bit_length(acc) - 15


def scale(v, e):
    return v << -e if e <= 0 else v >> e


def half(z):
    return ((z[0] + 1) >> 1, (z[1] + 1) >> 1)


def twiddle(z, t):
    wi, wq = TWIDDLE[t]
    return ((z[0] * wi - z[1] * wq + 8192) >> 14,
            (z[0] * wq + z[1] * wi + 8192) >> 14)


def reverse(k, bits):
    out = 0
    for i in range(bits):
        if k >> i & 1:
            out |= 1 << (bits - 1 - i)
    return out


def fft(group):
    """Block-scaled radix-2 DIF transform. Returns (beams Y[k], exponent e)."""
    n = len(group)
    bits = n.bit_length() - 1
    e = block_exponent([p for z in group for p in z])
    a = [(scale(z[0], e), scale(z[1], e)) for z in group]
    for s in range(bits):
        span = n >> (s + 1)
        for base in range(0, n, 2 * span):
            for j in range(span):
                x = a[base + j]
                y = a[base + j + span]
                a[base + j] = half((x[0] + y[0], x[1] + y[1]))
                t = j * (1 << s) * N_AZ // n
                a[base + j + span] = twiddle(half((x[0] - y[0], x[1] - y[1])), t)
    for z in a:
        assert -(1 << 16) <= z[0] < (1 << 16) and -(1 << 16) <= z[1] < (1 << 16)
    beams = [a[reverse(k, bits)] for k in range(n)]
    return beams, e


def power(z):
    return z[0] * z[0] + z[1] * z[1]


def argmax_low(values):
    best = 0
    for k, v in enumerate(values):
        if v > values[best]:
            best = k
    return best


def log2_fixed(value):
    """L(x): 16 * leading-one position plus the table entry of the next five bits."""
    if value == 0:
        return 0
    p = value.bit_length() - 1
    f = ((value << 5) >> p) & 31
    return 16 * p + LOG_TABLE[f]


def nci_decode(entry):
    e = entry >> 11
    m = entry & 0x7FF
    return m if e == 0 else (2048 + m) << (e - 1)


def elevation(powers):
    k0 = argmax_low(powers)
    km = (k0 + 7) % 8
    kp = (k0 + 1) % 8
    r = max(0, powers[k0].bit_length() - 15)
    p0 = powers[k0] >> r
    pm = powers[km] >> r
    pp = powers[kp] >> r
    d_curve = 2 * p0 - pm - pp
    slope = pp - pm
    assert 0 <= abs(slope) <= d_curve < (1 << 16)
    if d_curve == 0:
        return k0, 0
    q = (256 * abs(slope) + d_curve) // (2 * d_curve)
    assert 0 <= q <= 128
    frac = q if slope >= 0 else -q
    return k0, max(-128, min(127, frac))


def beamform(elements, noise, ddm_exp=0):
    """elements: 72 (I, Q) pairs of 20-bit signed values; noise: NCI entry;
    ddm_exp: DDM exponent e_d of the detection (0 in TDM)."""
    az, e_az = fft(elements[:N_AZ])
    el, _ = fft(elements[N_AZ:N_AZ + N_EL])
    az_power = [power(z) for z in az]
    el_power = [power(z) for z in el]
    assert max(az_power) < (1 << 32) and max(el_power) < (1 << 32)
    az_beam = argmax_low(az_power)
    p_az = az_power[az_beam]
    el_beam, el_frac = elevation(el_power)
    if p_az == 0:
        snr = 0
    else:
        snr = (log2_fixed(p_az) + 32 * (e_az + ddm_exp) + 128
               - log2_fixed(nci_decode(noise)))
        snr = max(0, min(511, snr))
    return {"az_beam": az_beam, "el_beam": el_beam, "el_frac": el_frac, "beam_snr": snr,
            "az_power": az_power, "el_power": el_power, "e_az": e_az}


def pack_result(res):
    """mrs_bf_res_t: az_beam, el_beam, el_frac, beam_snr from the top."""
    return ((res["az_beam"] << 20) | (res["el_beam"] << 17)
            | ((res["el_frac"] & 0xFF) << 9) | res["beam_snr"])


def unpack_result(word):
    frac = (word >> 9) & 0xFF
    return {"az_beam": word >> 20 & 0x3F, "el_beam": word >> 17 & 0x7,
            "el_frac": frac - 256 if frac & 0x80 else frac, "beam_snr": word & 0x1FF}


def unpack_value(word):
    """(I, Q) of a packed element."""
    value = word >> (ELEM_BITS - 2 * CAL_W)
    mask = (1 << CAL_W) - 1
    return tuple(((part & mask) ^ (1 << (CAL_W - 1))) - (1 << (CAL_W - 1))
                 for part in (value, value >> CAL_W))


def pack_element(value, index, read_error, noise, ddm_exp=0):
    """mrs_elem_t: value.q, value.i, index, last, read_error, noise, ddm_exp from the top."""
    mask = (1 << CAL_W) - 1
    last = 1 if index == N_AZ + N_EL - 1 else 0
    word = (value[1] & mask) << CAL_W | (value[0] & mask)
    word = word << 7 | index
    word = word << 1 | last
    word = word << 1 | read_error
    word = word << 16 | noise
    return word << DDM_EXP_W | (ddm_exp & ((1 << DDM_EXP_W) - 1))
