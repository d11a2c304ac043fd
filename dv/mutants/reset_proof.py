#!/usr/bin/env python3
"""Prove that a changed reset value of one register is overwritten before it can be seen.

The two versions of the line (--a and --b) are read as two copies of the top module, with
every register brought out as a port. The proof has three parts, all of which must pass:

1. Every register of the top has an asynchronous reset, so any reset puts both copies in
   the same pair of states as the reset at power-on.
2. From that pair, with free inputs, no output of the top differs in the first --settle
   cycles, and from then on every register holds the same value in both copies (a bounded
   check over --settle plus three cycles).
3. With the reset released, the two copies reduce to the same netlist, so a pair of equal
   states stays equal.

--settle is the bound: the register is written or cleared within that many cycles of the
reset's release, and nothing reads it before.

A register that is written only with a valid bit (--written-by) may keep its reset value for
any time. For it, parts 2 and 3 are replaced by a k-induction of the two copies from reset:
every other register agrees in every cycle, the register agrees once it has been written
after the reset, and the register named by --read-by, which is set whenever the register is
read, is set only after such a write.

With --expect-seen the check must instead fail (a control for the set-up).
"""

import argparse
import json
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "units", "fe"))
from reset_equiv import sources, swap, yosys  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--flist", action="append", required=True)
    parser.add_argument("--incdir", action="append", default=[])
    parser.add_argument("--file", required=True)
    parser.add_argument("--a", required=True)
    parser.add_argument("--b", required=True)
    parser.add_argument("--after", default="")
    parser.add_argument("--reset", required=True)
    parser.add_argument("--settle", type=int, required=True)
    parser.add_argument("--expect-seen", action="store_true")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--abc", default="yosys-abc")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--target", default="", help="the register whose reset value changes")
    parser.add_argument("--written-by", default="", help="the write enable of --target")
    parser.add_argument("--read-by", default="", help="a register that is set only when --target is read")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("out")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    name = args.name

    def verdict(seen, note):
        ok = seen == args.expect_seen
        print("%s: %s" % (name, note))
        print("%s: %d passed, %d failed" % (name, int(ok), int(not ok)))
        return 0 if ok else 1

    changed = os.path.join(args.out, "changed_" + os.path.basename(args.file))
    line, other = swap(args.file, args.a, args.b, args.after, changed)
    gold_files = sources(args.flist, os.path.normpath(args.file), args.file)
    mut_files = sources(args.flist, os.path.normpath(args.file), changed)
    includes = " ".join("-I %s" % d for d in args.incdir)

    # both copies, flattened under their own names, every register output a port
    ports_json = os.path.join(args.out, "ports.json")
    script = os.path.join(args.out, "read.ys")
    design = os.path.join(args.out, "pair.il")
    with open(script, "w") as handle:
        for label, files in (("gold", gold_files), ("mut", mut_files)):
            handle.write("read_slang %s --top %s %s\n" % (includes, args.top, " ".join(files)))
            handle.write("hierarchy -top %s\nproc\nflatten\nhierarchy -top %s\n" % (args.top, args.top))
            handle.write("memory -nomap\nmemory_map\nopt_clean\n")
            # every register must have an asynchronous reset, a memory too once mapped to registers
            handle.write("select -assert-none t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff "
                         "t:$dffsr t:$dffsre t:$dlatch\n")
            handle.write("rename %s %s\n" % (args.top, label))
            handle.write("write_json %s.top.json\n" % os.path.join(args.out, label))
            handle.write("expose -dff %s\n" % label)
            if args.written_by:
                handle.write("expose %s/%s\n" % (label, args.written_by))
            handle.write("opt_clean\n")
            handle.write("write_json %s\n" % os.path.join(args.out, label + ".json"))
            if label == "gold":
                handle.write("design -stash gold\n")
        handle.write("design -copy-from gold -as gold gold\nwrite_rtlil %s\n" % design)
    if not yosys(args.yosys, script, os.path.join(args.out, "read.log")):
        sys.exit("%s: the sources were not read" % name)

    def ports(path, label):
        with open(path) as handle:
            module = json.load(handle)["modules"][label]
        return [(p, len(i["bits"]), i["direction"]) for p, i in module["ports"].items()]

    top_ports = ports(os.path.join(args.out, "gold.top.json"), "gold")
    inputs = [(p, w) for p, w, d in top_ports if d == "input"]
    outputs = [(p, w) for p, w, d in top_ports if d == "output"]
    top_names = {p for p, _, _ in top_ports}
    gold_regs = [(p, w) for p, w, d in ports(os.path.join(args.out, "gold.json"), "gold")
                 if d == "output" and p not in top_names]
    mut_regs = {(p, w) for p, w, d in ports(os.path.join(args.out, "mut.json"), "mut")
                if d == "output" and p not in top_names}
    if set(gold_regs) != mut_regs:
        sys.exit("%s: the two copies have different registers" % name)
    if args.reset not in dict(inputs) or not outputs or not gold_regs:
        sys.exit("%s: reset %s, outputs or registers missing" % (name, args.reset))

    def ident(text):
        return "\\%s " % text if re.search(r"[^A-Za-z0-9_]", text) else text

    # the miter: power-on reset in the first step, then free inputs
    wrapper = os.path.join(args.out, "miter.sv")
    count_w = max(2, args.settle.bit_length() + 1)
    with open(wrapper, "w") as handle:
        decl = ["input wire [%d:0] %s" % (w - 1, p) for p, w in inputs] + ["output wire trigger"]
        handle.write("module miter (\n    %s\n);\n" % ",\n    ".join(decl))
        handle.write("  reg started = 1'b0;\n  always @($global_clock) started <= 1'b1;\n")
        handle.write("  wire reset_in = %s & started;\n" % args.reset)
        # cycles since the reset was released, counted on the miter's own clock
        handle.write("  reg [%d:0] since = 0;\n" % (count_w - 1))
        handle.write("  always @($global_clock) since <= !reset_in ? 0 : (since == %d) ? since : since + 1;\n"
                     % args.settle)
        for label in ("gold", "mut"):
            for port, width in outputs + gold_regs:
                handle.write("  wire [%d:0] %s_%d;\n" % (width - 1, label, (outputs + gold_regs).index((port, width))))
            conns = []
            for port, _ in inputs:
                value = "reset_in" if port == args.reset else port
                conns.append(".%s(%s)" % (ident(port), value))
            conns += [".%s(%s_%d)" % (ident(p), label, n) for n, (p, _) in enumerate(outputs + gold_regs)]
            handle.write("  %s u_%s (\n      %s\n  );\n" % (label, label, ",\n      ".join(conns)))
        names = [p for p, _ in outputs + gold_regs]
        out_diff = " | ".join("(gold_%d != mut_%d)" % (n, n) for n in range(len(outputs)))
        reg_diff = " | ".join("(gold_%d != mut_%d)" % (n, n)
                              for n in range(len(outputs), len(names)) if names[n] != args.target)
        if args.written_by:
            # the target may differ until its first write after the reset
            if args.target not in names or args.written_by not in names:
                sys.exit("%s: %s or %s not found" % (name, args.target, args.written_by))
            target = names.index(args.target)
            handle.write("  reg written = 1'b0;\n")
            handle.write("  always @($global_clock) written <= reset_in & (written | gold_%d);\n"
                         % names.index(args.written_by))
            # no settling here: every other register agrees in every cycle, the target once
            # written, and it is read only after a write
            read = names.index(args.read_by) if args.read_by in names else None
            if read is None:
                sys.exit("%s: %s not found" % (name, args.read_by))
            handle.write("  assign trigger = %s | %s | (reset_in & written & (gold_%d != mut_%d)) | "
                         "(gold_%d != 0 & !written);\n" % (out_diff, reg_diff, target, target, read))
        else:
            handle.write("  assign trigger = %s | (reset_in & (since == %d) & (%s));\n"
                         % (out_diff, args.settle, reg_diff))
        if args.written_by:
            handle.write("  always @* assert (!trigger);\n")
        handle.write("endmodule\n")

    if args.written_by:
        return induction(args, design, wrapper, verdict, "%s:%d" % (args.file, line), other)

    aiger = os.path.join(args.out, "miter.aig")
    script = os.path.join(args.out, "miter.ys")
    with open(script, "w") as handle:
        handle.write("read_rtlil %s\nread_verilog -formal %s\n" % (design, wrapper))
        handle.write("hierarchy -top miter\nproc\nflatten\nopt -fast\n")
        handle.write("async2sync\nopt -fast\ntechmap\nopt -fast\ndffunmap\n")
        # registers without a reset start at one free value shared by both copies: both are
        # zero here, and the induction below does not depend on the start value
        handle.write("setundef -undriven -expose\nsetundef -init -zero\naigmap\n")
        handle.write("write_aiger -zinit %s\nstat\n" % aiger)
    if not yosys(args.yosys, script, os.path.join(args.out, "miter.log")):
        sys.exit("%s: the miter was not built" % name)

    # the bounded check from the reset pair
    log = os.path.join(args.out, "prove.log")
    frames = args.settle + 3
    try:
        result = subprocess.run([args.abc, "-c", "read_aiger %s; strash; bmc3 -F %d -v" % (aiger, frames)],
                                capture_output=True, text=True, timeout=args.timeout)
        text = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        text = "time-out after %d s" % args.timeout
    with open(log, "w") as handle:
        handle.write(text)
    where = "%s:%d" % (args.file, line)
    if re.search(r"Output \d+ of miter .* was asserted in frame", text):
        return verdict(True, "%s as '%s' is seen at the ports or in a register of %s %d cycles "
                       "after reset" % (where, other, args.top, args.settle))
    if not re.search(r"No output asserted in %d frames" % frames, text):
        print("%s: the bounded check gave no answer for %s (see %s)" % (name, where, log))
        print("%s: 0 passed, 1 failed" % name)
        return 1

    # with the reset released, each copy is read on its own and reduced; the two netlists
    # must then be the same, so equal states stay equal
    netlists = []
    for label, files in (("gold", gold_files), ("mut", mut_files)):
        wrapper_file = os.path.join(args.out, "released_%s.v" % label)
        conns = [".%s(%s)" % (ident(p), "1'b1" if p == args.reset else p) for p, _ in inputs]
        conns += [".%s(%s)" % (ident(p), p) for p, _ in outputs]
        decl = ["input wire [%d:0] %s" % (w - 1, p) for p, w in inputs if p != args.reset]
        decl += ["output wire [%d:0] %s" % (w - 1, p) for p, w in outputs]
        with open(wrapper_file, "w") as handle:
            handle.write("module released (\n    %s\n);\n" % ",\n    ".join(decl))
            handle.write("  %s u_top (\n      %s\n  );\nendmodule\n" % (args.top, ",\n      ".join(conns)))
        netlist = os.path.join(args.out, "released_%s.il" % label)
        script = os.path.join(args.out, "released_%s.ys" % label)
        with open(script, "w") as handle:
            handle.write("read_slang %s --top released %s %s\n" % (includes, " ".join(files), wrapper_file))
            handle.write("hierarchy -top released\nproc\nflatten\nmemory\nopt -full\nopt_clean -purge\n")
            handle.write("attrmap -remove src\nwrite_rtlil %s\n" % netlist)
        if not yosys(args.yosys, script, os.path.join(args.out, "released_%s.log" % label)):
            sys.exit("%s: the copies with the reset released were not read" % name)
        with open(netlist) as handle:
            netlists.append([text for text in handle.read().split("\n")
                             if not text.startswith("#") and "attribute \\src " not in text])
    if netlists[0] != netlists[1]:
        print("%s: the copies with the reset released differ for %s" % (name, where))
        print("%s: 0 passed, 1 failed" % name)
        return 1
    return verdict(False, "%s as '%s' leaves every register equal %d cycles after reset and is "
                   "not seen at the ports of %s" % (where, other, args.settle, args.top))


