#!/usr/bin/env python3
"""Writes the band streams, parameters and expected snapshots of the resampler unit test."""
import argparse
import os

import numpy as np

import rs_model

# the capture cases; start is the band sample index of the first sample taken
CASE_B = {"band": 0, "rate": 1, "freq": 0x0A3D70A4, "scale": 0x0600, "start": 12000, "tag": 0x5B}
CASE_A = {"band": 1, "rate": 0, "freq": 0xF5C28F5C, "scale": 0x0180, "tag": 0xA7}


def band_stream(rng, length, tone_cycles, flag_runs):
    n = np.arange(length)
    phase = 2 * np.pi * tone_cycles * n
    i = rng.normal(0, 32, length) + 40 * np.cos(phase)
    q = rng.normal(0, 32, length) + 40 * np.sin(phase)
    i = np.clip(np.rint(i), -128, 127).astype(np.int64)
    q = np.clip(np.rint(q), -128, 127).astype(np.int64)
    flags = np.zeros(length, dtype=np.int64)
    for first, count, bit in flag_runs:
        flags[first:first + count] |= 1 << bit
        if bit == 0:
            i[first:first + count] = 0
            q[first:first + count] = 0
    return i, q, flags


def write_stream(path, i, q, flags):
    with open(path, "w") as handle:
        for a, b, f in zip(i, q, flags):
            handle.write(f"{(int(f) << 16) | ((int(b) & 255) << 8) | (int(a) & 255):05x}\n")


def write_words(path, words):
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"{word:032x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--one-band", action="store_true")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    case_b = dict(CASE_B)
    case_a = dict(CASE_A)
    if args.one_band:
        # the small build: both captures at rate 0 on band 0, one after the other
        case_b["rate"] = 0
        case_a["band"] = 0
    case_a["start"] = 100 + case_b["start"] + rs_model.band_samples_needed(case_b["rate"]) + 2000
    # the band of case a counts so that its first sample is 2^32 - 5 and its origin carries
    count_base = [0x1234_5678_9A00, 0]
    count_base[case_a["band"]] = (1 << 32) - 5 - case_a["start"]

    need_b = case_b["start"] + rs_model.band_samples_needed(case_b["rate"]) + 64
    need_a = case_a["start"] + rs_model.band_samples_needed(0) + 64
    s_b = case_b["start"]
    s_a = case_a["start"]
    runs_b = [(s_b + 30000, 40, 0), (s_b + 90000, 500, 2), (s_b + 150000, 3, 1)]
    runs_a = [(s_a + 120000, 25, 0), (s_a + 400000, 700, 3), (s_a + 500000, 9, 1),
              (s_a + 610000, 2000, 2)]
    if args.one_band:
        streams = [band_stream(rng, need_a, 0.0123, runs_b + runs_a),
                   band_stream(rng, 64, -0.0377, [])]
    else:
        streams = [band_stream(rng, need_b, 0.0123, runs_b),
                   band_stream(rng, need_a, -0.0377, runs_a)]
    for band, (i, q, flags) in enumerate(streams):
        write_stream(os.path.join(args.out, f"band{band}.hex"), i, q, flags)

    params = []
    for name, case in (("b", case_b), ("a", case_a)):
        i, q, flags = streams[case["band"]]
        start = case["start"]
        words, ms_flags, clipped = rs_model.capture(i[start:], q[start:], flags[start:],
                                                   case["rate"], case["freq"], case["scale"])
        write_words(os.path.join(args.out, f"exp_{name}.hex"), words)
        origin = rs_model.origin(count_base[case["band"]] + start, case["rate"])
        params += [case["band"], case["rate"], case["freq"], case["scale"], start, case["tag"],
                   origin, ms_flags, clipped]
    params += [len(streams[0][0]), len(streams[1][0]), count_base[0], count_base[1]]
    with open(os.path.join(args.out, "params.hex"), "w") as handle:
        for value in params:
            handle.write(f"{value & ((1 << 64) - 1):016x}\n")


if __name__ == "__main__":
    main()
