"""Bit-accurate models of snapshot calibration, velocity rotation and DDM demultiplexing, from
the datapath."""

import math

N_RX = 16
N_CH = 192
ELEMS = 72
N_TX_MAX = 12
PHASE_ID = 2
MAP_ID = 3
CAL_ID = 4
PHASE_W = 24
QUARTER = 256
TWO_PI = 51472
SINE = [math.floor(math.sin(math.pi * k / 512) * 65536 + 0.5) for k in range(QUARTER + 1)]


def signed(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def round_shift(v, n):
    return (v + (1 << (n - 1))) >> n


def saturate(v, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, v))


class Tables:
    """Phase steps, channel map and calibration, two sets each, as written through the table
    port."""

    def __init__(self):
        self.phase = [[0] * N_TX_MAX for _ in range(2)]
        self.channel_map = [[0] * ELEMS for _ in range(2)]
        self.cal = [[0] * N_CH for _ in range(2)]

    def write(self, table, table_set, index, data):
        if table == PHASE_ID and index < N_TX_MAX:
            self.phase[table_set][index] = data & ((1 << PHASE_W) - 1)
        elif table == MAP_ID and index < ELEMS:
            self.channel_map[table_set][index] = data & 0xFF
        elif table == CAL_ID and index < N_CH:
            self.cal[table_set][index] = data & 0xFFFFFFFF


def calibrate(tables, table_set, snapshot, read_error):
    """Return the 72 elements (I, Q) of one snapshot of 192 32-bit words."""
    if read_error:
        return [(0, 0)] * ELEMS
    out = []
    for m in range(ELEMS):
        v = tables.channel_map[table_set][m]
        if v >= N_CH:
            out.append((0, 0))
            continue
        xi = signed(snapshot[v], 16)
        xq = signed(snapshot[v] >> 16, 16)
        ci = signed(tables.cal[table_set][v], 16)
        cq = signed(tables.cal[table_set][v] >> 16, 16)
        pi = xi * ci - xq * cq
        pq = xi * cq + xq * ci
        out.append((saturate(round_shift(pi, 12), 20), saturate(round_shift(pq, 12), 20)))
    return out


def phase_rotation(theta):
    """e = (cos, -sin) of theta / 2^24 turns with 16 fraction bits: quarter-wave table and
    first-order correction, as in the TDM phase correction."""
    quad = theta >> 22
    alpha = theta & ((1 << 22) - 1)
    k = (alpha + (1 << 13)) >> 14
    f = alpha - (k << 14)
    beta = round_shift(f * TWO_PI, 19)
    sn = SINE[k] + round_shift(beta * SINE[QUARTER - k], 18)
    cs = SINE[QUARTER - k] - round_shift(beta * SINE[k], 18)
    cos, sin = ((cs, sn), (-sn, cs), (-cs, -sn), (sn, -cs))[quad]
    return cos, -sin


def vel_theta(k, phi):
    """Phase of the snapshot rotation: the low 24 bits of 128 k phi."""
    return (128 * k * phi) & ((1 << PHASE_W) - 1)


def vel_rotate(tables, table_set, k, snapshot):
    """Snapshot words with channel v rotated by word v >> 4 of table 2, and the channels
    whose rotation clamped."""
    out = []
    clamped = []
    for v, word in enumerate(snapshot):
        er, ei = phase_rotation(vel_theta(k, tables.phase[table_set][v >> 4]))
        xr = signed(word, 16)
        xi = signed(word >> 16, 16)
        yr = round_shift(xr * er - xi * ei, 16)
        yi = round_shift(xr * ei + xi * er, 16)
        if saturate(yr, 16) != yr or saturate(yi, 16) != yi:
            clamped.append(v)
        out.append((saturate(yr, 16) & 0xFFFF) | (saturate(yi, 16) & 0xFFFF) << 16)
    return out, clamped


def vel_applies(frame_vel, ddm, resolved, k, read_error):
    """The rotation applies to a resolved detection with k not zero of a TDM frame with the
    feature on, when its snapshot had no read or format error."""
    return frame_vel and not ddm and resolved and k != 0 and not read_error


def pack_element(value, index, read_error, noise, exponent=0):
    """mrs_elem_t: value.q, value.i, index, last, read_error, noise, ddm_exp from the top."""
    mask = (1 << 20) - 1
    word = (value[1] & mask) << 20 | (value[0] & mask)
    word = word << 7 | index
    word = word << 1 | (1 if index == ELEMS - 1 else 0)
    word = word << 1 | read_error
    word = word << 16 | noise
    return word << 5 | (exponent & 0x1F)


def twiddle(m, k):
    """W_M[k] with 16 fraction bits."""
    angle = 2 * math.pi * k / m
    return round(65536 * math.cos(angle)), round(-65536 * math.sin(angle))


def ddm_demux(m, n_ddm, weak_factor, doppler, snapshot):
    """Demultiplexed channel words, (rotation, exponent, weak, full Doppler index) and the
    empty-band power of every rotation."""
    x = [[(signed(snapshot[N_RX * p + r], 16), signed(snapshot[N_RX * p + r] >> 16, 16))
          for r in range(N_RX)] for p in range(m)]

    # Exact sums across the slots
    sums = []
    for q in range(m):
        row = []
        for r in range(N_RX):
            a_i = a_q = 0
            for p in range(m):
                w_i, w_q = twiddle(m, p * q % m)
                a_i += x[p][r][0] * w_i - x[p][r][1] * w_q
                a_q += x[p][r][0] * w_q + x[p][r][1] * w_i
            row.append((a_i, a_q))
        sums.append(row)

    # One shift for the detection, from the largest magnitude
    magnitude = 0
    for row in sums:
        for part in row:
            for a in part:
                magnitude |= a if a >= 0 else -a - 1
    shift = max(magnitude.bit_length() - 14, 0)

    def scale(a):
        return round_shift(a, shift) if shift else a

    outputs = [[(scale(a_i), scale(a_q)) for a_i, a_q in row] for row in sums]
    power = [sum(v_i * v_i + v_q * v_q for v_i, v_q in row) for row in outputs]

    # Lowest rotation with the least empty-band power, then the runner-up
    empty = [sum(power[(c + t) % m] for t in range(n_ddm, m)) for c in range(m)]
    rotation = min(range(m), key=lambda c: (empty[c], c))
    second = min(empty[c] for c in range(m) if c != rotation)
    weak = int(second * 256 <= weak_factor * empty[rotation])

    out = [0] * N_CH
    for t in range(min(n_ddm, m)):
        for r in range(N_RX):
            v_i, v_q = outputs[(rotation + t) % m][r]
            out[N_RX * t + r] = (v_i & 0xFFFF) | (v_q & 0xFFFF) << 16

    folded = doppler if doppler < 64 else doppler - 128
    full = folded + 128 * rotation
    if full >= 64 * m:
        full -= 128 * m
    return out, (rotation, shift - 16, weak, full), empty
