#!/usr/bin/env python3
"""Summary of make synth: cells and area by unit, macros, slack and failing paths.

Usage: syn_report.py [--unit MODULE] REPORTS_DIR RESULTS_DIR

With --unit, the synthesis and timing of that module alone are summarized.

Reads REPORTS_DIR/synth_stat.txt (Yosys stat), RESULTS_DIR/1_2_yosys.v (to map
instance paths to modules) and REPORTS_DIR/lh_sta_{summary,failing,worst}.txt
(syn/sta.tcl). A missing report or a line that no rule below accepts is an
error: the script prints it and exits with status 1.
"""

import collections
import os
import re
import sys

MACRO_PREFIX = "fakeregfile_"
# modules that are part of the unit that instantiates them
HELPERS = {"lh_ram_1r1w", "lh_sync", "lh_clock_gate"}


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8") as f:
        return f.read().splitlines()


def base_name(module):
    """lh_axi from $paramod\\lh_axi\\PORT=... or $paramod$hash\\lh_axi"""
    name = module.lstrip("\\")
    if name.startswith("$paramod"):
        parts = name.split("\\")
        if len(parts) < 2:
            raise ReportError(f"unknown module name {module}")
        name = parts[1]
    # slang names each elaborated instance module$instance.path
    return name.split("$", 1)[0]


def unit_of(module, units):
    """the unit is the shortest RTL module name that the base name extends"""
    name = base_name(module)
    best = None
    for u in units:
        if name == u or name.startswith(u + "_"):
            if best is None or len(u) < len(best):
                best = u
    if best is None or best == "lh_top" and name != "lh_top":
        return name
    return best


# ---------------------------------------------------------------- yosys stat
# the stat columns print large areas as 1.47E+03, so areas come from the
# "Chip area" lines and the columns are only used for counts
NUMBER = r"(\d+|-)"
AREA = r"([0-9.]+(?:E[+-]\d+)?|-)"
STAT_KINDS = {"wires", "wire bits", "public wires", "public wire bits", "ports",
              "port bits", "memories", "memory bits", "processes", "cells",
              "submodules"}
STAT_IGNORE = [
    re.compile(r"^\s*$"),
    re.compile(r"^Found gzip magic in file `.+', decompressing using zlib\.$"),
    re.compile(r"^\d+\. Printing statistics\.$"),
    re.compile(r"^\s+\+-+(Local )?Count(, excluding submodules| including submodules)\.$"),
    re.compile(r"^\s+\|\s+\+-(Local )?Area(, excluding submodules| including submodules)\.$"),
    re.compile(r"^\s+\|\s+\|\s*$"),
    re.compile(r"^\s+of which used for sequential elements: [0-9.]+ \([0-9.]+%\)$"),
]
STAT_KIND_ROW = re.compile(r"^\s+" + NUMBER + r"\s+" + AREA + r" (" + "|".join(STAT_KINDS) + r")$")
STAT_ITEM_ROW = re.compile(r"^\s+(\d+)\s+" + AREA + r"   (\S+)$")
STAT_TOTAL_ROW = re.compile(r"^\s+(\d+)\s+" + AREA + r"\s+(\S+)$")


