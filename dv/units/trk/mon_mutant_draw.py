#!/usr/bin/env python3
"""Draws mutant rows on the shape monitor's RTL files with a stated seed.

The lines and the operator come from dv/mutants/mutate.py (its candidate rule and operator
list), restricted to rtl/trk/kg_trk_mon*.v; half of the rows are control lines, as in its own
draws. The rows are appended to the table with the test target test-trk-mon.
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "mutants"))
import mutate  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=6)
    args = parser.parse_args()
    rows = mutate.read_table(args.table)
    drawn = {"%s:%s" % (row["file"], row["line"]) for row in rows}
    control, data = mutate.candidates(args.root, "trk")
    keep = lambda entry: os.path.basename(entry).startswith("kg_trk_mon") and entry not in drawn
    control = sorted(filter(keep, control))
    data = sorted(filter(keep, data))
    rng = random.Random(args.seed)
    want_control = (args.count + 1) // 2
    picked = [("control", e) for e in rng.sample(control, want_control)]
    picked += [("data", e) for e in rng.sample(data, args.count - len(picked))]
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for kind, entry in picked:
        path, number = entry.rsplit(":", 1)
        with open(os.path.join(args.root, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        mutated, _, _ = mutate.mutate_line(text)
        rows.append({"id": str(next_id), "unit": "trk", "kind": kind, "file": path, "line": number,
                     "old": text.strip(), "new": mutated.strip(), "test": "test-trk-mon"})
        next_id += 1
    mutate.write_table(args.table, rows)


if __name__ == "__main__":
    main()
