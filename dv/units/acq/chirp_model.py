#!/usr/bin/env python3
"""Bit-exact model of the chirp stage, written from the chirp stage section of the
acquisition interface specification, with its checks against SciPy's czt."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fft"))
import fft_model  # noqa: E402

LOG2_L = 12
L = 1 << LOG2_L
OUTPUTS = 512
CENTRE = 256
PER_MS = 64
CORDIC_DW = 22
CORDIC_ITER = 20
FILTER_AMPLITUDE = 1 << 19
SCHED_FILTER = 0x0FF
SCHED_DATA = {640: 0xFFC, 256: 0xFF0}
SCHED_INV = {640: 0xE00, 256: 0xF00}
PRODUCT_SHIFT = 19
MAG_SHIFT = 6
FLIP_W = 15
DOPPLER_STEP = 1000

ATAN = [round(2 ** 32 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(24)]


def cordic_gain(iterations=CORDIC_ITER):
    gain = 1.0
    for i in range(iterations):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return gain


def cordic_rotate(x, y, angle, iterations=CORDIC_ITER):
    """kg_lib_cordic in rotation mode on integer arrays, angles in 2^-32 cycles."""
    x = np.asarray(x, dtype=np.int64).copy()
    y = np.asarray(y, dtype=np.int64).copy()
    z = np.asarray(angle, dtype=np.int64) & 0xFFFFFFFF
    flip = ((z >> 31) ^ (z >> 30)) & 1 == 1
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    z = np.where(flip, (z + (1 << 31)) & 0xFFFFFFFF, z)
    for i in range(iterations):
        up = (z >> 31) == 0
        xs = x >> i
        ys = y >> i
        x, y = np.where(up, x - ys, x + ys), np.where(up, y + xs, y - xs)
        z = np.where(up, z - ATAN[i], z + ATAN[i]) & 0xFFFFFFFF
    return x, y


def bit_length(value):
    return int(value).bit_length()


def decimate(wiped, rate):
    """Decimated samples y(n) from the wiped, despread samples of the window."""
    per = (4096 if rate == 0 else 16384) // PER_MS
    re = np.asarray(wiped.real, dtype=np.int64).reshape(-1, per).sum(axis=1)
    im = np.asarray(wiped.imag, dtype=np.int64).reshape(-1, per).sum(axis=1)
    if rate == 1:
        re = (re + 2) >> 2
        im = (im + 2) >> 2
    return re, im


def period_edges(rate, delay):
    """Window samples b_s = D + (s - 1) N at which boundaries 1 to P lie."""
    n = 4096 if rate == 0 else 16384
    ms = 10 if rate == 0 else 4
    return delay % n + n * np.arange(ms, dtype=np.int64)


def segments(wiped, rate, delay):
    """Sums c_s of the wiped samples over segments 0 to P, split at the code periods."""
    edges = period_edges(rate, delay)
    x_re = np.asarray(wiped.real, dtype=np.int64)
    x_im = np.asarray(wiped.imag, dtype=np.int64)
    cuts = np.concatenate([[0], edges, [len(x_re)]])
    c_re = np.array([x_re[a:b].sum() for a, b in zip(cuts[:-1], cuts[1:])], dtype=np.int64)
    c_im = np.array([x_im[a:b].sum() for a, b in zip(cuts[:-1], cuts[1:])], dtype=np.int64)
    return c_re, c_im


def alternates(wiped, rate, delay):
    """Value v_s of the decimated sample holding boundary s, with the samples from the
    boundary on negated, for s = 1 to P."""
    per = (4096 if rate == 0 else 16384) // PER_MS
    x_re = np.asarray(wiped.real, dtype=np.int64)
    x_im = np.asarray(wiped.imag, dtype=np.int64)
    v_re = []
    v_im = []
    for edge in period_edges(rate, delay):
        first = (edge // per) * per
        head_re = int(x_re[first:edge].sum())
        head_im = int(x_im[first:edge].sum())
        block_re = int(x_re[first:first + per].sum())
        block_im = int(x_im[first:first + per].sum())
        re = 2 * head_re - block_re
        im = 2 * head_im - block_im
        if rate == 1:
            re = (re + 2) >> 2
            im = (im + 2) >> 2
        v_re.append(re)
        v_im.append(im)
    return np.array(v_re, dtype=np.int64), np.array(v_im, dtype=np.int64)


def flip_test(c_re, c_im):
    """Flip boundary F (0 for none) and the steps t_s along the reference."""
    boundary, test, _, _, _ = flip_sums(c_re, c_im)
    return boundary, test


def flip_steps(c_re, c_im):
    """The phase steps w_s of boundaries 1 to P, exact."""
    mag = 0
    for v in np.concatenate([c_re, c_im]):
        mag |= abs(int(v))
    shift = max(bit_length(mag) - (FLIP_W - 1), 0)
    a = np.asarray(c_re, dtype=np.int64) >> shift
    b = np.asarray(c_im, dtype=np.int64) >> shift
    return a[1:] * a[:-1] + b[1:] * b[:-1], b[1:] * a[:-1] - a[1:] * b[:-1]


def flip_sums(c_re, c_im):
    """The flip boundary, the steps along and across each boundary's reference, the sum S of
    the steps across in magnitude and the sum T of the steps along."""
    w_re, w_im = flip_steps(c_re, c_im)
    count = len(w_re)
    total_re = int(w_re.sum())
    total_im = int(w_im.sum())
    # each boundary is measured against the sum of the other steps
    ref_re = (total_re - w_re) >> 18
    ref_im = (total_im - w_im) >> 18
    wq_re = w_re >> 14
    wq_im = w_im >> 14
    test = wq_re * ref_re + wq_im * ref_im
    across = wq_im * ref_re - wq_re * ref_im
    noise = int(np.abs(across).sum())
    along = int(test.sum())
    boundary = 0
    lowest = 0
    for s in range(count):
        if test[s] < lowest:
            lowest = int(test[s])
            boundary = s + 1
    if 2 * count * lowest + noise >= 0 or 2 * (along - 2 * lowest) <= 3 * noise:
        boundary = 0
    return boundary, test, across, noise, along


def corrected(y_re, y_im, v_re, v_im, rate, delay, boundary):
    """The decimated window after the flip correction."""
    y_re = np.array(y_re, dtype=np.int64)
    y_im = np.array(y_im, dtype=np.int64)
    if boundary:
        per = (4096 if rate == 0 else 16384) // PER_MS
        held = int(period_edges(rate, delay)[boundary - 1]) // per
        y_re[held + 1:] = -y_re[held + 1:]
        y_im[held + 1:] = -y_im[held + 1:]
        y_re[held] = v_re[boundary - 1]
        y_im[held] = v_im[boundary - 1]
    return y_re, y_im


def stage(wiped, rate, delay):
    """Decimation, flip test, correction and chirp path of a window of wiped samples."""
    y_re, y_im = decimate(wiped, rate)
    c_re, c_im = segments(wiped, rate, delay)
    v_re, v_im = alternates(wiped, rate, delay)
    boundary, test = flip_test(c_re, c_im)
    f_re, f_im = corrected(y_re, y_im, v_re, v_im, rate, delay, boundary)
    spare = 0
    for v in np.concatenate([v_re, v_im, y_re, y_im]):
        spare |= abs(int(v))
    result = chirp_path(f_re, f_im, spare)
    result.update(boundary=boundary, y=(y_re, y_im), segments=(c_re, c_im),
                  alternates=(v_re, v_im), corrected=(f_re, f_im))
    return result


def prechirp_phase(n):
    n = np.asarray(n, dtype=np.int64)
    return ((n << 26) - ((n * n) << 17)) & 0xFFFFFFFF


def filter_phase(m):
    m = np.asarray(m, dtype=np.int64)
    return ((m * m) << 17) & 0xFFFFFFFF


def normalize(y_re, y_im, spare=0):
    mag = spare
    for v in np.concatenate([y_re, y_im]):
        mag |= abs(int(v))
    shift = 19 - bit_length(mag)
    return y_re << shift, y_im << shift, shift


def r16(v):
    return np.clip((np.asarray(v, dtype=np.int64) + (1 << (MAG_SHIFT - 1))) >> MAG_SHIFT,
                   -32768, 32767)


def chirp_filter(count):
    n = np.arange(L, dtype=np.int64)
    angle = filter_phase(n - (count - 1))
    h_re, h_im = cordic_rotate(np.full(L, FILTER_AMPLITUDE), np.zeros(L, dtype=np.int64), angle)
    live = n < count + OUTPUTS - 1
    h_re = np.where(live, h_re, 0)
    h_im = np.where(live, h_im, 0)
    return fft_model.transform(h_re, h_im, LOG2_L, False, SCHED_FILTER)


def product(g_re, g_im, h_re, h_im):
    half = 1 << (PRODUCT_SHIFT - 1)
    p_re = (g_re * h_re - g_im * h_im + half) >> PRODUCT_SHIFT
    p_im = (g_re * h_im + g_im * h_re + half) >> PRODUCT_SHIFT
    return fft_model.saturate(p_re), fft_model.saturate(p_im)


def chirp_path(y_re, y_im, spare=0):
    """The three engine passes on the corrected window. spare: the OR of the magnitudes of
    the window before the correction and of the alternates, which the normalization takes in. Returns the M outputs, the exponents and
    the shift."""
    count = len(y_re)
    x_re, x_im, shift = normalize(y_re, y_im, spare)
    g_re, g_im = cordic_rotate(x_re, x_im, prechirp_phase(np.arange(count)))
    g_re = np.concatenate([g_re, np.zeros(L - count, dtype=np.int64)])
    g_im = np.concatenate([g_im, np.zeros(L - count, dtype=np.int64)])
    h_re, h_im, e_h = chirp_filter(count)
    f_re, f_im, e_g = fft_model.transform(g_re, g_im, LOG2_L, False, SCHED_DATA[count])
    p_re, p_im = product(f_re, f_im, h_re, h_im)
    z_re, z_im, e_i = fft_model.transform(p_re, p_im, LOG2_L, True, SCHED_INV[count])
    out = slice(count - 1, count - 1 + OUTPUTS)
    return {"re": z_re[out], "im": z_im[out], "exp": e_h + e_g + e_i, "exps": (e_h, e_g, e_i),
            "shift": shift,
            "h_max": int(max(np.abs(h_re).max(), np.abs(h_im).max())),
            "g_max": int(max(np.abs(f_re).max(), np.abs(f_im).max())),
            "p_max": int(max(np.abs(p_re).max(), np.abs(p_im).max())),
            "z_max": int(max(np.abs(z_re[out]).max(), np.abs(z_im[out]).max()))}


def czt_reference(y_re, y_im):
    import scipy.signal
    x = np.asarray(y_re, dtype=float) + 1j * np.asarray(y_im, dtype=float)
    w = np.exp(-2j * np.pi / (1 << 14))
    a = np.exp(-2j * np.pi * CENTRE / (1 << 14))
    return scipy.signal.czt(x, OUTPUTS, w, a)


def sqnr_db(result, y_re, y_im):
    count = len(y_re)
    reference = czt_reference(y_re, y_im)
    k = np.arange(OUTPUTS)
    post = np.exp(-1j * np.pi * k * k / (1 << 14))
    scale = (2.0 ** (result["exp"] + PRODUCT_SHIFT - result["shift"]) /
             (cordic_gain() ** 2 * FILTER_AMPLITUDE * L))
    measured = (result["re"] + 1j * result["im"]) * post * scale
    error = measured - reference
    return 10 * math.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))


if __name__ == "__main__":
    rng = np.random.default_rng(1)
    for count in (640, 256):
        for kind in ("random", "full", "tone", "matched", "small"):
            if kind == "random":
                y_re = rng.integers(-(1 << 18), 1 << 18, count)
                y_im = rng.integers(-(1 << 18), 1 << 18, count)
            elif kind == "small":
                y_re = np.round(rng.standard_normal(count) * 3000).astype(np.int64)
                y_im = np.round(rng.standard_normal(count) * 3000).astype(np.int64)
            elif kind == "full":
                y_re = np.where(rng.integers(0, 2, count) == 1, (1 << 18) - 1, -(1 << 18))
                y_im = np.where(rng.integers(0, 2, count) == 1, (1 << 18) - 1, -(1 << 18))
            else:
                n = np.arange(count)
                if kind == "tone":
                    ph = 2 * np.pi * 37.3 * n / 16384
                else:
                    ph = -2 * np.pi * (n / 64 - n * n / 32768.0)
                y_re = np.round(((1 << 18) - 1) * np.cos(ph) / 1.0).astype(np.int64)
                y_im = np.round(((1 << 18) - 1) * np.sin(ph) / 1.0).astype(np.int64)
            res = chirp_path(y_re, y_im)
            print(count, kind, "%.1f dB" % sqnr_db(res, y_re, y_im), res["exp"], res["shift"],
                  res["h_max"], res["g_max"], res["p_max"], res["z_max"])


def powers(z_re, z_im):
    q_re = r16(z_re)
    q_im = r16(z_im)
    return q_re * q_re + q_im * q_im


def interpolate(power):
    peak = int(np.argmax(power))
    if peak == 0 or peak == len(power) - 1:
        return peak, 0
    a, b, c = int(power[peak - 1]), int(power[peak]), int(power[peak + 1])
    den = 2 * b - a - c
    if den == 0:
        return peak, 0
    delta = (128 * abs(c - a)) // den
    return peak, -delta if c < a else delta


def window(levels, rate, increment, delay):
    """Wiped and despread samples x_k of the chirp window, from 4-bit levels and a code."""
    import acq_model
    n = 4096 if rate == 0 else 16384
    first, ms = (6, 10) if rate == 0 else (0, 4)
    samples = levels[first * n:(first + ms) * n]
    cos_t, sin_t = acq_model.trig_table()
    k = np.arange(ms * n, dtype=np.int64)
    t = ((k * increment) & 0xFFFFFFFF) >> 24
    i = samples.real.astype(np.int64)
    q = samples.imag.astype(np.int64)
    re = i * cos_t[t] + q * sin_t[t]
    im = q * cos_t[t] - i * sin_t[t]
    return re, im, k, n


def fine_doppler(levels, rate, increment, delay, chips, word3):
    """Result word 4, the flip boundary and the stage's values. chips: the N code samples
    (0 or 1)."""
    re, im, k, n = window(levels, rate, increment, delay)
    sign = 1 - 2 * chips[(k - delay) % n]
    result = stage((re * sign) + 1j * (im * sign), rate, delay % n)
    peak, delta = interpolate(powers(result["re"], result["im"]))
    word4 = (word3 + DOPPLER_STEP * (peak - CENTRE) + ((125 * delta + 16) >> 5)) & 0xFFFFFFFF
    return word4, result["boundary"], result
