#!/usr/bin/env python3
"""Judges a make -k log: every failed target must be listed in the known failures.

It adds up the closing lines of the tests, lists the failed make targets, and fails when a
target failed that is not a known failure, or when no test result was found at all.
"""

import re
import sys

CLOSING = re.compile(r"^(\S+):\s+(\d+) passed, (\d+) failed$", re.MULTILINE)
FAILED_TARGET = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[[^\]]*?:\d+: ([^\]]+)\] Error \d+", re.MULTILINE)


def read_known(path):
    known = {}
    for line in open(path):
        if line.strip() and not line.startswith("#"):
            target, _, reason = line.rstrip("\n").partition("\t")
            known[target.strip()] = reason.strip()
    return known


def main():
    log_path, known_path = sys.argv[1], sys.argv[2]
    text = open(log_path, errors="replace").read()
    known = read_known(known_path)
    passed = failed = 0
    for _, good, bad in CLOSING.findall(text):
        passed += int(good)
        failed += int(bad)
    failed_targets = sorted(set(FAILED_TARGET.findall(text)))
    unexpected = [target for target in failed_targets if target not in known]
    for target in failed_targets:
        state = "known failure" if target in known else "UNEXPECTED failure"
        print("%s: %s" % (state, target))
    for target in sorted(set(known) - set(failed_targets)):
        print("known failure now passing or not run: %s" % target)
    if passed + failed == 0:
        print("no test result found")
        return 1
    print("total: %d passed, %d failed" % (passed, failed))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
