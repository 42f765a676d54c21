"""DML estimator models: table generation, bit-accurate arithmetic and double precision."""

import json
import os

# One BLAS thread: the small products here run far slower on a threaded BLAS
# when the machine is shared.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

M = 64
N_STEER = 256
N_MICRO = 14
GUARD = 2
KSQ = 88861
GRID_DIV = 144.0
BEAMWIDTH = 2.0 / M

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "..", "tests", "cases", "dml.json")

K_GAIN = float(np.sqrt(np.prod([1.0 + 2.0 ** (-2 * i) for i in range(N_MICRO)])))


def load_cases():
    with open(CASES, encoding="ascii") as handle:
        return json.load(handle)


# Calibrated array and steering grid


class Array:
    def __init__(self, seed, pos_sigma=0.04, phase_sigma=0.1):
        rng = np.random.default_rng(seed)
        self.pos = rng.normal(0.0, pos_sigma, M)
        self.psi = rng.normal(0.0, phase_sigma, M)
        self.grid = (np.arange(N_STEER) - 127.5) / GRID_DIV

    def phase(self, u):
        u = np.atleast_1d(np.asarray(u, dtype=float))
        return np.pi * np.outer(u, np.arange(M) + self.pos) + self.psi

    def steer(self, u):
        return np.exp(1j * self.phase(u))

    def matrix(self):
        return self.steer(self.grid)


def direction_words(phase):
    """Direction words d[s][m] for rotations by -phase (greedy CORDIC directions)."""
    theta = np.angle(np.exp(-1j * phase))
    turns = np.round(-theta / (np.pi / 2)).astype(np.int64)
    rho = theta + turns * (np.pi / 2)
    quad = np.mod(turns, 4)
    words = quad << N_MICRO
    for i in range(N_MICRO):
        step = np.arctan(2.0 ** -i)
        pos = rho >= 0
        words = words | (pos.astype(np.int64) << i)
        rho = np.where(pos, rho - step, rho + step)
    return words.astype(np.int64)


def table5_words(dirs):
    words = np.zeros(N_STEER * 32, dtype=np.int64)
    for s in range(N_STEER):
        for p in range(16):
            bits = (dirs[s] >> p) & 1
            for h in range(2):
                chunk = bits[32 * h:32 * h + 32]
                words[32 * s + 2 * p + h] = int(np.sum(chunk << np.arange(32)))
    return words


def pair_terms(steer):
    """Double-precision beta and g of every (row, offset) entry."""
    gram = steer.conj() @ steer.T / M
    rows = np.arange(N_STEER)[:, None]
    cols = (rows + 1 + np.arange(128)[None, :]) % N_STEER
    beta = gram[rows, cols]
    return beta, 1.0 / (1.0 - np.abs(beta) ** 2)


def pair_entries(steer):
    beta, gain = pair_terms(steer)
    bi = np.clip(np.floor(beta.real * 2 ** 15 + 0.5), -32768, 32767).astype(np.int64)
    bq = np.clip(np.floor(beta.imag * 2 ** 15 + 0.5), -32768, 32767).astype(np.int64)
    g = np.minimum(np.floor(gain * 2 ** 11 + 0.5), 65535).astype(np.int64)
    return bi, bq, g


def table6_words(bi, bq, g):
    words = np.zeros(2 * N_STEER * 128, dtype=np.int64)
    words[0::2] = ((bq.reshape(-1) & 0xFFFF) << 16) | (bi.reshape(-1) & 0xFFFF)
    words[1::2] = g.reshape(-1) & 0xFFFF
    return words


# NCI format


def nci_encode(power):
    power = int(power)
    if power < 2048:
        return power
    k = power.bit_length() - 1
    if k - 10 > 31:
        return 0xFFFF
    return ((k - 10) << 11) | ((power >> (k - 11)) & 0x7FF)


def nci_decode(word):
    exp = (word >> 11) & 0x1F
    mant = word & 0x7FF
    return mant if exp == 0 else (2048 + mant) << (exp - 1)


# Bit-accurate DML1 and DML2


def block_exponent(row_i, row_q):
    mag = 0
    for v in np.concatenate([row_i, row_q]):
        v = int(v)
        mag |= (v ^ (v >> 19)) & 0x7FFFF
    return 15 - mag.bit_length()


def normalize(row, b):
    row = np.asarray(row, dtype=np.int64)
    return row << b if b >= 0 else row >> (-b)


