#!/usr/bin/env python3
"""Runs a command and appends its wall and CPU time to a table.

usage: timed.py --table FILE --label NAME [--timeout SECONDS] -- COMMAND...

The command's output and exit status pass through. The CPU time is that of the command and
every process it waited for. A command that runs past the time-out is killed with its
process group and exits 124.
"""

import argparse
import os
import resource
import signal
import subprocess
import sys
import time


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--label", required=True)
    parser.add_argument("--timeout", type=float, default=0)
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        sys.exit("timed: no command")

    start = time.monotonic()
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    process = subprocess.Popen(command, start_new_session=True)

    # the command runs in its own process group, so a stop is passed on to all of it; a
    # timed run inside it passes the stop on to its own group in turn
    def stop(group_signal):
        try:
            os.killpg(process.pid, group_signal)
        except ProcessLookupError:
            pass

    stopped = []

    def on_signal(number, _frame):
        stopped.append(number)
        stop(signal.SIGTERM)

    signal.signal(signal.SIGTERM, on_signal)
    signal.signal(signal.SIGINT, on_signal)
    timed_out = False
    try:
        status = process.wait(timeout=args.timeout or None)
    except subprocess.TimeoutExpired:
        timed_out = True
        stop(signal.SIGTERM)
        try:
            process.wait(timeout=10)
        except subprocess.TimeoutExpired:
            stop(signal.SIGKILL)
            process.wait()
        status = 124
    if stopped:
        sys.exit(128 + stopped[0])
    if status < 0:
        status = 128 - status
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    wall = time.monotonic() - start
    cpu = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)

    if timed_out:
        print("%s: timed out after %.0f s" % (args.label, args.timeout), file=sys.stderr)
    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    line = "%s\t%.1f\t%.1f\t%d\n" % (args.label, wall, cpu, status)
    with open(args.table, "a") as table:
        table.write(line)
    sys.exit(status)


if __name__ == "__main__":
    main()
