#!/usr/bin/env python3
"""Flip test of the model on chirp windows of the target 1 signal at a given C/N0: windows
without a flip with the code wiped at the true delay and one sample either side, windows
with a data-bit flip at a code period boundary, and windows of noise alone. The snapshots
use seeds of their own, apart from those of the target 1 trials."""

import argparse
import math
import sys

import numpy as np

import acq_model
import chirp_model as model

N = 4096
FS = 4.096e6
PHASE = 1000
DOPPLER = 3200.0
BINS = 77
SPACING = 263


def snapshot(seed, cn0, flip_at=None, signal=True):
    """The levels of a snapshot as acq_model.generate writes them."""
    rng = np.random.default_rng(seed)
    k = np.arange(16 * N)
    x = rng.standard_normal(16 * N) + 1j * rng.standard_normal(16 * N)
    if signal:
        amp = math.sqrt(2 * 10 ** (cn0 / 10) / FS)
        code = 1 - 2 * acq_model.code_samples(1, N)[(k - PHASE) % N]
        if flip_at is not None:
            code = code * np.where(k >= flip_at, -1, 1)
        x = x + amp * code * np.exp(2j * np.pi * DOPPLER * k / FS + 1j * (seed % 628) / 100.0)
    ci = np.clip(np.floor(x.real / 0.5), -8, 7).astype(np.int64)
    cq = np.clip(np.floor(x.imag / 0.5), -8, 7).astype(np.int64)
    return (2 * ci + 1) + 1j * (2 * cq + 1)


def flagged(levels, increment, delay, chips):
    re, im, k, n = model.window(levels, 0, increment, delay)
    sign = 1 - 2 * chips[(k - delay) % n]
    y_re, y_im = model.decimate((re * sign) + 1j * (im * sign), 0)
    boundary, _ = model.flip_test(y_re, y_im)
    return boundary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cn0", type=float, default=40.0)
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--first", type=int, default=10000)
    args = parser.parse_args()
    d0, step = acq_model.increments(BINS, SPACING, 0)
    # the coarse bin nearest the signal, at (2b - M + 1) S / 2 Hz
    nearest = int(round((DOPPLER / (SPACING / 2) + BINS - 1) / 2))
    increment = (d0 + nearest * step) & 0xFFFFFFFF
    chips = acq_model.code_samples(1, N)
    plain = {-1: 0, 0: 0, 1: 0}
    flips = 0
    noise = 0
    for seed in range(args.first, args.first + args.count):
        levels = snapshot(seed, args.cn0)
        for offset in plain:
            plain[offset] += flagged(levels, increment, PHASE + offset, chips) != 0
        # a flip at the code period that starts 1,000 samples into window millisecond
        # 1 + seed mod 9
        period = 7 + seed % 9
        levels = snapshot(seed, args.cn0, flip_at=period * N + PHASE)
        flips += flagged(levels, increment, PHASE, chips) != 0
        noise += flagged(snapshot(seed, args.cn0, signal=False), increment, PHASE, chips) != 0
    print("%.1f dB-Hz, %d windows of each kind" % (args.cn0, args.count))
    for offset in plain:
        print("  no flip, delay %+d: %d flagged" % (offset, plain[offset]))
    print("  flip at a code period boundary, true delay: %d flagged" % flips)
    print("  noise alone: %d flagged" % noise)
    return 0


if __name__ == "__main__":
    sys.exit(main())