def cordic_products(row_i, row_q, dirs):
    """Scalar products r_s (I, Q) of all 256 vectors for one row."""
    b = block_exponent(row_i, row_q)
    x = np.broadcast_to(normalize(row_i, b), dirs.shape)
    y = np.broadcast_to(normalize(row_q, b), dirs.shape)
    quad = (dirs >> N_MICRO) & 3
    a = np.select([quad == 0, quad == 1, quad == 2, quad == 3], [4 * x, 4 * y, -4 * x, -4 * y])
    c = np.select([quad == 0, quad == 1, quad == 2, quad == 3], [4 * y, -4 * x, -4 * y, 4 * x])
    for i in range(N_MICRO):
        bit = ((dirs >> i) & 1) == 1
        a_next = np.where(bit, a - (c >> i), a + (c >> i))
        c_next = np.where(bit, c + (a >> i), c - (a >> i))
        a, c = a_next, c_next
    assert np.all(np.abs(a) < 2 ** 19) and np.all(np.abs(c) < 2 ** 19)
    sum_i = a.sum(axis=1)
    sum_q = c.sum(axis=1)
    return (sum_i + 128) >> 8, (sum_q + 128) >> 8, b


def power(r_i, r_q):
    r_i = np.asarray(r_i, dtype=np.int64)
    r_q = np.asarray(r_q, dtype=np.int64)
    return ((r_i * r_i) >> 2) + ((r_q * r_q) >> 2)


def refine(p):
    s = int(np.argmax(p))
    pb = int(p[s])
    if s in (0, N_STEER - 1):
        return s, 0, 1, pb
    pa = int(p[s - 1])
    pc = int(p[s + 1])
    d = 2 * pb - pa - pc
    nm = abs(pc - pa)
    mag = 0
    if d > 0:
        h = max(0, d.bit_length() - 16)
        q = (256 * (nm >> h)) // (d >> h)
        mag = (q + 1) >> 1
    frac = min(mag, 127) if pc > pa else -mag
    return s, frac, 0, pb + (nm * mag) // 1024


def row_energy(row_i, row_q, b):
    e_raw = sum(int(v) * int(v) for v in row_i) + sum(int(v) * int(v) for v in row_q)
    e_n = e_raw << (2 * b) if b >= 0 else e_raw >> (-2 * b)
    return (e_n * KSQ) >> 23


def noise_term(tau_n, noise_word, b, ddm_exp=0):
    """T_n = floor(tau_n * n * 2^(2 (b - e_d)) / 2^12)."""
    value = tau_n * nci_decode(noise_word)
    shift = 2 * (b - ddm_exp) - 12
    return value << shift if shift >= 0 else value >> (-shift)


class Dml1Result:
    def __init__(self):
        self.index = 0
        self.frac = 0
        self.edge = 0
        self.requested = 0
        self.capped = 0
        self.energy = 0
        self.residual = 0
        self.wanted = 0
        self.r_i = None
        self.r_q = None
        self.p1 = 0
        self.noise_limit = 0
        self.bexp = 0

    def word(self):
        return (self.index, self.frac, self.edge, self.requested, self.capped)


def dml1(row_i, row_q, read_error, noise_word, dirs, cfg, count, ddm_exp=0):
    """One detection through DML1. Returns the result and the new request count."""
    res = Dml1Result()
    r_i, r_q, b = cordic_products(row_i, row_q, dirs)
    res.r_i, res.r_q = r_i, r_q
    p = power(r_i, r_q)
    s, frac, edge, p1 = refine(p)
    energy = row_energy(row_i, row_q, b)
    residual = max(energy - p1, 0)
    noise_limit = noise_term(cfg["tau_n"], noise_word, b, ddm_exp)
    wanted = (not edge and residual * 65536 > cfg["tau1"] * energy
              and residual > noise_limit)
    res.energy, res.residual, res.p1 = energy, residual, p1
    res.noise_limit, res.bexp = noise_limit, b
    if read_error:
        return res, count
    res.index, res.frac, res.edge = s, frac, edge
    res.wanted = int(wanted)
    if wanted:
        if count < cfg["cap"]:
            res.requested = 1
            count += 1
        else:
            res.capped = 1
    return res, count


