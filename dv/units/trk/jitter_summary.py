#!/usr/bin/env python3
"""Target 3 over many seeds: reads the logs of the jitter runs and checks every seed.

jitter_summary.py NAME SEEDS LOG... prints, for each C/N0 level, the ratio of the measured
jitter to the thermal-noise formula on every seed and pooled over all seeds, and closes with
'NAME: N passed, M failed'. Every seed must have its 2 s measurement within 25% of the
formula at every level; the pooled figure is reported beside it. A missing log, a run
without its passing closing line or a level without its figures counts as a failure.
"""

import math
import re
import sys

LEVELS = (35, 40, 45)
LIMIT = 0.25
SUMS = re.compile(r"^jitter sums (\d+) (\S+) (\d+) (\S+)$")
CLOSING = re.compile(r"^tb_trk: (\d+) passed, (\d+) failed$")
SEED = re.compile(r"seed(\d+)")


def seed_of(path):
    match = SEED.search(path)
    return "seed %s" % match.group(1) if match else path


def main():
    if len(sys.argv) < 4:
        raise SystemExit("usage: jitter_summary.py NAME SEEDS LOG...")
    name = sys.argv[1]
    seeds = int(sys.argv[2])
    logs = sys.argv[3:]
    passed = 0
    items = []
    pooled = {level: [0.0, 0, 0.0] for level in LEVELS}
    ratios = {level: [] for level in LEVELS}
    if len(logs) != seeds:
        print(f"FAIL {len(logs)} logs for {seeds} seeds")
        items.append(f"{len(logs)} logs for {seeds} seeds")
    for path in logs:
        try:
            with open(path) as handle:
                lines = [line.strip() for line in handle]
        except OSError as error:
            print(f"FAIL {path}: {error}")
            items.append(f"{seed_of(path)} log")
            continue
        closing = [CLOSING.match(line) for line in lines if CLOSING.match(line)]
        if len(closing) != 1 or int(closing[0].group(2)) != 0 or "exit 0" not in lines:
            print(f"FAIL {path}: no passing closing line, or the simulator failed")
            items.append(f"{seed_of(path)} run")
        found = {}
        for line in lines:
            match = SUMS.match(line)
            if match:
                found[int(match.group(1))] = (float(match.group(2)), int(match.group(3)),
                                              float(match.group(4)))
        for level in LEVELS:
            if level not in found or found[level][1] == 0:
                print(f"FAIL {path}: no jitter figures at {level} dB-Hz")
                items.append(f"{seed_of(path)} figures at {level} dB-Hz")
                continue
            sum_sq, count, formula = found[level]
            ratio = 360.0 * math.sqrt(sum_sq / count) / formula
            ratios[level].append(ratio)
            pooled[level][0] += sum_sq
            pooled[level][1] += count
            pooled[level][2] = formula
            if abs(ratio - 1.0) <= LIMIT:
                passed += 1
            else:
                items.append(f"{seed_of(path)} at {level} dB-Hz")
                print(f"FAIL {path}: jitter at {level} dB-Hz is {ratio:.3f} of the formula")
    for level in LEVELS:
        sum_sq, count, formula = pooled[level]
        if count == 0:
            continue
        values = ratios[level]
        inside = sum(1 for value in values if abs(value - 1.0) <= LIMIT)
        pooled_ratio = 360.0 * math.sqrt(sum_sq / count) / formula
        print(f"jitter {level} dB-Hz over {len(values)} seeds: ratio to the formula "
              f"{min(values):.3f} to {max(values):.3f}, pooled {pooled_ratio:.3f} "
              f"({360.0 * math.sqrt(sum_sq / count):.3f} deg against {formula:.3f} deg), "
              f"{inside} of {len(values)} seeds within 25%")
    for item in items:
        print(f"{name} failed: {item}")
    print(f"{name}: {passed} passed, {len(items)} failed")
    sys.exit(0 if not items else 1)


if __name__ == "__main__":
    main()
