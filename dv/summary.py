#!/usr/bin/env python3
"""Adds up the closing lines of every test in a log and prints the total last."""

import re
import sys

CLOSING = re.compile(r"^(\S+):\s+(\d+) passed, (\d+) failed", re.MULTILINE)


def main():
    text = open(sys.argv[1], errors="replace").read()
    passed = failed = 0
    for name, good, bad in CLOSING.findall(text):
        passed += int(good)
        failed += int(bad)
        if int(bad):
            print("failing: %s (%s failed)" % (name, bad))
    if passed + failed == 0:
        print("no test result found")
        return 1
    print("total: %d passed, %d failed" % (passed, failed))
    return 0


if __name__ == "__main__":
    sys.exit(main())
