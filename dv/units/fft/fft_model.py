"""Bit-exact model of the FFT engine arithmetic, written from the FFT engine section of the
interface specification."""

import math

import numpy as np

DATA_W = 22
DATA_MAX = (1 << (DATA_W - 1)) - 1
DATA_MIN = -(1 << (DATA_W - 1))
TW_FRAC = 17
LANES = 4


def twiddle_halves(size):
    """C(i), S(i) for i = 0 to size/8 of a table of the given size."""
    count = size // 8 + 1
    cos_values = np.zeros(count, dtype=np.int64)
    sin_values = np.zeros(count, dtype=np.int64)
    for i in range(count):
        angle = 2.0 * math.pi * i / size
        cos_values[i] = math.floor(math.cos(angle) * (1 << TW_FRAC) + 0.5)
        sin_values[i] = math.floor(math.sin(angle) * (1 << TW_FRAC) + 0.5)
    return cos_values, sin_values


_TABLES = {}


def twiddle(exponent, size):
    """Signed (cq, sq) = round(2^17 cos), round(2^17 sin) of 2 pi e / size, by octant."""
    if size not in _TABLES:
        _TABLES[size] = twiddle_halves(size)
    cos_values, sin_values = _TABLES[size]
    eighth = size // 8
    exponent = np.asarray(exponent, dtype=np.int64) % size
    octant = exponent // eighth
    rest = exponent % eighth
    odd = (octant & 1) == 1
    index = np.where(odd, eighth - rest, rest)
    c_value = cos_values[index]
    s_value = sin_values[index]
    swap = (octant == 1) | (octant == 2) | (octant == 5) | (octant == 6)
    u = np.where(swap, s_value, c_value)
    v = np.where(swap, c_value, s_value)
    cos_negative = (octant >= 2) & (octant <= 5)
    sin_negative = octant >= 4
    cq = np.where(cos_negative, -u, u)
    sq = np.where(sin_negative, -v, v)
    return cq, sq


def saturate(value):
    return np.clip(value, DATA_MIN, DATA_MAX)


def halve(value):
    """Halving with round half to even."""
    low = value & 3
    return (value >> 1) + (low == 3)


def finish(value, scale):
    if scale:
        value = halve(value)
    return saturate(value)


def rotate(re, im, inverse):
    """Multiply by -j, or by +j for the inverse."""
    if inverse:
        return -im, re
    return im, -re


def cmul(re, im, cq, sq, inverse):
    half = 1 << (TW_FRAC - 1)
    if inverse:
        out_re = re * cq - im * sq
        out_im = im * cq + re * sq
    else:
        out_re = re * cq + im * sq
        out_im = im * cq - re * sq
    return saturate((out_re + half) >> TW_FRAC), saturate((out_im + half) >> TW_FRAC)


def bit_reverse(value, bits):
    value = np.asarray(value, dtype=np.int64)
    result = np.zeros_like(value)
    for b in range(bits):
        result |= ((value >> b) & 1) << (bits - 1 - b)
    return result


def transform(re, im, log2_size, inverse, sched):
    """Fixed-point transform of one block.

    re, im: integer arrays of the N input samples in natural order. sched: the 14-bit
    in_sched value. Returns (out_re, out_im, exponent), with out_re[i] and out_im[i] the
    output sample of index i.
    """
    size = 1 << log2_size
    lane_size = size // LANES
    lane_bits = log2_size - 2
    re = np.asarray(re, dtype=np.int64).reshape(lane_size, LANES).T.copy()
    im = np.asarray(im, dtype=np.int64).reshape(lane_size, LANES).T.copy()
    position = np.arange(lane_size, dtype=np.int64)
    scale_bits = [(sched >> stage) & 1 for stage in range(log2_size)]

    # lane transforms, radix-2^2 decimation in frequency
    for stage in range(lane_bits):
        span = lane_size >> (stage + 1)
        upper = (position & span) != 0
        a_re, a_im = re[:, ~upper], im[:, ~upper]
        b_re, b_im = re[:, upper], im[:, upper]
        if stage % 2 == 1:
            rot = (position[upper] & (2 * span)) != 0
            r_re, r_im = rotate(b_re, b_im, inverse)
            b_re = np.where(rot, r_re, b_re)
            b_im = np.where(rot, r_im, b_im)
        scale = scale_bits[stage]
        re[:, ~upper] = finish(a_re + b_re, scale)
        im[:, ~upper] = finish(a_im + b_im, scale)
        re[:, upper] = finish(a_re - b_re, scale)
        im[:, upper] = finish(a_im - b_im, scale)
        block = 4 * span
        if stage % 2 == 1 and block >= 16:
            r = position % block
            r1 = (r >> (block.bit_length() - 2)) & 1
            r2 = (r >> (block.bit_length() - 3)) & 1
            r3 = r % (block // 4)
            cq, sq = twiddle(r3 * (r1 + 2 * r2), block)
            re, im = cmul(re, im, cq, sq, inverse)

    # combine twiddles and the four-point transform across lanes
    m = bit_reverse(position, lane_bits)
    for lane in range(1, LANES):
        cq, sq = twiddle(lane * m, size)
        re[lane], im[lane] = cmul(re[lane], im[lane], cq, sq, inverse)
    scale = scale_bits[lane_bits]
    u_re = [finish(re[0] + re[2], scale), finish(re[1] + re[3], scale),
            finish(re[0] - re[2], scale), finish(re[1] - re[3], scale)]
    u_im = [finish(im[0] + im[2], scale), finish(im[1] + im[3], scale),
            finish(im[0] - im[2], scale), finish(im[1] - im[3], scale)]
    w_re, w_im = rotate(u_re[3], u_im[3], inverse)
    scale = scale_bits[lane_bits + 1]
    lane_re = [finish(u_re[0] + u_re[1], scale), finish(u_re[0] - u_re[1], scale),
               finish(u_re[2] + w_re, scale), finish(u_re[2] - w_re, scale)]
    lane_im = [finish(u_im[0] + u_im[1], scale), finish(u_im[0] - u_im[1], scale),
               finish(u_im[2] + w_im, scale), finish(u_im[2] - w_im, scale)]

    out_re = np.zeros(size, dtype=np.int64)
    out_im = np.zeros(size, dtype=np.int64)
    for lane in range(LANES):
        index = output_index(position, lane, log2_size)
        out_re[index] = lane_re[lane]
        out_im[index] = lane_im[lane]
    exponent = sum(scale_bits)
    return out_re, out_im, exponent


def output_index(beat, lane, log2_size):
    """Index of the output sample on the given lane of output beat p."""
    return bit_reverse(LANES * np.asarray(beat, dtype=np.int64) + lane, log2_size)


def sqnr_db(out_re, out_im, exponent, in_re, in_im, inverse):
    """SQNR of one transform against double precision, in dB."""
    x = np.asarray(in_re, dtype=float) + 1j * np.asarray(in_im, dtype=float)
    if inverse:
        reference = np.fft.ifft(x) * len(x)
    else:
        reference = np.fft.fft(x)
    measured = (np.asarray(out_re, dtype=float) + 1j * np.asarray(out_im, dtype=float))
    measured *= 2.0 ** exponent
    error = measured - reference
    signal = np.sum(np.abs(reference) ** 2)
    noise = np.sum(np.abs(error) ** 2)
    if noise == 0.0:
        return math.inf
    return 10.0 * math.log10(signal / noise)
