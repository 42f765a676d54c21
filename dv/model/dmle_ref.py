"""Elevation DML references in double precision and in integers"""

import ctypes
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scenes"))

import mrs_dmle_tables as tables  # noqa: E402

N_STEER = tables.N_STEER
N_ELEM = tables.N_ELEM
OFFSETS = tables.OFFSETS
STAGES = tables.STAGES
FIRST = 64
KSQ = 88861
K_GAIN = tables.cordic_gain()

CFG_WORDS = 32
CFG_DMLE_CTRL = 28
CFG_DMLE_TAU1 = 29
CFG_DMLE_TAU_NOISE = 30
CFG_DMLE_TAU2 = 31

SCALAR_NAMES = ("b", "E'", "P1", "s*", "R1", "T_n", "C2", "low", "high", "rejected", "two")

U32 = np.ctypeslib.ndpointer(np.uint32, flags="C")
I32 = np.ctypeslib.ndpointer(np.int32, flags="C")
I64 = np.ctypeslib.ndpointer(np.int64, flags="C")


def load_model(path, caller):
    """Model library with the elevation DML unit function declared"""
    lib = ctypes.CDLL(path)
    if not hasattr(lib, "mrs_dmle"):
        raise SystemExit(f"{caller}: {path} has no mrs_dmle")
    lib.mrs_dmle.argtypes = [U32, U32, U32, I32, I32, ctypes.c_uint32, ctypes.c_int32,
                             ctypes.c_uint32, I64, I64]
    lib.mrs_dmle.restype = ctypes.c_uint64
    return lib


def config(length, enable=True, tau1=None, tau_noise=None, tau2=None):
    """Configuration image with the elevation DML registers in words 28 to 31"""
    values = tables.defaults()
    cfg = np.zeros(CFG_WORDS, np.uint32)
    cfg[CFG_DMLE_CTRL] = tables.ctrl_word(length, enable)
    cfg[CFG_DMLE_TAU1] = values["dmle_tau1"] if tau1 is None else tau1
    cfg[CFG_DMLE_TAU_NOISE] = values["dmle_tau_noise"] if tau_noise is None else tau_noise
    cfg[CFG_DMLE_TAU2] = values["dmle_tau2"] if tau2 is None else tau2
    return cfg


def pack(count, index, frac, index2, edge):
    return (count << 21) | (index << 15) | ((frac & 0xFF) << 7) | (index2 << 1) | edge


def unpack(word):
    frac = (word >> 7) & 0xFF
    return {"count": (word >> 21) & 3, "index": (word >> 15) & 0x3F,
            "frac": frac - 256 if frac > 127 else frac, "index2": (word >> 1) & 0x3F,
            "edge": word & 1}


def nci_decode(word):
    exponent = (word >> 11) & 0x1F
    mantissa = word & 0x7FF
    return mantissa if exponent == 0 else (2048 + mantissa) << (exponent - 1)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# Integer datapath

def decode_directions(words):
    """d[s][k] from the bit planes of table 7"""
    words = np.asarray(words, np.int64).reshape(N_STEER, 16)
    bits = (words[:, :, None] >> np.arange(N_ELEM)[None, None, :]) & 1
    return np.sum(bits << np.arange(16)[None, :, None], axis=1)


