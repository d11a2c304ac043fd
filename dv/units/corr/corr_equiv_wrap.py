#!/usr/bin/env python3
"""Writes a wrapper for an equivalence proof of one correlator module: the same ports, with one
output shown only while its valid output is asserted (always with --valid 1'b1, the control),
and a file list for the proof.

usage: corr_equiv_wrap.py --file RTL --module NAME --port PORT --valid PORT
         [--param NAME=VALUE ...] [--source FILE ...] OUT
"""

import argparse
import os
import re
import sys

DECL = re.compile(r"^\s*(input|output)\s+(?:wire|reg)\s*(\[[^\]]*\])?\s*(\w+)\s*;")
LOCAL = re.compile(r"^\s*(localparam\b.*;|parameter\s+integer\b.*;|`include\b.*)$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--file", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--port", required=True)
    parser.add_argument("--valid", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("out")
    args = parser.parse_args()

    ports = []
    body = []
    with open(args.file) as handle:
        for line in handle:
            found = DECL.match(line)
            if found:
                ports.append((found.group(1), found.group(2) or "", found.group(3)))
            elif LOCAL.match(line):
                body.append(line.strip())
    names = [name for _, _, name in ports]
    if args.port not in names or (args.valid not in names and args.valid != "1'b1"):
        sys.exit("%s or %s is not a port of %s" % (args.port, args.valid, args.file))

    params = dict(item.split("=", 1) for item in args.param)
    wrapper = "%s_seen" % args.module
    lines = ["module %s (" % wrapper]
    lines.append(",\n".join("    %s" % name for name in names))
    lines.append(");")
    for text in body:
        if text.startswith("parameter"):
            name = re.match(r"parameter\s+integer\s+(\w+)", text).group(1)
            if name in params:
                text = "parameter integer %s = %s;" % (name, params[name])
        lines.append("  " + text)
    width = ""
    for direction, bits, name in ports:
        lines.append("  %s wire %s %s;" % (direction, bits, name))
        if name == args.port:
            width = bits
    lines.append("  wire %s %s_raw;" % (width, args.port))
    declared = [re.match(r"parameter\s+integer\s+(\w+)", t).group(1) for t in body
                if t.startswith("parameter")]
    lines.append("  %s #(" % args.module)
    lines.append(",\n".join("      .%s(%s)" % (n, n) for n in declared))
    lines.append("  ) u_dut (")
    conns = ["      .%s(%s)" % (n, "%s_raw" % n if n == args.port else n) for n in names]
    lines.append(",\n".join(conns))
    lines.append("  );")
    lines.append("  assign %s = %s ? %s_raw : '0;" % (args.port, args.valid, args.port))
    lines.append("endmodule")

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, wrapper + ".sv")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "files.f"), "w") as handle:
        for source in args.source + [args.file]:
            handle.write(os.path.abspath(source) + "\n")
        handle.write(os.path.abspath(path) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
