#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Per-block summary of the layout runs
# ============================================================================

import argparse
import pathlib
import re
import sys

SIGNOFF_KEYS = (
    "cells",
    "macros",
    "cell_area",
    "die_area",
    "signal_nets",
    "unrouted_nets",
    "setup_slack_WC",
    "hold_slack_WC",
    "setup_slack_BC",
    "hold_slack_BC",
)
INSERTION_KEYS = ("insertion_WC", "insertion_BC")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)
PATH_SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((VIOLATED|MET)\)")
# A driving pin of the data path: fanout, delay, time, edge, pin, cell
PATH_CELL = re.compile(r"^\s*\d+\s+-?\d+\.\d+\s+-?\d+\.\d+\s+[v^]\s+\S+/\S+ \((\S+)\)$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"no sign-off report {path}")
    values = {}
    for line in path.read_text(errors="replace").splitlines():
        words = line.split()
        if len(words) == 3 and words[0] in INSERTION_KEYS:
            try:
                values[words[0]] = (float(words[1]), float(words[2]))
            except ValueError:
                raise ReportError(f"{path}: '{line}' is not a number")
        elif len(words) == 2 and words[0] in SIGNOFF_KEYS:
            try:
                values[words[0]] = float(words[1])
            except ValueError:
                raise ReportError(f"{path}: '{line}' is not a number")
    missing = [key for key in SIGNOFF_KEYS + INSERTION_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def read_drc(logs, reports):
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        raise ReportError(f"no detailed-route log {route_log}")
    counts = VIOLATIONS.findall(route_log.read_text(errors="replace"))
    if not counts:
        raise ReportError(f"{route_log}: no violation count")
    violations = int(counts[-1])
    drc_report = reports / "5_route_drc.rpt"
    if drc_report.is_file():
        entries = sum(1 for line in drc_report.read_text(errors="replace").splitlines()
                      if DRC_ENTRY.match(line))
        violations = max(violations, entries)
    return violations


def read_failing_paths(path):
    """Violating paths of the sign-off report: corner, check, start, end, slack, depth."""
    failing = []
    section = None
    lines = path.read_text(errors="replace").splitlines()
    start = end = None
    cells = []
    for line in lines:
        words = line.split()
        if line.startswith("paths_begin"):
            section = (words[1], "setup" if words[2] == "max" else "hold")
        elif line.startswith("paths_end"):
            section = None
        elif section and line.startswith("Startpoint:"):
            start, end, cells = words[1], None, []
        elif section and line.startswith("Endpoint:"):
            end = words[1]
        elif section and PATH_CELL.match(line):
            cells.append(PATH_CELL.match(line).group(1))
        elif section and PATH_SLACK.match(line):
            slack = float(PATH_SLACK.match(line).group(1))
            # The launching flop is no logic level
            if cells and cells[0].startswith("DFF"):
                cells = cells[1:]
            if slack < 0:
                logic = [cell for cell in cells if not cell.startswith(("BUF", "INV", "HB"))]
                failing.append((*section, start, end, slack, len(cells), len(logic)))
    return failing


def read_run(logs):
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for match in ELAPSED.finditer(log.read_text(errors="replace")):
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
            steps += 1
    if steps == 0:
        raise ReportError(f"no step times in {logs}")
    return seconds, peak_kb


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="folder holding one run folder per block")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    work = pathlib.Path(args.work)
    header = (f"{'block':<12} {'cells':>7} {'macros':>6} {'area/um2':>10} {'die/um2':>9} "
              f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} "
              f"{'DRC':>5} {'unrouted':>8} {'WC clock':>15} {'spread':>6} "
              f"{'BC clock':>15} {'spread':>6} {'minutes':>7} {'peak/GB':>7}  result")
    blank = (f"{'':<12} {'':>7} {'':>6} {'':>10} {'':>9} {'':>9} {'':>8} {'':>9} {'':>8} "
             f"{'':>5} {'':>8} {'':>15} {'':>6} {'':>15} {'':>6} {'':>7} {'':>7}")
    print(header)
    print("-" * len(header))

    failures = []
    failing_paths = []
    for block in args.blocks:
        base = pathlib.Path("asap7") / block / "base"
        run = work / block
        try:
            figures = read_signoff(run / "signoff.rpt")
            drc = read_drc(run / "logs" / base, run / "reports" / base)
            seconds, peak_kb = read_run(run / "logs" / base)
        except ReportError as error:
            print(f"{block:<12}{blank[12:]}  MISSING")
            failures.append(f"{block}: {error}")
            continue

        slacks = [figures[key] for key in ("setup_slack_WC", "hold_slack_WC",
                                           "setup_slack_BC", "hold_slack_BC")]
        problems = []
        if min(slacks) < 0:
            problems.append("negative slack")
        if drc:
            problems.append(f"{drc} DRC violations")
        if figures["unrouted_nets"]:
            problems.append(f"{int(figures['unrouted_nets'])} unrouted nets")
        result = "; ".join(problems) if problems else "clean"
        if problems:
            failures.append(f"{block}: {result}")
        if min(slacks) < 0:
            for corner, check, start, end, slack, depth, logic in read_failing_paths(run / "signoff.rpt"):
                failing_paths.append(f"{block:<12} {corner} {check:<5} {slack:8.1f}  depth {depth:>2} "
                                     f"({logic:>2} logic)  {start} -> {end}")

        clocks = []
        for corner in ("WC", "BC"):
            early, late = figures[f"insertion_{corner}"]
            clocks.append(f"{early:>6.1f} to {late:>6.1f} {late - early:>6.1f}")

        print(f"{block:<12} {int(figures['cells']):>7} {int(figures['macros']):>6} "
              f"{figures['cell_area']:>10.1f} {figures['die_area']:>9.1f} "
              f"{slacks[0]:>9.1f} {slacks[1]:>8.1f} {slacks[2]:>9.1f} {slacks[3]:>8.1f} "
              f"{drc:>5} {int(figures['unrouted_nets']):>8} {clocks[0]} {clocks[1]} "
              f"{seconds / 60:>7.1f} {peak_kb / 1048576:>7.2f}  {result}")

    print()
    print("Slack in ps against the 1,876 ps clock, WC = slow corner, BC = fast corner.")
    print("Area is the standard-cell and macro area, minutes and peak memory are summed")
    print("and taken over the flow steps. The clock columns give the insertion delay in ps")
    print("from the earliest to the latest sink, and the spread between them.")
    if failing_paths:
        print()
        print("Failing paths (worst per path group, depth counts the cells on the data path):")
        for line in failing_paths:
            print(f"  {line}")
    if failures:
        print()
        for failure in failures:
            print(f"pnr_report: {failure}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
