#!/usr/bin/env python3
"""Hierarchical Verilator build of a synthesized netlist.

read_slang elaborates every instance into a module of its own, named after
its instance path (\\lh_axi_fifo$lh_top.g_port[0].u_axi.u_r.u_out), so each
kept module has one instance and Verilator inlines the whole netlist into one
module. This script gives every module a plain name, merges modules whose
bodies are the same text, and writes a Verilator configuration that makes
each module of at least --min-cells cells a hierarchical block, built on its
own.

Every module goes to a file of its own in the --output folder, which the
build reads as a library (-y). Verilator parses every source file it is given
in each block's build, so with the netlist in one file every block took
3.2 GB and most of a minute to parse it.
"""

import argparse
import collections
import hashlib
import os
import re
import sys

MODULE = re.compile(r"^module (\\\S+|\w+)\s*\(")
ESCAPED = re.compile(r"\\(lh_\S+)")


def plain_name(escaped):
    """lh_axi_fifo__g_port_0_u_axi_u_r_u_out from the escaped slang name"""
    base, _, path = escaped.partition("$")
    path = path.split(".", 1)[1] if "." in path else ""
    path = re.sub(r"\W+", "_", path).strip("_")
    return f"{base}__{path}" if path else base


def read_modules(path):
    modules = collections.OrderedDict()
    name, lines = None, []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                name, lines = match.group(1), [line]
                continue
            if name is None:
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = lines
                name = None
    if name is not None:
        raise SystemExit(f"{path}: module {name} has no endmodule")
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    parser.add_argument("--output", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--min-cells", type=int, default=2000)
    args = parser.parse_args()

    modules = read_modules(args.netlist)
    if not modules:
        raise SystemExit(f"{args.netlist}: no module")
    rename = {n: plain_name(n[1:]) if n.startswith("\\") else n for n in modules}
    if len(set(rename.values())) != len(rename):
        raise SystemExit("two modules map to one plain name")

    def rewrite(line):
        return ESCAPED.sub(lambda m: rename.get("\\" + m.group(1), m.group(0)), line)

    # same body after renaming: one module for all its instances, repeated
    # until parents whose children were merged are merged too
    merged = {}

    def final(line):
        line = rewrite(line)
        match = re.match(r"^(\s+)(lh_\w+)(\s)", line)
        if match and match.group(2) in merged:
            line = match.group(1) + merged[match.group(2)] + line[match.end(2):]
        return line

    while True:
        bodies = {}
        found = {}
        for name, lines in modules.items():
            if rename[name] in merged:
                continue
            body = "".join(final(line) for line in lines[1:])
            digest = hashlib.sha1(body.encode()).hexdigest()
            if name.startswith("\\") and digest in bodies:
                found[rename[name]] = bodies[digest]
            else:
                bodies[digest] = rename[name]
        if not found:
            break
        merged.update(found)

    # one file per module, old files removed
    os.makedirs(args.output, exist_ok=True)
    for old in os.listdir(args.output):
        if old.endswith(".v"):
            os.remove(os.path.join(args.output, old))

    blocks = []
    for name, lines in modules.items():
        if rename[name] in merged:
            continue
        cells = sum(1 for line in lines if re.match(r"^  \S+ \S+ \($", line))
        path = os.path.join(args.output, rename[name] + ".v")
        with open(path, "w", encoding="utf-8") as out:
            out.write(f"module {rename[name]} (" + lines[0].split("(", 1)[1])
            for line in lines[1:]:
                out.write(final(line))
        if cells >= args.min_cells and rename[name] != "lh_top":
            blocks.append((rename[name], cells))

    with open(args.config, "w", encoding="utf-8") as out:
        out.write("`verilator_config\n")
        for name, _ in blocks:
            out.write(f'hier_block -module "{name}"\n')

    print(f"{len(modules)} modules, {len(merged)} merged into a copy, "
          f"{len(blocks)} blocks of {args.min_cells} cells or more "
          f"({sum(c for _, c in blocks)} cells)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