def pair_costs(r_i, r_q, bi, bq, g):
    """Costs of all (row, offset) entries; unevaluated entries are -1."""
    r_i = np.asarray(r_i, dtype=np.int64)
    r_q = np.asarray(r_q, dtype=np.int64)
    p = power(r_i, r_q)
    rows = np.arange(N_STEER)[:, None]
    cols = (rows + 1 + np.arange(128)[None, :]) % N_STEER
    ci, cq = r_i[cols], r_q[cols]
    vi = np.clip((bi * ci - bq * cq + (1 << 14)) >> 15, -(1 << 17), (1 << 17) - 1)
    vq = np.clip((bi * cq + bq * ci + (1 << 14)) >> 15, -(1 << 17), (1 << 17) - 1)
    w = r_i[rows] * vi + r_q[rows] * vq
    sigma = np.maximum(p[rows] + p[cols] - (w >> 1), 0)
    cost = np.minimum((sigma * g) >> 11, (1 << 32) - 1)
    cost[128:, 127] = -1
    return cost


def dml2(res1, bi, bq, g, tau2):
    cost = pair_costs(res1.r_i, res1.r_q, bi, bq, g)
    flat = int(np.argmax(cost))
    row, off = divmod(flat, 128)
    c2 = int(cost[row, off])
    other = (row + 1 + off) % N_STEER
    residual2 = max(res1.energy - c2, 0)
    two = int(res1.residual * 4096 > tau2 * residual2)
    return two, min(row, other), max(row, other), c2


# Double-precision reference, from the DML formulation


class Reference:
    def __init__(self, steer):
        self.steer = steer
        self.gram = steer.conj() @ steer.T / M
        self.gain = 1.0 / np.maximum(1.0 - np.abs(self.gram) ** 2, 1e-12)
        np.fill_diagonal(self.gain, 0.0)
        self.upper = np.triu(np.ones((N_STEER, N_STEER), dtype=bool), 1)

    def products(self, x):
        return self.steer.conj() @ x

    def single(self, x):
        r = self.products(x)
        p = np.abs(r) ** 2 / M
        s = int(np.argmax(p))
        if s in (0, N_STEER - 1):
            return s, 0.0, p[s]
        pa, pb, pc = p[s - 1], p[s], p[s + 1]
        den = 2 * pb - pa - pc
        delta = 0.0 if den <= 0 else (pc - pa) / (2 * den)
        return s, delta, pb + (pc - pa) * delta / 4

    def pair(self, x):
        r = self.products(x)
        p = np.abs(r) ** 2
        cross = np.real(self.gram * np.outer(r.conj(), r))
        cost = (p[:, None] + p[None, :] - 2 * cross) * self.gain / M
        cost = np.where(self.upper, cost, -np.inf)
        flat = int(np.argmax(cost))
        a, c = divmod(flat, N_STEER)
        return a, c, cost[a, c]

    def decide(self, x, noise, cfg, ddm_exp=0):
        """Decision chain in double precision: (two, index, index2)."""
        energy = float(np.sum(np.abs(x) ** 2))
        s, _, p1 = self.single(x)
        if s in (0, N_STEER - 1):
            return 0, s, 0, (energy - p1) / energy, None
        residual = energy - p1
        noise_limit = cfg["tau_n"] * noise * 2.0 ** (-2 * ddm_exp) / (16.0 * K_GAIN ** 2)
        wanted = residual > cfg["tau1"] / 65536.0 * energy and residual > noise_limit
        if not wanted:
            return 0, s, 0, residual / energy, None
        a, c, c2 = self.pair(x)
        ratio = residual / max(energy - c2, 1e-30)
        two = int(ratio > cfg["tau2"] / 4096.0)
        return two, (a if two else s), (c if two else 0), residual / energy, ratio


def default_cfg(cases):
    thr = cases["defaults"]
    return {"tau1": thr["tau1"], "tau_n": thr["tau_n"], "tau2": thr["tau2"], "cap": 2048}


def noise_word_for(sigma2_raw, channels=192, cal_gain=1.0, ddm_exp=0):
    """CFAR noise entry of a cell whose row has per-element noise power sigma2_raw.
    A DDM row carries 2^(-2 e_d) of the noise of the cell's sum per channel."""
    return nci_encode(int(sigma2_raw * channels * 2.0 ** (2 * ddm_exp) / (16.0 * cal_gain ** 2)))


def quantize_row(x):
    xi = np.clip(np.floor(x.real + 0.5), -(1 << 19), (1 << 19) - 1).astype(np.int64)
    xq = np.clip(np.floor(x.imag + 0.5), -(1 << 19), (1 << 19) - 1).astype(np.int64)
    return xi, xq
