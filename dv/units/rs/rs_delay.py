#!/usr/bin/env python3
"""Checks the origin mapping of the model: a tone through the mixer, prefilter and
interpolator must keep its phase at band position origin + j x step, at every rate and
at several frequencies, so no group delay is left in the mapping."""
import sys

import numpy as np

import rs_model

STEP = {0: 10230 / 1024, 1: 10230 / 4096}
# a delay error d gives a phase error of 360 f d degrees; 0.5 degree at f = 0.03 is 0.05 sample
LIMIT_DEGREES = 0.5


def residual_phase(rate, tone):
    needed = rs_model.band_samples_needed(rate)
    n = np.arange(needed)
    i = np.rint(100 * np.cos(2 * np.pi * tone * n)).astype(np.int64)
    q = np.rint(100 * np.sin(2 * np.pi * tone * n)).astype(np.int64)
    mi, mq = rs_model.mix(i, q, 0)
    xi, _ = rs_model.prefilter(mi, np.zeros(needed, dtype=np.int64), rate)
    xq, _ = rs_model.prefilter(mq, np.zeros(needed, dtype=np.int64), rate)
    y = rs_model.interpolated_values(xi, rate) + 1j * rs_model.interpolated_values(xq, rate)
    origin = rs_model.origin(0, rate) / 65536.0
    position = origin + np.arange(len(y)) * STEP[rate]
    # the table rotates a zero phase by half an entry, 360 / 512 degrees
    expected = 2 * np.pi * (tone * position - 0.5 / 256)
    return np.degrees(np.angle(np.mean(y * np.exp(-1j * expected))))


def main():
    passed = failed = 0
    for rate in (0, 1):
        for tone in (0.005, 0.015, 0.03):
            error = residual_phase(rate, tone)
            if abs(error) <= LIMIT_DEGREES:
                passed += 1
            else:
                failed += 1
            print(f"rate {rate} tone {tone}: phase error {error:.4f} degrees")
    print(f"rs_delay: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
