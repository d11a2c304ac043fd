#!/usr/bin/env python3
"""Prove that a changed reset value of one register cannot be seen.

With --settle, the two versions of the line (--a and --b) are read as two copies of the top
module, with every register brought out as a port. The proof has three parts, all of which
must pass:

1. Every register of the top has an asynchronous reset, so any reset puts both copies in
   the same pair of states as the reset at power-on.
2. From that pair, with free inputs, no output of the top differs in the first --settle
   cycles, and from then on every register holds the same value in both copies (a bounded
   check over --settle plus three cycles).
3. With the reset released, the two copies reduce to the same netlist, so a pair of equal
   states stays equal.

--settle is the bound: the register is written or cleared within that many cycles of the
reset's release, and nothing reads it before.

With --unknown, for a register that is written only with an enable (--written-by) and may
keep its reset value for any time, one copy is read with the line replaced by the --unknown
text (a reset value of x), and x propagation is made explicit, so every signal carries a
mask of its unknown bits. A k-induction from reset must show that every output and every
other register is known in every cycle, and the register itself once it has been written
after the last reset. The value then reaches nothing before it is overwritten, whichever
reads of it the module has, so no reset value of the register can be seen.

With --read-while, for a register that is read only while another register of the module
(the guard) is set, and is written whenever the guard becomes set, the register is read with
its reset value unknown (--unknown, as above) and every other register may lack a reset. The
reader's other undefined bits are read as 0 first, so the reset value is the one unknown. From
any known power-on state, with the reset asserted in the first step and free inputs from then
on, a k-induction must show that every output and every other register is known in every
cycle, and the register itself whenever the guard is set. No reset value of the register can
then be seen, from any power-on state and across any later reset.

With --expect-seen the check must instead fail (a control for the set-up).
"""

import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "units", "fe"))
from reset_equiv import LineProof, arguments, ident, yosys  # noqa: E402

# every register must have an asynchronous reset, a memory too once mapped to registers
ASYNC_ONLY = ("select -assert-none t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff "
              "t:$dffsr t:$dffsre t:$dlatch")


def main():
    parser = arguments(__doc__)
    parser.add_argument("--settle", type=int, default=0)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--unknown", default="", help="the line with the reset value as x")
    parser.add_argument("--target", default="", help="the register whose reset value changes")
    parser.add_argument("--written-by", default="", help="the write enable of --target")
    parser.add_argument("--edit", nargs=2, action="append", default=[], metavar=("OLD", "NEW"),
                        help="a further line change of the read copy, for a control")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--read-while", default="", help="the guard of --target, for the two-copy induction")
    args = parser.parse_args()
    if len(args.reset) != 1:
        sys.exit("%s: one reset is taken" % args.name)
    if args.read_while:
        if not (args.target and args.unknown) or args.settle or args.written_by:
            sys.exit("%s: --read-while takes --target and --unknown, and no --settle or --written-by"
                     % args.name)
        return guarded(args)
    if args.unknown:
        if not (args.target and args.written_by) or args.settle:
            sys.exit("%s: --unknown takes --target and --written-by, and no --settle" % args.name)
        return unknown(args)
    if args.settle <= 0 or args.edit:
        sys.exit("%s: --settle is required without --unknown, and --edit is taken only with it"
                 % args.name)
    return settle(args)


