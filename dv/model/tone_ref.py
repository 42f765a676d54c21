"""Injected tone in NumPy integers"""

import zlib

import numpy as np

N_RX = 16
N_TX_MAX = 12
N_CH = N_RX * N_TX_MAX
PHASE_BITS = 24
PHASE_MASK = (1 << PHASE_BITS) - 1
NOISE_MAX = 16
SUM_BITS = 18
TBL_TONE_WEIGHT = 10
BEAT_STEPS = 64

# Quarter-wave sine of the Doppler stage, 17 bits with 16 fraction bits
QUARTER = np.floor(np.sin(np.pi * np.arange(257) / 512) * 65536 + 0.5).astype(np.int64)
RESIDUAL_SCALE = 51472

# Shift register taps and the stride of the block recurrence
LFSR_TAPS = (31, 21, 1, 0)
BLOCK_SPAN = 1024


def signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def round_shift(value, n):
    """round(v, n) with an arithmetic shift, for integers and int64 arrays"""
    return (value + (1 << (n - 1))) >> n


def sat(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


# Weights

def weight_word(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def weight_parts(words):
    """I and Q of table 10 words as int64 arrays"""
    words = np.asarray(words, np.int64) & 0xFFFFFFFF
    re = words & 0xFFFF
    im = words >> 16
    return re - ((re >> 15) << 16), im - ((im >> 15) << 16)


# Phase and rotation

def phase(alpha, beta, n, c):
    """theta = (A n + B c) mod 2^24, exact"""
    n = np.asarray(n, np.int64)
    c = np.asarray(c, np.int64)
    return (int(alpha) * n + int(beta) * c) & PHASE_MASK


def cos_sin(theta):
    """cos and sin of 2 pi theta / 2^24, 18 bits with 16 fraction bits"""
    theta = np.asarray(theta, np.int64)
    quad = theta >> 22
    rest = theta & ((1 << 22) - 1)
    k = (rest + (1 << 13)) >> 14
    f = rest - (k << 14)
    residual = round_shift(f * RESIDUAL_SCALE, 19)
    sn = QUARTER[k] + round_shift(residual * QUARTER[256 - k], 18)
    cs = QUARTER[256 - k] - round_shift(residual * QUARTER[k], 18)
    cos = np.select([quad == 0, quad == 1, quad == 2], [cs, -sn, -cs], sn)
    sin = np.select([quad == 0, quad == 1, quad == 2], [sn, cs, -sn], -cs)
    return cos, sin


def rotate(re, im, theta):
    """V exp(j 2 pi theta) rounded and saturated to 16 bits"""
    cos, sin = cos_sin(theta)
    re = np.asarray(re, np.int64)
    im = np.asarray(im, np.int64)
    tr = sat(round_shift(re * cos - im * sin, 16), 16)
    ti = sat(round_shift(re * sin + im * cos, 16), 16)
    return tr, ti


def rotate_double(re, im, theta):
    """The same tone in double precision"""
    turns = np.asarray(theta, np.float64) / (1 << PHASE_BITS)
    return (np.asarray(re, np.float64) + 1j * np.asarray(im, np.float64)) * \
        np.exp(2j * np.pi * turns)


# Noise

def lfsr_step(state):
    """One step of the register: the output bit and the next state"""
    bit = 0
    for tap in LFSR_TAPS:
        bit ^= (state >> tap) & 1
    return bit, ((state << 1) | bit) & 0xFFFFFFFF


def lfsr_bits_slow(seed, count):
    state = int(seed) & 0xFFFFFFFF
    out = np.zeros(count, np.uint8)
    for k in range(count):
        out[k], state = lfsr_step(state)
    return out


def lfsr_bits(seed, count):
    """Output bits b_0 to b_(count - 1) after loading seed.

    The sequence u holds the seed's bits 31 down to 0 followed by the output
    bits, so that u[a] = u[a-1] ^ u[a-2] ^ u[a-22] ^ u[a-32] for a >= 32.
    Squaring the feedback polynomial ten times gives the same relation with
    every lag times 1024, and from index 32 * 1024 on the bits are filled 1024
    at a time from slices that are already known."""
    seed = int(seed) & 0xFFFFFFFF
    total = count + 32
    u = np.zeros(max(total, 32), np.uint8)
    u[:32] = [(seed >> (31 - j)) & 1 for j in range(32)]

    # Fill the head one bit at a time
    head = min(total, 32 * BLOCK_SPAN)
    for a in range(32, head):
        u[a] = u[a - 1] ^ u[a - 2] ^ u[a - 22] ^ u[a - 32]

    # Fill the rest a block at a time
    span = BLOCK_SPAN
    for a in range(head, total, span):
        end = min(a + span, total)
        width = end - a
        u[a:end] = u[a - span:a - span + width] ^ u[a - 2 * span:a - 2 * span + width] ^ \
            u[a - 22 * span:a - 22 * span + width] ^ u[a - 32 * span:a - 32 * span + width]
    return u[32:total]


def noise_words(seed, beats):
    """w_0 to w_3 of beats 0 to beats - 1 of a frame, shape (beats, 4)"""
    bits = lfsr_bits(seed, beats * BEAT_STEPS).astype(np.int64).reshape(beats, 4, 16)
    return (bits << np.arange(16, dtype=np.int64)).sum(axis=2)


def noise_values(words, width):
    """Low width bits of each word as a signed value, zero for width 0"""
    words = np.asarray(words, np.int64)
    if width == 0:
        return np.zeros_like(words)
    low = words & ((1 << width) - 1)
    return low - ((low >> (width - 1)) << width)


# Frames

def frame_beats(n_tx, n_loop, n_samp):
    """Loop, slot, receiver and beat of every beat of a frame, in stream order"""
    beats_per_line = n_samp // 2
    loop, tx, rx, beat = np.meshgrid(np.arange(n_loop), np.arange(n_tx), np.arange(N_RX),
                                     np.arange(beats_per_line), indexing="ij")
    return loop.ravel(), tx.ravel(), rx.ravel(), beat.ravel()


def tone_beats(ctx, words, loop, tx, rx, beat):
    """Tone of both samples of the given beats, shape (beats, 2 samples, 2 parts)"""
    loop = np.asarray(loop, np.int64)
    tx = np.asarray(tx, np.int64)
    rx = np.asarray(rx, np.int64)
    beat = np.asarray(beat, np.int64)
    re, im = weight_parts(words)
    channel = 16 * tx + rx
    chirp = loop * int(ctx["n_tx"]) + tx
    out = np.zeros((len(beat), 2, 2), np.int64)
    for sample in range(2):
        theta = phase(ctx["alpha"], ctx["beta"], 2 * beat + sample, chirp)
        out[:, sample, 0], out[:, sample, 1] = rotate(re[channel], im[channel], theta)
    return out


def noise_beats(ctx, beats):
    """Noise of the first beats of a frame, shape (beats, 2 samples, 2 parts)"""
    words = noise_words(ctx["seed"], beats)
    return noise_values(words, int(ctx["noise"])).reshape(beats, 2, 2)


def frame_sums(ctx, words):
    """Tone plus noise of every beat of a frame with the tone on, in stream order.

    ctx holds n_tx, n_loop, n_samp, alpha, beta, noise and seed, and words is
    the frame's set of table 10. Returns the beats and their sums."""
    loop, tx, rx, beat = frame_beats(ctx["n_tx"], ctx["n_loop"], ctx["n_samp"])
    sums = tone_beats(ctx, words, loop, tx, rx, beat) + noise_beats(ctx, len(beat))
    return (loop, tx, rx, beat), sums


def add_tone(x, sums):
    """y = sat(x + t + noise, 16)"""
    return sat(np.asarray(x, np.int64) + sums, 16)


# Signatures

def crc32_bitwise(data):
    """CRC-32 with the reflected polynomial, one bit at a time"""
    crc = 0xFFFFFFFF
    for byte in bytes(data):
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def beat_bytes(beats):
    """256-bit beats as little-endian bytes"""
    return b"".join(int(b).to_bytes(32, "little") for b in beats)


def signature(beats):
    return zlib.crc32(beat_bytes(beats)) & 0xFFFFFFFF
