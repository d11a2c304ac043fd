"""Canceller model of the interface specification: two notches and the requantizer."""

import math

GAP, SAT, BLANK, SETTLE = 1, 2, 4, 8
HELD = GAP | SAT | BLANK
EMPTY = GAP | BLANK

COEF_MAX = (1 << 24) - 1
STATE_MAX = (1 << 15) - 1
NORM_SHIFT = 4
AVERAGE_SHIFT = 10
DEPTH_NONE = -512
ENGAGE_RESET = -7
RELEASE_RESET = -11
CORDIC_ITER = 16
CORDIC_DW = 20
BAND_HZ = 40920000


def clamp(value, low, high):
    return max(low, min(high, value))


def log2_floor(value):
    return value.bit_length() - 1 if value > 0 else 0


def magnitude_log(value):
    """leading-one position and the four bits below it, in 1/16 of a doubling"""
    if value <= 0:
        return 0
    lead = log2_floor(value)
    return 16 * lead + (((value << 4) >> lead) & 15)


ANGLE_W = 24
ANGLE_MASK = (1 << ANGLE_W) - 1


def atan_step(i):
    return round((1 << ANGLE_W) * math.atan(2.0 ** -i) / (2 * math.pi))


ATAN = [atan_step(i) for i in range(CORDIC_ITER)]


def cordic_angle(x, y):
    """vectoring CORDIC of the frequency report, angle in 2^-24 turns"""
    def wrap(v):
        v &= (1 << CORDIC_DW) - 1
        return v - (1 << CORDIC_DW) if v >> (CORDIC_DW - 1) else v
    flip = x < 0
    z = (1 << (ANGLE_W - 1)) if flip else 0
    x, y = (wrap(-x), wrap(-y)) if flip else (x, y)
    for i in range(CORDIC_ITER):
        xs, ys = x >> i, y >> i
        if y < 0:
            x, y, z = wrap(x - ys), wrap(y + xs), (z - ATAN[i]) & ANGLE_MASK
        else:
            x, y, z = wrap(x + ys), wrap(y - xs), (z + ATAN[i]) & ANGLE_MASK
    return z


def frequency_hz(wi, wq):
    if wi == 0 and wq == 0:
        return 0
    angle = cordic_angle(wi, wq) >> (ANGLE_W - 20)
    if angle >> 19:
        angle -= 1 << 20
    return (angle * BAND_HZ) >> 20


class Shared:
    def __init__(self):
        self.engage = ENGAGE_RESET
        self.release = RELEASE_RESET
        self.hold = 256
        self.settle = 2048


class Notch:
    def __init__(self):
        self.enable = False
        self.freeze = False
        self.bypass = False
        self.pole = 0
        self.step = 0
        self.clear()

    def clear(self):
        self.zi = self.zq = 0
        self.lag_i = self.lag_q = 0
        self.ui = self.uq = 0
        self.norm = 0
        self.removed = 0
        self.count = 0
        self.engaged = False
        self.settle = 0
        self.depth = 0
        self.pending = False

    def ctrl_word(self):
        return (int(self.enable) | int(self.freeze) << 1 | int(self.bypass) << 2 |
                self.pole << 4 | self.step << 8)

    def write_ctrl(self, value):
        self.enable = bool(value & 1)
        self.freeze = bool(value >> 1 & 1)
        self.bypass = bool(value >> 2 & 1)
        self.pole = value >> 4 & 15
        self.step = value >> 8 & 15
        if not self.enable:
            self.clear()

    def status_word(self):
        bypassed = self.enable and (not self.engaged or self.bypass)
        return (int(self.engaged) | int(self.settle != 0) << 1 | int(self.freeze and self.enable) << 2 |
                int(bypassed) << 3 | self.count << 16)

    def step_sample(self, xi, xq, flags, pass_i=None, pass_q=None):
        """the filter and the estimators of one sample; returns the output, the shadow
        output and the output flags, with the hysteresis left for decide()"""
        pass_i = xi if pass_i is None else pass_i
        pass_q = xq if pass_q is None else pass_q
        self.pending = False
        self.flagged = False
        if not self.enable:
            self.clear()
            return pass_i, pass_q, xi, xq, flags
        k = clamp(self.pole, 3, 10)
        wi, wq = self.lag_i >> 7, self.lag_q >> 7
        self.lag_i, self.lag_q = self.zi, self.zq
        pi = wi * self.ui - wq * self.uq
        pq = wi * self.uq + wq * self.ui
        ri, rq = pi >> 17, pq >> 17
        di, dq = pi >> (17 + k), pq >> (17 + k)
        yi, yq = xi - di, xq - dq
        held = bool(flags & HELD)
        # a saturated sample is held but still loses the estimate of the tone
        shadow = not self.bypass and not flags & EMPTY
        si, sq = (clamp(yi, -127, 127), clamp(yq, -127, 127)) if shadow else (xi, xq)
        if shadow and self.engaged:
            oi, oq = clamp(pass_i - di, -127, 127), clamp(pass_q - dq, -127, 127)
        else:
            oi, oq = pass_i, pass_q
        self.flagged = self.settle != 0
        oflags = flags | (SETTLE if self.flagged else 0)
        if self.settle:
            self.settle -= 1
        if held:
            vi, vq = ri, rq
        else:
            vi, vq = yi + ri, yq + rq
        vi = clamp(vi, -STATE_MAX - 1, STATE_MAX)
        vq = clamp(vq, -STATE_MAX - 1, STATE_MAX)
        if not held and not self.freeze:
            gi = yi * self.ui + yq * self.uq
            gq = yq * self.ui - yi * self.uq
            shift = self.step + 2 * max(log2_floor(self.norm), 6) - 12
            self.zi = clamp(self.zi + ((((gi << 17) >> shift) + 1) >> 1), -COEF_MAX - 1, COEF_MAX)
            self.zq = clamp(self.zq + ((((gq << 17) >> shift) + 1) >> 1), -COEF_MAX - 1, COEF_MAX)
            self.norm += max(abs(vi), abs(vq)) - (self.norm >> NORM_SHIFT)
            self.removed += abs(di) + abs(dq) - (self.removed >> AVERAGE_SHIFT)
            self.pending = True
        self.ui, self.uq = vi, vq
        return oi, oq, si, sq, oflags

    def decide(self, floor_log, shared, allowed=True):
        """DEPTH and the hysteresis step of the sample just filtered; returns the events"""
        if not self.pending:
            return (0, 0)
        self.pending = False
        self.depth = magnitude_log(self.removed) - floor_log if self.removed else DEPTH_NONE
        hold = max(shared.hold, 1)
        if not self.engaged:
            self.count = self.count + 1 if allowed and self.depth >= shared.engage else 0
            if self.count >= hold:
                self.engaged, self.count, self.settle = True, 0, shared.settle
                return (1, 0)
        else:
            self.count = self.count + 1 if self.depth < shared.release else 0
            if self.count >= hold:
                self.engaged, self.count = False, 0
                return (0, 1)
        return (0, 0)


class Floor:
    """magnitude average of the cascade's shadow output"""

    def __init__(self):
        self.value = 0

    def clear(self):
        self.value = 0

    def step(self, si, sq, flags):
        if not flags & HELD:
            self.value += abs(si) + abs(sq) - (self.value >> AVERAGE_SHIFT)
        return magnitude_log(self.value)
