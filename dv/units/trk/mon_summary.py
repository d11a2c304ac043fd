#!/usr/bin/env python3
"""Counts the shape monitor's detection and false-flag trials over their logs."""
import argparse
import re
import sys

PASSED = re.compile(r"^tb_trk_mon: (\d+) passed, (\d+) failed$")
DETECT = re.compile(r"^detection trial (\d+): (DISTORT at|no DISTORT up to) a separation of ([0-9.]+) chip$")
FALSE_LINE = re.compile(r"^false flags at ([0-9]+) dB-Hz( with fades)?: (\d+) of (\d+) trials of (\d+) s$")


def read_log(path, min_passed, problems):
    try:
        lines = open(path).read().splitlines()
    except OSError as err:
        problems.append(f"{path}: {err}")
        return []
    ok = [m for m in (PASSED.match(l) for l in lines) if m]
    for m in ok:
        print(m.group(0))
    if not ok:
        problems.append(f"{path}: no closing line")
    else:
        passed, failed = int(ok[-1].group(1)), int(ok[-1].group(2))
        if failed:
            problems.append(f"{path}: {failed} checks failed")
        if passed == 0:
            problems.append(f"{path}: no check passed")
        elif passed < min_passed:
            problems.append(f"{path}: {passed} checks passed, at least {min_passed} required")
    if "exit 0" not in lines:
        problems.append(f"{path}: the simulator did not exit with 0")
    for line in lines:
        if line.startswith("FAIL") or line.startswith("ERROR"):
            print(f"{path}: {line}")
            problems.append(f"{path}: {line}")
    return lines


def level_name(level):
    """35 or 40f (40 dB-Hz with fades), as on the command line."""
    return level[:-1] + " dB-Hz with fades" if level.endswith("f") else level + " dB-Hz"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--detect", type=int, help="trials that must be flagged before 0.5 chip")
    parser.add_argument("--trials", type=int, help="detection trials expected in the logs")
    parser.add_argument("--false-level", action="append", dest="false_levels",
                        help="a clean trial line expected in the logs, 35 for 35 dB-Hz or 40f for 40 dB-Hz with fades")
    parser.add_argument("--false-trials", type=int, help="trials of every clean trial line")
    parser.add_argument("--false-seconds", type=int, help="length in seconds of every clean trial")
    parser.add_argument("--directed", help="log of the directed cases")
    parser.add_argument("--directed-min", type=int, default=1, help="checks the directed log must pass")
    parser.add_argument("--min", type=int, default=1, dest="min_passed", help="checks each other log must pass")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()
    if args.false_levels and (args.false_trials is None or args.false_seconds is None):
        parser.error("--false-level needs --false-trials and --false-seconds")
    problems = []
    if args.directed:
        read_log(args.directed, max(args.directed_min, 1), problems)
    seps = {}
    false_lines = []
    for path in args.logs:
        for line in read_log(path, max(args.min_passed, 1), problems):
            m = DETECT.match(line)
            if m:
                seps[int(m.group(1))] = float(m.group(3)) if m.group(2) == "DISTORT at" else None
            m = FALSE_LINE.match(line)
            if m:
                print(line)
                level = m.group(1) + ("f" if m.group(2) else "")
                false_lines.append((level, int(m.group(3)), int(m.group(4)), int(m.group(5))))
    if args.detect is not None:
        if len(seps) != args.trials:
            problems.append(f"{len(seps)} detection trials in the logs, {args.trials} expected")
        flagged = [s for s in seps.values() if s is not None and s < 0.5]
        found = [s for s in seps.values() if s is not None]
        span = f", separations {min(found):.3f} to {max(found):.3f} chip" if found else ""
        print(f"detection at 45 dB-Hz: {len(flagged)} of {len(seps)} trials flagged before 0.5 chip{span}")
        if len(flagged) < args.detect:
            problems.append(f"detection in {len(flagged)} trials, at least {args.detect} required")
    if args.false_levels:
        read_levels = [level for level, _, _, _ in false_lines]
        if sorted(read_levels) != sorted(args.false_levels):
            problems.append(f"clean trial lines for {', '.join(map(level_name, read_levels)) or 'no level'}, "
                            f"expected exactly one for each of {', '.join(map(level_name, args.false_levels))}")
        for level, flags, trials, seconds in false_lines:
            if trials != args.false_trials or seconds != args.false_seconds:
                problems.append(f"{level_name(level)}: {trials} trials of {seconds} s, "
                                f"{args.false_trials} of {args.false_seconds} s expected")
        flags = sum(f for _, f, _, _ in false_lines)
        total = sum(t for _, _, t, _ in false_lines)
        lengths = " or ".join(str(s) for s in sorted({s for _, _, _, s in false_lines})) or "no"
        print(f"false flags: {flags} in {total} trials of {lengths} s")
        if flags:
            problems.append(f"{flags} false flags")
    for p in problems:
        print(f"FAIL: {p}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
