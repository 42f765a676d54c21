"""Bit-accurate model of snapshot calibration, from its datapath section."""

N_RX = 16
N_CH = 192
ELEMS = 72
MAP_ID = 3
CAL_ID = 4


def signed(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def round_shift(v, n):
    return (v + (1 << (n - 1))) >> n


def saturate(v, n):
    return max(-(1 << (n - 1)), min((1 << (n - 1)) - 1, v))


class Tables:
    """Channel map and calibration, two sets each, as written through the table port."""

    def __init__(self):
        self.channel_map = [[0] * ELEMS for _ in range(2)]
        self.cal = [[0] * N_CH for _ in range(2)]

    def write(self, table, table_set, index, data):
        if table == MAP_ID and index < ELEMS:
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


def pack_element(value, index, read_error, noise):
    """mrs_elem_t: value.q, value.i, index, last, read_error, noise from the top."""
    mask = (1 << 20) - 1
    word = (value[1] & mask) << 20 | (value[0] & mask)
    word = word << 7 | index
    word = word << 1 | (1 if index == ELEMS - 1 else 0)
    word = word << 1 | read_error
    return word << 16 | noise