def decode_pairs(words):
    """beta_I, beta_Q and g of table 8, each 64 x 32"""
    words = np.asarray(words, np.int64)
    even = words[0::2]
    beta_i = ((even & 0xFFFF) ^ 0x8000) - 0x8000
    beta_q = (((even >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    gain = words[1::2] & 0x3FFFF
    shape = (N_STEER, OFFSETS)
    return beta_i.reshape(shape), beta_q.reshape(shape), gain.reshape(shape)


def block_exponent(part_i, part_q):
    bits = 0
    for v in list(part_i) + list(part_q):
        v = int(v)
        bits |= (v ^ (v >> 19)) & 0x7FFFF
    return 15 - bits.bit_length()


def shift(value, amount):
    return value << amount if amount >= 0 else value >> -amount


def rotate(x, y, directions):
    """CORDIC of every (s, k): rotation by -phi[s][k] with two guard bits"""
    quadrant = (directions >> STAGES) & 3
    x = np.broadcast_to(x, directions.shape)
    y = np.broadcast_to(y, directions.shape)
    a = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [4 * x, 4 * y, -4 * x], -4 * y)
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [4 * y, -4 * x, -4 * y], 4 * x)
    for i in range(STAGES):
        bit = ((directions >> i) & 1) == 1
        a, c = np.where(bit, a - (c >> i), a + (c >> i)), np.where(bit, c + (a >> i), c - (a >> i))
    if np.any(np.abs(a) >= 1 << 19) or np.any(np.abs(c) >= 1 << 19):
        raise AssertionError("CORDIC value beyond 20 bits")
    return a, c


def refine(power):
    s = int(np.argmax(power))
    pb = int(power[s])
    if s in (0, N_STEER - 1):
        return s, 0, 1, pb
    pa = int(power[s - 1])
    pc = int(power[s + 1])
    d = 2 * pb - pa - pc
    nm = abs(pc - pa)
    mag = 0
    if d > 0:
        h = max(0, d.bit_length() - 16)
        mag = ((256 * (nm >> h)) // (d >> h) + 1) >> 1
    frac = min(mag, 127) if pc > pa else -mag
    return s, frac, 0, pb + (nm * mag) // 1024


def pair_costs(r_i, r_q, power, beta_i, beta_q, gain):
    """Cost of every (row, offset) entry; entries never evaluated are -1"""
    rows = np.arange(N_STEER)[:, None]
    other = (rows + 1 + np.arange(OFFSETS)[None, :]) % N_STEER
    c_i, c_q = r_i[other], r_q[other]
    v_i = np.clip((beta_i * c_i - beta_q * c_q + (1 << 14)) >> 15, -(1 << 17), (1 << 17) - 1)
    v_q = np.clip((beta_i * c_q + beta_q * c_i + (1 << 14)) >> 15, -(1 << 17), (1 << 17) - 1)
    w = r_i[rows] * v_i + r_q[rows] * v_q
    sigma = np.maximum(power[rows] + power[other] - (w >> 1), 0)
    cost = np.minimum((sigma * gain) >> 13, (1 << 32) - 1)
    cost[N_STEER // 2:, OFFSETS - 1] = -1
    return cost


def dmle(cfg, direction, pair, elem_i, elem_q, noise, ddm_exp, read_error):
    """One detection. Returns the packed result, the products (I, Q pairs) and the
    scalars in the order of SCALAR_NAMES."""
    ctrl = int(cfg[CFG_DMLE_CTRL])
    length = (ctrl >> 8) & 0xF
    tau1 = int(cfg[CFG_DMLE_TAU1]) & 0xFFFF
    tau_noise = int(cfg[CFG_DMLE_TAU_NOISE]) & 0xFFFF
    tau2 = int(cfg[CFG_DMLE_TAU2]) & 0xFFFF
    products = np.zeros(2 * N_STEER, np.int64)
    scalars = [0] * len(SCALAR_NAMES)
    if not ctrl & 1 or read_error:
        return 0, products, scalars

    # Take the populated elements
    part_i = np.zeros(N_ELEM, np.int64)
    part_q = np.zeros(N_ELEM, np.int64)
    part_i[:length] = np.asarray(elem_i, np.int64)[FIRST:FIRST + length]
    part_q[:length] = np.asarray(elem_q, np.int64)[FIRST:FIRST + length]

    # Normalize and take the energy
    b = block_exponent(part_i, part_q)
    x = shift(part_i, b) if b >= 0 else part_i >> -b
    y = shift(part_q, b) if b >= 0 else part_q >> -b
    e_raw = int(np.sum(part_i * part_i + part_q * part_q))
    e_norm = shift(e_raw, 2 * b)
    energy = (e_norm * length * KSQ) >> 23

    # Sweep the 64 vectors
    a, c = rotate(x, y, decode_directions(direction))
    sum_i = a.sum(axis=1)
    sum_q = c.sum(axis=1)
    r_i = (sum_i + 16) >> 5
    r_q = (sum_q + 16) >> 5
    if np.any(np.abs(r_i) >= 1 << 17) or np.any(np.abs(r_q) >= 1 << 17):
        raise AssertionError("scalar product beyond 18 bits")
    power = ((r_i * r_i) >> 2) + ((r_q * r_q) >> 2)
    products[0::2] = r_i
    products[1::2] = r_q

    # Refine the argmax and test the residual
    s, frac, edge, p1 = refine(power)
    residual = max(energy - p1, 0)
    limit = shift(tau_noise * nci_decode(int(noise)), 2 * (b - int(ddm_exp)) - 12)
    rejected = int(not edge and residual * 65536 > tau1 * energy and residual > limit)

    # Search the pairs and decide
    cost = pair_costs(r_i, r_q, power, *decode_pairs(pair))
    flat = int(np.argmax(cost))
    row, offset = divmod(flat, OFFSETS)
    partner = (row + 1 + offset) % N_STEER
    c2 = int(cost[row, offset])
    low, high = min(row, partner), max(row, partner)
    two = int(rejected and residual * 4096 > tau2 * max(energy - c2, 0))

    scalars = [b, energy, p1, s, residual, limit, c2, low, high, rejected, two]
    if two:
        return pack(2, low, 0, high, 0), products, scalars
    return pack(1, s, frac, 0, edge), products, scalars


# Double precision

class Reference:
    """DML formulation on the populated elements, with the refinement and the
    thresholds in double precision"""

    def __init__(self, geom, exclude_degenerate=True):
        self.length = geom.length
        self.vectors = tables.steering(geom, tables.grid())
        self.gram = np.conj(self.vectors) @ self.vectors.T / self.length
        magnitude2 = np.abs(self.gram) ** 2
        with np.errstate(divide="ignore"):
            self.gain = np.where(magnitude2 < 1, 1 / (1 - magnitude2), 0.0)
        self.upper = np.triu(np.ones((N_STEER, N_STEER), bool), 1)

        # Give pairs that the table marks degenerate no cost, as the datapath does
        if exclude_degenerate:
            for a, c in tables.degenerate_pairs(geom):
                self.gain[min(a, c), max(a, c)] = 0.0

    def products(self, x):
        return np.conj(self.vectors) @ x

    def single(self, x):
        """Argmax, refinement in steps and interpolated peak in the scale of |x|^2"""
        p = np.abs(self.products(x)) ** 2 / self.length
        s = int(np.argmax(p))
        if s in (0, N_STEER - 1):
            return s, 0.0, float(p[s])
        pa, pb, pc = p[s - 1], p[s], p[s + 1]
        den = 2 * pb - pa - pc
        delta = 0.0 if den <= 0 else (pc - pa) / (2 * den)
        return s, float(delta), float(pb + (pc - pa) * delta / 4)

    def pair(self, x):
        """Pair of the largest projection of x on two vectors, and that projection"""
        r = self.products(x)
        p = np.abs(r) ** 2
        cross = np.real(self.gram * np.outer(np.conj(r), r))
        cost = (p[:, None] + p[None, :] - 2 * cross) * self.gain / self.length
        cost = np.where(self.upper, cost, -np.inf)
        flat = int(np.argmax(cost))
        a, c = divmod(flat, N_STEER)
        return a, c, float(cost[a, c])

    def noise_limit(self, noise, tau_noise, ddm_exp=0):
        return tau_noise * noise * 2.0 ** (-2 * ddm_exp) / (16 * self.length * K_GAIN ** 2)

    def decide(self, x, noise, thresholds, ddm_exp=0):
        """(two, index, index2) with the single target, the rejection and the residual
        ratios (E - P1) / E and (E - P1) / (E - C2)"""
        energy = float(np.sum(np.abs(x) ** 2))
        s, delta, p1 = self.single(x)
        a, c, c2 = self.pair(x)
        residual = max(energy - p1, 0.0)
        edge = s in (0, N_STEER - 1)
        limit = self.noise_limit(noise, thresholds["tau_noise"], ddm_exp)
        rejected = (not edge and residual > thresholds["tau1"] / 65536 * energy and
                    residual > limit)
        second = max(energy - c2, 0.0)
        two = int(rejected and residual > thresholds["tau2"] / 4096 * second)
        decision = (1, a, c) if two else (0, s, 0)
        return {"decision": decision, "single": s, "delta": delta, "edge": int(edge),
                "rejected": int(rejected), "energy": energy, "residual": residual,
                "second": second, "noise_unit": self.noise_limit(noise, 1, ddm_exp),
                "fraction": residual / energy if energy > 0 else 0.0,
                "ratio": residual / second if second > 0 else np.inf}
