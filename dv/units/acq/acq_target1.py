#!/usr/bin/env python3
"""Target 1 and target 2 figures from the records of the trial run."""

import argparse
import math
import sys

N = 4096
TRUE_PHASE = 1000
TRUE_DOPPLER = 3200.0
CYCLE_LIMIT = 800000
RMS_LIMIT_HZ = 25.0


def read_records(path):
    records = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "result":
                records.append((parts[1], [int(w, 16) for w in parts[2:18]]))
    return records


def levels(args):
    """Signal-only trials at the given levels: each detected within one sample."""
    cn0 = [float(v) for v in args.cn0.split(",")]
    records = read_records(args.results)
    failed = 0
    if len(records) != len(cn0):
        print("FAIL %d records, %d expected" % (len(records), len(cn0)))
        failed += 1
    for level, (label, words) in zip(cn0, records):
        detected = (words[0] >> 19) & 1
        phase = words[2] & 0xFFFF
        distance = min((phase - TRUE_PHASE) % N, (TRUE_PHASE - phase) % N)
        floor = words[7]
        print("target 1 at %.0f dB-Hz (%s): detected %d, code phase %d, bin %d, peak over the "
              "floor of its bin %.1f" % (level, label, detected, phase, words[1] >> 24,
                                         words[5] / floor if floor else math.inf))
        if not detected or distance > 1:
            print("FAIL %.0f dB-Hz: detected %d at code phase %d" % (level, detected, phase))
            failed += 1
    print("acq_levels: %d passed, %d failed" % (len(cn0) + 1 - failed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--cn0", help="the levels of signal-only trials, each to be detected")
    args = parser.parse_args()
    if args.cn0:
        return levels(args)
    signal = []
    noise = []
    with open(args.results) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] != "result":
                continue
            words = [int(w, 16) for w in parts[2:18]]
            (signal if parts[1].startswith("signal") else noise).append(words)
    passed = 0
    failed = 0

    def check(condition, what):
        nonlocal passed, failed
        if condition:
            passed += 1
        else:
            failed += 1
            print("FAIL", what)

    detections = 0
    within = 0
    cycles = []
    errors = []
    flips = 0
    for words in signal:
        detected = (words[0] >> 19) & 1
        phase = words[2] & 0xFFFF
        distance = min((phase - TRUE_PHASE) % N, (TRUE_PHASE - phase) % N)
        if detected:
            detections += 1
            within += distance <= 1
            check((words[0] >> 21) & 1, "fine Doppler valid on a detected trial")
            fine = words[4] - (1 << 32) if words[4] & (1 << 31) else words[4]
            errors.append(fine / 256.0 - TRUE_DOPPLER)
            flips += (words[0] >> 22) & 1
        cycles.append(words[9])
    false_alarms = sum((w[0] >> 19) & 1 for w in noise)
    cycles += [w[9] for w in noise]
    trials = len(signal)
    print("target 1: %d signal trials, %d detected, %d of them within one sample; "
          "%d noise trials, %d false alarms; cycles per job %d to %d"
          % (trials, detections, within, len(noise), false_alarms, min(cycles), max(cycles)))
    check(trials == args.count and len(noise) == args.count,
          "%d signal and %d noise records, %d each expected" % (trials, len(noise), args.count))
    check(detections >= math.ceil(0.98 * trials), "detection in at least 98%% (%d of %d)"
          % (detections, trials))
    check(within == detections, "code phase within one sample (%d of %d)" % (within, detections))
    check(false_alarms <= math.floor(0.01 * len(noise)), "at most 1%% false alarms (%d of %d)"
          % (false_alarms, len(noise)))
    for value in cycles:
        check(value < CYCLE_LIMIT, "job of %d cycles under %d" % (value, CYCLE_LIMIT))
    rms = math.sqrt(sum(e * e for e in errors) / len(errors)) if errors else math.inf
    print("target 2: fine Doppler RMS error %.2f Hz over %d detected trials, largest %.2f Hz; "
          "%d of them flagged a data-bit flip" % (rms, len(errors),
                                                  max((abs(e) for e in errors), default=0.0),
                                                  flips))
    check(rms <= RMS_LIMIT_HZ, "fine Doppler RMS error %.2f Hz, at most %.0f Hz"
          % (rms, RMS_LIMIT_HZ))
    print("acq_target1: %d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
