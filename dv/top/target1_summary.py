#!/usr/bin/env python3
"""Counts the trials of targets 1 and 2 and prints one closing line per figure.

Each log holds the result line of one trial run by the top-level test target1 and the exit
status of the run. A log without its result line, closing line or exit status counts as a
failed trial. So does a trial that exits with anything but 0, or 1 with exactly the
statistic's own checks failed, because a time-out, a crash or an assertion is never a miss.
The pass rules of target 1 scale the requirement to the trial count, rounded down: at most 2
misses and 1 false alarm per 100 trials. Target 2 takes the fine Doppler of every signal
trial against the truth: a detected trial without a fine Doppler, a fine Doppler without a
detection or a missing fine Doppler field fails it, and the RMS error over the detected
signal trials must be at most 25 Hz.
"""

import argparse
import math
import re
import sys

RESULT = re.compile(r"^target1: (signal|noise), detected (\d), code phase (\d+), truth (\S+), error (\S+), "
                    r"coarse Doppler (\S+) Hz, CFAR (\d), dwell (\d), (\d+) cycles, other failures (\d+)"
                    r"(?:, fine Doppler valid (\d), flip (\d), fine Doppler (\S+) Hz, truth Doppler (\S+) Hz"
                    r"(?:, model fine Doppler \S+ Hz)?)?$",
                    re.MULTILINE)
CLOSING = re.compile(r"^target1: (\d+) passed, (\d+) failed$", re.MULTILINE)
EXIT = re.compile(r"^exit (\d+)$", re.MULTILINE)
CYCLE_LIMIT = 800000
RMS_LIMIT_HZ = 25.0


def read_trial(path):
    try:
        text = open(path, errors="replace").read()
    except OSError:
        return None, "no log"
    result = RESULT.findall(text)
    closing = CLOSING.findall(text)
    status = EXIT.findall(text)
    if len(result) != 1 or not closing or not status:
        return None, "no result line, closing line or exit status"
    kind, detected, phase, _truth, error, _doppler, _cfar, _dwell, cycles, other = result[0][:10]
    fine_valid, flip, fine, truth_doppler = result[0][10:]
    trial = {"kind": kind, "detected": detected == "1", "phase": int(phase), "error": float(error),
             "cycles": int(cycles), "other": int(other), "exit": int(status[-1]),
             "failed": int(closing[-1][1]), "fine": None}
    if fine_valid:
        trial["fine"] = {"valid": fine_valid == "1", "flip": flip == "1", "hz": float(fine),
                         "truth": float(truth_doppler)}
    return trial, ""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--name", default="target1")
    parser.add_argument("--targets", default="1", help="the targets to judge, 1, 2 or 1,2")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()

    signal, noise, broken = [], [], []
    for path in args.logs:
        trial, reason = read_trial(path)
        if trial is None:
            broken.append((path, reason))
        elif trial["kind"] == "signal":
            signal.append(trial)
        else:
            noise.append(trial)
    for path, reason in broken:
        print("%s: %s: %s" % (args.name, path, reason))

    targets = set(args.targets.split(","))
    ok = bool(not broken and signal and noise)
    if "1" not in targets:
        if "2" in targets:
            ok = fine_doppler(args.name, signal, noise) and ok
        return 0 if ok else 1
    detected = [t for t in signal if t["detected"]]
    misses_allowed = 2 * len(signal) // 100
    worst_error = max((t["error"] for t in detected), default=float("nan"))
    within = sum(1 for t in detected if t["error"] <= 1.0)
    worst_signal = max((t["cycles"] for t in signal), default=0)
    signal_ok = (len(signal) - len(detected) <= misses_allowed and within == len(detected)
                 and worst_signal < CYCLE_LIMIT)
    print("%s detection: %d trials, %d detected, %d within one sample (worst error %.1f samples), worst %d cycles; "
          "target at least 98 in 100 (%d misses allowed), within one sample, under 800,000 cycles: %s"
          % (args.name, len(signal), len(detected), within, worst_error, worst_signal, misses_allowed,
             "pass" if signal_ok else "FAIL"))

    alarms = sum(1 for t in noise if t["detected"])
    alarms_allowed = len(noise) // 100
    worst_noise = max((t["cycles"] for t in noise), default=0)
    noise_ok = alarms <= alarms_allowed and worst_noise < CYCLE_LIMIT
    print("%s false alarms: %d noise-only trials, %d false alarms, worst %d cycles; target at most 1 in 100 "
          "(%d allowed), under 800,000 cycles: %s"
          % (args.name, len(noise), alarms, worst_noise, alarms_allowed, "pass" if noise_ok else "FAIL"))

    other = [t for t in signal + noise if t["other"] or not _exit_explained(t)]
    other_ok = not other
    print("%s other checks: %d of %d trials failed a check other than the statistic (model, assertions, bench): %s"
          % (args.name, len(other), len(signal) + len(noise), "pass" if other_ok else "FAIL"))

    if "1" in targets:
        ok = ok and signal_ok and noise_ok and other_ok
    if "2" in targets:
        ok = fine_doppler(args.name, signal, noise) and ok
    return 0 if ok else 1


def fine_doppler(name, signal, noise):
    """Prints the target 2 line and returns whether it passed."""
    no_field = [t for t in signal + noise if t["fine"] is None]
    detected = [t for t in signal if t["detected"] and t["fine"] is not None]
    missing = [t for t in detected if not t["fine"]["valid"]]
    spurious = [t for t in signal + noise if t["fine"] is not None and t["fine"]["valid"] and not t["detected"]]
    errors = [t["fine"]["hz"] - t["fine"]["truth"] for t in detected if t["fine"]["valid"]]
    flips = sum(1 for t in detected if t["fine"]["valid"] and t["fine"]["flip"])
    rms = math.sqrt(sum(e * e for e in errors) / len(errors)) if errors else float("nan")
    worst = max((abs(e) for e in errors), default=float("nan"))
    ok = bool(errors) and not no_field and not missing and not spurious and rms <= RMS_LIMIT_HZ
    print("%s fine Doppler: %d detected signal trials, %d with a fine Doppler, %d without, %d without a detection "
          "but with one, %d logs without the field, %d flagged a data-bit flip; RMS error %.2f Hz (worst %.2f Hz); "
          "target at most %.0f Hz RMS over every detected trial: %s"
          % (name, len(detected), len(errors), len(missing), len(spurious), len(no_field), flips, rms, worst,
             RMS_LIMIT_HZ, "pass" if ok else "FAIL"))
    return ok


def _exit_explained(trial):
    """A clean trial exits 0 and one that failed only the statistic's own checks exits 1."""
    own = trial["cycles"] >= CYCLE_LIMIT
    if trial["kind"] == "signal":
        own += (not trial["detected"]) + (trial["error"] > 1.0)
    else:
        own += trial["detected"]
    if trial["exit"] == 0:
        return trial["failed"] == 0
    return trial["exit"] == 1 and trial["failed"] == own > 0


if __name__ == "__main__":
    sys.exit(main())
