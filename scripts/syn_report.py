#!/usr/bin/env python3
# ============================================================================
# syn_report.py
# Summary of the post-synthesis timing report
# ============================================================================

import argparse
import re
import sys

PATH_LINE = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)$")
HEADER_LINE = re.compile(r"^Startpoint\s+Endpoint\s+Slack$")
RULE_LINE = re.compile(r"^-+$")
PIN_LINE = re.compile(r"^\s*-?\d+\.\d+\s+-?\d+\.\d+ [\^v] (\S+) \((\S+)\)$")
LINK_WARNING = re.compile(r"^Warning.* not found")
VALUE_KEYS = ("cells", "macros", "worst_slack", "area", "unlinked")


def fail(message):
    print(f"syn_report: {message}", file=sys.stderr)
    sys.exit(1)


def read_sections(lines):
    """Split the report into value lines, the path summary and full paths."""
    values = {}
    sections = {"paths": [], "details": []}
    current = None
    for line in lines:
        if LINK_WARNING.match(line):
            fail(f"the netlists did not link: '{line}'")
        if line.endswith("_begin") and line[:-6] in sections:
            current = line[:-6]
        elif current and line == f"{current}_end":
            current = None
        elif current:
            sections[current].append(line)
        else:
            words = line.split()
            if len(words) == 2 and words[0] in VALUE_KEYS:
                values[words[0]] = words[1]
    if current:
        fail(f"the {current} section is not closed")
    return values, sections


def parse_paths(lines):
    paths = []
    for line in lines:
        match = PATH_LINE.match(line)
        if match:
            paths.append((match.group(1), match.group(3), float(match.group(5))))
        elif line.strip() and not HEADER_LINE.match(line) and not RULE_LINE.match(line):
            fail(f"unparsed line in the path list: '{line}'")
    return paths


# ----------------------------------------------------------------------------
# Full paths
# ----------------------------------------------------------------------------

def parse_details(lines):
    """Logic depth and the units crossed by each full path."""
    details = []
    pins = None
    for line in lines:
        if line.startswith("Startpoint:"):
            pins = []
            from_port = "(input port" in line
        elif pins is None:
            continue
        elif line.startswith("Endpoint:"):
            to_port = "(output port" in line
        elif line.strip().endswith("slack (VIOLATED)") or line.strip().endswith("slack (MET)"):
            slack = float(line.split()[0])

            # The report lists the output pin of each cell on the path, and
            # the clock pin of the launching register and the data pin of
            # the capturing one, which are not logic levels.
            instances = []
            units = []
            for pin in pins:
                if "/" not in pin:
                    continue
                instance = pin.rsplit("/", 1)[0]
                if instance not in instances:
                    instances.append(instance)
                unit = instance.rsplit("/", 1)[0] if "/" in instance else "top"
                if unit not in units:
                    units.append(unit)
            levels = len(instances) - (0 if from_port else 1) - (0 if to_port else 1)
            details.append((slack, max(levels, 0), units))
            pins = None
        else:
            match = PIN_LINE.match(line)
            if match:
                pins.append(match.group(1))
    return details


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    parser.add_argument("--unit", action="store_true",
                        help="a unit report, printed without failing on its slack")
    parser.add_argument("--linked", action="store_true",
                        help="the linked top, with area, link check and full paths")
    args = parser.parse_args()
    try:
        with open(args.report) as handle:
            lines = [line.rstrip("\n") for line in handle]
    except OSError as error:
        fail(f"cannot read the report: {error}")

    values, sections = read_sections(lines)
    required = ["cells", "macros", "worst_slack"]
    if args.linked:
        required += ["area", "unlinked"]
    for key in required:
        if key not in values:
            fail(f"no {key} line in {args.report}")
    paths = parse_paths(sections["paths"])
    if not paths:
        fail(f"no timing paths in {args.report}")
    try:
        worst = float(values["worst_slack"])
    except ValueError:
        fail(f"worst slack '{values['worst_slack']}' is not a number")
    details = []
    if args.linked:
        if values["unlinked"] != "0":
            fail(f"{values['unlinked']} cells did not link to a library cell")
        details = parse_details(sections["details"])
        if not details:
            fail(f"no full paths in {args.report}")

    # ------------------------------------------------------------------------
    # Summary
    # ------------------------------------------------------------------------

    if args.unit:
        print(f"  cells {values['cells']}, macros {values['macros']}, "
              f"worst slack {worst:.2f} ps against the port budgets")
        for start, end, slack in paths[:3]:
            print(f"  {slack:9.2f}  {start}  ->  {end}")
        return

    print(f"cells        {values['cells']}")
    print(f"macros       {values['macros']}")
    if "area" in values:
        print(f"area         {values['area']} um2")
    print(f"worst slack  {worst:.2f} ps (setup, slow corner)")
    print()
    print(f"{'slack/ps':>9}  {'startpoint':<48} endpoint")
    for start, end, slack in paths[:20]:
        print(f"{slack:9.2f}  {start:<48} {end}")
    if details:
        print()
        print(f"{'slack/ps':>9}  {'levels':>6}  units on the path")
        for slack, levels, units in details:
            print(f"{slack:9.2f}  {levels:6d}  {' '.join(units)}")
    if worst < 0:
        fail("setup timing is violated")


if __name__ == "__main__":
    main()
