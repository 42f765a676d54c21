"""Range FFT arithmetic as given in the datapath specification.

The transform is computed stage by stage on whole arrays, in the form the
specification states it, so it shares no structure with the pipeline.
"""

import numpy as np

IN_W = 17
WINDOW_W = 21
DATA_W = 24
FRAC_BITS = 4
TW_FRAC = 14
N = 256


def twiddle_table():
    """Return the rounded twiddles C[e], S[e] for e = 0 .. 255."""
    angle = 2.0 * np.pi * np.arange(N) / N
    cos_value = np.round(16384.0 * np.cos(angle)).astype(np.int64)
    sin_value = np.round(-16384.0 * np.sin(angle)).astype(np.int64)
    return cos_value, sin_value


COS, SIN = twiddle_table()


def saturate(value, width):
    """Clamp to a signed width; also say whether anything was clamped."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    clamped = np.clip(value, low, high)
    return clamped, bool(np.any(clamped != value))


def scale(value, shift):
    """R_i: optional halving with round half up, then saturation."""
    if shift:
        value = (value + 1) >> 1
    return saturate(value, DATA_W)


def bitrev8(k):
    return int(f"{k:08b}"[::-1], 2)


BITREV = np.array([bitrev8(k) for k in range(N)])


def range_fft_detail(samples, window, shift, n_range):
    """Transform one line and say where values were clamped.

    samples: complex integer samples y[n], n < N_s, 17 bits (numpy int arrays re, im)
    window:  256 unsigned window words
    shift:   RANGE_SHIFT value
    n_range: bins kept
    Returns a dict with the kept bins re and im (int64 arrays), internal (a
    butterfly or twiddle multiply clamped a value) and output (the conversion
    of a kept bin clamped a value).
    """
    y_re = np.zeros(N, dtype=np.int64)
    y_im = np.zeros(N, dtype=np.int64)
    y_re[: len(samples[0])] = samples[0]
    y_im[: len(samples[1])] = samples[1]
    w = np.asarray(window, dtype=np.int64)
    for values in (y_re, y_im):
        if np.any(values != saturate(values, IN_W)[0]):
            raise ValueError(f"input sample beyond {IN_W} bits")

    # Window with four fraction bits
    re = (y_re * w + (1 << 11)) >> 12
    im = (y_im * w + (1 << 11)) >> 12
    if saturate(re, WINDOW_W)[1] or saturate(im, WINDOW_W)[1]:
        raise ValueError(f"windowed sample beyond {WINDOW_W} bits")
    sat = False
    for pair in range(4):
        size = N >> (2 * pair)
        blocks_re = re.reshape(-1, size)
        blocks_im = im.reshape(-1, size)

        # First butterfly of the pair
        bit = (shift >> (2 * pair)) & 1
        a_re, b_re = blocks_re[:, : size // 2], blocks_re[:, size // 2 :]
        a_im, b_im = blocks_im[:, : size // 2], blocks_im[:, size // 2 :]
        s_re, f0 = scale(a_re + b_re, bit)
        s_im, f1 = scale(a_im + b_im, bit)
        d_re, f2 = scale(a_re - b_re, bit)
        d_im, f3 = scale(a_im - b_im, bit)
        sat |= f0 | f1 | f2 | f3
        blocks_re = np.concatenate([s_re, d_re], axis=1)
        blocks_im = np.concatenate([s_im, d_im], axis=1)

        # Second butterfly, with -j on the second half
        bit = (shift >> (2 * pair + 1)) & 1
        q = size // 4
        out_re = np.empty_like(blocks_re)
        out_im = np.empty_like(blocks_im)
        for half in range(2):
            base = half * size // 2
            a_re = blocks_re[:, base : base + q]
            a_im = blocks_im[:, base : base + q]
            b_re = blocks_re[:, base + q : base + 2 * q]
            b_im = blocks_im[:, base + q : base + 2 * q]
            if half:
                b_re, b_im = b_im, -b_re
            s_re, f0 = scale(a_re + b_re, bit)
            s_im, f1 = scale(a_im + b_im, bit)
            d_re, f2 = scale(a_re - b_re, bit)
            d_im, f3 = scale(a_im - b_im, bit)
            sat |= f0 | f1 | f2 | f3
            out_re[:, base : base + q] = s_re
            out_im[:, base : base + q] = s_im
            out_re[:, base + q : base + 2 * q] = d_re
            out_im[:, base + q : base + 2 * q] = d_im

        # Twiddles after pairs 0 to 2
        if pair < 3:
            pos = np.arange(size)
            k1 = (pos >> (int(np.log2(size)) - 1)) & 1
            k2 = (pos >> (int(np.log2(size)) - 2)) & 1
            n3 = pos % q
            e = (4**pair) * n3 * (k1 + 2 * k2)
            c = COS[e][None, :]
            s = SIN[e][None, :]
            r = (out_re * c - out_im * s + (1 << (TW_FRAC - 1))) >> TW_FRAC
            i = (out_re * s + out_im * c + (1 << (TW_FRAC - 1))) >> TW_FRAC
            out_re, f0 = saturate(r, DATA_W)
            out_im, f1 = saturate(i, DATA_W)
            sat |= f0 | f1
        re = out_re.reshape(-1)
        im = out_im.reshape(-1)

    # Natural order and conversion of kept bins
    nat_re = re[BITREV][:n_range]
    nat_im = im[BITREV][:n_range]
    x_re, f0 = saturate((nat_re + 8) >> FRAC_BITS, 16)
    x_im, f1 = saturate((nat_im + 8) >> FRAC_BITS, 16)
    return dict(re=x_re, im=x_im, internal=sat, output=f0 | f1)


def range_fft_line(samples, window, shift, n_range):
    """Transform one line; return (re, im) of the kept bins and the saturation flag."""
    detail = range_fft_detail(samples, window, shift, n_range)
    return detail["re"], detail["im"], detail["internal"] or detail["output"]


def reference_line(samples, window, shift, n_range):
    """Double-precision transform of the same input, window and shifts."""
    y = np.zeros(N, dtype=complex)
    y[: len(samples[0])] = np.asarray(samples[0]) + 1j * np.asarray(samples[1])
    x = np.fft.fft(y * (np.asarray(window) / 65536.0))
    return x[:n_range] / float(2 ** bin(shift & 0xFF).count("1"))


def error_bound(shift, peak):
    """Worst-case |error| of one bin against double precision, in sample LSB.

    peak is a bound on |y[n] * w[n] / 65536| over the line. Each source is
    taken at its largest and all are assumed to add up in phase:
    window rounding and every halving round off at most half an internal LSB
    per component, a butterfly doubles the error it receives and a halving
    stage halves it again, a twiddle multiply adds its own rounding and the
    twiddle quantization (each component off by at most 2^-15) times the
    largest magnitude the signal can have at that point, and the final
    conversion adds half a sample LSB per component.
    """
    half_internal = np.sqrt(2.0) * 2.0 ** -(FRAC_BITS + 1)
    tw_error = np.sqrt(2.0) * 2.0 ** -(TW_FRAC + 1)
    error = half_internal
    magnitude = peak
    for stage in range(8):
        halve = (shift >> stage) & 1
        gain = 0.5 if halve else 1.0
        error = 2.0 * error * gain + (half_internal if halve else 0.0)
        magnitude = 2.0 * magnitude * gain
        if stage % 2 == 1 and stage < 7:
            error = error * (1.0 + tw_error) + magnitude * tw_error + half_internal
    return error + np.sqrt(2.0) * 0.5
