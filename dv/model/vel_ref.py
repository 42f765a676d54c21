"""Velocity disambiguation in NumPy integers"""

import numpy as np

N_RANGE = 256
N_DOPPLER = 128
K_LIMIT = 15
RHO_MIN = 0x2000
RHO_MAX = 0x7FFF

# Register words of the velocity block, in the order of their offsets from 0x1C0
VEL_BASE = 0x1C0
VEL_WORDS = 8
VEL_RESET = (0x0F00, 0x4000, 0x4000, 0, 0, 0x1000, 0, 0x0100)
VEL_MASK = (0x0F01, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF)
CTRL, RHO_EVEN, RHO_ODD, MU_EVEN, MU_ODD, CAND, GAIN, WEAK = range(VEL_WORDS)


def signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def round_shift(value, n):
    """round(v, n) with an arithmetic shift, for integers and int64 arrays"""
    return (value + (1 << (n - 1))) >> n


def ctrl_word(enable, k):
    return (int(enable) & 1) | ((int(k) & 0xF) << 8)


def commit_ok(words, ddm):
    """Velocity part of the commit check on the pending words"""
    words = [int(w) for w in words]
    if not words[CTRL] & 1:
        return True
    rhos = (words[RHO_EVEN], words[RHO_ODD])
    return not ddm and (words[CTRL] >> 8) & 0xF != 0 and \
        all(RHO_MIN <= rho <= RHO_MAX for rho in rhos)


def frame_pair(words, frame):
    """rho and mu register fields of frame number frame"""
    odd = int(frame) & 1
    return int(words[RHO_ODD if odd else RHO_EVEN]), int(words[MU_ODD if odd else MU_EVEN])


# Dilation

def dilate(nci, n_range, kept=None):
    """Kept map after a dilation pass over the first n_range rows of the 256 x 128 map.
    Rows from n_range up keep the contents of kept."""
    nci = np.asarray(nci, np.int64).reshape(N_RANGE, N_DOPPLER)
    out = np.zeros((N_RANGE, N_DOPPLER), np.int64) if kept is None else \
        np.array(kept, np.int64).reshape(N_RANGE, N_DOPPLER)
    rows = nci[:n_range]
    across = np.maximum(np.maximum(np.roll(rows, 1, axis=1), rows), np.roll(rows, -1, axis=1))
    result = across.copy()
    result[1:] = np.maximum(result[1:], across[:-1])
    result[:-1] = np.maximum(result[:-1], across[1:])
    out[:n_range] = result
    return out


# Hypothesis test

def hypotheses(rho, mu, k_max, range_bin, doppler):
    """k, D, d' and r' of every hypothesis, as int64 arrays"""
    d_s = doppler if doppler < 64 else doppler - 128
    k = np.arange(-k_max, k_max + 1, dtype=np.int64)
    big_d = d_s + 128 * k
    d_prev = round_shift(int(rho) * big_d, 14) & 127
    r_prev = range_bin - round_shift(signed(mu, 16) * big_d, 16)
    return k, big_d, d_prev, r_prev


def test(kept, kept_rows, usable, k_max, rho, mu, cand, gain, weak, range_bin, doppler,
         noise, entry):
    """(k, resolved, weak) of one detection"""
    if not usable:
        return 0, 0, 0
    kept = np.asarray(kept, np.int64).reshape(N_RANGE, N_DOPPLER)
    k, _, d_prev, r_prev = hypotheses(rho, mu, k_max, range_bin, doppler)
    inside = (r_prev >= 0) & (r_prev < kept_rows)
    value = np.where(inside, kept[np.clip(r_prev, 0, N_RANGE - 1), d_prev], 0)
    is_cand = value > int(noise) + int(cand)
    score = np.abs(value + signed(gain, 16) - int(entry))
    if not is_cand.any():
        return 0, 0, 0

    # Order candidates by score, then |k|, then negative first
    index = np.nonzero(is_cand)[0]
    order = np.lexsort((k[index] > 0, np.abs(k[index]), score[index]))
    best = index[order[0]]
    if len(index) > 1:
        rival = score[index[order[1]]]
        if rival - score[best] <= int(weak):
            return 0, 0, 1
    return int(k[best]), 1, 0


def pack(k, resolved, weak):
    return (int(resolved) << 6) | (int(weak) << 5) | (int(k) & 0x1F)


def unpack(word):
    word = int(word)
    return signed(word & 0x1F, 5), (word >> 6) & 1, (word >> 5) & 1


# Rotation

SINE = np.floor(np.sin(np.pi * np.arange(257) / 512) * 65536 + 0.5).astype(np.int64)


def rotation(theta):
    """(er, ei) of exp(-j 2 pi theta) for 24-bit phases, 16 fraction bits"""
    theta = np.asarray(theta, np.int64) & 0xFFFFFF
    quad = theta >> 22
    alpha = theta & 0x3FFFFF
    k = (alpha + (1 << 13)) >> 14
    f = alpha - (k << 14)
    beta = round_shift(f * 51472, 19)
    sn = SINE[k] + round_shift(beta * SINE[256 - k], 18)
    cs = SINE[256 - k] - round_shift(beta * SINE[k], 18)
    cosine = np.select([quad == 0, quad == 1, quad == 2], [cs, -sn, -cs], sn)
    sine = np.select([quad == 0, quad == 1, quad == 2], [sn, cs, -sn], -cs)
    return cosine, -sine


def theta(k, phi):
    return (128 * int(k) * (np.asarray(phi, np.int64) & 0xFFFFFF)) & 0xFFFFFF


def rotate(k, phi, x_i, x_q):
    """Elements rotated for wrap count k with phase steps phi (one per element)"""
    er, ei = rotation(theta(k, phi))
    x_i = np.asarray(x_i, np.int64)
    x_q = np.asarray(x_q, np.int64)
    y_i = np.clip(round_shift(x_i * er - x_q * ei, 16), -32768, 32767)
    y_q = np.clip(round_shift(x_i * ei + x_q * er, 16), -32768, 32767)
    return y_i, y_q


def rotate_snapshot(k, phase_steps, words):
    """192 channel words of a snapshot rotated for wrap count k, channel v by step v >> 4"""
    words = np.asarray(words, np.int64)
    phi = np.asarray(phase_steps, np.int64)[np.arange(len(words)) >> 4]
    x_i = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    x_q = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    y_i, y_q = rotate(k, phi, x_i, x_q)
    return ((y_i & 0xFFFF) | ((y_q & 0xFFFF) << 16)).astype(np.uint32)


# NCI map format

def nci_encode(power):
    power = int(power)
    if power < 2048:
        return power
    if power >> 42:
        return 0xFFFF
    lead = power.bit_length() - 1
    return ((lead - 10) << 11) | ((power >> (lead - 11)) & 0x7FF)


def nci_map(cube, n_range, channels):
    """NCI map of a Doppler cube (range, Doppler, 192 words) over its first channels"""
    cube = np.asarray(cube, np.int64)
    i = ((cube[..., :channels] & 0xFFFF) ^ 0x8000) - 0x8000
    q = (((cube[..., :channels] >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    power = np.sum(i * i + q * q, axis=-1)
    out = np.zeros((N_RANGE, N_DOPPLER), np.int64)
    for r in range(n_range):
        out[r] = [nci_encode(p) for p in power[r]]
    return out