def induction(args, design, wrapper, verdict, where, other):
    """k-induction of the miter from the reset pair, for a target written only now and then"""
    folder = os.path.join(args.out, "induction")
    sby_file = os.path.join(args.out, "induction.sby")
    with open(sby_file, "w") as handle:
        handle.write("[options]\nmode prove\ndepth %d\ntimeout %d\n\n" % (args.depth, args.timeout))
        handle.write("[engines]\nsmtbmc bitwuzla\n\n[script]\n")
        handle.write("read_rtlil pair.il\nread_verilog -formal -sv miter.sv\n")
        handle.write("hierarchy -top miter\nproc\nflatten\nasync2sync\nsetundef -undriven -anyseq\n\n")
        handle.write("[files]\n%s\n%s\n" % (os.path.abspath(design), os.path.abspath(wrapper)))
    result = subprocess.run([args.sby, "-f", "-d", folder, sby_file], capture_output=True, text=True)
    with open(os.path.join(args.out, "induction.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = re.findall(r"DONE \((\w+)", result.stdout)
    status = status[-1] if status else "no result"
    if status == "PASS":
        return verdict(False, "%s as '%s' leaves every other register equal, %s equal once "
                       "written and read only after a write, and is not seen at the ports of %s "
                       "(k-induction, depth %d)" % (where, other, args.target, args.top, args.depth))
    if status == "FAIL":
        return verdict(True, "%s as '%s' is seen at the ports or in a register of %s"
                       % (where, other, args.top))
    print("%s: the induction gave %s for %s" % (args.name, status, where))
    print("%s: 0 passed, 1 failed" % args.name)
    return 1


if __name__ == "__main__":
    sys.exit(main())