def parse_stat(path):
    """per module: own cell count, own area, cell types and submodule counts"""
    modules = {}
    top = None
    top_cells = None
    top_area = None
    section = None
    kind = None
    for lineno, line in enumerate(read_lines(path), 1):
        m = re.match(r"^=== (.+) ===$", line)
        if m:
            section = "hierarchy" if m.group(1) == "design hierarchy" else m.group(1)
            if section != "hierarchy":
                modules[section] = {"cells": None, "area": None, "types": {}, "subs": {}}
            kind = None
            continue
        if any(p.match(line) for p in STAT_IGNORE):
            continue
        m = re.match(r"^\s+Area for cell type (\S+) is unknown!$", line)
        if m:
            raise ReportError(f"{path}:{lineno}: cell without area {m.group(1)}")
        m = re.match(r"^\s+Chip area for (top )?module '(.+)': ([0-9.]+)$", line)
        if m and section is not None:
            name = m.group(2).lstrip("\\")
            if m.group(1):
                top_area = float(m.group(3))
            elif name in modules:
                modules[name]["area"] = float(m.group(3))
            else:
                raise ReportError(f"{path}:{lineno}: area of unknown module {name}")
            continue
        m = STAT_KIND_ROW.match(line)
        if m and section is not None:
            kind = m.group(3)
            if kind == "cells":
                count = 0 if m.group(1) == "-" else int(m.group(1))
                if section == "hierarchy":
                    top_cells = count
                else:
                    modules[section]["cells"] = count
            continue
        m = STAT_ITEM_ROW.match(line)
        if m and section == "hierarchy" and kind in ("cells", "submodules"):
            continue
        if m and section is not None and kind in ("cells", "submodules"):
            table = "types" if kind == "cells" else "subs"
            modules[section][table][m.group(3)] = int(m.group(1))
            continue
        m = STAT_TOTAL_ROW.match(line)
        if m and section == "hierarchy" and kind is None:
            if top is None:
                top = m.group(3)
            continue
        raise ReportError(f"{path}:{lineno}: unparsed line: {line}")
    for name, info in modules.items():
        if info["cells"] is None or info["area"] is None:
            raise ReportError(f"{path}: module {name} has no cell count or area")
    # a design without submodules has no hierarchy section
    if top is None and len(modules) == 1:
        top = next(iter(modules))
        top_cells = modules[top]["cells"]
        top_area = modules[top]["area"]
    if not modules or top is None or top_area is None or top_cells is None:
        raise ReportError(f"{path}: no statistics found")
    return modules, top, top_cells, top_area


# ------------------------------------------------------- netlist hierarchy
def parse_instances(path, modules):
    """instance name -> module, per module, for the kept (non-cell) submodules"""
    kept = set(modules)
    insts = collections.defaultdict(dict)
    current = None
    mod_re = re.compile(r"^module (\S+)\s*\(")
    inst_re = re.compile(r"^\s+(\S+)\s+(\S+)\s+\($")
    for line in read_lines(path):
        m = mod_re.match(line)
        if m:
            current = m.group(1).lstrip("\\")
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        if current is None:
            continue
        m = inst_re.match(line)
        if m:
            ref = m.group(1).lstrip("\\")
            if ref in kept:
                insts[current][m.group(2).lstrip("\\")] = ref
    return insts


def instance_paths(top, insts):
    """every kept instance path below top, as (path, module)"""
    paths = [("", top)]
    stack = [("", top)]
    while stack:
        prefix, mod = stack.pop()
        for name, ref in insts.get(mod, {}).items():
            path = f"{prefix}{name}/"
            paths.append((path, ref))
            stack.append((path, ref))
    return paths


def module_of_pin(pin, paths):
    """the module of the deepest kept instance whose path starts the name"""
    parts = pin.split("/")
    for depth in range(len(parts) - 1, -1, -1):
        prefix = "".join(p + "/" for p in parts[:depth])
        if prefix in paths:
            return paths[prefix]
    return None


# ------------------------------------------------------------------ timing
def parse_sta_summary(path):
    values = {}
    for lineno, line in enumerate(read_lines(path), 1):
        m = re.match(r"^(corner|abc_script|clock_period|wns|tns|setup_violations) (\S+)$", line)
        if not m:
            raise ReportError(f"{path}:{lineno}: unparsed line: {line}")
        values[m.group(1)] = m.group(2)
    for key in ("corner", "abc_script", "clock_period", "wns", "tns", "setup_violations"):
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    return values


PORT_KINDS = ("input", "output", "inout")


def instance(pin, kind):
    """a port name, or the instance of a cell pin as the full reports name it"""
    if kind in PORT_KINDS:
        return pin
    return pin.rsplit("/", 1)[0]


