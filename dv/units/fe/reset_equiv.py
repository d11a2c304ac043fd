#!/usr/bin/env python3
"""Prove that two versions of one line of RTL cannot be told apart at the ports of a top module.

The line is found by its text in either version, as the first such line after an anchor
line, and a copy of the source takes the other version, so the proof runs the same way on a
tree that holds either one. The two copies are compared in a miter. Both start with every
named reset asserted in the first step, as at power-on, and every input, clocks and resets
included, is free from then on. Without --one-clock each clock edge is a sampled input
event, so the proof holds for any phase and rate of the clocks; with it, every clock is one
clock. Registers without a reset start at zero in both copies. The miter flags any cycle in
which an output differs, and the sequential prover must show that the flag can never rise.
With --expect-seen the proof must instead find a difference (a control for the set-up).

The argument handling, the line swap, the reading of the two copies and the verdict are
shared with the mutant flow's reset value proofs (dv/mutants/reset_proof.py).

usage: reset_equiv.py --name NAME --top MODULE --flist F.f [--flist ...] --incdir DIR ...
         --file PATH --a TEXT --b TEXT [--after TEXT] --reset PORT [--reset ...] OUT
"""

import argparse
import json
import os
import re
import subprocess
import sys


def sources(flists, replaced, replacement):
    files = []
    for flist in flists:
        folder = os.path.dirname(flist)
        with open(flist) as handle:
            for line in handle:
                name = line.split("//")[0].strip()
                if name:
                    files.append(os.path.join(folder, name))
    if replaced not in [os.path.normpath(f) for f in files]:
        sys.exit("%s is not in the file lists" % replaced)
    return [replacement if os.path.normpath(f) == replaced else f for f in files]


def replace_line(lines, number, text):
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + text


