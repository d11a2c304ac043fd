#!/usr/bin/env python3
"""Judges the log of .ci/run.

Every failed make target must be listed in the known failures, and every step that failed
must name at least one failed target. It prints the wall and CPU time of every step and of
every timed run, and closes with the number of steps passed and failed.
"""

import argparse
import collections
import re
import sys

CLOSING = re.compile(r"^(\S+):\s+(\d+) passed, (\d+) failed$", re.MULTILINE)
FAILED_TARGET = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[[^\]]*?:\d+: ([^\]]+)\] Error \d+", re.MULTILINE)
STEP = re.compile(r"^== (\S+)$", re.MULTILINE)


def read_known(path):
    known = {}
    for line in open(path):
        if line.strip() and not line.startswith("#"):
            target, _, reason = line.rstrip("\n").partition("\t")
            known[target.strip()] = reason.strip()
    return known


def read_times(path):
    rows = []
    try:
        for line in open(path):
            cells = line.rstrip("\n").split("\t")
            if len(cells) != 4:
                raise ValueError("unparsed line in %s: %r" % (path, line))
            rows.append((cells[0], float(cells[1]), float(cells[2]), int(cells[3])))
    except FileNotFoundError:
        pass
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("known")
    parser.add_argument("--steps", required=True, help="wall and CPU time of every step")
    parser.add_argument("--times", required=True, help="wall and CPU time of every timed run")
    args = parser.parse_args()
    text = open(args.log, errors="replace").read()
    known = read_known(args.known)

    # the log split into its steps
    marks = list(STEP.finditer(text))
    sections = {}
    for index, mark in enumerate(marks):
        end = marks[index + 1].start() if index + 1 < len(marks) else len(text)
        sections[mark.group(1)] = text[mark.end():end]

    steps = read_times(args.steps)
    passed = failed = 0
    all_failed = set()
    print("%-10s %10s %10s  %s" % ("step", "wall s", "CPU s", "verdict"))
    for name, wall, cpu, status in steps:
        section = sections.get(name, "")
        targets = sorted(set(FAILED_TARGET.findall(section)))
        all_failed.update(targets)
        unexpected = [target for target in targets if target not in known]
        if status == 0:
            verdict = "pass"
        elif not targets:
            verdict = "FAIL, exit %d with no failed target named" % status
        elif unexpected:
            verdict = "FAIL, " + " ".join(unexpected)
        else:
            verdict = "pass with known failures: " + " ".join(targets)
        good = verdict.startswith("pass")
        passed += good
        failed += not good
        print("%-10s %10.1f %10.1f  %s" % (name, wall, cpu, verdict))
    for name in ("lint", "elab", "test", "coverage", "formal", "mutants"):
        if name not in [row[0] for row in steps]:
            print("%-10s not run" % name)
            failed += 1
    wall_total = sum(row[1] for row in steps)
    cpu_total = sum(row[2] for row in steps)
    print("%-10s %10.1f %10.1f  (CPU total over two cores: %.0f min at best)"
          % ("total", wall_total, cpu_total, cpu_total / 120.0))

    for target in sorted(set(known) - all_failed):
        print("known failure now passing or not run: %s" % target)

    checks_passed = checks_failed = 0
    for _, good, bad in CLOSING.findall(text):
        checks_passed += int(good)
        checks_failed += int(bad)
    print("test result lines: %d checks passed, %d failed" % (checks_passed, checks_failed))
    if checks_passed + checks_failed == 0:
        print("no test result found")
        failed += 1

    # timed runs, by CPU time
    runs = collections.OrderedDict()
    for label, wall, cpu, status in read_times(args.times):
        entry = runs.setdefault(label, [0.0, 0.0, 0, 0])
        entry[0] += wall
        entry[1] += cpu
        entry[2] += 1
        entry[3] = entry[3] or status
    print()
    print("%-56s %9s %9s %5s %s" % ("timed run", "wall s", "CPU s", "runs", "exit"))
    for label, (wall, cpu, count, status) in sorted(runs.items(), key=lambda item: -item[1][1]):
        print("%-56s %9.1f %9.1f %5d %d" % (label, wall, cpu, count, status))
    print("%-56s %9s %9.1f" % ("timed runs in all", "", sum(entry[1] for entry in runs.values())))

    print()
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
