#!/usr/bin/env python3
"""Target 4 from the records of the unit trial run and the models' trial files.

Each trial must end its job, give the record the search model expects, and have a notch
settled within 2 ms. At least 95 in 100 trials, scaled to the trial count and rounded down,
must be detected within one sample of the true code phase. Every failure is named on a line
'NAME failed: ITEM' before the closing line.
"""

import argparse
import json
import math
import sys

SETTLE_LIMIT_MS = 2.0
PHASE_LIMIT = 1.0
STATUS_DONE = 0


def read_records(path):
    records = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "result":
                records.setdefault(parts[1], []).append([int(w, 16) for w in parts[2:18]])
    return records


def phase_error(trial, phase):
    period = trial["band_period"]
    offset = math.fmod(trial["origin"] + phase * trial["code_step"] - trial["delay"], period)
    if offset < 0:
        offset += period
    return min(offset, period - offset) / trial["code_step"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--name", default="acq_target4")
    args = parser.parse_args()
    records = read_records(args.results)
    items = []
    passed = 0
    within = 0
    elsewhere = 0
    settled = 0
    worst = -1.0
    for n in range(1, args.count + 1):
        label = "tone_%d" % n
        try:
            with open("%s/%s.json" % (args.dir, label)) as handle:
                trial = json.load(handle)
        except (OSError, ValueError) as error:
            print("FAIL trial %d: no trial file (%s)" % (n, error))
            items.append("trial %d file" % n)
            continue
        got = records.get(label, [])
        if len(got) != 1:
            print("FAIL trial %d: %d records" % (n, len(got)))
            items.append("trial %d record" % n)
            continue
        words = got[0]
        status = (words[0] >> 16) & 7
        detected = (words[0] >> 19) & 1
        phase = words[2] & 0xFFFF
        error = phase_error(trial, phase)
        truth = math.fmod(trial["delay"] - trial["origin"] + 4 * trial["band_period"],
                          trial["band_period"]) / trial["code_step"]
        mask = trial["mask"]
        differ = [w for w in range(16) if (mask >> w) & 1 and words[w] != trial["expected"][w]]
        settle = trial["settle_ms"]
        worst = max(worst, settle)
        print("target4: trial %d, detected %d, code phase %d, truth %.1f, error %.1f, settle %.3f ms, "
              "cycles %d, words against the model %s, REQ_SCALE %d, SCALE0 %d, %d parts clipped"
              % (n, detected, phase, truth, error, settle, words[9],
                 "equal" if not differ else "differ in " + " ".join(str(w) for w in differ),
                 trial["req_scale"], trial["scale"], trial["clip_count"]))
        good = True
        if status != STATUS_DONE:
            print("FAIL trial %d: status %d" % (n, status))
            items.append("trial %d status" % n)
            good = False
        for w in differ:
            print("FAIL trial %d: word %d 0x%08x, model 0x%08x" % (n, w, words[w], trial["expected"][w]))
        if differ:
            items.append("trial %d record against the model" % n)
            good = False
        if 0 <= settle <= SETTLE_LIMIT_MS:
            settled += 1
        else:
            items.append("trial %d settle" % n)
            good = False
        if detected and error <= PHASE_LIMIT:
            within += 1
        elif detected:
            elsewhere += 1
        passed += good
    allowed = 5 * args.count // 100
    detection_ok = args.count - within <= allowed
    print("%s detection: %d trials, %d detected within one sample of the true code phase, %d detections "
          "elsewhere; target at least 95 in 100 (%d misses allowed): %s"
          % (args.name, args.count, within, elsewhere, allowed, "pass" if detection_ok else "FAIL"))
    print("%s settle: %d of %d trials had a notch settled within 2 ms (worst %.3f ms, -1 for never)"
          % (args.name, settled, args.count, worst))
    if detection_ok:
        passed += 1
    else:
        items.append("detection %d of %d" % (within, args.count))
    for item in items:
        print("%s failed: %s" % (args.name, item))
    print("%s: %d passed, %d failed" % (args.name, passed, len(items)))
    return 1 if items else 0


if __name__ == "__main__":
    sys.exit(main())
