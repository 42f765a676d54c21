"""Interleaved TDM frames for velocity disambiguation"""

import numpy as np

N_RX = 16
N_TX_MAX = 12
N_RANGE_FFT = 256
N_DOPPLER = 128

VEL_OFFSETS = {
    "vel_ctrl": 0x1C0, "vel_rho_even": 0x1C4, "vel_rho_odd": 0x1C8, "vel_mu_even": 0x1CC,
    "vel_mu_odd": 0x1D0, "vel_cand": 0x1D4, "vel_gain": 0x1D8, "vel_weak": 0x1DC,
}
VEL_DEFAULTS = {"vel_cand": 0x1000, "vel_gain": 0, "vel_weak": 0x0100}


class Interleave:
    """Timing of a sequence of frames whose chirp-loop period alternates

    Velocities are given as the unwrapped Doppler index v in bins of the even frames.
    A frame of period T sees the index v T / T_even. Frames start a fixed interval
    apart, and a target moves migration * v range bins from one frame to the next.
    Slot t of a loop transmits t * slot_fraction loop periods after slot 0, which is
    1 / N_tx without idle time. duty is the part of the frame interval that the
    chirps of a frame take, which sets the range migration within a frame."""

    def __init__(self, n_tx=12, ratio=0.9, migration=0.004, slot_fraction=None, duty=0.1,
                 n_loop=128):
        self.n_tx = n_tx
        self.periods = (1.0, float(ratio))
        self.migration = float(migration)
        fraction = 1.0 / n_tx if slot_fraction is None else slot_fraction
        self.slot_fraction = (fraction, fraction) if np.isscalar(fraction) else tuple(fraction)
        self.duty = float(duty)
        self.n_loop = n_loop

    def period(self, frame):
        return self.periods[frame & 1]

    def rho(self, frame):
        """Period of frame - 1 over that of frame"""
        return self.periods[(frame - 1) & 1] / self.periods[frame & 1]

    def mu(self, frame):
        """Range bins moved since frame - 1, per unwrapped Doppler bin of frame"""
        return self.migration * self.periods[0] / self.periods[frame & 1]

    def doppler(self, velocity, frame):
        """Unwrapped Doppler index of a velocity in frame's own bins"""
        return velocity * self.period(frame) / self.periods[0]

    def range_at(self, start, velocity, frame, loop=0.0):
        """Range bin at a loop of a frame, for a target at start in frame 0, loop 0"""
        return start + self.migration * velocity * (frame + self.duty * loop / self.n_loop)

    def phase_words(self, frame):
        """Table 2 for frame: slot phase steps in turns per Doppler bin, 24 bits"""
        fraction = self.slot_fraction[frame & 1]
        return [int(np.floor(2**24 * t * fraction / 128 + 0.5)) & 0xFFFFFF
                if t < self.n_tx else 0 for t in range(N_TX_MAX)]

    def registers(self, k_max=15, enable=True, **fields):
        """VEL_* register values, by name, of this timing"""
        words = dict(VEL_DEFAULTS)
        words["vel_ctrl"] = (1 if enable else 0) | ((k_max & 0xF) << 8)
        for parity, name in ((0, "even"), (1, "odd")):
            words["vel_rho_" + name] = rho_word(self.rho(parity))
            words["vel_mu_" + name] = mu_word(self.mu(parity))
        words.update(fields)
        return words

    def margins(self, k_max=15):
        """Alias distance a(n) and range offset b(n) in bins for n = 1 to 2K, both pairs"""
        rows = []
        for parity in (0, 1):
            rho = rho_word(self.rho(parity)) / 16384.0
            mu = signed16(mu_word(self.mu(parity))) / 65536.0
            for n in range(1, 2 * k_max + 1):
                shift = 128 * rho * n
                alias = abs(shift - 128 * round(shift / 128))
                rows.append((parity, n, alias, 128 * abs(mu) * n))
        return rows

    def keeps_rule(self, k_max=15):
        """True when every n has an alias distance or a range offset of 3 bins or more"""
        return all(a >= 3 or b >= 3 for _, _, a, b in self.margins(k_max))


def rho_word(rho):
    return int(round(rho * 16384)) & 0xFFFF


def mu_word(mu):
    return int(round(mu * 65536)) & 0xFFFF


def signed16(word):
    return word - 65536 if word & 0x8000 else word


def wrap(index):
    """Signed folded bin d_s and wrap count k of an unwrapped index"""
    nearest = int(np.floor(index + 0.5))
    d_s = (nearest + 64) % 128 - 64
    return d_s, (nearest - d_s) // 128


def target(range_bin, velocity, az=127.5, el=0.0, amp=1.0, phase=0.0):
    """Point target: range bin in frame 0, velocity in even-frame bins, steering index,
    elevation, amplitude and phase"""
    return {"range": float(range_bin), "velocity": float(velocity), "az": float(az),
            "el": float(el), "amp": float(amp), "phase": float(phase)}


def random_targets(rng, count, span=1900.0, ranges=(8, 240), az=(24, 231), amp=(0.5, 1.0)):
    """Targets with velocities uniform over -span to span, both beyond the
    unambiguous span and inside it"""
    return [target(rng.uniform(*ranges), rng.uniform(-span, span), rng.uniform(*az), 0.0,
                   rng.uniform(*amp), rng.uniform(0, 2 * np.pi)) for _ in range(count)]


