#!/usr/bin/env python3
# ============================================================================
# coverage_report.py
# Merge test coverage and check it against the targets
# ============================================================================

import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import BUILD_ROOT, ROOT, read_known, read_list, source_files  # noqa: E402

LINE_TARGET    = 90.0
BRANCH_TARGET  = 90.0
HEADER         = "# SystemC::Coverage-3"
RECORD         = re.compile(r"^C '(.*)' (\d+)$")
REQUIRED_KEYS  = ("f", "l", "t", "page")
BRANCH_KINDS   = ("if", "else", "cond_then", "cond_else")
OUT_DIR        = os.path.join(ROOT, "build", "coverage")
PLAN_NAME      = re.compile(r"``(kd_\w+_cover\.[\w*]+)``")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

def relative(path):
    return os.path.relpath(path, ROOT) if os.path.isabs(path) else os.path.normpath(path)


def read_points(path, problems):
    points = []
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != HEADER:
        problems.append(f"{relative(path)}: no coverage header")
        return points
    for number, text in enumerate(lines[1:], 2):
        match = RECORD.match(text)
        fields = {}
        if match:
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if not match or any(key not in fields for key in REQUIRED_KEYS) \
                or not fields["l"].isdigit():
            problems.append(f"{relative(path)}:{number}: unparsed line")
            continue
        fields["count"] = int(match.group(2))
        fields["f"] = relative(fields["f"])
        points.append(fields)
    return points


def span(point):
    lines = set()
    for part in filter(None, point.get("S", "").split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {int(point["l"])}


# One exclusion a line: file:line or file:first-last, the kind (line, branch
# or both) and a reason
def read_exclusions(path, problems):
    exclusions = []
    if not os.path.exists(path):
        return exclusions
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 2)
            where = re.match(r"^(rtl/\S+\.sv):(\d+)(?:-(\d+))?$", words[0]) if words else None
            if len(words) < 3 or not where or words[1] not in ("line", "branch", "both"):
                problems.append(f"{relative(path)}:{number}: cannot parse exclusion")
                continue
            first = int(where.group(2))
            exclusions.append({"file": where.group(1), "first": first,
                               "last": int(where.group(3) or first), "kind": words[1],
                               "reason": words[2], "used": False,
                               "where": f"{relative(path)}:{number}"})
    return exclusions


