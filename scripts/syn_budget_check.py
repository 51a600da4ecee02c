#!/usr/bin/env python3
# ============================================================================
# syn_budget_check.py
# Agreement of the block SDC split points across unit boundaries
# ============================================================================

import pathlib
import re
import sys

SPLIT = {
    "reg": 0.15,
    "near": 0.25,
    "lookup": 0.30,
    "mid": 0.35,
    "logic": 0.45,
    "late": 0.65,
    "answer": 0.65,
    "last": 0.75,
}

# Top-level files and the units that they join
TOPS = {
    "rtl/l2/kd_l2slice.sv": ("kd_l2ingress", "kd_l2tag", "kd_l2data", "kd_l2rspq", "kd_epoch", "kd_mshr",
                             "kd_evict", "kd_axi", "kd_journal"),
    "rtl/top/kd_core_group.sv": ("kd_scope", "kd_l1d"),
}

BUDGET = re.compile(r"^kd_(input|output)\s+(\w+)\s+(\{[^}]*\}|\S+)")
INSTANCE = re.compile(r"^\s*(kd_\w+)\s+(?:#\s*\([^;]*?\)\s*)?(u_\w+)\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([A-Za-z_]\w*)\s*\)")


def fail(message):
    print(f"syn_budget_check: {message}", file=sys.stderr)
    sys.exit(1)


def read_sdc(path):
    classes = {}
    for line in path.read_text().splitlines():
        match = BUDGET.match(line)
        if not match:
            continue
        direction, split, patterns = match.groups()
        for pattern in patterns.strip("{}").split():
            classes[pattern.rstrip("*")] = (direction, split)
    return classes


def port_class(classes, port):
    return classes.get(port)


def main():
    root = pathlib.Path(__file__).resolve().parent.parent
    problems = []
    checked = 0
    for top, units in TOPS.items():
        text = (root / top).read_text()
        drivers = {}
        readers = {}
        for unit, instance, body in INSTANCE.findall(text):
            if unit not in units:
                continue
            sdc = root / "syn" / "pnr" / f"{unit}.sdc"
            if not sdc.is_file():
                fail(f"no {sdc}")
            classes = read_sdc(sdc)
            for port, signal in CONNECTION.findall(body):
                if port in ("clk_i", "rst_ni"):
                    continue
                found = port_class(classes, port)
                if found is None:
                    problems.append(f"{unit}.{port}: no budget")
                    continue
                direction, split = found
                if split == "ext":
                    continue
                if split not in SPLIT:
                    problems.append(f"{unit}.{port}: unknown split {split}")
                    continue
                target = drivers if direction == "output" else readers
                target.setdefault(signal, []).append((unit, port, split))
        for signal, sources in drivers.items():
            for unit, port, split in sources:
                for reader, reader_port, reader_split in readers.get(signal, []):
                    checked += 1
                    if "-v" in sys.argv:
                        print(f"  {signal:<18} {unit}.{port} {split} -> {reader}.{reader_port} {reader_split}")
                    if SPLIT[split] > SPLIT[reader_split]:
                        problems.append(f"{signal}: {unit}.{port} is given until {split} "
                                        f"({SPLIT[split]:.2f}) but {reader}.{reader_port} expects it "
                                        f"at {reader_split} ({SPLIT[reader_split]:.2f})")
    print(f"syn_budget_check: {checked} unit-to-unit signals checked")
    for problem in problems:
        print(f"  {problem}")
    if problems:
        sys.exit(1)


if __name__ == "__main__":
    main()