def settle(args):
    proof = LineProof(args)
    name = args.name
    reset = args.reset[0]

    # both copies, flattened under their own names, every register output a port
    def commands(label):
        return ["memory -nomap", "memory_map", "opt_clean", ASYNC_ONLY, "rename %s %s" % (args.top, label),
                "write_json %s" % proof.path(label + ".top.json"), "expose -dff %s" % label,
                "opt_clean", "write_json %s" % proof.path(label + ".json")]

    design = proof.path("pair.il")
    proof.read(("gold", "mut"), commands, design)
    top_ports = proof.ports("gold.top.json", "gold")
    inputs = [(p, w) for p, w, d in top_ports if d == "input"]
    outputs = [(p, w) for p, w, d in top_ports if d == "output"]
    top_names = {p for p, _, _ in top_ports}
    gold_regs = [(p, w) for p, w, d in proof.ports("gold.json", "gold") if d == "output" and p not in top_names]
    mut_regs = {(p, w) for p, w, d in proof.ports("mut.json", "mut") if d == "output" and p not in top_names}
    if set(gold_regs) != mut_regs:
        sys.exit("%s: the two copies have different registers" % name)
    if reset not in dict(inputs) or not outputs or not gold_regs:
        sys.exit("%s: reset %s, outputs or registers missing" % (name, reset))

    # the miter: power-on reset in the first step, then free inputs
    wrapper = proof.path("miter.sv")
    count_w = max(2, args.settle.bit_length() + 1)
    compared = outputs + gold_regs
    with open(wrapper, "w") as handle:
        decl = ["input wire [%d:0] %s" % (w - 1, p) for p, w in inputs] + ["output wire trigger"]
        handle.write("module miter (\n    %s\n);\n" % ",\n    ".join(decl))
        handle.write("  reg started = 1'b0;\n  always @($global_clock) started <= 1'b1;\n")
        handle.write("  wire reset_in = %s & started;\n" % reset)
        # cycles since the reset was released, counted on the miter's own clock
        handle.write("  reg [%d:0] since = 0;\n" % (count_w - 1))
        handle.write("  always @($global_clock) since <= !reset_in ? 0 : (since == %d) ? since : since + 1;\n"
                     % args.settle)
        for label in ("gold", "mut"):
            for number, (_, width) in enumerate(compared):
                handle.write("  wire [%d:0] %s_%d;\n" % (width - 1, label, number))
            conns = [".%s(%s)" % (ident(p), "reset_in" if p == reset else p) for p, _ in inputs]
            conns += [".%s(%s_%d)" % (ident(p), label, n) for n, (p, _) in enumerate(compared)]
            handle.write("  %s u_%s (\n      %s\n  );\n" % (label, label, ",\n      ".join(conns)))
        out_diff = " | ".join("(gold_%d != mut_%d)" % (n, n) for n in range(len(outputs)))
        reg_diff = " | ".join("(gold_%d != mut_%d)" % (n, n) for n in range(len(outputs), len(compared)))
        handle.write("  assign trigger = %s | (reset_in & (since == %d) & (%s));\nendmodule\n"
                     % (out_diff, args.settle, reg_diff))

    aiger = proof.path("miter.aig")
    script = proof.path("miter.ys")
    with open(script, "w") as handle:
        handle.write("read_rtlil %s\nread_verilog -formal %s\n" % (design, wrapper))
        handle.write("hierarchy -top miter\nproc\nflatten\nopt -fast\n")
        handle.write("async2sync\nopt -fast\ntechmap\nopt -fast\ndffunmap\n")
        # registers without a reset start at one free value shared by both copies: both are
        # zero here, and the check below does not depend on the start value
        handle.write("setundef -undriven -expose\nsetundef -init -zero\naigmap\n")
        handle.write("write_aiger -zinit %s\nstat\n" % aiger)
    if not yosys(args.yosys, script, proof.path("miter.log")):
        sys.exit("%s: the miter was not built" % name)

    # the bounded check from the reset pair
    log = proof.path("prove.log")
    frames = args.settle + 3
    try:
        result = subprocess.run([args.abc, "-c", "read_aiger %s; strash; bmc3 -F %d -v" % (aiger, frames)],
                                capture_output=True, text=True, timeout=args.timeout)
        text = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        text = "time-out after %d s" % args.timeout
    with open(log, "w") as handle:
        handle.write(text)
    if re.search(r"Output \d+ of miter .* was asserted in frame", text):
        return proof.verdict(True, "%s as '%s' is seen at the ports or in a register of %s %d cycles "
                             "after reset" % (proof.where, proof.other, args.top, args.settle))
    if not re.search(r"No output asserted in %d frames" % frames, text):
        return proof.undecided("the bounded check gave no answer for %s (see %s)" % (proof.where, log))

    # with the reset released, each copy is read on its own and reduced; the two netlists
    # must then be the same, so equal states stay equal
    netlists = []
    for label, files in (("gold", proof.gold_files), ("mut", proof.mut_files)):
        wrapper_file = proof.path("released_%s.v" % label)
        conns = [".%s(%s)" % (ident(p), "1'b1" if p == reset else p) for p, _ in inputs]
        conns += [".%s(%s)" % (ident(p), p) for p, _ in outputs]
        decl = ["input wire [%d:0] %s" % (w - 1, p) for p, w in inputs if p != reset]
        decl += ["output wire [%d:0] %s" % (w - 1, p) for p, w in outputs]
        with open(wrapper_file, "w") as handle:
            handle.write("module released (\n    %s\n);\n" % ",\n    ".join(decl))
            handle.write("  %s u_top (\n      %s\n  );\nendmodule\n" % (args.top, ",\n      ".join(conns)))
        netlist = proof.path("released_%s.il" % label)
        script = proof.path("released_%s.ys" % label)
        with open(script, "w") as handle:
            handle.write("read_slang %s --top released %s %s\n" % (proof.includes, " ".join(files), wrapper_file))
            handle.write("hierarchy -top released\nproc\nflatten\nmemory\nopt -full\nopt_clean -purge\n")
            handle.write("attrmap -remove src\nwrite_rtlil %s\n" % netlist)
        if not yosys(args.yosys, script, proof.path("released_%s.log" % label)):
            sys.exit("%s: the copies with the reset released were not read" % name)
        with open(netlist) as handle:
            netlists.append([text for text in handle.read().split("\n")
                             if not text.startswith("#") and "attribute \\src " not in text])
    if netlists[0] != netlists[1]:
        return proof.undecided("the copies with the reset released differ for %s" % proof.where)
    return proof.verdict(False, "%s as '%s' leaves every register equal %d cycles after reset and is "
                         "not seen at the ports of %s" % (proof.where, proof.other, args.settle, args.top))