def same_bin_pair(rng, range_bin, span=1900.0, ratio_db=10.0, az=(24, 231)):
    """Two targets in one range bin at independent velocities, the second ratio_db
    stronger"""
    first = target(range_bin, rng.uniform(-span, span), rng.uniform(*az), 0.0, 1.0,
                   rng.uniform(0, 2 * np.pi))
    second = target(range_bin, rng.uniform(-span, span), rng.uniform(*az), 0.0,
                    10 ** (ratio_db / 20), rng.uniform(0, 2 * np.pi))
    return [first, second]


def steering_u(az):
    return (float(az) - 127.5) / 144.0


def chirp_phase(timing, frame, velocity, loops, slots):
    """Doppler phase in turns of every (loop, slot) of a frame"""
    big_d = timing.doppler(velocity, frame)
    fraction = timing.slot_fraction[frame & 1]
    return big_d * (np.asarray(loops)[:, None] + fraction * np.asarray(slots)[None, :]) / 128


def hann(length, size):
    n = np.arange(size)
    w = 0.5 - 0.5 * np.cos(2 * np.pi * (n + 0.5) / length)
    return np.where(n < length, w, 0.0)


def range_response(offset, n_samp=N_RANGE_FFT):
    """Hann-windowed range FFT of a tone offset bins from the output bin, unit peak"""
    w = hann(n_samp, n_samp)
    n = np.arange(n_samp)
    offset = np.asarray(offset, float)
    return np.exp(2j * np.pi * offset[..., None] * n / N_RANGE_FFT) @ w / np.sum(w)


def range_cube(array, timing, frame, targets, rows, rng, sigma=0.0, n_samp=N_RANGE_FFT):
    """Range-cube values of a frame at the given range bins, shape (rows, loops, channels),
    with complex noise of standard deviation sigma per sample. A target's amp is its
    peak in range-cube LSB."""
    n_tx, n_loop = timing.n_tx, timing.n_loop
    rows = np.asarray(rows)
    loops = np.arange(n_loop)
    slots = np.arange(n_tx)
    values = np.zeros((len(rows), n_loop, 16 * n_tx), complex)
    for item in targets:
        position = timing.range_at(item["range"], item["velocity"], frame, loops)
        response = range_response(position[None, :] - rows[:, None], n_samp)
        turns = chirp_phase(timing, frame, item["velocity"], loops, slots)
        doppler = np.repeat(np.exp(2j * np.pi * turns), N_RX, axis=1)
        channels = array.response(steering_u(item["az"]), item["el"])[:16 * n_tx]
        values += item["amp"] * np.exp(1j * item["phase"]) * response[:, :, None] * \
            (doppler * channels)[None, :, :]
    if sigma:
        values += sigma / np.sqrt(2) * (rng.standard_normal(values.shape) +
                                        1j * rng.standard_normal(values.shape))
    return values


def frame_words(array, cfg, timing, frame, targets, rng, sigma=0.0):
    """ADC sample words of one frame, shape (loops, slots, receivers, samples), for
    mrs_scene.frame_beats. A target's amp is a fraction of full scale, and sigma the
    noise per sample in LSB."""
    n_tx, n_loop, n_samp = cfg["n_tx"], cfg["n_loop"], cfg["n_samp"]
    if n_tx != timing.n_tx:
        raise ValueError("configuration and timing differ in N_tx")
    loops = np.arange(n_loop)
    slots = np.arange(n_tx)
    n = np.arange(n_samp)
    data = np.zeros((n_loop, n_tx, N_RX, n_samp), complex)
    for item in targets:
        position = timing.range_at(item["range"], item["velocity"], frame, loops)
        tone = np.exp(2j * np.pi * position[:, None] * n[None, :] / N_RANGE_FFT)
        turns = chirp_phase(timing, frame, item["velocity"], loops, slots)
        channels = array.response(steering_u(item["az"]), item["el"]).reshape(N_TX_MAX, N_RX)
        data += item["amp"] * 32767 * np.exp(1j * item["phase"]) * \
            np.exp(2j * np.pi * turns)[:, :, None, None] * channels[None, :n_tx, :, None] * \
            tone[:, None, None, :]
    if sigma:
        data += sigma / np.sqrt(2) * (rng.standard_normal(data.shape) +
                                      1j * rng.standard_normal(data.shape))
    return pack_words(data)


def pack_words(values):
    i = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return ((i & 0xFFFF) | ((q & 0xFFFF) << 16)).astype(np.uint32)


def truth(timing, frame, item):
    """Range bin, unwrapped index, folded bin (FFT order) and wrap count of a target in
    a frame, at the middle of its loops"""
    big_d = timing.doppler(item["velocity"], frame)
    d_s, k = wrap(big_d)
    position = timing.range_at(item["range"], item["velocity"], frame, timing.n_loop / 2)
    return {"range": position, "doppler_full": big_d, "doppler": d_s % 128, "d_s": d_s, "k": k}


def sequence(timing, count, targets, first=0):
    """Frames first to first + count - 1, each with its number, period and the truth of
    every target"""
    return [{"frame": n, "period": timing.period(n),
             "phase_words": timing.phase_words(n),
             "truth": [truth(timing, n, item) for item in targets]}
            for n in range(first, first + count)]
