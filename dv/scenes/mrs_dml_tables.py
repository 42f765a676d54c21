"""DML tables and double-precision DML reference"""

import numpy as np

STAGES = 14
N_STEER = 256


def defaults():
    return {"dml_tau1": 1311, "dml_tau_noise": 342, "dml_tau2": 16384}


def cordic_gain():
    return float(np.prod(np.sqrt(1 + 2.0 ** (-2 * np.arange(STAGES)))))


def direction_words(steering):
    """Direction word d[s][m] for rotating element m by -phase(a_s[m])"""
    theta = np.angle(np.conj(steering))
    quadrant = np.mod(np.round(-theta / (np.pi / 2)), 4).astype(np.int64)
    rho = theta + quadrant * np.pi / 2
    rho = np.mod(rho + np.pi, 2 * np.pi) - np.pi
    words = quadrant << 14
    for i in range(STAGES):
        step = np.arctan(2.0 ** -i)
        positive = rho >= 0
        words |= positive.astype(np.int64) << i
        rho = np.where(positive, rho - step, rho + step)
    return words


def direction_table(steering):
    """Table 5: bit planes of the direction words, 8,192 words"""
    words = direction_words(steering)
    table = np.zeros(N_STEER * 32, np.int64)
    for s in range(N_STEER):
        for p in range(16):
            for h in range(2):
                bits = (words[s, 32 * h:32 * h + 32] >> p) & 1
                table[32 * s + 2 * p + h] = int(np.sum(bits << np.arange(32)))
    return [int(w) for w in table]


def pair_entries(steering):
    """beta and g of every (row, offset) entry, as integers"""
    rows = np.arange(N_STEER)[:, None]
    offsets = np.arange(128)[None, :]
    other = (rows + 1 + offsets) % N_STEER
    cross = np.einsum("am,abm->ab", np.conj(steering), steering[other]) / steering.shape[1]
    beta_i = np.clip(np.round(cross.real * 2**15), -32768, 32767).astype(np.int64)
    beta_q = np.clip(np.round(cross.imag * 2**15), -32768, 32767).astype(np.int64)
    gain = np.minimum(np.round(2**11 / (1 - np.abs(cross) ** 2)), 65535).astype(np.int64)
    return beta_i, beta_q, gain


def pair_table(steering):
    """Table 6: two words per entry, 65,536 words"""
    beta_i, beta_q, gain = pair_entries(steering)
    table = np.zeros(2 * N_STEER * 128, np.int64)
    table[0::2] = ((beta_i & 0xFFFF) | ((beta_q & 0xFFFF) << 16)).ravel()
    table[1::2] = gain.ravel()
    return [int(w) for w in table]


def build(steering, spec=None):
    return {5: direction_table(steering), 6: pair_table(steering)}


def dml1_reference(rows, steering):
    """Double-precision argmax of |a_s^H x|^2 for each row"""
    products = np.conj(steering) @ rows.T
    return np.argmax(np.abs(products) ** 2, axis=0), products


def dml2_reference(rows, steering):
    """Double-precision best pair by the concentrated two-source likelihood"""
    count = steering.shape[0]
    a_index, c_index = np.triu_indices(count, 1)
    gram = np.conj(steering) @ steering.T / steering.shape[1]
    beta = gram[a_index, c_index]
    gain = 1 / (1 - np.abs(beta) ** 2)
    products = np.conj(steering) @ rows.T
    best = []
    for column in range(rows.shape[0]):
        r = products[:, column]
        cost = (np.abs(r[a_index]) ** 2 + np.abs(r[c_index]) ** 2 -
                2 * np.real(beta * np.conj(r[a_index]) * r[c_index])) * gain
        k = int(np.argmax(cost))
        best.append((int(a_index[k]), int(c_index[k]), float(cost[k]),
                     float(np.max(np.abs(r) ** 2))))
    return best