def write_head(handle, args, check, top_inputs, masks, probe, probe_port):
    """the check module's ports, the start flag, the gated reset and the top with its x masks,
    with the register output probe_port on the wire probe"""
    reset = args.reset[0]
    decl = ["input wire [%d:0] %s" % (w - 1, p) for p, w in top_inputs]
    handle.write("module %s (\n    %s\n);\n" % (check, ",\n    ".join(decl)))
    handle.write("  reg started = 1'b0;\n  always @($global_clock) started <= 1'b1;\n")
    handle.write("  wire reset_in = %s & started;\n" % reset)
    handle.write("  wire %s;\n" % probe)
    for number, (_, width) in enumerate(masks):
        handle.write("  wire [%d:0] mask_%d;\n" % (width - 1, number))
    conns = [".%s(%s)" % (ident(p), "reset_in" if p == reset else p) for p, _ in top_inputs]
    conns += [".%s(mask_%d)" % (ident(p), n) for n, (p, _) in enumerate(masks)]
    conns.append(".%s(%s)" % (ident(probe_port), probe))
    handle.write("  %s u_top (\n      %s\n  );\n" % (ident(args.top), ",\n      ".join(conns)))


def induction(args, proof, design, wrapper, check):
    """k-induction of the check module in wrapper over design; the last status sby gave"""
    folder = proof.path("induction")
    sby_file = os.path.splitext(wrapper)[0] + ".sby"
    with open(sby_file, "w") as handle:
        handle.write("[options]\nmode prove\ndepth %d\ntimeout %d\n\n" % (args.depth, args.timeout))
        handle.write("[engines]\nsmtbmc yices\n\n[script]\n")
        handle.write("read_rtlil %s\nread_verilog -formal -sv %s\n"
                     % (os.path.basename(design), os.path.basename(wrapper)))
        handle.write("prep -top %s\n\n" % check)
        handle.write("[files]\n%s\n%s\n" % (os.path.abspath(design), os.path.abspath(wrapper)))
    result = subprocess.run([args.sby, "-f", "-d", folder, sby_file], capture_output=True, text=True)
    with open(proof.path("induction.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = re.findall(r"DONE \((\w+)", result.stdout)
    return status[-1] if status else "no result"


def unknown(args):
    proof = LineProof(args, replacement=args.unknown, edits=args.edit)
    name = args.name
    reset = args.reset[0]

    # one copy with the reset value unknown, every register output a port, and x propagation
    # made explicit: each output becomes a pair of value (_d) and unknown mask (_x). The
    # encoding runs before any optimization, which could otherwise pick a value for the x.
    def commands(label):
        return ["opt_clean", ASYNC_ONLY, "select -assert-none t:$mem*",
                "write_json %s" % proof.path("top.json"), "expose -dff %s" % args.top,
                "expose w:%s" % args.written_by, "async2sync",
                "xprop -split-outputs -assume-def-inputs -required", "opt_clean",
                "write_json %s" % proof.path("unknown.json")]

    design = proof.path("unknown.il")
    proof.read(("mut",), commands, design)
    top_inputs = [(p, w) for p, w, d in proof.ports("top.json", args.top) if d == "input"]
    masks = [(p, w) for p, w, d in proof.ports("unknown.json", args.top) if d == "output" and p.endswith("_x")]
    mask_names = [p for p, _ in masks]
    target_mask = args.target + "_x"
    written_value = args.written_by + "_d"
    if reset not in dict(top_inputs) or target_mask not in mask_names or args.written_by + "_x" not in mask_names:
        sys.exit("%s: reset %s, register %s or enable %s missing" % (name, reset, args.target, args.written_by))

    wrapper = proof.path("unknown.sv")
    with open(wrapper, "w") as handle:
        # power-on reset in the first step, then free inputs
        write_head(handle, args, "unknown_check", top_inputs, masks, "written_by", written_value)
        # written since the last reset; the reset clears the register at once, the flag at
        # the next step, so the flag counts only while the reset is released
        handle.write("  reg written = 1'b0;\n")
        handle.write("  always @($global_clock) written <= reset_in & (written | written_by);\n")
        others = " | ".join("(|mask_%d)" % n for n, p in enumerate(mask_names) if p != target_mask)
        handle.write("  always @* begin\n    if (started) begin\n")
        handle.write("      assert (!(%s));\n" % others)
        handle.write("      assert (!(reset_in & written) || mask_%d == 0);\n" % mask_names.index(target_mask))
        handle.write("    end\n  end\nendmodule\n")

    status = induction(args, proof, design, wrapper, "unknown_check")
    if status == "PASS":
        return proof.verdict(False, "%s as '%s' leaves every output and every other register of %s "
                             "known, and %s known once written (k-induction, depth %d)"
                             % (proof.where, args.unknown, args.top, args.target, args.depth))
    if status == "FAIL":
        return proof.verdict(True, "%s as '%s' reaches an output or another register of %s, or %s "
                             "is unknown after a write (see %s)"
                             % (proof.where, args.unknown, args.top, args.target, proof.path("induction.log")))
    return proof.undecided("the induction gave %s for %s (see %s)"
                           % (status, proof.where, proof.path("induction.log")))


def guarded(args):
    proof = LineProof(args, replacement=args.unknown, edits=args.edit)
    name = args.name
    reset = args.reset[0]

    # one copy with the reset value of the register unknown, every register output a port, and
    # x propagation made explicit. The reader leaves other undefined bits (a don't-care branch,
    # a bit set only by the reset), which are read as 0 first, so that the register's reset
    # value is the one unknown of the design. The encoding starts a register without a reset
    # as unknown, and its start value is left free instead, to be assumed known below.
    def commands(label):
        return ["memory -nomap", "memory_map", "opt_clean", "select -assert-none t:$mem* t:$dlatch",
                "select -set target w:%s %%ci1 t:$aldff t:$adff %%u %%i" % args.target,
                "select -assert-count 1 @target", "setundef -zero @target %n",
                "write_json %s" % proof.path("top.json"), "expose -dff %s" % args.top, "async2sync",
                "xprop -split-outputs -assume-def-inputs -required", "setattr -unset init w:*", "opt_clean",
                "write_json %s" % proof.path("unknown.json")]

    design = proof.path("unknown.il")
    proof.read(("mut",), commands, design)
    top_ports = proof.ports("top.json", args.top)
    top_inputs = [(p, w) for p, w, d in top_ports if d == "input"]
    top_outputs = {p for p, _, d in top_ports if d == "output"}
    split = [(p, w) for p, w, d in proof.ports("unknown.json", args.top) if d == "output"]
    masks = [(p, w) for p, w in split if p.endswith("_x")]
    mask_names = [p for p, _ in masks]
    target_mask = args.target + "_x"
    guard_value = args.read_while + "_d"
    if (reset not in dict(top_inputs) or target_mask not in mask_names
            or args.read_while + "_x" not in mask_names or guard_value not in dict(split)):
        sys.exit("%s: reset %s, register %s or guard %s missing" % (name, reset, args.target, args.read_while))
    output_masks = [n for n, p in enumerate(mask_names) if p[:-2] in top_outputs]
    register_masks = [n for n, p in enumerate(mask_names) if p[:-2] not in top_outputs and p != target_mask]

    wrapper = proof.path("guarded.sv")
    with open(wrapper, "w") as handle:
        # one defined power-on state, the reset in the first step, then free inputs
        write_head(handle, args, "guarded_check", top_inputs, masks, "guard", guard_value)
        registers = " | ".join("(|mask_%d)" % n for n in register_masks)
        outputs = " | ".join("(|mask_%d)" % n for n in output_masks)
        handle.write("  always @* begin\n")
        handle.write("    if (!started) assume (!(%s));\n" % registers)
        handle.write("    assert (!(%s));\n" % outputs)
        handle.write("    if (started) begin\n")
        handle.write("      assert (!(%s));\n" % registers)
        handle.write("      assert (!guard || mask_%d == 0);\n" % mask_names.index(target_mask))
        handle.write("    end\n  end\nendmodule\n")

    status = induction(args, proof, design, wrapper, "guarded_check")
    if status == "PASS":
        return proof.verdict(False, "%s as '%s' leaves every output and every other register of %s "
                             "known, and %s known while %s is set (k-induction, depth %d)"
                             % (proof.where, args.unknown, args.top, args.target, args.read_while, args.depth))
    if status == "FAIL":
        return proof.verdict(True, "%s as '%s' reaches an output or another register of %s, or %s is "
                             "unknown while %s is set (see %s)"
                             % (proof.where, args.unknown, args.top, args.target, args.read_while,
                                proof.path("induction.log")))
    return proof.undecided("the induction gave %s for %s (see %s)"
                           % (status, proof.where, proof.path("induction.log")))


if __name__ == "__main__":
    sys.exit(main())
