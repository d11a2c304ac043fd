#!/usr/bin/env python3
"""Judges the log of .ci/run.

A step passes when make exited 0, or 2 with every failed target listed in the known failures
for that step. Every closing line 'NAME: N passed, M failed' with M above 0 in a step's part
of the log must be one that a listed failed target of the step names as its own, because the
lines of parallel targets are interleaved and carry no target. A listed target names the
exact items that fail, as its summary prints them on lines 'NAME failed: ITEM': the items
seen must be exactly those of the row, and M must equal their number, so a second failing
seed or row, or any other failure the closing line counts, fails the step. A listed target
that did not fail in a step that ran fails the judge, except for rows marked outside-ci. The
judge prints the wall and CPU time of every step and of every timed run, and closes with the
number of steps passed and failed.
"""

import argparse
import collections
import re
import sys

CLOSING = re.compile(r"^(\S+):\s+(\d+) passed, (\d+) failed$", re.MULTILINE)
ITEM = re.compile(r"^(\S+) failed: (.+?)\s*$", re.MULTILINE)
FAILED_TARGET = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[[^\]]*?:\d+: ([^\]]+)\] Error \d+", re.MULTILINE)
STEP = re.compile(r"^== (\S+)$", re.MULTILINE)
STEPS = ("lint", "elab", "test", "coverage", "formal", "mutants")
OUTSIDE = "outside-ci"


def read_known(path):
    """Rows of target, step, the closing-line names it prints with failures, the items that
    fail, and reason."""
    known = {}
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        cells = [cell.strip() for cell in line.rstrip("\n").split("\t")]
        if len(cells) != 5 or cells[1] not in STEPS + (OUTSIDE,) or not all(cells):
            sys.exit("%s:%d: needs a target, a step or %s, closing-line names or -, failing items"
                     " or -, and a reason" % (path, number, OUTSIDE))
        names = set() if cells[2] == "-" else set(cells[2].split(","))
        items = set() if cells[3] == "-" else {item.strip() for item in cells[3].split(";")}
        if any(":" not in item or item.split(":", 1)[0] not in names for item in items):
            sys.exit("%s:%d: every failing item is 'NAME: ITEM' with a NAME of the closing-line"
                     " names" % (path, number))
        if names and not items and cells[1] != OUTSIDE:
            sys.exit("%s:%d: a row with closing-line names lists the items that fail" % (path, number))
        if cells[0] in known:
            sys.exit("%s:%d: target %s listed twice" % (path, number, cells[0]))
        known[cells[0]] = {"step": cells[1], "closing": names,
                           "items": {tuple(part.strip() for part in item.split(":", 1)) for item in items}}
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
    print("%-10s %10s %10s  %s" % ("step", "wall s", "CPU s", "verdict"))
    for name, wall, cpu, status in steps:
        problems = [] if name in sections else ["no part of the log"]
        section = sections.get(name, "")
        targets = sorted(set(FAILED_TARGET.findall(section)))
        listed = [target for target in targets if known.get(target, {}).get("step") == name]
        owned = set().union(*[known[target]["closing"] for target in listed])
        if status not in (0, 2):
            problems.append("exit %d, a time-out or a crash" % status)
        elif status and not targets:
            problems.append("exit %d with no failed target named" % status)
        problems += ["unlisted failed target " + target for target in targets if target not in listed]
        problems += ["closing line no listed failed target owns: " + match.group(0)
                     for match in CLOSING.finditer(section)
                     if int(match.group(3)) and match.group(1) not in owned]
        problems += ["known failure now passing: remove it from the list: " + target
                     for target, row in known.items()
                     if row["step"] == name and target not in targets]
        # the exact items of every listed failed target, and the failed counts they explain
        seen_items = {(match.group(1), match.group(2)) for match in ITEM.finditer(section)}
        for target in listed:
            for closing in sorted(known[target]["closing"]):
                want = {item for item in known[target]["items"] if item[0] == closing}
                have = {item for item in seen_items if item[0] == closing}
                counts = [int(match.group(3)) for match in CLOSING.finditer(section)
                          if match.group(1) == closing]
                problems += ["%s: failing item not listed: %s" % (target, ": ".join(item))
                             for item in sorted(have - want)]
                problems += ["%s: listed item did not fail: %s" % (target, ": ".join(item))
                             for item in sorted(want - have)]
                if len(counts) != 1:
                    problems.append("%s: %d closing lines '%s: N passed, M failed', one expected"
                                    % (target, len(counts), closing))
                elif counts[0] != len(have):
                    problems.append("%s: closing line %s counts %d failures, %d items named"
                                    % (target, closing, counts[0], len(have)))
        if problems:
            verdict = "FAIL, " + "; ".join(problems)
        elif listed:
            verdict = "pass with known failures: " + " ".join(listed)
        else:
            verdict = "pass"
        passed += not problems
        failed += bool(problems)
        print("%-10s %10.1f %10.1f  %s" % (name, wall, cpu, verdict))
    for name in STEPS:
        if name not in [row[0] for row in steps]:
            print("%-10s not run" % name)
            failed += 1
    wall_total = sum(row[1] for row in steps)
    cpu_total = sum(row[2] for row in steps)
    print("%-10s %10.1f %10.1f  (CPU total over two cores: %.0f min at best)"
          % ("total", wall_total, cpu_total, cpu_total / 120.0))
    for target in sorted(known):
        if known[target]["step"] == OUTSIDE:
            print("known failure outside CI, not judged here: %s" % target)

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
