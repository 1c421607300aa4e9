#!/usr/bin/env python3
"""Layout figures of make pnr, one table row per unit.

Usage: pnr_report.py BUILD_DIR LAYOUT...

A layout is a unit name (lh_csr), the unit name with _reduced for a unit
laid out at its reduced size of syn/sizes.mk (lh_sched_reduced), or a module
name with _shell for its logic outside the units (lh_subch_shell). Reads, for
each layout, BUILD_DIR/pnr_LAYOUT/reports/asap7/unit_LAYOUT/base/
lh_pnr_summary.txt (syn/pnr_sta.tcl) and 5_route_drc.rpt, and the detailed
router's log 5_2_route.log. A layout that names no module of rtl/ is an error. A missing report or figure, or a line of the
summary or of the DRC report that no rule accepts, an empty layout, a slack
that no path sets, or constraints that leave an endpoint, flop or port
untimed, is an error (status 1). A unit with an unrouted net, a router DRC
violation, a negative slack or a failing endpoint fails (status 2).
"""

import os
import re
import sys

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as f:
        return f.read().splitlines()


SUMMARY_RULES = [
    (re.compile(r"^(nets|unrouted|cells|macros) (\d+)$"), lambda m: (m.group(1), int(m.group(2)))),
    (re.compile(r"^(area|core_area) (-?[0-9.]+)$"), lambda m: (m.group(1), float(m.group(2)))),
    (re.compile(r"^(setup|hold) (WC|BC) (-?[0-9.]+(?:e[-+]?[0-9]+)?) (-?[0-9.]+(?:e[-+]?[0-9]+)?)$"),
     lambda m: (f"{m.group(1)}_{m.group(2)}", (float(m.group(3)), float(m.group(4))))),
    (re.compile(r"^violations (setup|hold) (\d+)$"), lambda m: (f"violations_{m.group(1)}", int(m.group(2)))),
    (re.compile(r"^constraints (complete|incomplete)$"), lambda m: ("constraints", m.group(1))),
]

# the timer gives a slack of about 1e30 where no path is constrained
NO_PATH = 1e20


def parse_summary(path):
    values = {}
    for lineno, line in enumerate(read_lines(path), 1):
        for rule, value in SUMMARY_RULES:
            m = rule.match(line)
            if m:
                key, item = value(m)
                values[key] = item
                break
        else:
            raise ReportError(f"{path}:{lineno}: unparsed line: {line}")
    wanted = ["nets", "unrouted", "cells", "macros", "area", "core_area", "violations_setup",
              "violations_hold", "constraints"]
    wanted += [f"{check}_{corner}" for check in ("setup", "hold") for corner in CORNERS]
    for key in wanted:
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    if values["cells"] == 0 or values["nets"] == 0:
        raise ReportError(f"{path}: no cells or no routed nets")
    if values["constraints"] != "complete":
        raise ReportError(f"{path}: constraints leave endpoints, flops or ports untimed (see lh_pnr_sta.log)")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if abs(values[f"{check}_{corner}"][0]) >= NO_PATH:
                raise ReportError(f"{path}: no {check} path timed at {corner}")
    return values


# the detailed router writes one entry per violation, an empty file when clean
DRC_RULES = [
    re.compile(r"^\s*violation type: .+$"),
    re.compile(r"^\s*srcs:.*$"),
    re.compile(r"^\s*bbox = \( -?[0-9.]+, -?[0-9.]+ \) - \( -?[0-9.]+, -?[0-9.]+ \) on Layer \S+$"),
    re.compile(r"^\s*$"),
]


def parse_drc(path):
    count = 0
    for lineno, line in enumerate(read_lines(path), 1):
        if not any(rule.match(line) for rule in DRC_RULES):
            raise ReportError(f"{path}:{lineno}: unparsed line: {line}")
        if "violation type:" in line:
            count += 1
    return count


def parse_route_log(path):
    """violations after the last iteration of the detailed router"""
    last = None
    done = False
    for line in read_lines(path):
        m = re.match(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$", line)
        if m:
            last = int(m.group(1))
        if line.startswith("[INFO DRT-0198] Complete detail routing."):
            done = True
    if not done or last is None:
        raise ReportError(f"{path}: detailed routing did not complete")
    return last


def unit_size(root, layout):
    """(unit, size) of a layout name, checked against the rtl folder"""
    unit, size = layout, "full"
    for suffix in ("_reduced", "_shell"):
        if layout.endswith(suffix):
            unit, size = layout[: -len(suffix)], suffix[1:]
    if not os.path.isfile(os.path.join(root, "rtl", f"{unit}.v")):
        raise ReportError(f"no unit {unit} in rtl/")
    return unit, size


def unit_row(build, unit):
    name = f"unit_{unit}"
    work = os.path.join(build, f"pnr_{unit}")
    reports = os.path.join(work, "reports", "asap7", name, "base")
    logs = os.path.join(work, "logs", "asap7", name, "base")
    values = parse_summary(os.path.join(reports, "lh_pnr_summary.txt"))
    drc = parse_drc(os.path.join(reports, "5_route_drc.rpt"))
    logged = parse_route_log(os.path.join(logs, "5_2_route.log"))
    if drc != logged:
        raise ReportError(f"{unit}: {drc} violations in the DRC report, {logged} in the router log")
    values["drc"] = drc
    return values


def slack(value):
    return f"{value:.1f}"


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 1
    build = argv[1]
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
    header = ("unit", "size", "cells", "macros", "area um2", "nets", "unrouted", "DRC",
              "setup WC", "hold WC", "setup BC", "hold BC", "result")
    print(" | ".join(header))
    status = 0
    for layout in argv[2:]:
        try:
            unit, size = unit_size(root, layout)
            v = unit_row(build, layout)
        except ReportError as error:
            print(f"{layout} | error: {error}")
            status = 1
            continue
        slacks = [v[f"{check}_{corner}"][0] for corner in CORNERS for check in ("setup", "hold")]
        negative = [v[f"{check}_{corner}"][1] for corner in CORNERS for check in ("setup", "hold")]
        met = (v["unrouted"] == 0 and v["drc"] == 0 and all(s >= 0 for s in slacks)
               and all(t >= 0 for t in negative)
               and v["violations_setup"] == 0 and v["violations_hold"] == 0)
        if not met and status == 0:
            status = 2
        row = [unit, size, str(v["cells"]), str(v["macros"]), f"{v['area']:.1f}", str(v["nets"]),
               str(v["unrouted"]), str(v["drc"])] + [slack(s) for s in slacks]
        row.append("met" if met else "not met")
        print(" | ".join(row))
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
