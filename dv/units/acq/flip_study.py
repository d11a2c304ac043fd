#!/usr/bin/env python3
"""Flip test of the model on chirp windows of the target 1 signal at a given C/N0, each with
a code phase drawn at random: windows without a flip with the code wiped at the true delay
and one sample either side, windows whose data bit flips at a code period boundary, the
boundaries taken in turn, and windows of noise alone. The snapshots use seeds of their own,
apart from those of the target 1 trials. Fails when more than 1 in 100 windows without a
flip at the true delay is flagged, or fewer than 95 in 100 flips are found at their boundary
and corrected."""

import argparse
import math
import sys

import numpy as np

import acq_model
import chirp_model as model

N = 4096
MS = 10
FIRST_MS = 6
FS = 4.096e6
DOPPLER = 3200.0
BINS = 77
SPACING = 263
FALSE_LIMIT = 0.01
FOUND_LIMIT = 0.95


def snapshot(seed, cn0, phase, flip_at=None, signal=True):
    """The levels of a snapshot as acq_model.generate writes them."""
    rng = np.random.default_rng(seed)
    k = np.arange(16 * N)
    x = rng.standard_normal(16 * N) + 1j * rng.standard_normal(16 * N)
    if signal:
        amp = math.sqrt(2 * 10 ** (cn0 / 10) / FS)
        code = 1 - 2 * acq_model.code_samples(1, N)[(k - phase) % N]
        if flip_at is not None:
            code = code * np.where(k >= flip_at, -1, 1)
        x = x + amp * code * np.exp(2j * np.pi * DOPPLER * k / FS + 1j * (seed % 628) / 100.0)
    ci = np.clip(np.floor(x.real / 0.5), -8, 7).astype(np.int64)
    cq = np.clip(np.floor(x.imag / 0.5), -8, 7).astype(np.int64)
    return (2 * ci + 1) + 1j * (2 * cq + 1)


def wiped(levels, increment, delay, chips):
    re, im, k, n = model.window(levels, 0, increment, delay)
    sign = 1 - 2 * chips[(k - delay) % n]
    return (re * sign) + 1j * (im * sign)


def flip_of(x, delay):
    boundary, _ = model.flip_test(*model.segments(x, 0, delay % N))
    return boundary


def corrected_right(x, delay, boundary):
    """The model's corrected window against the window negated from the boundary on."""
    y_re, y_im = model.decimate(x, 0)
    v_re, v_im = model.alternates(x, 0, delay)
    f_re, f_im = model.corrected(y_re, y_im, v_re, v_im, 0, delay, boundary)
    edge = int(model.period_edges(0, delay)[boundary - 1])
    want_re, want_im = model.decimate(x * np.where(np.arange(len(x)) >= edge, -1, 1), 0)
    return np.array_equal(f_re, want_re) and np.array_equal(f_im, want_im)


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
    noise = 0
    found = np.zeros(MS + 1, dtype=np.int64)
    tried = np.zeros(MS + 1, dtype=np.int64)
    missed = []
    for seed in range(args.first, args.first + args.count):
        rng = np.random.default_rng(seed + 500000)
        phase = int(rng.integers(0, N))
        levels = snapshot(seed, args.cn0, phase)
        for offset in plain:
            delay = (phase + offset) % N
            plain[offset] += flip_of(wiped(levels, increment, delay, chips), delay) != 0
        # boundary 1 lies at the window's first sample when the phase is 0, where no flip can
        # fall, so boundary 2 is taken then
        boundary = 1 + (seed - args.first) % MS
        if phase == 0 and boundary == 1:
            boundary = 2
        at = FIRST_MS * N + phase + (boundary - 1) * N
        x = wiped(snapshot(seed, args.cn0, phase, flip_at=at), increment, phase, chips)
        got = flip_of(x, phase)
        tried[boundary] += 1
        if got == boundary and corrected_right(x, phase, boundary):
            found[boundary] += 1
        else:
            short = phase if boundary == 1 else (N - phase if boundary == MS else N)
            missed.append((boundary, phase, short, got))
        noise_levels = snapshot(seed, args.cn0, phase, signal=False)
        noise += flip_of(wiped(noise_levels, increment, phase, chips), phase) != 0
    count = args.count
    print("%.1f dB-Hz, %d windows of each kind, code phase at random" % (args.cn0, count))
    for offset in plain:
        print("  no flip, delay %+d: %d flagged" % (offset, plain[offset]))
    print("  flip at a code period boundary: %d found and corrected" % found.sum())
    for boundary in range(1, MS + 1):
        print("    boundary %2d: %d of %d" % (boundary, found[boundary], tried[boundary]))
    for boundary, phase, short, got in missed:
        print("    missed: boundary %d, code phase %d, shorter side %d samples, flagged %d"
              % (boundary, phase, short, got))
    print("  noise alone: %d flagged" % noise)
    failed = 0
    if plain[0] > FALSE_LIMIT * count:
        print("FAIL %d of %d windows without a flip flagged, at most %d allowed"
              % (plain[0], count, int(FALSE_LIMIT * count)))
        failed += 1
    if found.sum() < FOUND_LIMIT * count:
        print("FAIL %d of %d flips found and corrected, at least %d needed"
              % (found.sum(), count, math.ceil(FOUND_LIMIT * count)))
        failed += 1
    print("acq_flip_study: %d passed, %d failed" % (2 - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