def parse_failing(path):
    rows = []
    for lineno, line in enumerate(read_lines(path), 1):
        if not line.strip() or re.match(r"^-+(\s+-+)*$", line.strip()):
            continue
        if re.match(r"^\s*Startpoint\s+Endpoint\s+Slack\s*$", line):
            continue
        if line.strip() == "No paths found.":
            continue
        m = re.match(r"^(\S+) \((\S+)\)\s+(\S+) \((\S+)\)\s+(-?[0-9.]+)( \(VIOLATED\))?$", line)
        if not m:
            raise ReportError(f"{path}:{lineno}: unparsed line: {line}")
        rows.append((instance(m.group(1), m.group(2)), instance(m.group(3), m.group(4)),
                     float(m.group(5)), m.group(2) in PORT_KINDS, m.group(4) in PORT_KINDS))
    return rows


def parse_worst(path):
    """cells on each fully reported path, by (start, end)"""
    cells = {}
    start = end = None
    count = 0
    pin_row = re.compile(r"^\s+(\d+)?\s+-?[0-9.]+\s+-?[0-9.]+ [v^] (\S+) \((\S+)\)$")
    for line in read_lines(path):
        m = re.match(r"^Startpoint: (\S+)", line)
        if m:
            start, end, count = m.group(1), None, 0
            continue
        m = re.match(r"^Endpoint: (\S+)", line)
        if m:
            end = m.group(1)
            continue
        m = pin_row.match(line)
        if m and m.group(1) and "/" in m.group(2):
            count += 1
            continue
        if re.match(r"^\s+-?[0-9.]+\s+slack \((VIOLATED|MET)\)$", line) and start and end:
            cells[(start, end)] = count
    return cells


def stem(pin):
    """a register or port name without bit indices"""
    name = re.sub(r"\[\d+\]", "[*]", pin)
    name = re.sub(r"_\d+_$", "", name)
    name = re.sub(r"\$_[A-Z0-9_]+_", "", name)
    return name


