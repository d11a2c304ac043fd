#!/usr/bin/env python3
"""Stimulus and expected values for the reference model's own test, computed in NumPy."""

import argparse
import math
import os
import sys

import numpy as np

failures = []


def check(ok, what):
    if not ok:
        failures.append(what)


def floor_div(a, b):
    return a // b


def sext(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def signed32(v):
    return sext(v, 32)


# front end and requantizer


def fe_reference(entries, st):
    dc = [0, 0]
    hold = 0
    acc = st["agc_manual"] << 8 if not st["agc_enable"] else 32 << 8
    window_n = window_count = window_sats = 0
    agc_count = sats = blanks = 0
    hist = [[0] * 16, [0] * 16]
    hist_left = 2 ** min(st["hist_window"], 24)
    hist_busy, hist_done = True, False
    req = 32 << 12
    out = []
    for kind, ci, cq in entries:
        gap = kind == 1
        if gap:
            levels = [0, 0]
        else:
            levels = [2 * ci + 1, 2 * cq + 1]
            if hist_busy:
                hist[0][ci + 8] += 1
                hist[1][cq + 8] += 1
                hist_left -= 1
                if hist_left == 0:
                    hist_busy, hist_done = False, True
            if st["agc_enable"]:
                window_count += sum(1 for v in levels if abs(v) >= st["agc_level"])
                window_sats += sum(1 for v in levels if abs(v) == 15)
                window_n += 1
                width = min(max(st["agc_window"], 4), 20)
                if window_n == 2 ** width:
                    e = min(max(window_count - st["agc_setpoint"], -32768), 32767)
                    limit = 4096 if window_sats >= 2 ** (width - 3) else 256
                    p = min(max(e * st["agc_gain"], -limit), limit)
                    acc = min(max(acc - p, 0), 16383)
                    agc_count = window_count
                    window_n = window_count = window_sats = 0
        flags = 1 if gap else 0
        sat = (not gap) and (ci in (-8, 7) or cq in (-8, 7))
        if sat:
            flags |= 2
            sats += 1
        blanked = False
        if st["blank_enable"]:
            trig = abs(levels[0]) + abs(levels[1]) >= st["blank_t"]
            blanked = trig or hold != 0
            hold = st["blank_h"] if trig else max(hold - 1, 0)
        else:
            hold = 0
        if blanked:
            levels = [0, 0]
            flags |= 4
            blanks += 1
        y = [0, 0]
        k = min(st["dc_shift"], 20)
        for part in range(2):
            r = floor_div(dc[part] + 4096, 8192)
            y[part] = 0 if (gap or blanked) else min(max(8 * levels[part] - r, -127), 127)
            if st["dc_enable"] and not (flags & 7):
                dc[part] = sext(dc[part] + floor_div(sext(levels[part] * 65536 - dc[part], 23), 2 ** k), 22)
            if not st["dc_enable"]:
                dc[part] = 0
        # requantizer
        s = req // 4096
        z = [y[0] * s, y[1] * s]
        c = [min(max(floor_div(v, 512), -8), 7) for v in z]
        if not st["req_freeze"] and not (flags & 5):
            d = sext((st["req_target"] << 4) - abs(z[0]) - abs(z[1]), 22)
            req = min(max(req + floor_div(d, 2 ** st["req_shift"]), 0), 2 ** 24 - 1)
        out.append((y[0], y[1], flags, (c[0] & 15) | ((c[1] & 15) << 4)))
    final = [dc[0], dc[1], acc, agc_count, sats, blanks] + hist[0] + hist[1] + [req, int(hist_done)]
    return out, final


def fe_cases(rng, folder):
    cases = [
        dict(dc_enable=1, dc_shift=6, blank_enable=1, blank_t=24, blank_h=5, agc_enable=1, agc_window=4,
             agc_setpoint=5, agc_gain=40, agc_level=11, agc_manual=32, hist_window=9, req_shift=3, req_freeze=0,
             req_target=160),
        dict(dc_enable=1, dc_shift=25, blank_enable=0, blank_t=30, blank_h=0, agc_enable=0, agc_window=16,
             agc_setpoint=12, agc_gain=16, agc_level=13, agc_manual=17, hist_window=30, req_shift=0, req_freeze=0,
             req_target=4000),
        dict(dc_enable=0, dc_shift=16, blank_enable=1, blank_t=0, blank_h=65535, agc_enable=1, agc_window=25,
             agc_setpoint=3, agc_gain=255, agc_level=1, agc_manual=0, hist_window=3, req_shift=15, req_freeze=1,
             req_target=128),
        dict(dc_enable=1, dc_shift=0, blank_enable=1, blank_t=18, blank_h=2, agc_enable=1, agc_window=5,
             agc_setpoint=70, agc_gain=200, agc_level=15, agc_manual=40, hist_window=12, req_shift=8, req_freeze=0,
             req_target=65535),
    ]
    for index, st in enumerate(cases):
        n = 6000
        entries = []
        offset = rng.integers(-3, 4)
        for t in range(n):
            if rng.random() < 0.01:
                entries.append((1, 0, 0))
                continue
            sigma = 6.0 if (t // 700) % 3 == 1 else 2.5
            ci = int(np.clip(np.floor(rng.normal(offset, sigma)), -8, 7))
            cq = int(np.clip(np.floor(rng.normal(-offset, sigma)), -8, 7))
            entries.append((0, ci, cq))
        out, final = fe_reference(entries, st)
        keys = ["dc_enable", "dc_shift", "blank_enable", "blank_t", "blank_h", "agc_enable", "agc_window",
                "agc_setpoint", "agc_gain", "agc_level", "agc_manual", "hist_window", "req_shift", "req_freeze",
                "req_target"]
        with open(os.path.join(folder, f"fe_{index}.txt"), "w") as f:
            f.write(" ".join(str(st[k]) for k in keys) + "\n")
            f.write(f"{len(entries)}\n")
            for (kind, ci, cq), (yi, yq, flags, code) in zip(entries, out):
                f.write(f"{kind} {(ci & 15) | ((cq & 15) << 4)} {yi} {yq} {flags} {code}\n")
            f.write(" ".join(str(v) for v in final) + "\n")
        # the DC estimate follows a constant input to within its rounding
        check(all(abs(v) < 2 ** 21 for v in final[:2]), f"fe case {index}: DC estimate in 22 bits")


# canceller notches


class Notch:
    def __init__(self, ctrl, shared):
        self.ctrl, self.shared = ctrl, shared
        self.z = [0, 0]
        self.z1 = [0, 0]
        self.u = [0, 0]
        self.n = self.a = self.c = self.t = self.depth = 0
        self.e = False
        self.updated = False

    def open_for_next(self):
        return self.e or not self.ctrl & 1 or bool(self.ctrl & 4)

    @staticmethod
    def lg(v):
        if v == 0:
            return 0
        m = v.bit_length() - 1
        return 16 * m + ((v << 4) >> m & 15)

    def step(self, x, p, flags):
        """Filter input x, pass input p; returns the output, the shadow output and the output flags."""
        self.updated = False
        if not self.ctrl & 1:
            self.__init__(self.ctrl, self.shared)
            return list(p), list(x), flags
        k = min(max((self.ctrl >> 4) & 15, 3), 10)
        st = (self.ctrl >> 8) & 15
        w = complex_floor(self.z1, 7)
        prod = (w[0] * self.u[0] - w[1] * self.u[1], w[0] * self.u[1] + w[1] * self.u[0])
        r = [v >> 17 for v in prod]
        d = [v >> (17 + k) for v in prod]
        y = [x[i] - d[i] for i in range(2)]
        held = bool(flags & 7)
        v = [min(max((r[i] if held else y[i] + r[i]), -32768), 32767) for i in range(2)]
        bypass = bool(self.ctrl & 4)
        # a saturated sample is held but still filtered
        empty = bool(flags & 5)
        out = list(p) if (empty or not self.e or bypass) else [min(max(p[i] - d[i], -127), 127) for i in range(2)]
        shadow = list(x) if (empty or bypass) else [min(max(y[i], -127), 127) for i in range(2)]
        oflags = flags | (8 if self.t else 0)
        self.t = max(self.t - 1, 0)
        self.z1 = list(self.z)
        if not held and not self.ctrl & 2:
            g = (y[0] * self.u[0] + y[1] * self.u[1], y[1] * self.u[0] - y[0] * self.u[1])
            level = self.n.bit_length() - 1 if self.n else 0
            s = st + 2 * max(level, 6) - 12
            self.z = [min(max(self.z[i] + ((g[i] * 2 ** 17 // 2 ** s) + 1) // 2, -2 ** 24), 2 ** 24 - 1)
                      for i in range(2)]
            self.n += max(abs(v[0]), abs(v[1])) - self.n // 16
            self.a += abs(d[0]) + abs(d[1]) - self.a // 1024
            self.updated = True
        self.u = v
        return out, shadow, oflags

    def decide(self, floor, previous_open):
        if not self.updated:
            return
        self.depth = self.lg(self.a) - self.lg(floor)
        hold = max(self.shared["hold"], 1)
        if not self.e:
            self.c = self.c + 1 if self.depth >= self.shared["engage"] and previous_open else 0
            if self.c == hold:
                self.e, self.c, self.t = True, 0, self.shared["settle"]
        else:
            self.c = self.c + 1 if self.depth < self.shared["release"] else 0
            if self.c == hold:
                self.e, self.c = False, 0

    def freq(self):
        x, y = complex_floor(self.z, 7)
        if x == 0 and y == 0:
            return 0
        a = 0
        if x < 0:
            x, y, a = -x, -y, 2 ** 23
        for i in range(16):
            d = 1 if y < 0 else -1
            step = int(round(2 ** 24 * math.atan(2.0 ** -i) / (2 * math.pi)))
            x, y, a = x - d * (y >> i), y + d * (x >> i), (a - d * step) % 2 ** 24
        return (sext(a >> 4, 20) * 40920000) >> 20

    def status(self):
        en, fr, by = self.ctrl & 1, self.ctrl & 2, self.ctrl & 4
        return (int(self.e) | int(self.t != 0) << 1 | int(bool(fr and en)) << 2
                | int(bool(en and (not self.e or by))) << 3 | self.c << 16)


def complex_floor(v, n):
    return [v[0] >> n, v[1] >> n]


def notch_cases(rng, folder):
    cases = [
        (0x461, 0x461, dict(engage=6, release=3, hold=64, settle=300), [(1.2e6, 40.0, 0, 30000)]),
        (0x461, 0x461, dict(engage=4, release=2, hold=32, settle=100), [(-3.1e6, 45.0, 0, 30000),
                                                                         (2.2e6, 40.0, 5000, 30000)]),
        (0x465, 0x463, dict(engage=6, release=3, hold=0, settle=50), [(0.4e6, 40.0, 0, 15000)]),
        (0x0F1, 0x0E1, dict(engage=-3, release=-5, hold=10, settle=5), [(9.0e6, 35.0, 2000, 20000)]),
        (0x461, 0x461, dict(engage=6, release=3, hold=128, settle=2048), [(2.3e6, 40.0, 0, 30000),
                                                                           (3.3e6, 40.0, 0, 30000)]),
        (0x461, 0x461, dict(engage=6, release=3, hold=128, settle=2048), [(-4.1e6, 40.0, 0, 30000),
                                                                           (-3.9e6, 40.0, 0, 30000)]),
    ]
    for index, (ctrl0, ctrl1, shared, tones) in enumerate(cases):
        count = 30000
        t = np.arange(count)
        xi = rng.normal(0, 20, count)
        xq = rng.normal(0, 20, count)
        for freq, amp, start, stop in tones:
            on = (t >= start) & (t < stop)
            xi += on * amp * np.cos(2 * np.pi * freq * t / 40.92e6)
            xq += on * amp * np.sin(2 * np.pi * freq * t / 40.92e6)
        xi = np.clip(np.round(xi), -127, 127).astype(int)
        xq = np.clip(np.round(xq), -127, 127).astype(int)
        flags = np.zeros(count, dtype=int)
        for _ in range(40):
            at = int(rng.integers(0, count))
            flags[at] = 1 << int(rng.integers(0, 3))
            if flags[at] & 5:
                xi[at] = xq[at] = 0
        n0, n1 = Notch(ctrl0, shared), Notch(ctrl1, shared)
        floor = 0
        rows = []
        engaged_seen = 0
        for k in range(count):
            x = [int(xi[k]), int(xq[k])]
            o0, s0, f0 = n0.step(x, x, int(flags[k]))
            o1, s1, f1 = n1.step(s0, o0, f0)
            if not f1 & 7:
                floor += abs(s1[0]) + abs(s1[1]) - floor // 1024
            n0.decide(floor, True)
            n1.decide(floor, n0.open_for_next())
            engaged_seen |= int(n0.e) | int(n1.e) << 1
            rows.append((int(xi[k]), int(xq[k]), int(flags[k]), o1[0], o1[1], f1))
        # the notch is about 200 kHz wide at POLE 6; its frequency lies within a tenth of that
        if index < 2:
            check(engaged_seen & 1, f"notch case {index}: notch 0 engaged")
            check(abs(n0.freq() - tones[0][0]) < 20e3, f"notch case {index}: FREQ {n0.freq()} near {tones[0][0]}")
        if index == 1:
            check(engaged_seen & 2 and abs(n1.freq() - tones[1][0]) < 20e3,
                  f"notch case 1: notch 1 on the second tone, FREQ {n1.freq()}")
        # two tones of equal power are taken one by each notch; 200 kHz apart each zero is
        # pulled towards the other tone
        if index >= 4:
            found = sorted([n0.freq(), n1.freq()])
            pull = 30e3 if index == 4 else 50e3
            check(n0.e and n1.e, f"notch case {index}: both notches engaged on two equal tones")
            check(all(abs(a - b) < pull for a, b in zip(found, sorted(t[0] for t in tones))),
                  f"notch case {index}: FREQ {found} on the tones")
        with open(os.path.join(folder, f"notch_{index}.txt"), "w") as f:
            f.write(f"{ctrl0} {ctrl1} {shared['engage']} {shared['release']} {shared['hold']} {shared['settle']}\n")
            f.write(f"{count}\n")
            for row in rows:
                f.write(" ".join(str(v) for v in row) + "\n")
            for nt in (n0, n1):
                f.write(" ".join(str(v) for v in [nt.z[0], nt.z[1], nt.u[0], nt.u[1], nt.n, nt.a, floor, nt.c,
                                                  int(nt.e), nt.t, nt.depth, nt.freq(), nt.status()]) + "\n")


# resampler


def sine_table():
    p = np.arange(256)
    return np.round(127 * np.sin(2 * np.pi * (p + 0.5) / 256)).astype(np.int64)


def rs_reference(yi, yq, flags, rate, freq, scale):
    r, d = (2, 2) if rate else (5, 10)
    step = 81840 if rate else 130944
    n = np.arange(len(yi), dtype=np.uint64)
    phase = (n * np.uint64(freq)) & np.uint64(0xFFFFFFFF)
    p = (phase >> np.uint64(24)).astype(np.int64)
    s_tab = sine_table()
    s = s_tab[p]
    c = s_tab[(p + 64) % 256]
    mi = np.floor_divide(yi * c + yq * s + 64, 128)
    mq = np.floor_divide(yq * c - yi * s + 64, 128)
    count = (len(yi) - d) // r + 1
    csi = np.concatenate([[0], np.cumsum(mi)])
    csq = np.concatenate([[0], np.cumsum(mq)])
    starts = r * np.arange(count)
    xi = csi[starts + d] - csi[starts]
    xq = csq[starts + d] - csq[starts]
    xf = np.zeros(count, dtype=np.int64)
    for t in range(d):
        xf |= flags[starts + t]
    j = np.arange(65536, dtype=np.int64)
    pos = 65536 + j * step
    i = pos >> 16
    mu = pos & 0xFFFF

    def interpolate(x):
        a, b, cc, dd = x[i - 1], x[i], x[i + 1], x[i + 2]
        c0 = 6 * b
        c1 = -2 * a - 3 * b + 6 * cc - dd
        c2 = 3 * a - 6 * b + 3 * cc
        c3 = -a + 3 * b - 3 * cc + dd
        v2 = c2 + np.floor_divide(c3 * mu, 65536)
        v1 = c1 + np.floor_divide(v2 * mu, 65536)
        return c0 + np.floor_divide(v1 * mu, 65536)

    vi, vq = interpolate(xi), interpolate(xq)
    # the Lagrange value through four points, in double precision, for the interpolator check
    frac = mu / 65536.0
    lag = (-frac * (frac - 1) * (frac - 2) / 6 * xi[i - 1] + (frac + 1) * (frac - 1) * (frac - 2) / 2 * xi[i]
           - (frac + 1) * frac * (frac - 2) / 2 * xi[i + 1] + (frac + 1) * frac * (frac - 1) / 6 * xi[i + 2])
    check(np.max(np.abs(vi / 6.0 - lag)) < 3.0, f"rate {rate}: Horner value within three units of Lagrange")
    check(np.max(np.abs(vi)) < 2 ** 17 and np.max(np.abs(vq)) < 2 ** 17, f"rate {rate}: v0 fits 18 bits")
    qi = np.floor_divide(vi * scale, 2 ** 17)
    qq = np.floor_divide(vq * scale, 2 ** 17)
    clips = int(np.sum((qi < -8) | (qi > 7)) + np.sum((qq < -8) | (qq > 7)))
    qi, qq = np.clip(qi, -8, 7), np.clip(qq, -8, 7)
    snapshot = ((qi & 15) | ((qq & 15) << 4)).astype(np.uint8)
    sflags = (xf[i - 1] | xf[i] | xf[i + 1] | xf[i + 2]).astype(np.uint8)
    per_ms = 16384 if rate else 4096
    ms_flags = [int(np.bitwise_or.reduce(sflags[m * per_ms:(m + 1) * per_ms])) for m in range(65536 // per_ms)]
    lo = sum(v << (4 * m) for m, v in enumerate(ms_flags[:8]))
    hi = sum(v << (4 * m) for m, v in enumerate(ms_flags[8:16]))
    span = r * (int(i[-1]) + 2) + d
    return snapshot, sflags, lo, hi, clips, span


def rs_cases(rng, folder):
    for index, (rate, hz, scale, sigma) in enumerate([(1, 3200, 0x4C0, 30.0), (0, -1500, 0x220, 40.0),
                                                     (1, -20000, 0x1400, 50.0)]):
        r, d = (2, 2) if rate else (5, 10)
        last = math.floor(1 + 65535 * (10230 / 8192 if rate else 2046 / 1024))
        span = r * (last + 2) + d
        first = int(rng.integers(0, 3000))
        total = first + span + 100
        yi = np.clip(np.round(rng.normal(0, sigma, total)), -127, 127).astype(np.int64)
        yq = np.clip(np.round(rng.normal(0, sigma, total)), -127, 127).astype(np.int64)
        # a tone at the centre Doppler lands on zero frequency after the mixer
        t = np.arange(total)
        yi = np.clip(yi + np.round(20 * np.cos(2 * np.pi * hz * t / 40.92e6)).astype(np.int64), -127, 127)
        yq = np.clip(yq + np.round(20 * np.sin(2 * np.pi * hz * t / 40.92e6)).astype(np.int64), -127, 127)
        flags = np.zeros(total, dtype=np.int64)
        for _ in range(12):
            at = int(rng.integers(first, total - 10))
            flags[at] |= 1 << int(rng.integers(0, 4))
        freq = (256 * hz * 6878665 + 2 ** 23) // 2 ** 24 % 2 ** 32
        snapshot, sflags, lo, hi, clips, used = rs_reference(
            yi[first:first + span], yq[first:first + span], flags[first:first + span], rate, freq, scale)
        check(used == span, f"rs case {index}: band samples used {used}, expected {span}")
        with open(os.path.join(folder, f"rs_{index}.txt"), "w") as f:
            f.write(f"{rate} {hz} {freq} {scale} {first} {total} {lo} {hi} {clips} {span}\n")
        np.stack([yi, yq, flags], axis=1).astype(np.int8).tofile(os.path.join(folder, f"rs_{index}_in.bin"))
        np.stack([snapshot, sflags], axis=1).astype(np.uint8).tofile(os.path.join(folder, f"rs_{index}_out.bin"))


# correlator lane


def ca_chips(prn):
    taps = {1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9), 9: (3, 10),
            10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7)}[prn]
    g1 = [1] * 10
    g2 = [1] * 10
    chips = []
    for _ in range(1023):
        out = g1[9] ^ g2[taps[0] - 1] ^ g2[taps[1] - 1]
        chips.append(out)
        f1 = g1[2] ^ g1[9]
        f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g1 = [f1] + g1[:9]
        g2 = [f2] + g2[:9]
    return np.array(chips, dtype=np.int64)


def carrier_tables():
    k = np.arange(64)
    return (np.floor(31 * np.cos(2 * np.pi * k / 64) + 0.5).astype(np.int64),
            np.floor(31 * np.sin(2 * np.pi * k / 64) + 0.5).astype(np.int64))


def lane_reference(codes, flags, start, chips, boc, overlay, overlay_len, end, latch_samples, script):
    """Segment by segment between code epochs, each one vectorized."""
    period = len(chips)
    units = period << 32
    ci = codes & 15
    cq = codes >> 4
    li = 2 * np.where(ci > 7, ci - 16, ci) + 1
    lq = 2 * np.where(cq > 7, cq - 16, cq) + 1
    ctab, stab = carrier_tables()
    block_flags = np.zeros(len(codes) // 2048 + 1, dtype=np.int64)
    np.bitwise_or.at(block_flags, np.arange(len(codes)) // 2048, flags & 15)
    e, v = min(start["early"], 24), min(start["very_early"], 24)
    offsets = [v, e, 0, -e, -v]
    n0 = start["block"] << 11
    phase = start["code_phase"]
    carrier = start["carr_phase"]
    code_rate, carr_rate = start["code_rate"], start["carr_rate"]
    periods = 0
    pending = None
    dumps = []
    latches = {}
    opened = n0
    a = n0
    while a < end:
        r = code_rate & 0x7FFFFFFF
        # first sample after a whose phase wraps
        if r == 0:
            epoch = end
        else:
            epoch = a + (units - phase + r - 1) // r
        b = min(epoch, end)
        n = np.arange(a, b, dtype=np.int64)
        ph = phase + (n - a) * r
        cr = np.uint64(carr_rate if carr_rate < 2 ** 31 else carr_rate - 2 ** 32 + 2 ** 64)
        car = (np.uint64(carrier) + (n - a).astype(np.uint64) * cr)
        for s in latch_samples:
            if a <= s < b:
                latches[s] = (int(ph[s - a]), int(car[s - a]), code_rate, carr_rate, len(dumps), periods)
        low = (car & np.uint64(0xFFFFFFFF)).astype(np.int64)
        k = ((low + 2 ** 25) >> 26) & 63
        wi = li[a:b] * ctab[k] + lq[a:b] * stab[k]
        wq = lq[a:b] * ctab[k] - li[a:b] * stab[k]
        if a == opened:
            sums = [[0, 0] for _ in range(5)]
        for t, d in enumerate(offsets):
            tap = ph + d * 2 ** 28
            whole = tap >> 32
            value = chips[np.mod(whole, period)]
            if overlay_len:
                q = start["overlay_phase"] if start["overlay_phase"] < overlay_len else 0
                pidx = q + periods + np.floor_divide(whole, period)
                bit = np.mod(pidx, overlay_len)
                value = value ^ np.where(bit < 20, (overlay >> np.minimum(bit, 31)) & 1, 0)
            if boc:
                value = value ^ ((tap >> 31) & 1)
            sign = 1 - 2 * value
            sums[t][0] += int(np.sum(sign * wi))
            sums[t][1] += int(np.sum(sign * wq))
        if epoch >= end:
            break
        # the epoch sample: advance with the rates in force, close the dump, apply an update
        phase = phase + (epoch - a) * r - units
        carrier = (carrier + (epoch - a) * signed32(carr_rate)) % 2 ** 64
        periods += 1
        fl = 0
        for blk in range(opened >> 11, ((epoch - 1) >> 11) + 1):
            fl |= int(block_flags[blk])
        word0 = 2 | (start["channel"] << 8) | (start["band"] << 14) | (start["generation"] << 16) | (fl << 24)
        rec = [word0, periods, epoch >> 11, epoch & 2047]
        for t in range(5):
            rec += [sums[t][0] % 2 ** 32, sums[t][1] % 2 ** 32]
        rec += [code_rate, carr_rate]
        dumps.append(rec)
        if pending is not None and (periods - 1 - pending[0]) % 65536 < 32768:
            code_rate, carr_rate = pending[1], pending[2]
            pending = None
        if periods in script:
            delay, cr_new, car_new = script[periods]
            pending = ((periods + delay) % 65536, cr_new, car_new)
        opened = epoch
        a = epoch
    return dumps, latches


def lane_cases(rng, folder):
    chips = ca_chips(5)
    for index in range(3):
        total = 140000
        codes = rng.integers(0, 256, total).astype(np.int64)
        flags = np.zeros(total, dtype=np.int64)
        for _ in range(6):
            flags[int(rng.integers(0, total))] |= 1 << int(rng.integers(0, 4))
        boc = index == 1
        overlay_len = [0, 5, 23][index]
        overlay = int(rng.integers(0, 2 ** 20))
        start = dict(channel=int(rng.integers(0, 64)), band=index % 2, generation=int(rng.integers(0, 256)),
                     block=int(rng.integers(1, 4)), code_phase=(int(rng.integers(0, 1023)) << 32) |
                     int(rng.integers(0, 2 ** 32)), code_rate=0, carr_phase=int(rng.integers(0, 2 ** 32)),
                     carr_rate=int(rng.integers(0, 2 ** 32)), early=int(rng.integers(0, 30)),
                     very_early=int(rng.integers(0, 30)), overlay_phase=[0, 3, 21][index])
        # code rates near 1.023 Mchip/s give epochs about every 40,920 samples; the script
        # issues an update at some dumps, with the tag ahead of the dump by the delay
        start["code_rate"] = (107374182 + int(rng.integers(-3000000, 3000000))) | (2 ** 31 if index == 2 else 0)
        script = {}
        for k in range(1, 6):
            if rng.random() < 0.7:
                script[k] = (int(rng.choice([0, 0, 1, 2])),
                             (107374182 + int(rng.integers(-4000000, 4000000))) | (2 ** 31 if rng.random() < 0.3
                                                                                    else 0),
                             int(rng.integers(0, 2 ** 32)))
        end = total - 100
        latch_samples = sorted(set(int(x) for x in rng.integers(start["block"] << 11, end, 6)))
        dumps, _ = lane_reference(codes, flags, start, chips, boc, overlay, overlay_len, end, [], script)
        # latch the start sample and the epoch samples too, where the rates change
        epochs = [rec[2] * 2048 + rec[3] for rec in dumps]
        latch_samples = sorted(set(latch_samples + epochs + [start["block"] << 11]))
        dumps, latches = lane_reference(codes, flags, start, chips, boc, overlay, overlay_len, end, latch_samples,
                                        script)
        check(len(dumps) >= 2, f"lane case {index}: at least two dumps")
        with open(os.path.join(folder, f"lane_{index}.txt"), "w") as f:
            f.write(" ".join(str(x) for x in [start["channel"], start["band"], start["generation"], start["block"],
                                              start["code_phase"], start["code_rate"], start["carr_phase"],
                                              start["carr_rate"], start["early"], start["very_early"], int(boc),
                                              overlay, overlay_len, total, end, start["overlay_phase"]]) + "\n")
            f.write(f"{len(script)}\n")
            for k, (delay, cr, car) in sorted(script.items()):
                f.write(f"{k} {delay} {cr} {car}\n")
            f.write(f"{len(latch_samples)}\n")
            for s in latch_samples:
                ph, car, cr, carr, before, periods = latches[s]
                # the 64-bit carrier phase is written signed, as the test reads 64-bit signed numbers
                f.write(f"{s} {ph} {car - 2 ** 64 if car >= 2 ** 63 else car} {cr} {carr} {before} {periods}\n")
            f.write(f"{len(dumps)}\n")
            for rec in dumps:
                f.write(" ".join(str(w) for w in rec) + "\n")
        np.stack([codes, flags], axis=1).astype(np.uint8).tofile(os.path.join(folder, f"lane_{index}_in.bin"))


# tracking

ITER = 20
ATAN = [int(round(2 ** 32 * math.atan(2.0 ** -i) / (2 * math.pi))) for i in range(ITER)]
LT = [int(round(2 ** 16 * (math.log2(1 + (i + 0.5) / 32) - (i + 0.5) / 32))) for i in range(32)]


def cordic(x, y, z, vectoring, iterations=ITER):
    if vectoring:
        if x < 0:
            x, y, z = -x, -y, 2 ** 31
    elif (z >> 31) != ((z >> 30) & 1):
        z, x, y = (z + 2 ** 31) % 2 ** 32, -x, -y
    for i in range(iterations):
        d = (1 if y < 0 else -1) if vectoring else (1 if signed32(z) >= 0 else -1)
        x, y, z = x - d * (y >> i), y + d * (x >> i), (z - d * ATAN[i]) % 2 ** 32
    return x, y, z


def wrap_h(a):
    if (a >> 31) != ((a >> 30) & 1):
        a = (a + 2 ** 31) % 2 ** 32
    return signed32(a)


def msb(x):
    return x.bit_length() - 1


def norm_el(me, ml):
    s, df = me + ml, me - ml
    if s == 0:
        return 0
    q = msb(s)
    d = (s << (31 - q)) >> 16
    n = (df << (31 - q)) >> 16
    r = 46261 - (30840 * d >> 16)
    for _ in range(2):
        t = d * r >> 16
        r = r * (32768 - t) >> 14
    return min(max((n * r) >> 15, -32768), 32767)


def log_fixed(x):
    p = msb(x)
    f = (x << 16 >> p) - 65536
    return p * 65536 + f + LT[f >> 11]


def term(x, coef):
    return (x * (coef & 0xFFFF) * 65536) >> ((coef >> 16) & 31)


class Tracker:
    def __init__(self, st, cfg):
        self.st, self.cfg = st, cfg
        self.c1 = cfg["carr_rate"] << 32
        self.c2 = self.cd = 0
        self.prev = None
        self.pli = 0
        self.pll = False
        self.count = 0
        self.plock = False
        self.slip = True
        self.bins = [0] * 20
        self.bitsync = False
        self.win = 0
        self.sref = 0
        self.m2 = self.m4 = 0
        self.cn0 = 0
        self.cn0_valid = False
        self.clock = False
        self.loss = 0
        self.lost = False
        self.tracking = True

    def flags(self):
        return (int(self.clock) | int(self.plock) << 1 | int(not self.pll) << 2 | int(self.slip) << 3
                | int(self.bitsync) << 4 | int(self.tracking) << 5 | int(self.lost) << 6 | int(self.cn0_valid) << 7)

    def dump(self, rec):
        st, cfg = self.st, self.cfg
        k = rec[1]
        words = [signed32(w) for w in rec[6:12]]
        o = 0
        for w in words:
            o |= w ^ (w >> 31)
        s = max(0, msb(o) - 20)
        v = [w >> s for w in words]
        check(all(abs(x) <= 2 ** 21 for x in v), "normalized words within 2^21")
        mp, _, theta = cordic(v[2], v[3], 0, True)
        me, _, _ = cordic(v[0], v[1], 0, True)
        ml, _, _ = cordic(v[4], v[5], 0, True)
        ep = signed32(theta) if (st["ctrl"] >> cfg["band"]) & 1 else wrap_h(theta)
        ep16 = ep >> 16
        valid = self.prev is not None and k == (self.prev[1] + 1) % 2 ** 32
        delta = (theta - self.prev[0]) % 2 ** 32 if self.prev is not None else 0
        ef = (signed32(delta) if st["ctrl"] & 4 else wrap_h(delta)) if valid else 0
        ef16 = ef >> 16
        d16 = norm_el(me, ml)
        coef = st["coef"]
        tk = [0] * 7
        if self.pll:
            tk[0], tk[1], tk[2] = term(ep16, coef[0]), term(ep16, coef[1]), term(ep16, coef[2])
        if not self.pll or st["ctrl"] & 8:
            tk[3], tk[4] = term(ef16, coef[3]), term(ef16, coef[4])
        tk[5], tk[6] = term(d16, coef[5]), term(d16, coef[6])
        self.c2 = (self.c2 + tk[2] + tk[4]) % 2 ** 64
        self.c1 = (self.c1 + self.c2 + tk[1] + tk[3]) % 2 ** 64
        carr = ((self.c1 + tk[0]) % 2 ** 64) >> 32
        self.cd = (self.cd + tk[6]) % 2 ** 64
        loop = ((self.cd + tk[5]) % 2 ** 64) >> 32
        dc = min(max(signed32(carr) - signed32(cfg["carr_rate"]), -2 ** 31), 2 ** 31 - 1)
        aiding = (dc * cfg["aiding"]) // 2 ** 32
        code = (cfg["code_rate"] + aiding + loop) % 2 ** 32
        c, _, _ = cordic(636750, 0, (2 * theta) % 2 ** 32, False)
        self.pli = sext(self.pli + ((c - self.pli) >> st["pli_shift"]), 24)
        fll_dumps, pullin = st["mode"] & 0xFFFF, st["mode"] >> 16
        if not self.pll:
            self.count = min(self.count + 1, 65535)
            if self.count == fll_dumps:
                self.pll, self.count = True, 0
        elif not self.plock and self.pli >= st["pli_on"]:
            self.plock = True
        elif self.plock and self.pli < st["pli_off"]:
            self.plock, self.pll, self.count, self.slip = False, False, 0, True
        elif not self.plock:
            self.count = min(self.count + 1, 65535)
            if self.count == pullin:
                self.pll, self.count = False, 0
        if not self.pll:
            self.plock, self.slip = False, True
        if valid and not self.bitsync and (delta >> 31) != ((delta >> 30) & 1):
            j = k % 20
            self.bins[j] = min(self.bins[j] + 1, 63)
            if self.bins[j] == st["bitsync"] & 63:
                if all(self.bins[b] <= (st["bitsync"] >> 8) & 63 for b in range(20) if b != j):
                    self.bitsync = True
                else:
                    self.bins = [0] * 20
        log2w = st["cn0_ctrl"] & 15
        if self.win == 0:
            self.sref, self.m2, self.m4 = max(msb(o) - 18, -15), 0, 0
        a = min((mp << (s - self.sref) if s >= self.sref else mp >> (self.sref - s)) >> 7, 65535)
        self.m2 += a * a
        self.m4 += (a * a >> 16) ** 2
        self.win += 1
        stop = False
        end = self.win == 2 ** log2w
        if end:
            self.win = 0
            m2 = self.m2 >> (log2w + 16)
            m4 = self.m4 >> log2w
            z = 2 * m2 * m2 - m4
            cn0 = 0
            if z > 0:
                pc = math.isqrt(min(z, 2 ** 32 - 1))
                pn = max(m2 - pc, 1)
                if pc:
                    cn0 = min(max((((log_fixed(pc) - log_fixed(pn)) >> 5) * 24660 >> 16) + st["cn0_offset"], 0),
                              65535)
                    exact = 10 * math.log10(pc / pn) * 256 + st["cn0_offset"]
                    check(cn0 == 0 or cn0 == 65535 or abs(cn0 - exact) < 12.0,
                          f"C/N0 {cn0} within 12 units of {exact:.1f}")
            self.cn0, self.cn0_valid = cn0, True
            self.clock = cn0 >= st["cn0_thresh"] & 0xFFFF
            self.loss = self.loss + 1 if cn0 < st["cn0_thresh"] >> 16 else 0
            stop = self.loss == (st["cn0_ctrl"] >> 8) & 255
        self.prev = (theta, k)
        if stop:
            self.tracking, self.lost = False, True
        return dict(code=code, carr=carr, stop=int(stop), flags=self.flags(), cn0=self.cn0, shift=s, theta=theta,
                    mp=mp, me=me, ml=ml, ep16=ep16, ef16=ef16, d16=d16, pli=self.pli)


def closed_forms(rng):
    gain = 1.0
    for i in range(ITER):
        gain *= math.sqrt(1 + 2.0 ** (-2 * i))
    e = math.sqrt(2) * ITER * gain + 1
    worst_angle = 0.0
    for _ in range(3000):
        x, y = (int(v) for v in rng.integers(-2 ** 21, 2 ** 21 + 1, 2))
        mag = math.hypot(x, y)
        gx, _, z = cordic(x, y, 0, True)
        rest = math.atan(2.0 ** -(ITER - 1))
        check(abs(gx - gain * mag) <= e + gain * mag * rest, f"vectoring magnitude of ({x}, {y})")
        if gain * mag > 4 * e:
            bound = (rest + math.asin(e / (gain * mag - e))) * 2 ** 32 / (2 * math.pi) + ITER / 2
            err = (z - math.atan2(y, x) * 2 ** 32 / (2 * math.pi)) % 2 ** 32
            err = min(err, 2 ** 32 - err)
            worst_angle = max(worst_angle, err / bound)
            check(err <= bound, f"vectoring angle of ({x}, {y}): {err:.1f} units, bound {bound:.1f}")
    for _ in range(1000):
        angle = int(rng.integers(0, 2 ** 32))
        c, sy, _ = cordic(636750, 0, angle, False)
        exact = gain * 636750 * math.cos(2 * math.pi * angle / 2 ** 32)
        check(abs(c - exact) <= e + gain * 636750 * math.atan(2.0 ** -(ITER - 1)), f"rotation of angle {angle}")
    for _ in range(2000):
        me, ml = (int(v) for v in rng.integers(0, 2 ** 23, 2))
        if rng.random() < 0.1:
            ml = 0
        exact = (me - ml) / (me + ml) * 32768 if me + ml else 0.0
        # two Newton steps leave about 1e-4 of the ratio
        check(abs(norm_el(me, ml) - min(exact, 32767)) <= 2.5 + 1.5e-4 * abs(exact), f"early minus late of {me}, {ml}")
    for x in list(range(1, 300)) + [int(v) for v in rng.integers(1, 2 ** 17, 2000)]:
        # the table holds the correction at the middle of each 1/32 interval
        check(abs(log_fixed(x) - 65536 * math.log2(x)) < 460, f"log of {x}")
    print(f"model_vectors: CORDIC angle error at most {worst_angle:.2f} of its bound")


def trk_cases(rng, folder):
    settings = [
        dict(ctrl=0x8, mode=(40 << 16) | 6, pli_shift=2, pli_on=0x80000, pli_off=0x40000, cn0_ctrl=(2 << 8) | 2,
             cn0_offset=7680, cn0_thresh=(0x1E00 << 16) | 0x2000, bitsync=(1 << 8) | 3,
             coef=[(0 << 16) | 4095, (8 << 16) | 13568, (16 << 16) | 15073, 26240, (4 << 16) | 3000, 100, 1]),
        dict(ctrl=0x7, mode=(12 << 16) | 3, pli_shift=0, pli_on=0x60000, pli_off=0x50000, cn0_ctrl=(3 << 8) | 3,
             cn0_offset=-300, cn0_thresh=(0x0100 << 16) | 0x0600, bitsync=(0 << 8) | 2,
             coef=[(3 << 16) | 60000, (20 << 16) | 65535, (31 << 16) | 65535, (2 << 16) | 50000, 7, 65535,
                   (12 << 16) | 40000]),
    ]
    for index, st in enumerate(settings):
        cfg = dict(band=index, code_rate=int(rng.integers(0, 2 ** 32)), carr_rate=int(rng.integers(0, 2 ** 32)),
                   aiding=int(rng.integers(0, 2 ** 32)))
        tracker = Tracker(st, cfg)
        records, expected = [], []
        k = int(rng.integers(0, 2 ** 32))
        phase = rng.random()
        freq = 0.05
        for n in range(160):
            k = (k + (2 if n >= 100 and rng.random() < 0.1 else 1)) % 2 ** 32
            amp = 10 ** rng.uniform(1, 9.3) if n % 37 == 5 else (2e6 if n < 100 else 2e4)
            if n == 140:
                amp = 0
            phase += freq + (0.5 if n % 20 == 0 and n > 0 else 0)
            noise = 2e6 * 0.15 if n < 100 else amp * 2.0
            ip = amp * math.cos(2 * math.pi * phase) + rng.normal(0, noise)
            qp = amp * math.sin(2 * math.pi * phase) + rng.normal(0, noise)
            words = []
            for ratio in (0.4, 1.0, 0.6):
                words += [ip * ratio + rng.normal(0, noise), qp * ratio + rng.normal(0, noise)]
            words = [int(np.clip(round(w), -2 ** 31, 2 ** 31 - 1)) % 2 ** 32 for w in words]
            if n == 141:
                words = [2 ** 31, 2 ** 31 - 1, 0, 0, 5, 2 ** 32 - 7]
            rec = [2, k] + [int(rng.integers(0, 2 ** 32)) for _ in range(4)] + words + \
                  [int(rng.integers(0, 2 ** 32)) for _ in range(4)]
            records.append(rec)
            out = tracker.dump(rec)
            expected.append(out)
            if out["stop"]:
                break
        with open(os.path.join(folder, f"trk_{index}.txt"), "w") as f:
            f.write(" ".join(str(x) for x in [st["ctrl"], st["mode"], st["pli_shift"], st["pli_on"], st["pli_off"],
                                              st["cn0_ctrl"], st["cn0_offset"], st["cn0_thresh"], st["bitsync"]]
                             + [str(c) for c in st["coef"]] + [str(cfg["band"]), str(cfg["code_rate"]),
                                                                 str(cfg["carr_rate"]), str(cfg["aiding"])]) + "\n")
            f.write(f"{len(records)}\n")
            keys = ["code", "carr", "stop", "flags", "cn0", "shift", "theta", "mp", "me", "ml", "ep16", "ef16", "d16",
                    "pli"]
            for rec, out in zip(records, expected):
                f.write(" ".join(str(w) for w in rec) + " " + " ".join(str(out[k]) for k in keys) + "\n")
        modes = {e["flags"] & 0x97 for e in expected}
        check(any(e["flags"] & 2 for e in expected) or index == 1, f"trk case {index}: phase lock reached")
        check(any(e["flags"] & 1 for e in expected), f"trk case {index}: code lock reached")
        check(len(modes) > 2, f"trk case {index}: several lock states")


# FFT engine and chirp stage


def fft_twiddles(size):
    i = np.arange(size // 8 + 1)
    cos = np.floor(2 ** 17 * np.cos(2 * np.pi * i / size) + 0.5).astype(np.int64)
    sin = np.floor(2 ** 17 * np.sin(2 * np.pi * i / size) + 0.5).astype(np.int64)
    e = np.arange(size)
    o, r = 8 * e // size, e % (size // 8)
    ri = size // 8 - r
    c = np.choose(o, [cos[r], sin[ri], -sin[r], -cos[ri], -cos[r], -sin[ri], sin[r], cos[ri]])
    s = np.choose(o, [sin[r], cos[ri], cos[r], sin[ri], -sin[r], -cos[ri], -cos[r], -sin[ri]])
    return c, s


def fft_stage(re, im, halving):
    if halving:
        re = re // 2 + (re % 4 == 3)
        im = im // 2 + (im % 4 == 3)
    return np.clip(re, -2 ** 21, 2 ** 21 - 1), np.clip(im, -2 ** 21, 2 ** 21 - 1)


def fft_rot(re, im, inverse):
    return (-im, re) if inverse else (im, -re)


def fft_twiddle(re, im, c, s, inverse):
    if inverse:
        out_re, out_im = re * c - im * s, im * c + re * s
    else:
        out_re, out_im = re * c + im * s, im * c - re * s
    return (np.clip((out_re + 2 ** 16) >> 17, -2 ** 21, 2 ** 21 - 1),
            np.clip((out_im + 2 ** 16) >> 17, -2 ** 21, 2 ** 21 - 1))


def bit_reverse(values, bits):
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


def fft_reference(re, im, inverse, schedule):
    """The engine's stages on lanes of shape (4, N/4); returns the natural-order output and the exponent."""
    size = len(re)
    n = size.bit_length() - 1
    lanes = size // 4
    y_re = np.asarray(re, dtype=np.int64).reshape(lanes, 4).T.copy()
    y_im = np.asarray(im, dtype=np.int64).reshape(lanes, 4).T.copy()
    t = np.arange(lanes)
    for stage in range(n - 2):
        span = lanes >> (stage + 1)
        halving = (schedule >> stage) & 1
        a_re = y_re.reshape(4, -1, 2, span)[:, :, 0, :]
        a_im = y_im.reshape(4, -1, 2, span)[:, :, 0, :]
        b_re = y_re.reshape(4, -1, 2, span)[:, :, 1, :].copy()
        b_im = y_im.reshape(4, -1, 2, span)[:, :, 1, :].copy()
        if stage % 2:
            odd = (np.arange(b_re.shape[1]) % 2 == 1)[None, :, None]
            r_re, r_im = fft_rot(b_re, b_im, inverse)
            b_re, b_im = np.where(odd, r_re, b_re), np.where(odd, r_im, b_im)
        top = fft_stage(a_re + b_re, a_im + b_im, halving)
        bottom = fft_stage(a_re - b_re, a_im - b_im, halving)
        y_re = np.stack([top[0], bottom[0]], axis=2).reshape(4, lanes)
        y_im = np.stack([top[1], bottom[1]], axis=2).reshape(4, lanes)
        block = 4 * span
        if stage % 2 and block >= 16:
            c_table, s_table = fft_twiddles(block)
            lb = block.bit_length() - 1
            r = t % block
            e = (r % (block // 4)) * (((r >> (lb - 1)) & 1) + 2 * ((r >> (lb - 2)) & 1))
            y_re, y_im = fft_twiddle(y_re, y_im, c_table[e][None, :], s_table[e][None, :], inverse)
    c_table, s_table = fft_twiddles(size)
    m = bit_reverse(t, n - 2)
    for k in range(1, 4):
        e = (k * m) % size
        y_re[k], y_im[k] = fft_twiddle(y_re[k], y_im[k], c_table[e], s_table[e], inverse)
    ha, hb = (schedule >> (n - 2)) & 1, (schedule >> (n - 1)) & 1
    u0 = fft_stage(y_re[0] + y_re[2], y_im[0] + y_im[2], ha)
    u1 = fft_stage(y_re[1] + y_re[3], y_im[1] + y_im[3], ha)
    u2 = fft_stage(y_re[0] - y_re[2], y_im[0] - y_im[2], ha)
    u3 = fft_stage(y_re[1] - y_re[3], y_im[1] - y_im[3], ha)
    w = fft_rot(u3[0], u3[1], inverse)
    z = [fft_stage(u0[0] + u1[0], u0[1] + u1[1], hb), fft_stage(u0[0] - u1[0], u0[1] - u1[1], hb),
         fft_stage(u2[0] + w[0], u2[1] + w[1], hb), fft_stage(u2[0] - w[0], u2[1] - w[1], hb)]
    out_re, out_im = np.zeros(size, dtype=np.int64), np.zeros(size, dtype=np.int64)
    for k in range(4):
        index = bit_reverse(4 * t + k, n)
        out_re[index], out_im[index] = z[k]
    return out_re, out_im, bin((schedule & ((1 << n) - 1))).count("1")


def cordic_array(x, y, angle):
    """Rotation mode on arrays, with the fold of the first stage."""
    x, y, z = (np.asarray(v, dtype=np.int64).copy() for v in (x, y, angle))
    fold = (z >> 31) != ((z >> 30) & 1)
    z = np.where(fold, (z + 2 ** 31) % 2 ** 32, z)
    x, y = np.where(fold, -x, x), np.where(fold, -y, y)
    for i in range(ITER):
        d = np.where(z < 2 ** 31, 1, -1)
        x, y, z = x - d * (y >> i), y + d * (x >> i), (z - d * ATAN[i]) % 2 ** 32
    return x, y


def chirp_window_reference(snapshot, code, rate, increment, delay):
    size = 16384 if rate else 4096
    ms = 4 if rate else 10
    k = np.arange(ms * size, dtype=np.int64)
    byte = snapshot[(0 if rate else 6 * size) + k].astype(np.int64)
    level_i = 2 * (((byte & 15) ^ 8) - 8) + 1
    level_q = 2 * (((byte >> 4) ^ 8) - 8) + 1
    t = ((k * increment) % 2 ** 32) >> 24
    table = np.arange(256)
    cos = np.sign(np.cos(2 * np.pi * table / 256)) * np.floor(np.abs(127 * np.cos(2 * np.pi * table / 256)) + 0.5)
    sin = np.sign(np.sin(2 * np.pi * table / 256)) * np.floor(np.abs(127 * np.sin(2 * np.pi * table / 256)) + 0.5)
    cos, sin = cos.astype(np.int64)[t], sin.astype(np.int64)[t]
    sign = 1 - 2 * code[(k - delay) % size].astype(np.int64)
    re = sign * (level_i * cos + level_q * sin)
    im = sign * (level_q * cos - level_i * sin)
    return chirp_decimate_reference(re, im, rate, delay)


def chirp_decimate_reference(re, im, rate, delay):
    """Decimated samples, segment sums split at the code periods and the alternates of the
    samples that hold a boundary, from the wiped samples x_k."""
    size = 16384 if rate else 4096
    group = 256 if rate else 64
    y_re, y_im = re.reshape(-1, group).sum(axis=1), im.reshape(-1, group).sum(axis=1)
    edges = delay % size + size * np.arange(len(re) // size)
    bounds = [0] + [int(e) for e in edges] + [len(re)]
    c = [(int(re[a:b].sum()), int(im[a:b].sum())) for a, b in zip(bounds[:-1], bounds[1:])]
    v = []
    for e in edges:
        first = int(e) // group * group
        alt = [2 * int(part[first:e].sum()) - int(part[first:first + group].sum()) for part in (re, im)]
        v.append(tuple((a + 2) // 4 for a in alt) if rate else tuple(alt))
    if rate:
        y_re, y_im = (y_re + 2) // 4, (y_im + 2) // 4
    return y_re, y_im, c, v


def chirp_reference(y_re, y_im, rate, delay, segments, alternates):
    """The flip test, the correction, the three engine passes and the interpolation of a
    decimated window."""
    count = len(y_re)
    ms = count // 64
    y_re, y_im = np.array(y_re, dtype=np.int64), np.array(y_im, dtype=np.int64)
    z_re = np.array([c[0] for c in segments], dtype=np.int64)
    z_im = np.array([c[1] for c in segments], dtype=np.int64)
    b = int(np.bitwise_or.reduce(np.concatenate([np.abs(z_re), np.abs(z_im)]))).bit_length()
    a_re, a_im = z_re >> max(b - 14, 0), z_im >> max(b - 14, 0)
    w_re = a_re[1:] * a_re[:-1] + a_im[1:] * a_im[:-1]
    w_im = a_im[1:] * a_re[:-1] - a_re[1:] * a_im[:-1]
    other_re, other_im = (int(w_re.sum()) - w_re) >> 18, (int(w_im.sum()) - w_im) >> 18
    tests = (w_re >> 14) * other_re + (w_im >> 14) * other_im
    across = (w_im >> 14) * other_re - (w_re >> 14) * other_im
    noise, common, lowest = int(np.abs(across).sum()), int(tests.sum()), int(tests.min())
    flip = lowest < 0 and 2 * ms * lowest + noise < 0 and 2 * (common - 2 * lowest) > 3 * noise
    boundary = int(np.argmin(tests)) + 1 if flip else 0
    spare = [abs(part) for pair in alternates for part in pair]
    c = int(np.bitwise_or.reduce(np.concatenate([np.abs(y_re), np.abs(y_im), spare]))).bit_length()
    if flip:
        size, group = (16384, 256) if rate else (4096, 64)
        held = (delay % size + (boundary - 1) * size) // group
        y_re[held + 1:], y_im[held + 1:] = -y_re[held + 1:], -y_im[held + 1:]
        y_re[held], y_im[held] = alternates[boundary - 1]
    n = np.arange(count, dtype=np.int64)
    g_re, g_im = np.zeros(4096, dtype=np.int64), np.zeros(4096, dtype=np.int64)
    g_re[:count], g_im[:count] = cordic_array(y_re << (19 - c), y_im << (19 - c),
                                              ((n << 26) - (n * n << 17)) % 2 ** 32)
    i = np.arange(count + 511, dtype=np.int64) - count + 1
    h_re, h_im = np.zeros(4096, dtype=np.int64), np.zeros(4096, dtype=np.int64)
    h_re[:count + 511], h_im[:count + 511] = cordic_array(np.full(len(i), 524288), np.zeros(len(i)),
                                                          (i * i << 17) % 2 ** 32)
    long_window = count == 640
    h_re, h_im, e_h = fft_reference(h_re, h_im, False, 0x0FF)
    g_re, g_im, e_g = fft_reference(g_re, g_im, False, 0xFFC if long_window else 0xFF0)
    p_re = np.clip((g_re * h_re - g_im * h_im + 2 ** 18) >> 19, -2 ** 21, 2 ** 21 - 1)
    p_im = np.clip((g_re * h_im + g_im * h_re + 2 ** 18) >> 19, -2 ** 21, 2 ** 21 - 1)
    x_re, x_im, e_i = fft_reference(p_re, p_im, True, 0xE00 if long_window else 0xF00)
    out_re, out_im = x_re[count - 1:count + 511], x_im[count - 1:count + 511]
    r_re = np.clip((out_re + 32) // 64, -32768, 32767)
    r_im = np.clip((out_im + 32) // 64, -32768, 32767)
    power = r_re * r_re + r_im * r_im
    peak = int(np.argmax(power))
    delta = 0
    if 0 < peak < 511:
        low, mid, high = (int(v) for v in power[peak - 1:peak + 2])
        den = 2 * mid - low - high
        if den:
            delta = (128 * abs(high - low)) // den
            delta = -delta if high < low else delta
    offset = 1000 * (peak - 256) + (125 * delta + 16) // 32
    return dict(flip=int(flip), boundary=boundary, c=c, e_h=e_h, e_g=e_g, e_i=e_i, peak=peak, delta=delta,
                offset=offset, tests=[int(v) for v in tests] + [int(v) for v in across], out_re=out_re,
                out_im=out_im, power=power,
                corrected=(y_re, y_im))


def chirp_sqnr(result, y_re, y_im):
    """The chirp outputs scaled back against the z-transform of the corrected window, in dB."""
    count = len(y_re)
    gain = 1.0
    for i in range(ITER):
        gain *= math.sqrt(1 + 2.0 ** (-2 * i))
    j = np.arange(512)
    n = np.arange(count)
    exact = (np.asarray(y_re, float) + 1j * np.asarray(y_im, float)) @ np.exp(-2j * np.pi * np.outer(n, j - 256) / 2 ** 14)
    scale = 2.0 ** (result["e_h"] + result["e_g"] + result["e_i"] + result["c"]) / (524288 * 4096 * gain ** 2)
    seen = (result["out_re"] + 1j * result["out_im"]) * np.exp(-1j * np.pi * j * j / 2 ** 14) * scale
    return 10 * math.log10(np.sum(np.abs(exact) ** 2) / np.sum(np.abs(seen - exact) ** 2))


def chirp_cases(rng, folder):
    def tone(count, hz, amplitude, noise, flip_ms=None):
        n = np.arange(count)
        v = amplitude * np.exp(2j * np.pi * (hz / 64000.0) * n + 1j * rng.uniform(0, 2 * np.pi))
        if flip_ms is not None:
            v[n >= flip_ms * 64] *= -1
        v = v + noise * (rng.normal(size=count) + 1j * rng.normal(size=count))
        return np.round(v.real).astype(np.int64), np.round(v.imag).astype(np.int64)

    limit = 243840
    cases = []
    for count in (640, 256):
        cases.append(tone(count, 312.7, 150000, 2000))
        # flips at code period boundaries that fall between decimated samples
        cases.append(tone(count, -71.3, 90000, 30000, flip_ms=4 + 17 / 64 if count == 640 else 2 + 26 / 64))
        cases.append(tone(count, -871.3, 90000, 30000))
        cases.append(tuple(np.round(rng.normal(0, 6000, (2, count))).astype(np.int64)))
        cases.append(tuple(rng.integers(-limit, limit + 1, (2, count))))
        cases.append(tuple(rng.choice([-limit, limit], (2, count))))
        cases.append(tone(count, 990.0, 2.0, 0.6))
        cases.append(tone(count, -1000.0, 200000, 1000))
        cases.append(tone(count, 3.90625 * 17, 200000, 0))
    cases.append((np.zeros(640, dtype=np.int64), np.zeros(640, dtype=np.int64)))
    # millisecond sums of bit length 23 whose parts become -2^14 and 2^14 - 1 after the shift,
    # in successive milliseconds and with mixed signs
    top = 2 ** 23 - 1
    for sums in ([(-top, -top)] * 4 + [(2 ** 22, 2 ** 22)] * 6,
                 [(top, top)] * 2 + [(-top, -top)] * 2,
                 [(-top, top), (-top, top), (top, -top), (-top, -top), (-top, -top), (top, top),
                  (top, -top), (-top, top), (top, top), (top, top)]):
        parts = [[z // 64 + (np.arange(64) < z % 64) for z in part] for part in zip(*sums)]
        cases.append(tuple(np.concatenate(part).astype(np.int64) for part in parts))
    # Each decimated sample is spread evenly over its wiped samples, and the code phase is
    # drawn for each case, with those of the flips set at their boundaries and 0 for the
    # sums at the ends of their range.
    delays = [int(d) for d in rng.integers(0, 4096, len(cases))]
    delays[1], delays[10] = 1088, 6656
    delays[18:] = [0] * (len(cases) - 18)
    worst = {640: 1e9, 256: 1e9}
    windows = []
    for index, (y_re, y_im) in enumerate(cases):
        rate = 0 if len(y_re) == 640 else 1
        group = 256 if rate else 64
        delay = delays[index] * (4 if rate and index != 10 else 1)
        sums_re = np.clip(y_re, -limit, limit) * (4 if rate else 1)
        sums_im = np.clip(y_im, -limit, limit) * (4 if rate else 1)
        j = np.tile(np.arange(group), len(y_re))
        x_re = np.repeat(sums_re // group, group) + (j < np.repeat(sums_re % group, group))
        x_im = np.repeat(sums_im // group, group) + (j < np.repeat(sums_im % group, group))
        y_re, y_im, segments, alternates = chirp_decimate_reference(x_re, x_im, rate, delay)
        windows.append((y_re, y_im, rate, delay, segments, alternates))
        result = chirp_reference(y_re, y_im, rate, delay, segments, alternates)
        if np.any(result["out_re"]) or np.any(result["out_im"]):
            sqnr = chirp_sqnr(result, *result["corrected"])
            worst[len(y_re)] = min(worst[len(y_re)], sqnr)
            check(sqnr >= 60.0, f"chirp case {index}: SQNR {sqnr:.1f} dB against the z-transform")
        with open(os.path.join(folder, f"chirp_{index}.txt"), "w") as f:
            f.write(f"{len(y_re)} {rate} {delay}\n")
            f.write(" ".join(f"{int(a)} {int(b)}" for a, b in zip(y_re, y_im)) + "\n")
            f.write(" ".join(str(result[k]) for k in ["flip", "boundary", "c", "e_h", "e_g", "e_i", "peak", "delta",
                                                       "offset"]) + "\n")
            f.write(" ".join(str(v) for v in result["tests"]) + "\n")
            f.write(" ".join(f"{int(a)} {int(b)}" for a, b in zip(result["out_re"], result["out_im"])) + "\n")
            f.write(" ".join(str(int(v)) for v in result["power"]) + "\n")
            f.write(" ".join(f"{a} {b}" for a, b in segments + alternates) + "\n")
    check(chirp_reference(*windows[1])["boundary"] == 5, "chirp case 1: the flip at 4.27 ms is found")
    check(chirp_reference(*windows[10])["boundary"] == 3, "chirp case 10: the flip at 2.41 ms is found")
    check(chirp_reference(*windows[0])["flip"] == 0, "chirp case 0: no flip on a clean tone")
    check(chirp_reference(*windows[3])["flip"] == 0 and chirp_reference(*windows[12])["flip"] == 0,
          "chirp cases 3 and 12: no flip on Gaussian noise")
    print(f"model_vectors: chirp SQNR at least {worst[640]:.1f} dB (10 ms), {worst[256]:.1f} dB (4 ms)")
    with open(os.path.join(folder, "chirp_count.txt"), "w") as f:
        f.write(f"{len(cases)}\n")

    for index, rate in enumerate((0, 1, 0)):
        snapshot = rng.integers(0, 256, 65536).astype(np.uint8)
        size = 16384 if rate else 4096
        code = rng.integers(0, 2, size).astype(np.uint8)
        increment = int(rng.integers(0, 2 ** 32))
        delay = int(rng.integers(0, size))
        if index == 2:
            snapshot[:] = 0x77
            code[:] = 0
            delay = 0
        y_re, y_im, segments, alternates = chirp_window_reference(snapshot, code, rate, increment, delay)
        check(int(np.max(np.abs(np.concatenate([y_re, y_im])))) <= 243840, f"chirp window {index} within 243,840")
        snapshot.tofile(os.path.join(folder, f"chirp_window_{index}_snapshot.bin"))
        code.tofile(os.path.join(folder, f"chirp_window_{index}_code.bin"))
        with open(os.path.join(folder, f"chirp_window_{index}.txt"), "w") as f:
            f.write(f"{rate} {increment} {delay}\n")
            f.write(" ".join(f"{int(a)} {int(b)}" for a, b in zip(y_re, y_im)) + "\n")
            f.write(" ".join(f"{a} {b}" for a, b in segments + alternates) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    fe_cases(rng, args.out)
    notch_cases(rng, args.out)
    rs_cases(rng, args.out)
    lane_cases(rng, args.out)
    closed_forms(rng)
    trk_cases(rng, args.out)
    # the chirp cases draw from a stream of their own, so that a change in how many numbers an
    # earlier section draws does not draw them anew
    chirp_cases(np.random.default_rng([args.seed, 7]), args.out)
    for what in failures[:20]:
        print(f"model_vectors: FAIL {what}")
    print(f"model_vectors: {len(failures)} closed-form checks failed")
    if failures:
        return 1
    with open(os.path.join(args.out, "done"), "w") as f:
        f.write("0\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
