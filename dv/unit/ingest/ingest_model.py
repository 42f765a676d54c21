"""Ingest behaviour as given in the interface and datapath specifications."""

import math

N_RX = 16
COND_W = 17


def taper_weight(taper, distance):
    """C[T][d] of the datapath specification."""
    value = 65536.0 * (1.0 - math.cos(math.pi * distance / (taper + 1))) / 2.0
    return int(math.floor(value + 0.5))


def saturate(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def saturate16(value):
    return saturate(value, 16)


def stub_sum(slot, loop, tx, rx, beat, first):
    """Sums of the testbench's tone stub for one beat, as (i, q) per sample.

    Sample n = 2 beat + s of the beat takes k = 1031 n + 8191 rx + 257 tx +
    131 loop + 4099 slot + 12345 first, and with w = 18 bits when rx + beat is
    3 modulo 7 and 14 bits otherwise, i = (k mod 2^w) - 2^(w - 1) and
    q = ((3 k + 777) mod 2^w) - 2^(w - 1). The wide beats saturate most samples
    and set the clip flags, and the narrow ones keep the sum within range.
    """
    pair = []
    for s in range(2):
        n = 2 * beat + s
        k = n * 1031 + rx * 8191 + tx * 257 + loop * 131 + slot * 4099 + first * 12345
        w = 18 if (rx + beat) % 7 == 3 else 14
        pair.append(((k % (1 << w)) - (1 << (w - 1)), ((3 * k + 777) % (1 << w)) - (1 << (w - 1))))
    return pair


def generated_beats(cfg):
    """Beats of the generator stub for a frame: (user, last), the receiver tag of
    beat gen_fault flipped when it is not negative."""
    beats = []
    n_beats = cfg["n_samp"] // 2
    index = 0
    for loop in range(cfg["n_loop"]):
        for tx in range(cfg["n_tx"]):
            for rx in range(N_RX):
                for b in range(n_beats):
                    user = rx | (tx << 4) | (loop << 8) | (int(index == 0) << 15)
                    if index == cfg.get("gen_fault", -1):
                        user ^= 0x1
                    beats.append((user, int(b == n_beats - 1)))
                    index += 1
    return beats


def line_mean(samples, recip):
    """Line mean m of I and Q, formed at full width and not clamped."""
    sum_i = sum(s[0] for s in samples)
    sum_q = sum(s[1] for s in samples)
    return (sum_i * recip + (1 << 15)) >> 16, (sum_q * recip + (1 << 15)) >> 16


def condition_detail(samples, recip, enable, threshold, taper, width=COND_W):
    """Condition one line and say where its values went beyond 16 bits.

    width is the saturation of the mean-free sample u[n]. The design takes 17
    bits, and 16 gives the arithmetic of the earlier specification, which the
    test uses to show that a case tells the two apart.
    """
    n_samp = len(samples)
    clip = any(v in (-32768, 32767) for sample in samples for v in sample)
    mean_i, mean_q = line_mean(samples, recip)
    exact = [(i - mean_i, q - mean_q) for i, q in samples]
    u = [(saturate(i, width), saturate(q, width)) for i, q in exact]
    high = sum(1 for pair in exact for v in pair if v > (1 << (width - 1)) - 1)
    low = sum(1 for pair in exact for v in pair if v < -(1 << (width - 1)))
    detail = dict(clip=clip, zeroed=0, mean=(mean_i, mean_q), exact=exact, sat_high=high,
                  sat_low=low, wide=sum(1 for pair in u for v in pair if not -32768 <= v <= 32767),
                  tapered=[], tapered_wide=0)
    if not enable:
        detail["out"] = u
        return detail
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
            detail["tapered"].append(n)
            detail["tapered_wide"] += any(not -32768 <= v <= 32767 for v in u[n])
        else:
            out.append(u[n])
    detail["out"] = out
    detail["zeroed"] = len(marks)
    return detail


def condition_line(samples, recip, enable, threshold, taper, width=COND_W):
    """Return the conditioned line, its clip flag and the zeroed count.

    samples: list of (i, q) input integers.
    """
    detail = condition_detail(samples, recip, enable, threshold, taper, width)
    return detail["out"], detail["clip"], detail["zeroed"]


class IngestModel:
    """Frame admission, line checks and conditioning on a beat stream."""

    def __init__(self, configs):
        self.configs = list(configs)
        self.configured = False
        self.in_frame = False
        self.frame = 0
        self.gen_pending = False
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
        self.gen_pending = False

    def set_configured(self, value):
        self.configured = value

    def selftest(self):
        """A self-test request: served now when no frame is in progress, else
        when the frame in progress ends."""
        self.gen_pending = True
        if self.configured and not self.in_frame:
            self._generated()

    def _generated(self):
        self.gen_pending = False
        self._admit(generated=True)
        for user, last in generated_beats(self.cfg):
            self.beat_in(user, last, [(0, 0), (0, 0)])
            if not self.in_frame:
                break

    def _leave(self):
        self.in_frame = False
        if self.gen_pending:
            self._generated()

    def _admit(self, generated=False):
        self.slot = self.frame % 2
        self.frame += 1
        self.cfg = self.configs.pop(0)
        if bool(self.cfg.get("generated", 0)) != generated:
            raise ValueError(f"admission {self.frame - 1}: configuration list out of order")
        self.in_frame = True
        self.exp = [0, 0, 0]
        self.beat = 0
        self.first = True
        self.samples = []

    def _abort(self):
        self.aborts.append(self.slot)
        self.output.append(("M", self.slot, 1))
        self._leave()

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
        if cfg.get("tone_add", 0) or cfg.get("generated", 0):
            sums = stub_sum(self.slot, loop, tx, rx, self.beat, int(self.first))
            words = [(saturate16(x[0] + t[0]), saturate16(x[1] + t[1])) for x, t in zip(words, sums)]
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
            self._leave()
