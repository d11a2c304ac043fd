#!/usr/bin/env python3
"""Checks the Gold code invariant on the C/A chips that the generator produced."""
import sys

import numpy as np

import cg_model

PRNS = 32
BEATS = 1024
SAMPLES = 4096
PERIOD = 1023


def main():
    with open(sys.argv[1]) as handle:
        beats = [int(line, 16) for line in handle if line.strip()]
    passed = failed = 0
    if len(beats) < PRNS * BEATS:
        print(f"only {len(beats)} beats written")
        print(f"cg_gold: 0 passed, {PRNS} failed")
        return 1
    for prn in range(1, PRNS + 1):
        block = beats[(prn - 1) * BEATS:prn * BEATS]
        samples = np.array([(b >> lane) & 1 for b in block for lane in range(4)])
        index = (np.arange(SAMPLES) * PERIOD) >> 12
        chips = np.zeros(PERIOD, dtype=np.int64)
        consistent = True
        for c in range(PERIOD):
            values = samples[index == c]
            chips[c] = values[0]
            consistent &= bool(np.all(values == values[0]))
        correlation = cg_model.periodic_autocorrelation(chips)
        side = set(int(v) for v in correlation[1:])
        ok = consistent and correlation[0] == PERIOD and side <= {-1, 63, -65}
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"PRN {prn}: peak {correlation[0]}, side values {sorted(side)}, "
                  f"consistent {consistent}")
    print(f"cg_gold: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
