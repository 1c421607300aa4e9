#!/usr/bin/env python3
# merge the coverage data of make test, report lines, branches and cover points
import argparse
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
BRANCH_COMMENTS = {"if", "elsif", "else", "case"}
COVER_LABEL = re.compile(r"^\s*(cp_\w+)\s*:\s*cover\s+property\b", re.M)


def read_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            words = line.split(None, 1)
            if words:
                known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


def read_exclusions(path, shipped, problems):
    exclusions = []
    for number, line in enumerate(open(path), 1):
        if not line.strip():
            continue
        match = re.match(r"^(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$", line.rstrip("\n"))
        if not match or match.group(1) not in shipped:
            problems.append(f"{path}:{number}: not a shipped file, a line range and a reason: {line.strip()}")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions.append({"file": match.group(1), "first": first, "last": last,
                           "reason": match.group(4), "used": False, "where": f"{path}:{number}"})
    return exclusions


def excluded(exclusions, file, line):
    for exclusion in exclusions:
        if exclusion["file"] == file and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] = True
            return True
    return False


def parse_lines(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def read_points(path, problems):
    points = {}
    for number, line in enumerate(open(path, encoding="latin-1"), 1):
        line = line.rstrip("\n")
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            problems.append(f"{path}:{number}: unparsed line: {line[:80]}")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            if "\x02" not in item:
                problems.append(f"{path}:{number}: unparsed field: {item[:40]}")
                continue
            key, value = item.split("\x02", 1)
            fields[key] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            problems.append(f"{path}:{number}: point without file, line or type")
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
               fields.get("S", ""))
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--covers", required=True, help="glob of the cover-point checkers")
    parser.add_argument("--none", default="", help="tests that write no data")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    problems = []
    misses = []
    known = read_known(args.known)
    shipped = [line.strip() for line in open(args.filelist) if line.strip() and not line.startswith("#")]
    none = set(args.none.split())

    # every test must have run and every simulation must have left its data
    files = []
    for test in args.tests:
        if not os.path.exists(os.path.join(args.build, "results", test)):
            problems.append(f"{test} did not run")
            continue
        if test in none:
            continue
        data = os.path.join(args.build, test, "coverage.dat")
        if os.path.exists(data) and os.path.getsize(data) > 0:
            files.append(data)
        else:
            misses.append((f"coverage-data-{test}", f"{test} ran but wrote no coverage data"))
    if not files:
        problems.append("no coverage data")

    # merge, lcov and annotated sources
    out = os.path.join(args.build, "coverage")
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    if files:
        list_file = os.path.join(out, "inputs.txt")
        with open(list_file, "w") as handle:
            handle.write("\n".join(files) + "\n")
        for command in (["verilator_coverage", "--write", merged] + files,
                        ["verilator_coverage", "--write-info", os.path.join(out, "coverage.info"), merged],
                        ["verilator_coverage", "--annotate", os.path.join(out, "annotate"), "--annotate-all",
                         "--annotate-points", merged]):
            result = subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
            if result.returncode != 0:
                problems.append(f"{command[0]} {command[1]} failed: {result.stderr.strip()[:200]}")
    points = read_points(merged, problems) if os.path.exists(merged) else {}

    # line and branch figures of the shipped rtl
    exclusions = read_exclusions(args.exclusions, shipped, problems)
    lines = {unit: {} for unit in shipped}
    branches = {unit: {} for unit in shipped}
    users = {}
    for (file, line, column, kind, comment, spec), count in points.items():
        if kind == "user":
            users[comment] = users.get(comment, 0) + count
            continue
        if file not in lines:
            continue
        for covered in parse_lines(spec):
            if not excluded(exclusions, file, covered):
                lines[file][covered] = lines[file].get(covered, 0) + count
        if kind == "branch" or (kind == "line" and comment in BRANCH_COMMENTS):
            if not excluded(exclusions, file, line):
                branch = (line, column, comment)
                branches[file][branch] = branches[file].get(branch, 0) + count
    for exclusion in exclusions:
        if not exclusion["used"]:
            problems.append(f"{exclusion['where']}: exclusion matches no point")

    totals = [0, 0, 0, 0]
    print(f"{'unit':<16} {'lines':>16} {'branches':>16}")
    for file in shipped:
        line_hit = sum(1 for count in lines[file].values() if count)
        branch_hit = sum(1 for count in branches[file].values() if count)
        line_all = len(lines[file])
        branch_all = len(branches[file])
        totals = [totals[0] + line_hit, totals[1] + line_all, totals[2] + branch_hit, totals[3] + branch_all]
        unit = os.path.basename(file)[:-2]
        if not line_all and not branch_all:
            print(f"{unit:<16} no line or branch point")
            continue
        print(f"{unit:<16} {line_hit:>6}/{line_all:<5} {percent(line_hit, line_all):5.1f}%"
              f" {branch_hit:>6}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':<16} {totals[0]:>6}/{totals[1]:<5} {line_total:5.1f}%"
          f" {totals[2]:>6}/{totals[3]:<5} {branch_total:5.1f}%")
    if line_total < TARGET:
        misses.append(("coverage-line", f"lines {line_total:.1f}%, target {TARGET:.0f}%"))
    if branch_total < TARGET:
        misses.append(("coverage-branch", f"branches {branch_total:.1f}%, target {TARGET:.0f}%"))

    # the test plan's cover points, named cp_ in their checkers
    names = []
    for path in sorted(glob.glob(args.covers)):
        names += COVER_LABEL.findall(open(path).read())
    if not names:
        problems.append(f"no cover points in {args.covers}")
    hit = 0
    for name in names:
        count = users.get(name, 0)
        if count:
            hit += 1
            print(f"hit     {name} ({count})")
        else:
            print(f"missed  {name}")
            misses.append((f"cover-{name}", "cover point not reached"))
    print(f"cover points: {hit} of {len(names)} hit")

    # a miss listed in the known-issues file is reported without failing
    failed = bool(problems)
    for problem in problems:
        print(f"error: {problem}")
    for name, text in misses:
        if name in known:
            print(f"known issue: {name} ({text})")
        else:
            print(f"failed: {name} ({text})")
            failed = True
    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"cover points {hit} of {len(names)}, {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