def swap(path, first, second, anchor, out, replacement=None, edits=()):
    """Writes path to out with the line that holds either version swapped for the other, or
    for replacement when one is given, and with each (old, new) of edits applied."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    start = 0
    if anchor:
        anchors = [n for n, text in enumerate(lines) if text.strip() == anchor]
        if len(anchors) != 1:
            sys.exit("anchor '%s' found %d times in %s" % (anchor, len(anchors), path))
        start = anchors[0] + 1
    hits = [n for n in range(start, len(lines)) if lines[n].strip() in (first, second)]
    if not hits:
        sys.exit("neither version of the line is in %s" % path)
    number = hits[0]
    other = second if lines[number].strip() == first else first
    replace_line(lines, number, replacement if replacement is not None else other)
    for old, new in edits:
        found = [n for n, text in enumerate(lines) if text.strip() == old]
        if len(found) != 1:
            sys.exit("the edited line '%s' is found %d times in %s" % (old, len(found), path))
        replace_line(lines, found[0], new)
    with open(out, "w") as handle:
        handle.write("\n".join(lines))
    return number + 1, replacement if replacement is not None else other


def yosys(binary, script, log):
    result = subprocess.run([binary, "-q", "-l", log, "-s", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout[-2000:] + result.stderr[-2000:])
        return False
    return True


def ident(text):
    return "\\%s " % text if re.search(r"[^A-Za-z0-9_]", text) else text


def arguments(doc):
    parser = argparse.ArgumentParser(description=doc.split("\n")[0])
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--flist", action="append", required=True)
    parser.add_argument("--incdir", action="append", default=[])
    parser.add_argument("--file", required=True)
    parser.add_argument("--a", required=True)
    parser.add_argument("--b", required=True)
    parser.add_argument("--after", default="")
    parser.add_argument("--reset", action="append", required=True)
    parser.add_argument("--flop-rams", action="store_true",
                        help="read the RAM wrappers as flops, with SYNTHESIS undefined as in the formal checks")
    parser.add_argument("--expect-seen", action="store_true")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--abc", default="yosys-abc")
    parser.add_argument("out")
    return parser


class LineProof:
    """The sources of one line proof: the tree as it is (gold) and the copy with the line
    changed (mut), and the verdict printed in the form the test targets count."""

    def __init__(self, args, replacement=None, edits=()):
        self.args = args
        self.name = args.name
        self.out = args.out
        os.makedirs(self.out, exist_ok=True)
        changed = os.path.join(self.out, "changed_" + os.path.basename(args.file))
        line, self.other = swap(args.file, args.a, args.b, args.after, changed, replacement, edits)
        self.where = "%s:%d" % (args.file, line)
        self.gold_files = sources(args.flist, os.path.normpath(args.file), args.file)
        self.mut_files = sources(args.flist, os.path.normpath(args.file), changed)
        self.includes = " ".join("-I %s" % folder for folder in args.incdir)
        if args.flop_rams:
            self.includes += " -U SYNTHESIS"

    def path(self, name):
        return os.path.join(self.out, name)

    def verdict(self, seen, note):
        ok = seen == self.args.expect_seen
        print("%s: %s" % (self.name, note))
        print("%s: %d passed, %d failed" % (self.name, int(ok), int(not ok)))
        return 0 if ok else 1

    def undecided(self, note):
        print("%s: %s" % (self.name, note))
        print("%s: 0 passed, 1 failed" % self.name)
        return 1

    def read(self, labels, commands, design):
        """Reads each labelled copy flattened under its label, runs commands(label) on it and
        writes them all to one design file."""
        script = self.path("read.ys")
        with open(script, "w") as handle:
            for label in labels:
                files = self.gold_files if label == "gold" else self.mut_files
                handle.write("read_slang %s --top %s %s\n" % (self.includes, self.args.top, " ".join(files)))
                handle.write("hierarchy -top %s\nproc\nflatten\nhierarchy -top %s\n"
                             % (self.args.top, self.args.top))
                handle.write("".join("%s\n" % command for command in commands(label)))
                if label != labels[-1]:
                    handle.write("design -stash %s\n" % label)
            for label in labels[:-1]:
                handle.write("design -copy-from %s -as %s %s\n" % (label, label, label))
            handle.write("write_rtlil %s\n" % design)
        if not yosys(self.args.yosys, script, self.path("read.log")):
            sys.exit("%s: the sources were not read" % self.name)

    def ports(self, name, module):
        """(port, width, direction) of a module written by write_json"""
        with open(self.path(name)) as handle:
            found = json.load(handle)["modules"][module]
        return [(port, len(info["bits"]), info["direction"]) for port, info in found["ports"].items()]


def main():
    parser = arguments(__doc__)
    parser.add_argument("--one-clock", action="store_true")
    args = parser.parse_args()
    proof = LineProof(args)
    name = args.name

    # both copies, flattened under their own names, and the port list
    design = proof.path("pair.il")
    proof.read(("gold", "mut"), lambda label: ["rename %s %s" % (args.top, label)]
               + (["write_json %s" % proof.path("ports.json")] if label == "gold" else []), design)
    ports = proof.ports("ports.json", "gold")
    inputs = [(port, width) for port, width, direction in ports if direction == "input"]
    outputs = [(port, width) for port, width, direction in ports if direction != "input"]
    missing = [r for r in args.reset if r not in dict(inputs)]
    if missing or not outputs:
        sys.exit("%s: reset %s or outputs missing" % (name, " ".join(missing)))

    # the miter: power-on reset in the first step, then free inputs
    wrapper = proof.path("miter.sv")
    with open(wrapper, "w") as handle:
        decl = ["input wire [%d:0] %s" % (w - 1, p) for p, w in inputs] + ["output wire trigger"]
        handle.write("module miter (\n    %s\n);\n" % ",\n    ".join(decl))
        handle.write("  reg started = 1'b0;\n  always @($global_clock) started <= 1'b1;\n")
        for label in ("gold", "mut"):
            for port, width in outputs:
                handle.write("  wire [%d:0] %s_%s;\n" % (width - 1, label, port))
            conns = []
            for port, _ in inputs:
                value = "%s & started" % port if port in args.reset else port
                conns.append(".%s(%s)" % (port, value))
            conns += [".%s(%s_%s)" % (p, label, p) for p, _ in outputs]
            handle.write("  %s u_%s (\n      %s\n  );\n" % (label, label, ",\n      ".join(conns)))
        diff = " | ".join("(gold_%s != mut_%s)" % (p, p) for p, _ in outputs)
        handle.write("  assign trigger = %s;\nendmodule\n" % diff)

    aiger = proof.path("miter.aig")
    script = proof.path("miter.ys")
    with open(script, "w") as handle:
        handle.write("read_rtlil %s\nread_verilog -formal %s\n" % (design, wrapper))
        handle.write("hierarchy -top miter\nproc\nflatten\nmemory -nomap\nmemory_map\nopt -fast\n")
        # every clock is one clock, or each clock edge is an input event
        handle.write("async2sync\n" if args.one_clock else "clk2fflogic\n")
        handle.write("opt -fast\ntechmap\nopt -fast\ndffunmap\n")
        handle.write("setundef -undriven -expose\nsetundef -init -zero\naigmap\n")
        handle.write("write_aiger -zinit %s\nstat\n" % aiger)
    if not yosys(args.yosys, script, proof.path("miter.log")):
        sys.exit("%s: the miter was not built" % name)

    # sequential proof of the miter output
    result = subprocess.run([args.abc, "-c", "read_aiger %s; strash; dprove -v" % aiger],
                            capture_output=True, text=True)
    with open(proof.path("prove.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    text = result.stdout
    if re.search(r"Networks are equivalent", text):
        return proof.verdict(False, "%s as '%s' is not seen at the ports of %s"
                             % (proof.where, proof.other, args.top))
    if re.search(r"Networks are not equivalent", text, re.IGNORECASE):
        return proof.verdict(True, "%s as '%s' is seen at the ports of %s"
                             % (proof.where, proof.other, args.top))
    sys.exit("%s: the prover gave no answer for %s (see %s)" % (name, proof.where, proof.path("prove.log")))


if __name__ == "__main__":
    sys.exit(main())
