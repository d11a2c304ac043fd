#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines of a unit's RTL with shuf and applies the first operator of a fixed list
that matches the line, then appends rows to the table. run: applies each row to a copy of
the tree and runs the row's test there, stopping at its first failure. A mutant is killed
only when the test itself reports a failure (a failed count, an assertion or the cycle
watchdog); a build error or a wall-clock time-out is not a kill. A row proved equivalent
runs the targets of its proof and control in an unchanged copy instead, since no test can
fail on it.
"""

import argparse
import csv
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import concurrent.futures
import time

TABLE_FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("+ 1'b1", "- 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("~", ""),
    ("!", ""),
    ("<<", ">>"),
    (">>>", ">>"),
    (">>", "<<"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|req|ack|en|busy|done|full|empty|pending|start|stop|last|first)\w*",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(r"^\s*(//|`|input|output|wire\s|reg\s|localparam|parameter|module|endmodule|for\s*\(|\.)")


def unit_files(root, unit):
    folder = os.path.join(root, "rtl", unit)
    files = []
    for name in sorted(os.listdir(folder)):
        if name.endswith(".v"):
            files.append(os.path.join("rtl", unit, name))
    return files


def mutate_line(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        if old in code:
            if old == "<=" and re.search(r"^\s*\w[\w\[\]:+ ]*<=", code):
                # a non-blocking assignment, not a comparison
                rest = code.split("<=", 1)[1]
                if "<=" not in rest:
                    continue
                index = code.index("<=") + 2 + rest.index("<=")
                return code[:index] + "<" + code[index + 2 :] + text[len(code) :], old, new
            index = code.index(old)
            return code[:index] + new + code[index + len(old) :] + text[len(code) :], old, new
    return None


def added_lines(root, unit, since):
    """Lines of the unit's RTL added since a revision, as a set of path:line."""
    diff = subprocess.run(
        ["git", "diff", "--unified=0", "--no-color", since, "--", os.path.join("rtl", unit)],
        cwd=root,
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    added, path = set(), None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = None if text == "+++ /dev/null" else text[6:]
        elif text.startswith("@@") and path:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            added.update("%s:%d" % (path, number) for number in range(first, first + count))
    return added


def candidates(root, unit, since=""):
    control, data = [], []
    added = added_lines(root, unit, since) if since else None
    for path in unit_files(root, unit):
        with open(os.path.join(root, path)) as handle:
            for number, text in enumerate(handle, start=1):
                if SKIP_LINE.match(text) or not text.strip():
                    continue
                if added is not None and "%s:%d" % (path, number) not in added:
                    continue
                if mutate_line(text.rstrip("\n")) is None:
                    continue
                entry = "%s:%d" % (path, number)
                (control if CONTROL_WORDS.search(text) else data).append(entry)
    return control, data


def shuf(items, count):
    if not items or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count)], input="\n".join(items) + "\n", capture_output=True, text=True, check=True
    )
    return [line for line in result.stdout.splitlines() if line]


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=TABLE_FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table(args.table)
    if any(row["unit"] == args.unit for row in rows) and not args.more:
        sys.exit("mutants for %s are already drawn" % args.unit)
    control, data = candidates(args.root, args.unit, args.since)
    # a row that left the table is replaced by a new line, never by one already drawn
    drawn = {"%s:%s" % (row["file"], row["line"]) for row in rows}
    control = [entry for entry in control if entry not in drawn]
    data = [entry for entry in data if entry not in drawn]
    want_control = (args.count + 1) // 2 if args.kind == "any" else (args.count if args.kind == "control" else 0)
    picked = [("control", entry) for entry in shuf(control, want_control)]
    picked += [("data", entry) for entry in shuf(data, args.count - len(picked))]
    if len(picked) < args.count:
        sys.exit("only %d candidate lines in %s" % (len(picked), args.unit))
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for kind, entry in picked:
        path, number = entry.rsplit(":", 1)
        with open(os.path.join(args.root, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        mutated, _, _ = mutate_line(text)
        rows.append(
            {
                "id": str(next_id),
                "unit": args.unit,
                "kind": kind,
                "file": path,
                "line": number,
                "old": text.strip(),
                "new": mutated.strip(),
                "test": args.test or "test-%s" % args.unit,
            }
        )
        next_id += 1
    write_table(args.table, rows)


def copy_tree(root, dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    listing = subprocess.run(
        ["git", "ls-files", "--cached", "--others", "--exclude-standard"],
        cwd=root,
        capture_output=True,
        text=True,
        check=True,
    ).stdout.splitlines()
    for path in listing:
        source = os.path.join(root, path)
        if not os.path.isfile(source):
            continue
        target = os.path.join(dest, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(source, target)


KILL_LINE = re.compile(r"^\S*:?\s*(\d+) passed, (\d+) failed", re.MULTILINE)
KILL_WORDS = re.compile(r"(assertion failed|assert.*fail|watchdog|\$error|%Error: .*Assertion)", re.IGNORECASE)


def stop_group(process, number):
    try:
        os.killpg(process.pid, number)
    except ProcessLookupError:
        pass


def run_one(row, root, build, timeout, proof):
    start = time.monotonic()
    row, verdict, log_path, where = test_one(row, root, build, timeout, proof)
    return row, verdict, log_path, where, time.monotonic() - start


def test_one(row, root, build, timeout, proof):
    dest = os.path.join(build, "m%s" % row["id"], "src")
    copy_tree(root, dest)
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # an edit above the line moves it; the match of the old text nearest to where it
        # was drawn is taken
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return row, "line gone", "", ""
        number = min(matches, key=lambda index: abs(index - number))
    where = "%s:%d" % (row["file"], number + 1)
    # a proof reads both versions of the line itself, and its control may change a line that
    # holds the same text as the mutant, so it runs on the copy as it is
    if not proof:
        indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
    log_path = os.path.join(build, "m%s" % row["id"], "test.log")
    targets = proof.split() if proof else [row["test"]]
    # one job and no -k, whatever the calling make passes down, so the run stops at the
    # first failing target
    command = ["make", "-j1", "-S", "-C", dest] + targets + ["BUILD=%s" % os.path.join(dest, "build")]
    # make runs in a group of its own, so a time-out stops the simulators below it too; each
    # timed run passes the TERM on to its own group
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        stop_group(process, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            stop_group(process, signal.SIGKILL)
            output, _ = process.communicate()
        code = None
    with open(log_path, "w") as handle:
        handle.write(output)
    if code is None:
        return row, "time-out", log_path, where
    failed = [int(match.group(2)) for match in KILL_LINE.finditer(output)]
    if proof:
        passed = code == 0 and failed and not any(failed)
        return row, "proved" if passed else "proof failed", log_path, where
    if code != 0 and (any(count > 0 for count in failed) or KILL_WORDS.search(output)):
        return row, "killed", log_path, where
    if code == 0:
        return row, "survived", log_path, where
    return row, "no verdict", log_path, where


def run(args):
    rows = [row for row in read_table(args.table) if row["unit"] in args.units]
    if args.rows:
        wanted = set(args.rows.split())
        missing = wanted - {row["id"] for row in rows}
        if missing:
            sys.exit("rows %s are not rows of units %s" % (" ".join(sorted(missing, key=int)), " ".join(args.units)))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        sys.exit("no mutants for units %s" % " ".join(args.units))
    os.makedirs(args.build, exist_ok=True)
    waived = {row["id"] for row in read_table(args.waivers)} if args.waivers else set()
    proved = {row["id"]: row["proof"] for row in read_table(args.equivalent)} if args.equivalent else {}
    # the longest runs start first, by the times of the last run; a row without one is taken
    # as long, and among those the proofs and the waived rows, which run every case of their
    # tests, start first
    times_path = os.path.join(args.build, "times.tsv")
    last = {}
    if os.path.exists(times_path):
        with open(times_path, newline="") as handle:
            last = {row["id"]: float(row["seconds"]) for row in csv.DictReader(handle, delimiter="\t")}
    rows.sort(key=lambda row: (row["id"] in last, -last.get(row["id"], 0),
                              row["id"] not in waived and row["id"] not in proved))
    started = time.monotonic()
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.root, args.build, args.timeout, proved.get(row["id"], ""))
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            outcomes.append(future.result())
    wall = time.monotonic() - started
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    outcomes.sort(key=lambda item: int(item[0]["id"]))
    with open(times_path, "w") as handle:
        handle.write("id\tseconds\n")
        handle.writelines("%s\t%.0f\n" % (row["id"], seconds) for row, _, _, _, seconds in outcomes)
    counts = {}
    bad = 0
    for row, verdict, log_path, where, seconds in outcomes:
        note = ""
        if verdict == "proved":
            note = " equivalent by %s" % proved[row["id"]]
            counts["proved equivalent"] = counts.get("proved equivalent", 0) + 1
        elif verdict == "survived" and row["id"] in waived:
            note = " (waived)"
            counts["waived"] = counts.get("waived", 0) + 1
        else:
            counts[verdict] = counts.get(verdict, 0) + 1
            bad += verdict != "killed"
        moved = "" if where in ("", "%s:%s" % (row["file"], row["line"])) else " (drawn at line %s)" % row["line"]
        print("mutant %s %s %s%s %s%s, %d s" % (row["id"], row["unit"], where or row["file"], moved, verdict,
                                             note, seconds))
    # every row that fails the step by name, for the CI judge
    for row, verdict, _, _, _ in outcomes:
        if verdict not in ("killed", "proved") and not (verdict == "survived" and row["id"] in waived):
            print("mutants failed: row %s %s" % (row["id"], verdict))
    print("mutants: %s" % ", ".join("%d %s" % (counts[key], key) for key in sorted(counts)))
    print("mutants: wall time %d s, CPU time %d s, at %d jobs" % (wall, usage.ru_utime + usage.ru_stime, args.jobs))
    print("mutants: %d passed, %d failed" % (len(outcomes) - bad, bad))
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("--count", type=int, default=3)
    draw_parser.add_argument("--more", action="store_true", help="add rows for a unit whose row left the table")
    draw_parser.add_argument("--kind", choices=["any", "control", "data"], default="any")
    draw_parser.add_argument("--since", default="", help="draw only lines added since this git revision")
    draw_parser.add_argument("--test", default="", help="test target of the new rows, test-UNIT if not given")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("units", nargs="+")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--rows", default="", help="ids of the rows to run, separated by spaces")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--waivers", default="")
    run_parser.add_argument("--equivalent", default="", help="survivors proved equivalent, with the make targets of each proof")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
