#!/usr/bin/env python3
"""Plain functional Verilog models of the ASAP7 standard cells, written from their Liberty files.

Verilator expands the specify blocks, delayed nets and UDP flops of the stock models in every
instance, and the reduced netlist then needs more memory to build than the machine has.
"""

import argparse
import glob
import gzip
import re
import sys

LIBS = ("AO", "OA", "INVBUF", "SIMPLE", "SEQ")


def read_liberty(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def parse_cells(text):
    cells = {}
    cell = None
    groups = []
    for line in text.splitlines():
        line = line.split("/*")[0].strip()
        if not line:
            continue

        # group openings
        match = re.match(r"(\w+)\s*\(([^)]*)\)\s*\{$", line)
        if match:
            kind, name = match.group(1), match.group(2).strip().strip('"')
            groups.append((kind, name))
            if kind == "cell" and len(groups) == 2:
                cell = {"name": name, "pins": {}, "seq": None, "icg": None}
                cells[name] = cell
            elif cell is not None and len(groups) == 3 and kind == "pin":
                cell["pins"][name] = {}
            elif cell is not None and len(groups) == 3 and kind in ("ff", "latch", "statetable"):
                cell["seq"] = {"kind": kind, "vars": [v.strip() for v in name.split(",")]}
            continue
        if line.endswith("{"):
            groups.append(("other", ""))
            continue
        if line.startswith("}"):
            groups.pop()
            if len(groups) < 2:
                cell = None
            continue

        # attributes of a cell, its pins and its ff or latch
        match = re.match(r"(\w+)\s*:\s*(.*?)\s*;$", line)
        if not match or cell is None:
            continue
        key, value = match.group(1), match.group(2).strip('"')
        if len(groups) == 2 and key == "clock_gating_integrated_cell":
            cell["icg"] = value
        elif len(groups) == 3 and groups[-1][0] == "pin" and key in ("direction", "function"):
            cell["pins"][groups[-1][1]][key] = value
        elif len(groups) == 3 and groups[-1][0] in ("ff", "latch"):
            cell["seq"][key] = value
    return cells


def expression(text):
    if not re.fullmatch(r"[\w\s!*+^()]+", text):
        raise ValueError("function %r" % text)
    text = text.replace("!", "~").replace("*", "&").replace("+", "|")
    return re.sub(r"\b([01])\b", r"1'b\1", text)


def edge(text):
    text = text.strip()
    if re.fullmatch(r"!\s*\w+", text):
        return "negedge", text[1:].strip(), "!" + text[1:].strip()
    if re.fullmatch(r"\w+", text):
        return "posedge", text, text
    raise ValueError("edge %r" % text)


def model(cell, prefix):
    name = cell["name"]
    inputs = sorted(p for p, a in cell["pins"].items() if a.get("direction") == "input")
    outputs = sorted(p for p, a in cell["pins"].items() if a.get("direction") == "output")
    lines = ["module %s%s (" % (prefix, name)]
    ports = ["    input wire %s" % p for p in inputs] + ["    output wire %s" % p for p in outputs]
    lines.append(",\n".join(ports))
    lines.append(");")
    seq = cell["seq"]

    # clock gate: enable latched while the clock is low
    if cell["icg"]:
        if cell["icg"] != "latch_posedge_precontrol" or inputs != ["CLK", "ENA", "SE"]:
            raise ValueError("%s: clock gate %s" % (name, cell["icg"]))
        lines += ["  reg enable_latch;",
                  "  always @(CLK or ENA or SE) if (!CLK) enable_latch = ENA | SE;",
                  "  assign GCLK = CLK & enable_latch;",
                  "endmodule", ""]
        return "\n".join(lines)

    if seq is not None and seq["kind"] == "ff":
        state, inverse = seq["vars"]
        clock_edge, clock, _ = edge(seq["clocked_on"])
        # an edge-triggered block misses the release of one of clear and preset while the
        # other is held, so such a flop gets no model and a netlist that uses it fails to build
        if "clear" in seq and "preset" in seq:
            return None
        events = ["%s %s" % (clock_edge, clock)]
        branches = []
        for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if key in seq:
                async_edge, pin, condition = edge(seq[key])
                events.append("%s %s" % (async_edge, pin))
                branches.append((condition, value))
        lines.append("  reg %s;" % state)
        lines.append("  always @(%s)" % " or ".join(events))
        first = True
        for condition, value in branches:
            lines.append("    %sif (%s) %s <= %s;" % ("" if first else "else ", expression(condition), state, value))
            first = False
        lines.append("    %s%s <= %s;" % ("" if first else "else ", state, expression(seq["next_state"])))
        lines.append("  wire %s = ~%s;" % (inverse, state))
    elif seq is not None and seq["kind"] == "latch":
        state, inverse = seq["vars"]
        if set(seq) & {"clear", "preset"}:
            raise ValueError("%s: latch with clear or preset" % name)
        lines.append("  reg %s;" % state)
        lines.append("  always @* if (%s) %s = %s;" % (expression(seq["enable"]), state,
                                                       expression(seq["data_in"])))
        lines.append("  wire %s = ~%s;" % (inverse, state))
    elif seq is not None:
        raise ValueError("%s: %s" % (name, seq["kind"]))

    for pin in outputs:
        function = cell["pins"][pin].get("function")
        if function is None:
            raise ValueError("%s: output %s has no function" % (name, pin))
        lines.append("  assign %s = %s;" % (pin, expression(function)))
    lines += ["endmodule", ""]
    return "\n".join(lines)


def check_bench(cells, prefix):
    lines = ["module tb_lh_gate_cells;", "  integer errors = 0;", "  integer step;", "  reg clk = 1'b0;"]
    body = []
    for index, cell in enumerate(cells):
        name = cell["name"]
        inputs = sorted(p for p, a in cell["pins"].items() if a.get("direction") == "input")
        outputs = sorted(p for p, a in cell["pins"].items() if a.get("direction") == "output")
        width = len(inputs)
        lines.append("  reg [%d:0] in%d;" % (max(width, 1) - 1, index))
        for pin in outputs:
            lines.append("  wire stock%d_%s, light%d_%s;" % (index, pin, index, pin))
        for kind, module in (("stock", name), ("light", prefix + name)):
            connections = [".%s(in%d[%d])" % (p, index, bit) for bit, p in enumerate(inputs)]
            connections += [".%s(%s%d_%s)" % (p, kind, index, p) for p in outputs]
            lines.append("  %s %s%d (%s);" % (module, kind, index, ", ".join(connections)))
        compare = " || ".join("stock%d_%s !== light%d_%s" % (index, p, index, p) for p in outputs)
        message = '$display("ERROR %s step %%0d inputs %%b", step, in%d)' % (name, index)
        sequential = cell["seq"] is not None or cell["icg"] is not None
        body.append((index, width, sequential, compare, message, name))

    # combinational cells over every input value, sequential ones under random inputs
    lines.append("  initial begin")
    for index, width, sequential, compare, message, name in body:
        if not sequential:
            lines.append("    for (step = 0; step < %d; step = step + 1) begin" % (1 << width))
            lines.append("      in%d = step;" % index)
            lines.append("      #1;")
            lines.append("      if (%s) begin errors = errors + 1; %s; end" % (compare, message))
            lines.append("    end")
    lines.append("    for (step = 0; step < 4000; step = step + 1) begin")
    for index, width, sequential, compare, message, name in body:
        if sequential:
            lines.append("      in%d = $random;" % index)
    lines.append("      #1;")
    for index, width, sequential, compare, message, name in body:
        if sequential:
            lines.append("      if (step > 64 && (%s)) begin errors = errors + 1; %s; end" % (compare, message))
    lines.append("    end")
    lines.append('    if (errors == 0) $display("TEST PASSED");')
    lines.append('    else $display("TEST FAILED: %0d mismatches", errors);')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib-dir", required=True, help="platforms/asap7/lib/NLDM of the flow")
    parser.add_argument("--output", required=True)
    parser.add_argument("--prefix", default="", help="prepended to every module name")
    parser.add_argument("--check", help="also write a testbench that compares each model with the stock one")
    args = parser.parse_args()

    cells = {}
    for lib in LIBS:
        paths = sorted(glob.glob("%s/asap7sc7p5t_%s_RVT_TT_nldm_*.lib*" % (args.lib_dir, lib)))
        if len(paths) != 1:
            sys.exit("expected one %s library in %s, found %d" % (lib, args.lib_dir, len(paths)))
        cells.update(parse_cells(read_liberty(paths[0])))

    # physical-only cells have no output
    text = ["// generated by dv/gate/lh_gate_cells.py from the ASAP7 RVT TT Liberty files"]
    kept = []
    for name, cell in sorted(cells.items()):
        if not any(a.get("direction") == "output" for a in cell["pins"].values()):
            continue
        try:
            verilog = model(cell, args.prefix)
        except ValueError as error:
            sys.exit("cannot model %s" % error)
        if verilog is None:
            print("left out %s" % name)
            continue
        text.append(verilog)
        kept.append(cell)
    with open(args.output, "w") as handle:
        handle.write("\n".join(text))
    if args.check:
        with open(args.check, "w") as handle:
            handle.write(check_bench(kept, args.prefix))
    print("%d cell models written to %s" % (len(kept), args.output))


if __name__ == "__main__":
    main()
