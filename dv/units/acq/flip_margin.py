#!/usr/bin/env python3
"""Flip test margins of the target 1 trials: each detected signal trial's chirp window is
rebuilt from its snapshot with the code wiped at the job's delay and one sample either side,
and the model's flip test is applied. The flag at the job's delay must equal the record's."""

import argparse
import sys

import numpy as np

import acq_model
import chirp_model as model

N = 4096
BINS = 77
SPACING = 263
PRN = 1


def levels_of(path):
    words = [int(line, 16) for line in open(path) if line.strip()]
    raw = np.array([(w >> (8 * s)) & 0xFF for w in words for s in range(16)], dtype=np.int64)
    ci = ((raw & 0xF) ^ 8) - 8
    cq = (((raw >> 4) & 0xF) ^ 8) - 8
    return (2 * ci + 1) + 1j * (2 * cq + 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()
    paths = {}
    with open(args.dir + "/trials.txt") as listing:
        for line in listing:
            path, kind, index = line.split()
            paths["%s_%d" % (kind, int(index))] = path
    records = []
    with open(args.results) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "result" and parts[1].startswith("signal"):
                records.append((parts[1], [int(w, 16) for w in parts[2:18]]))
    d0, step = acq_model.increments(BINS, SPACING, 0)
    chips = acq_model.code_samples(PRN, N)
    failed = 0
    flagged = {-1: [], 0: [], 1: []}
    worst = (-np.inf, None, None, None, None)
    windows = 0
    for label, words in records:
        if not (words[0] >> 21) & 1:
            continue
        if label not in paths:
            print("FAIL %s: no snapshot" % label)
            failed += 1
            continue
        levels = levels_of(paths[label])
        increment = (d0 + ((words[1] >> 24) & 0xFF) * step) & 0xFFFFFFFF
        dwell_ran = (words[14] >> 17) & 1
        delay = (words[14] if dwell_ran else words[2]) & 0xFFFF
        for offset in (-1, 0, 1):
            shifted = (delay + offset) % N
            re, im, k, n = model.window(levels, 0, increment, shifted)
            sign = 1 - 2 * chips[(k - shifted) % n]
            segments = model.segments((re * sign) + 1j * (im * sign), 0, shifted)
            boundary, test, _, noise, along = model.flip_sums(*segments)
            windows += 1
            if boundary:
                flagged[offset].append(label)
            # the lowest step in units of the flag threshold and the sum along with it turned
            # back in units of the signal condition: the flag needs both above 1
            lowest = int(test.min())
            ratio = -2 * len(test) * lowest / noise if noise else -np.inf
            signal = 2 * (along - 2 * lowest) / (3 * noise) if noise else -np.inf
            if min(ratio, signal) > worst[0]:
                worst = (min(ratio, signal), label, offset, ratio, signal)
            if offset == 0 and (boundary != 0) != bool((words[0] >> 22) & 1):
                print("FAIL %s: record flip flag %d, model boundary %d"
                      % (label, (words[0] >> 22) & 1, boundary))
                failed += 1
    for offset in (-1, 0, 1):
        print("delay %+d: %d of %d windows flagged %s" % (offset, len(flagged[offset]),
                                                          windows // 3, flagged[offset]))
    print("closest window: %s at delay %+d, lowest step at %.2f of the flag threshold and sum "
          "along at %.2f of the signal condition" % worst[1:])
    print("acq_flip_margin: %d failed" % failed)
    return 1 if failed or windows == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
