#!/usr/bin/env python3
# ============================================================================
# syn_report.py
# Summary of the post-synthesis timing report
# ============================================================================

import re
import sys

PATH_LINE = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)$")
HEADER_LINE = re.compile(r"^Startpoint\s+Endpoint\s+Slack$")
RULE_LINE = re.compile(r"^-+$")


def fail(message):
    print(f"syn_report: {message}", file=sys.stderr)
    sys.exit(1)


def main():
    if len(sys.argv) != 2:
        fail("usage: syn_report.py <timing report>")
    try:
        with open(sys.argv[1]) as handle:
            lines = [line.rstrip("\n") for line in handle]
    except OSError as error:
        fail(f"cannot read the report: {error}")

    values = {}
    paths = []
    in_paths = False
    for line in lines:
        if line == "paths_begin":
            in_paths = True
        elif line == "paths_end":
            in_paths = False
        elif in_paths:
            match = PATH_LINE.match(line)
            if match:
                paths.append((match.group(1), match.group(3), float(match.group(5))))
            elif line.strip() and not HEADER_LINE.match(line) and not RULE_LINE.match(line):
                fail(f"unparsed line in the path list: '{line}'")
        else:
            words = line.split()
            if len(words) == 2 and words[0] in ("cells", "macros", "worst_slack"):
                values[words[0]] = words[1]

    for key in ("cells", "macros", "worst_slack"):
        if key not in values:
            fail(f"no {key} line in the report")
    if not paths:
        fail("no timing paths in the report")
    try:
        worst = float(values["worst_slack"])
    except ValueError:
        fail(f"worst slack '{values['worst_slack']}' is not a number")

    # ------------------------------------------------------------------------
    # Summary
    # ------------------------------------------------------------------------

    print(f"cells        {values['cells']}")
    print(f"macros       {values['macros']}")
    print(f"worst slack  {worst:.2f} ps (setup, slow corner)")
    print()
    print(f"{'slack/ps':>9}  {'startpoint':<48} endpoint")
    for start, end, slack in paths[:20]:
        print(f"{slack:9.2f}  {start:<48} {end}")
    if worst < 0:
        fail("setup timing is violated")


if __name__ == "__main__":
    main()