def excluded(exclusions, kind, file, line):
    for item in exclusions:
        if item["file"] == file and item["first"] <= line <= item["last"] \
                and item["kind"] in (kind, "both"):
            item["used"] = True
            return True
    return False


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge and check test coverage")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage_exclusions.txt"))
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv", "coverage_known.txt"))
    parser.add_argument("--plan", default=os.path.join(ROOT, "doc", "testplan.rst"))
    options = parser.parse_args()
    problems = []

    # Every test of the list must have left data from its current build
    builds, tests = read_list(options.list)
    known_failures = read_known(options.known)
    data_dir = os.path.join(BUILD_ROOT, "coverage")
    files = []
    for test in [test for test in tests if builds[test["build"]]["coverage"]]:
        data = os.path.join(data_dir, test["name"] + ".dat")
        binary = os.path.join(BUILD_ROOT, test["build"], "sim")
        if not os.path.exists(data):
            if test["name"] not in known_failures:
                problems.append(f"{test['name']}: no coverage data, run make test first")
        elif not os.path.exists(binary) or os.path.getmtime(data) < os.path.getmtime(binary):
            problems.append(f"{test['name']}: coverage data is older than its build")
        else:
            files.append(data)
    if not files:
        print("coverage: no coverage data")
        return 1

    # Merge with verilator_coverage, then read the merged database
    os.makedirs(OUT_DIR, exist_ok=True)
    merged = os.path.join(OUT_DIR, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout.strip())
        print("coverage: verilator_coverage could not merge the data")
        return 1
    points = read_points(merged, problems)

    exclusions = read_exclusions(options.exclusions, problems)
    waivers = read_known(options.waivers)

    # Lines and branches of the design, instances folded together
    lines = {}
    branches = {}
    covers = {}
    for point in points:
        kind = point["t"]
        file = point["f"]
        if kind == "user":
            # Verilator folds the indices of a generate loop into one point,
            # so a cover point inside a loop cannot be reported by index
            if "__BRA__*__KET__" in point.get("h", ""):
                problems.append(f"{file}:{point['l']}: cover point in a generate loop")
            name = point["page"].split("/", 1)[-1] + "." + point.get("o", "?")
            covers[name] = covers.get(name, 0) + point["count"]
            continue
        if kind not in ("line", "branch"):
            problems.append(f"{file}:{point['l']}: unexpected coverage type '{kind}'")
            continue
        if not file.startswith("rtl/"):
            continue
        for number in span(point):
            key = (file, number)
            lines[key] = lines.get(key, 0) + point["count"]
        # Case items and the first arm of an else-if chain are line points
        # in Verilator, but they are branches here
        if kind == "branch" or point.get("o") in ("case", "elsif"):
            if kind == "branch" and point.get("o") not in BRANCH_KINDS:
                problems.append(f"{file}:{point['l']}: unexpected branch kind '{point.get('o')}'")
            key = (file, int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[key] = branches.get(key, 0) + point["count"]

    # Every miss goes to a list with its source line
    units = {}
    misses = []
    for (file, number), count in sorted(lines.items()):
        if excluded(exclusions, "line", file, number):
            continue
        unit = units.setdefault(file, [0, 0, 0, 0])
        unit[0] += 1
        unit[1] += count > 0
        if not count:
            misses.append((file, number, "line"))
    for (file, number, column, arm), count in sorted(branches.items()):
        if excluded(exclusions, "branch", file, number):
            continue
        unit = units.setdefault(file, [0, 0, 0, 0])
        unit[2] += 1
        unit[3] += count > 0
        if not count:
            misses.append((file, number, f"branch {arm} at column {column}"))
    with open(os.path.join(OUT_DIR, "missed.txt"), "w") as handle:
        sources = {}
        for file, number, what in sorted(misses):
            if file not in sources:
                with open(os.path.join(ROOT, file), errors="replace") as source:
                    sources[file] = source.read().split("\n")
            text = sources[file][number - 1].strip() if number <= len(sources[file]) else ""
            handle.write(f"{file}:{number}  {what}  {text}\n")

    # Every design file must be in a test build. A file of continuous
    # assignments and instances only has no line or branch to count.
    built_files = {os.path.normpath(item) for build in builds.values()
                   for item in source_files(build["files"])}
    empty = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        file = relative(path)
        if file not in built_files:
            problems.append(f"{file}: the unit is in no test build")
        elif file not in units and not file.endswith("_pkg.sv"):
            empty.append(file)

    for item in exclusions:
        if not item["used"]:
            problems.append(f"{item['where']}: exclusion matches no coverage point")

    # Per unit, then the total
    print(f"{'coverage':9} {'unit':34} {'lines':>17} {'branches':>17}")
    totals = [0, 0, 0, 0]
    for file in sorted(units):
        unit = units[file]
        totals = [a + b for a, b in zip(totals, unit)]
        below = [label for label, hit, total, target in
                 (("lines", unit[1], unit[0], LINE_TARGET), ("branches", unit[3], unit[2], BRANCH_TARGET))
                 if percent(hit, total) < target]
        note = f"  ({' and '.join(below)} below target)" if below else ""
        print(f"{'coverage':9} {file:34} {unit[1]:6}/{unit[0]:<5} {percent(unit[1], unit[0]):5.1f} %"
              f" {unit[3]:6}/{unit[2]:<5} {percent(unit[3], unit[2]):5.1f} %{note}")
    for file in empty:
        print(f"{'coverage':9} {file:34} {'no statements':>17} {'no branches':>17}")
    line_total = percent(totals[1], totals[0])
    branch_total = percent(totals[3], totals[2])
    print(f"{'coverage':9} {'total rtl/':34} {totals[1]:6}/{totals[0]:<5} {line_total:5.1f} %"
          f" {totals[3]:6}/{totals[2]:<5} {branch_total:5.1f} %")

    # Cover points of the test plan, each hit or missed. A name in the plan
    # may end in * for a family of points.
    planned = set()
    if os.path.exists(options.plan):
        with open(options.plan) as handle:
            patterns = set(PLAN_NAME.findall(handle.read()))
        for pattern in sorted(patterns):
            expression = re.compile(".*".join(re.escape(part) for part in pattern.split("*")) + "$")
            matched = {name for name in covers if expression.match(name)}
            if not matched:
                problems.append(f"{pattern}: named in the test plan, not in any build")
            planned |= matched
    else:
        problems.append(f"{relative(options.plan)}: the test plan is missing")
    missed = []
    for name in sorted(covers):
        state = "hit" if covers[name] else "MISSED"
        note = ""
        if not covers[name]:
            if name in waivers:
                note = f"  (known: {waivers[name]})"
            else:
                missed.append(name)
        if name not in planned:
            problems.append(f"{name}: not named in the test plan")
        print(f"{'cover':9} {name:58} {state:7} {covers[name]:10}{note}")
    if not covers:
        problems.append("no cover points in the data")

    # Targets, unless the shortfall is a known issue
    for label, value, target in (("lines", line_total, LINE_TARGET),
                                 ("branches", branch_total, BRANCH_TARGET)):
        if value < target:
            if f"total.{label}" in waivers:
                print(f"coverage: {label} {value:.1f} % below {target:.0f} % "
                      f"(known: {waivers['total.' + label]})")
            else:
                problems.append(f"{label} {value:.1f} % below the target of {target:.0f} %")
    for name in missed:
        problems.append(f"{name}: cover point missed")
    for name in waivers:
        if name.startswith("total."):
            if name not in ("total.lines", "total.branches"):
                problems.append(f"{name}: no such figure in the known list")
        elif name not in covers:
            problems.append(f"{name}: in the known list, not in any build")
        elif covers[name]:
            print(f"coverage: {name} is hit now, remove it from the known list")

    for problem in problems:
        print(f"coverage: FAILED, {problem}")
    hit = sum(1 for count in covers.values() if count)
    print(f"coverage: lines {line_total:.1f} %, branches {branch_total:.1f} %, "
          f"cover points {hit} of {len(covers)} hit, {len(files)} tests merged, "
          f"{'failed' if problems else 'passed'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