def main():
    args = sys.argv[1:]
    expected_top = "lh_top"
    unit_only = False
    if len(args) == 4 and args[0] == "--unit":
        expected_top = args[1]
        unit_only = True
        args = args[2:]
    if len(args) != 2:
        print(__doc__, file=sys.stderr)
        return 2
    reports, results = args
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
    units = [os.path.splitext(os.path.basename(f))[0]
             for f in read_lines(os.path.join(root, "rtl", "lh_top.f"))
             if f.strip() and not f.startswith("#")]

    modules, top, top_cells, top_area = parse_stat(os.path.join(reports, "synth_stat.txt"))
    if base_name(top) != expected_top:
        raise ReportError(f"synth_stat.txt: top module is {top}")

    # instance counts of each kept module, and its unit: helpers such as the RAM
    # wrapper count toward the unit that instantiates them
    inst_count = collections.Counter({top: 1})
    mod_unit = {top: unit_of(top, units)}
    order = [top]
    seen = {top}
    while order:
        mod = order.pop(0)
        for sub, n in modules[mod]["subs"].items():
            if sub not in modules:
                raise ReportError(f"synth_stat.txt: submodule {sub} has no statistics")
            inst_count[sub] += inst_count[mod] * n
            if sub not in seen:
                seen.add(sub)
                order.append(sub)
                u = unit_of(sub, units)
                mod_unit[sub] = mod_unit[mod] if u in HELPERS else u

    by_unit = collections.OrderedDict()
    macros = collections.Counter()
    macros_by_unit = collections.Counter()
    for mod, info in modules.items():
        k = inst_count[mod]
        if k == 0:
            continue
        u = mod_unit[mod]
        cells, area = by_unit.get(u, (0, 0.0))
        by_unit[u] = (cells + k * info["cells"], area + k * info["area"])
        for t, n in info["types"].items():
            if t.startswith(MACRO_PREFIX):
                macros[t] += k * n
                macros_by_unit[u] += k * n

    total_cells = sum(c for c, _ in by_unit.values())
    total_area = sum(a for _, a in by_unit.values())
    if abs(total_area - top_area) > 0.01 * max(top_area, 1.0):
        raise ReportError(f"unit areas add up to {total_area:.1f}, stat says {top_area:.1f}")

    print("== cells and area by unit (instances included; std cells and macros)")
    print(f"{'unit':<16}{'cells':>10}{'area um2':>12}{'macros':>8}")
    for u, (c, a) in sorted(by_unit.items(), key=lambda x: -x[1][1]):
        print(f"{u:<16}{c:>10}{a:>12.1f}{macros_by_unit[u]:>8}")
    print(f"{'total':<16}{total_cells:>10}{total_area:>12.1f}{sum(macros.values()):>8}")
    if total_cells != top_cells:
        raise ReportError(f"unit cells add up to {total_cells}, stat says {top_cells}")
    print()
    print("== kept modules by RTL module (below-threshold children folded in)")
    kept = collections.OrderedDict()
    for mod in modules:
        if inst_count[mod] == 0:
            continue
        info = modules[mod]
        own = info["cells"]
        b = base_name(mod)
        n, c, a = kept.get(b, (0, 0, 0.0))
        kept[b] = (n + inst_count[mod], c + inst_count[mod] * own, a + inst_count[mod] * info["area"])
    print(f"{'module':<16}{'copies':>7}{'cells':>10}{'area um2':>12}")
    for b, (n, c, a) in sorted(kept.items(), key=lambda x: -x[1][2]):
        print(f"{b:<16}{n:>7}{c:>10}{a:>12.1f}")
    print()
    print("== macros")
    for t, n in sorted(macros.items()):
        print(f"{t:<22}{n:>5}")
    print(f"{'total':<22}{sum(macros.values()):>5}")
    print()

    summary = parse_sta_summary(os.path.join(reports, "lh_sta_summary.txt"))
    failing = parse_failing(os.path.join(reports, "lh_sta_failing.txt"))
    path_cells = parse_worst(os.path.join(reports, "lh_sta_worst.txt"))
    insts = parse_instances(os.path.join(results, "1_2_yosys.v"), modules)
    paths = dict(instance_paths(top, insts))

    print(f"== timing at corner {summary['corner']}, period {summary['clock_period']} ps,"
          f" ABC {summary['abc_script']} script")
    if summary["abc_script"] == "area":
        print("   (the area script maps for area, so these slacks are pessimistic)")
    if unit_only:
        print("   (ports budgeted by syn/unit.sdc, not by the neighbouring units)")
    print(f"worst slack {summary['wns']} ps (negative fails)")
    print(f"total negative slack {summary['tns']} ps")
    print(f"failing endpoints {summary['setup_violations']}")
    print()

    def where(name, is_port):
        if is_port:
            return "port"
        mod = module_of_pin(name, paths)
        if mod is None or mod not in mod_unit:
            raise ReportError(f"no module found for {name}")
        return mod_unit[mod]

    groups = collections.OrderedDict()
    for start, end, slack, start_port, end_port in failing:
        key = (where(start, start_port), stem(start), where(end, end_port), stem(end))
        if key not in groups:
            # cells on the worst path of the group, when it is among the full reports
            groups[key] = [slack, 0, path_cells.get((start, end))]
        groups[key][1] += 1
    print("== failing paths by start and end point (worst first; endpoints per group;")
    print("   cells on the worst path of the group where it is reported in full)")
    print(f"{'slack':>8} {'ends':>5} {'cells':>5}  start unit: start -> end unit: end")
    for (su, s, eu, e), (slack, n, c) in list(groups.items())[:40]:
        shown = "-" if c is None else str(c)
        print(f"{slack:>8.1f} {n:>5} {shown:>5}  {su}: {s} -> {eu}: {e}")
    if len(groups) > 40:
        print(f"... {len(groups) - 40} more groups")
    print()
    by_end_unit = collections.OrderedDict()
    for start, end, slack, _start_port, end_port in failing:
        u = where(end, end_port)
        if u not in by_end_unit:
            by_end_unit[u] = [slack, 0, start, end]
        by_end_unit[u][1] += 1
    print("== worst failing path per endpoint unit")
    for u, (slack, n, s, e) in by_end_unit.items():
        print(f"{u:<12}{slack:>8.1f} ps {n:>6} endpoints  {s} -> {e}")
    if int(summary["setup_violations"]) > 0 or failing or float(summary["wns"]) < 0:
        return 2
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as err:
        print(f"syn_report: {err}", file=sys.stderr)
        sys.exit(1)
