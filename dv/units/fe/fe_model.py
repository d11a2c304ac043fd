"""Front-end interface reference model, written from the interface specification."""

import numpy as np

GAP, SAT, BLANK, SETTLE = 1, 2, 4, 8

# register offsets
AGC_CTRL = 0x000
AGC_SETPOINT = 0x004
AGC_LOOP = 0x008
AGC_MANUAL = 0x00C
AGC_GAIN = 0x010
AGC_COUNT = 0x014
BLANK_CTRL = 0x020
BLANK_HOLDOFF = 0x024
DC_CTRL = 0x030
DC_I = 0x034
DC_Q = 0x038
HIST_CTRL = 0x040
HIST_STATUS = 0x044
DROPS = 0x050
GAPS = 0x054
SATS = 0x058
BLANKS = 0x05C
TIMELINE = 0x060
COUNT_LO = 0x068
COUNT_HI = 0x06C
HIST_I = 0x100
HIST_Q = 0x140

RESET_VALUES = {
    AGC_CTRL: 0x00001000,
    AGC_SETPOINT: 12,
    AGC_LOOP: 0x000D0010,
    AGC_MANUAL: 32,
    BLANK_CTRL: 0x00001E00,
    BLANK_HOLDOFF: 0,
    DC_CTRL: 0x00001001,
    HIST_CTRL: 0x00000010,
}


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def code_of(nibble):
    return to_signed(nibble, 4)


def quantize(x):
    """Front-end quantizer in level units: code c covers [2c, 2c + 2)."""
    return np.clip(np.floor(np.asarray(x) / 2.0), -8, 7).astype(int)


def gain_amplitude(word):
    return 10.0 ** ((word - 32) * 0.5 / 20.0)


class Config:
    def __init__(self):
        self.regs = dict(RESET_VALUES)

    def write(self, offset, value):
        if offset in self.regs:
            self.regs[offset] = value & 0xFFFFFFFF

    @property
    def blank_en(self):
        return self.regs[BLANK_CTRL] & 1

    @property
    def blank_thr(self):
        return (self.regs[BLANK_CTRL] >> 8) & 0x1F

    @property
    def holdoff(self):
        return self.regs[BLANK_HOLDOFF] & 0xFFFF

    @property
    def dc_en(self):
        return self.regs[DC_CTRL] & 1

    @property
    def dc_shift(self):
        return min((self.regs[DC_CTRL] >> 8) & 0x1F, 20)


class Processing:
    """Steps 2 to 5 of the processing section, one delivered sample at a time."""

    def __init__(self):
        self.hold = 0
        self.prev_blank = False
        self.dc = [0, 0]
        self.sats = 0
        self.blanks = 0
        self.blank_starts = 0

    def band_reset(self):
        self.hold = 0
        self.prev_blank = False

    def core_reset(self):
        self.__init__()

    def step(self, cfg, code_i, code_q, gap):
        if gap:
            levels = [0, 0]
            sat = False
        else:
            levels = [2 * code_i + 1, 2 * code_q + 1]
            sat = code_i in (-8, 7) or code_q in (-8, 7)
        mag = abs(levels[0]) + abs(levels[1])
        trig = bool(cfg.blank_en) and mag >= cfg.blank_thr
        blank = trig or self.hold != 0
        if not cfg.blank_en:
            self.hold = 0
            blank = False
        elif trig:
            self.hold = cfg.holdoff
        elif self.hold:
            self.hold -= 1
        if blank and not self.prev_blank:
            self.blank_starts += 1
        self.prev_blank = blank
        if blank:
            levels = [0, 0]
        out = []
        for k in range(2):
            d = self.dc[k]
            r = (d + (1 << 12)) >> 13
            if gap or blank:
                y = 0
            else:
                y = max(-127, min(127, 8 * levels[k] - r))
            out.append(y)
        if not cfg.dc_en:
            self.dc = [0, 0]
        elif not (gap or sat or blank):
            for k in range(2):
                d = self.dc[k]
                self.dc[k] = d + (((levels[k] << 16) - d) >> cfg.dc_shift)
        flags = (GAP if gap else 0) | (SAT if sat else 0) | (BLANK if blank else 0)
        self.sats += bool(sat)
        self.blanks += bool(blank)
        return out[0], out[1], flags


class Histogram:
    def __init__(self):
        self.bins_i = [0] * 16
        self.bins_q = [0] * 16
        self.busy = False
        self.done = False
        self.left = 0

    def start(self, window):
        self.__init__()
        self.busy = True
        self.left = 1 << min(window, 24)

    def step(self, code_i, code_q, gap):
        if gap or not self.busy:
            return
        self.bins_i[code_i + 8] += 1
        self.bins_q[code_q + 8] += 1
        self.left -= 1
        if self.left == 0:
            self.busy = False
            self.done = True


class Agc:
    """AGC loop of the interface specification; returns the accumulator after each window."""

    def __init__(self, window, setpoint, loop_gain, level, start_gain):
        self.window = min(max(window, 4), 20)
        self.setpoint = setpoint
        self.loop_gain = loop_gain
        self.level = level
        self.acc = start_gain << 8
        self.seen = 0
        self.hits = 0
        self.sats = 0
        self.history = []
        self.counts = []

    def step(self, code_i, code_q):
        for c in (code_i, code_q):
            if abs(2 * c + 1) >= self.level:
                self.hits += 1
            if abs(2 * c + 1) == 15:
                self.sats += 1
        self.seen += 1
        if self.seen == 1 << self.window:
            n = self.hits
            limit = 4096 if self.sats >= 1 << (self.window - 3) else 256
            self.seen = 0
            self.hits = 0
            self.sats = 0
            e = max(-32768, min(32767, n - self.setpoint))
            p = max(-limit, min(limit, e * self.loop_gain))
            self.acc = max(0, min(16383, self.acc - p))
            self.history.append(self.acc)
            self.counts.append(n)
