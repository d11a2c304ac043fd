#!/usr/bin/env python3
"""Predicts the pooled jitter ratios of a target 3 satellite list from thermal noise and the
C/A cross-correlation of every other satellite.

Each other satellite leaves a line in a channel's 1 ms prompt at its Doppler offset from the
nearest multiple of 1 kHz. The line's amplitude is the code cross-correlation over one
millisecond at the two delays and Dopplers, scaled by the amplitude ratio, and the loop passes
it to the carrier phase by the closed-loop gain of a third-order loop at that offset.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gen"))
import kg_gen  # noqa: E402

SAMPLE_RATE = 40.92e6
CHIP_RATE = 1.023e6
L1 = 1575.42e6
T = 1e-3


def parse_sat(text):
    fields = dict(item.split("=") for item in text.split(","))
    return int(fields["prn"]), float(fields["cn0"]), float(fields["doppler"]), float(fields["delay"])


def code_samples(prn, delay, doppler, time):
    chips = np.array(kg_gen.ca_chips(prn), dtype=float)
    chips = 2 * chips - 1 if chips.min() >= 0 else chips
    rate = CHIP_RATE * (1 + doppler / L1)
    return chips[np.floor((time * SAMPLE_RATE - delay) * rate / SAMPLE_RATE).astype(int) % 1023]


def closed_loop_gain(offset, bandwidth):
    natural = bandwidth / 0.7845
    s = 2j * np.pi * offset
    numerator = 2.4 * natural * s**2 + 1.1 * natural**2 * s + natural**3
    return abs(numerator / (s**3 + numerator))


def thermal_deg(cn0_dbhz, bandwidth):
    cn0 = 10 ** (cn0_dbhz / 10)
    return np.degrees(np.sqrt(bandwidth / cn0 * (1 + 1 / (2 * T * cn0))))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sat", action="append", required=True, type=parse_sat)
    parser.add_argument("--bandwidth", type=float, default=15.0)
    args = parser.parse_args()

    time = np.arange(int(SAMPLE_RATE * T)) / SAMPLE_RATE
    pooled = {}
    for prn, cn0, doppler, delay in args.sat:
        own = code_samples(prn, delay, doppler, time)
        variance = 0.0
        for other_prn, other_cn0, other_doppler, other_delay in args.sat:
            if other_prn == prn:
                continue
            offset = other_doppler - doppler
            other = code_samples(other_prn, other_delay, other_doppler, time) * np.exp(2j * np.pi * offset * time)
            line = abs(np.mean(own * other)) * 10 ** ((other_cn0 - cn0) / 20)
            residue = offset - 1000 * round(offset / 1000)
            variance += (line * closed_loop_gain(abs(residue), args.bandwidth)) ** 2 / 2
        total = np.hypot(thermal_deg(cn0, args.bandwidth), np.degrees(np.sqrt(variance)))
        print("target3_xcorr: prn %2d %.0f dB-Hz: %.3f deg predicted, formula %.3f deg" % (prn, cn0, total, thermal_deg(cn0, args.bandwidth)))
        pooled.setdefault(cn0, []).append(total**2)
    for cn0 in sorted(pooled):
        ratio = np.sqrt(np.mean(pooled[cn0])) / thermal_deg(cn0, args.bandwidth)
        print("target3_xcorr: %.0f dB-Hz, %d channels: predicted ratio %.3f" % (cn0, len(pooled[cn0]), ratio))


if __name__ == "__main__":
    main()
