"""Bit-exact model of the resampler, written from the resampler section of the interface."""
import numpy as np

SNAP_SAMPLES = 65536
RATES = {
    0: {"stride": 5, "window": 10, "step": 130944, "origin": (9, 0x8000), "ms_log2": 12},
    1: {"stride": 2, "window": 2, "step": 81840, "origin": (2, 0x8000), "ms_log2": 14},
}


def sine_table():
    p = np.arange(256)
    return np.floor(127.0 * np.sin(2.0 * np.pi * (p + 0.5) / 256.0) + 0.5).astype(np.int64)


def band_samples_needed(rate):
    cfg = RATES[rate]
    last = (65536 + (SNAP_SAMPLES - 1) * cfg["step"]) >> 16
    return cfg["stride"] * (last + 2) + cfg["window"]


def mix(i, q, freq):
    n = np.arange(len(i), dtype=np.int64)
    phase = (n * np.int64(freq)) & 0xFFFFFFFF
    address = phase >> 24
    table = sine_table()
    s = table[address]
    c = table[(address + 64) & 255]
    mi = (i * c + q * s + 64) >> 7
    mq = (q * c - i * s + 64) >> 7
    return mi, mq


def prefilter(m, flags, rate):
    cfg = RATES[rate]
    stride, window = cfg["stride"], cfg["window"]
    count = (len(m) - window) // stride + 1
    starts = np.arange(count) * stride
    csum = np.concatenate(([0], np.cumsum(m)))
    x = csum[starts + window] - csum[starts]
    f = np.zeros(count, dtype=np.int64)
    for t in range(window):
        f |= flags[starts + t]
    return x, f


def interpolate(x, xf, rate, scale):
    v0 = interpolated_values(x, rate)
    j = np.arange(SNAP_SAMPLES, dtype=np.int64)
    i = (65536 + j * RATES[rate]["step"]) >> 16
    level = (v0 * scale) >> 17
    code = np.clip(level, -8, 7)
    clipped = int(np.count_nonzero(code != level))
    flags = xf[i - 1] | xf[i] | xf[i + 1] | xf[i + 2]
    return code, flags, clipped


def interpolated_values(x, rate):
    """Six times the Lagrange value of every snapshot sample, before the requantizer."""
    cfg = RATES[rate]
    j = np.arange(SNAP_SAMPLES, dtype=np.int64)
    position = 65536 + j * cfg["step"]
    i = position >> 16
    mu = position & 0xFFFF
    a, b, c, d = x[i - 1], x[i], x[i + 1], x[i + 2]
    c0 = 6 * b
    c1 = -2 * a - 3 * b + 6 * c - d
    c2 = 3 * a - 6 * b + 3 * c
    c3 = -a + 3 * b - 3 * c + d
    v2 = c2 + ((c3 * mu) >> 16)
    v1 = c1 + ((v2 * mu) >> 16)
    v0 = c0 + ((v1 * mu) >> 16)
    for name, value, width in (("C", np.concatenate((c0, c1, c2, c3)), 16), ("v2", v2, 17),
                               ("v1", v1, 18), ("v0", v0, 18)):
        limit = 1 << (width - 1)
        if value.min() < -limit or value.max() >= limit:
            raise ValueError(f"{name} exceeds {width} bits")
    return v0


def capture(i, q, flags, rate, freq, scale):
    """i, q, flags hold band samples S, S+1, ... Returns words, ms flags, clip count."""
    needed = band_samples_needed(rate)
    i = np.asarray(i[:needed], dtype=np.int64)
    q = np.asarray(q[:needed], dtype=np.int64)
    flags = np.asarray(flags[:needed], dtype=np.int64)
    mi, mq = mix(i, q, freq)
    xi, xf = prefilter(mi, flags, rate)
    xq, _ = prefilter(mq, flags, rate)
    code_i, out_flags, clip_i = interpolate(xi, xf, rate, scale)
    code_q, _, clip_q = interpolate(xq, xf, rate, scale)
    samples = ((code_q & 15) << 4) | (code_i & 15)
    words = []
    for w in range(SNAP_SAMPLES // 16):
        value = 0
        for k in range(16):
            value |= int(samples[16 * w + k]) << (8 * k)
        words.append(value)
    ms_flags = 0
    ms = np.arange(SNAP_SAMPLES) >> RATES[rate]["ms_log2"]
    for m in range(16):
        value = int(np.bitwise_or.reduce(out_flags[ms == m])) if np.any(ms == m) else 0
        ms_flags |= value << (4 * m)
    return words, ms_flags, clip_i + clip_q


def origin(start, rate):
    whole, fraction = RATES[rate]["origin"]
    return ((start + whole) << 16) | fraction
