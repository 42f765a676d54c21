"""Ingest behaviour as given in the interface and datapath specifications."""

import math

N_RX = 16


def taper_weight(taper, distance):
    """C[T][d] of the datapath specification."""
    value = 65536.0 * (1.0 - math.cos(math.pi * distance / (taper + 1))) / 2.0
    return int(math.floor(value + 0.5))


def saturate16(value):
    return max(-32768, min(32767, value))


def condition_line(samples, recip, enable, threshold, taper):
    """Return the conditioned line, its clip flag and the zeroed count.

    samples: list of (i, q) input integers.
    """
    n_samp = len(samples)
    clip = any(v in (-32768, 32767) for sample in samples for v in sample)
    sum_i = sum(s[0] for s in samples)
    sum_q = sum(s[1] for s in samples)
    mean_i = (sum_i * recip + (1 << 15)) >> 16
    mean_q = (sum_q * recip + (1 << 15)) >> 16
    u = [(saturate16(i - mean_i), saturate16(q - mean_q)) for i, q in samples]
    if not enable:
        return u, clip, 0
    zeroed = [i * i + q * q > threshold for i, q in samples]
    marks = [n for n in range(n_samp) if zeroed[n]]
    out = []
    for n in range(n_samp):
        if zeroed[n]:
            out.append((0, 0))
            continue
        distance = min((abs(n - z) for z in marks), default=None)
        if distance is not None and 1 <= distance <= taper:
            weight = taper_weight(taper, distance)
            out.append(((u[n][0] * weight + (1 << 15)) >> 16, (u[n][1] * weight + (1 << 15)) >> 16))
        else:
            out.append(u[n])
    return out, clip, len(marks)


class IngestModel:
    """Frame admission, line checks and conditioning on a beat stream."""

    def __init__(self, configs):
        self.configs = list(configs)
        self.configured = False
        self.in_frame = False
        self.frame = 0
        self.output = []
        self.discards = 0
        self.aborts = []
        self.clips = []
        self.zeroed = 0
        self.lines = 0

    def reset(self):
        self.configured = False
        self.in_frame = False
        self.frame = 0

    def set_configured(self, value):
        self.configured = value

    def _admit(self):
        self.slot = self.frame % 2
        self.frame += 1
        self.cfg = self.configs.pop(0)
        self.in_frame = True
        self.exp = [0, 0, 0]
        self.beat = 0
        self.first = True
        self.samples = []

    def _abort(self):
        self.aborts.append(self.slot)
        self.output.append(("M", self.slot, 1))
        self.in_frame = False

    def beat_in(self, user, last, words):
        """Process one accepted or held beat: user is TUSER, words the two samples."""
        frame_start = (user >> 15) & 1
        rx = user & 0xF
        tx = (user >> 4) & 0xF
        loop = (user >> 8) & 0x7F
        if not self.configured:
            self.discards += 1
            return
        if self.in_frame and frame_start and not self.first:
            self._abort()
        if not self.in_frame:
            if not frame_start:
                self.discards += 1
                return
            self._admit()
        cfg = self.cfg
        beats = cfg["n_samp"] // 2
        at_last = self.beat == beats - 1
        if [rx, tx, loop] != self.exp or bool(last) != at_last:
            self.discards += 1
            self._abort()
            return
        self.first = False
        self.samples.extend(words)
        self.beat += 1
        if not at_last:
            return
        line, clip, zeroed = condition_line(self.samples, cfg["recip"], cfg["intf_enable"],
                                            cfg["threshold"], cfg["taper"])
        for index, (i, q) in enumerate(line):
            self.output.append(("S", index, rx, tx, loop, self.slot,
                                int(index == len(line) - 1), i, q))
        if clip:
            self.clips.append(rx)
        self.zeroed += zeroed
        self.lines += 1
        self.samples = []
        self.beat = 0
        done = rx == N_RX - 1 and tx == cfg["n_tx"] - 1 and loop == cfg["n_loop"] - 1
        if rx == N_RX - 1:
            self.exp[0] = 0
            if tx == cfg["n_tx"] - 1:
                self.exp[1] = 0
                self.exp[2] = loop + 1
            else:
                self.exp[1] = tx + 1
        else:
            self.exp[0] = rx + 1
        if done:
            self.output.append(("M", self.slot, 0))
            self.in_frame = False
