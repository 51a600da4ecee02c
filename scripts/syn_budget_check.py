#!/usr/bin/env python3
# ============================================================================
# syn_budget_check.py
# Agreement of the block SDC split points across unit boundaries
# ============================================================================

import fnmatch
import pathlib
import re
import sys

# Top-level files and the units that they join
TOPS = {
    "rtl/l2/kd_l2slice.sv": ("kd_l2ingress", "kd_l2tag", "kd_l2data", "kd_l2rspq", "kd_epoch", "kd_mshr",
                             "kd_evict", "kd_axi", "kd_journal"),
    "rtl/top/kd_core_group.sv": ("kd_scope", "kd_l1d"),
}

# Outputs of primitives in a top that depend on their own flops alone
REGISTERED = {
    "kd_credit": ("avail_o", "count_o"),
}

BUDGET = re.compile(r"^kd_(input|output)\s+(\w+)\s+(\{[^}]*\}|\S+)")
INSTANCE = re.compile(r"^\s*(kd_\w+)\s+(?:#\s*\([^;]*?\)\s*)?(\w+)\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"^\s*\.(\w+)\s*\((.*)\)\s*$", re.S)
HEADER = re.compile(r"^module\s+(\w+)\b.*?\)\s*;", re.S | re.M)
PORT = re.compile(r"^\s*(input|output)\s+.*?(\w+)\s*(?:\[[^\]]*\]\s*)*,?\s*$", re.M)
ASSIGN = re.compile(r"^\s*assign\s+(\w+)\s*=\s*(.*?);", re.S | re.M)
FLOP = re.compile(r"^\s*(\w+)\s*(?:\[[^\]]*\]\s*)*<=", re.M)
SIGNAL = re.compile(r"^([A-Za-z_]\w*)(?:\.\w+|\[[^\[\]]*\])*$")
CONSTANT = re.compile(r"^(?:\d*'[sS]?[bodhBODH][0-9a-fA-F_xzXZ]+|'[01xzXZ]|\d+|[A-Z][A-Z0-9_]*)$")
GATE = re.compile(r"&&|\|\||[&|^]")


def fail(message):
    print(f"syn_budget_check: {message}", file=sys.stderr)
    sys.exit(1)


def read_budget(path):
    text = path.read_text()
    table = re.search(r"^array set kd_split_fraction \{(.*?)\}", text, re.S | re.M)
    wire = re.search(r"^set kd_wire_fraction\s+([\d.]+)", text, re.M)
    external = re.search(r"^set kd_external_fraction\s+([\d.]+)", text, re.M)
    if not (table and wire and external):
        fail(f"no split fractions in {path.name}")
    words = table.group(1).split()
    return dict(zip(words[::2], map(float, words[1::2]))), float(wire.group(1)), float(external.group(1))


def read_sdc(path):
    patterns = []
    for line in path.read_text().splitlines():
        match = BUDGET.match(line)
        if match:
            direction, split, names = match.groups()
            patterns += [(name, direction, split) for name in names.strip("{}").split()]
    return patterns


# The last pattern of the port's direction that matches it wins, as with the
# delays themselves
def port_class(patterns, port, direction):
    found = None
    for pattern, pattern_direction, split in patterns:
        if pattern_direction == direction and fnmatch.fnmatchcase(port, pattern):
            found = split
    return found


def ports(text):
    header = HEADER.search(text)
    return {name: direction for direction, name in PORT.findall(header.group(0))} if header else {}


# Splits at the separator outside brackets
def split_outside(text, separator):
    parts, depth, start, index = [], 0, 0, 0
    while index < len(text):
        match = separator.match(text, index) if depth == 0 else None
        if match and match.end() > index:
            parts.append(text[start:index])
            start = index = match.end()
            continue
        depth += (text[index] in "([{") - (text[index] in ")]}")
        index += 1
    return parts + [text[start:]]


def enclosed(text, opening, closing):
    return (text.startswith(opening) and text.endswith(closing)
            and len(split_outside(text[1:-1], re.compile(re.escape(closing)))) == 1)


# Unit outputs that a connection is driven from, each with whether it passes
# a gate of the top. A form that is not modelled raises ValueError.
def sources(text, top, seen=(), gated=False):
    text = text.strip()
    if enclosed(text, "(", ")"):
        return sources(text[1:-1], top, seen, gated)
    if not text or CONSTANT.match(text):
        return []
    if enclosed(text, "{", "}"):
        return [term for part in split_outside(text[1:-1], re.compile(","))
                for term in sources(part, top, seen, gated)]
    parts = split_outside(text, GATE)
    if len(parts) > 1:
        return [term for part in parts for term in sources(part, top, seen, True)]
    if text[0] in "!~":
        return sources(text[1:], top, seen, True)
    match = SIGNAL.match(text)
    if not match:
        raise ValueError(f"{text} is not a signal, select, constant, concatenation or gate")
    name = match.group(1)
    if name in top["drivers"]:
        return [(top["drivers"][name], gated)]
    if name in top["assigns"] and name not in seen:
        return sources(top["assigns"][name], top, seen + (name,), gated)
    if name in top["inputs"] or name in top["flops"] or name in top["registered"]:
        return []
    raise ValueError(f"{name} has no driver that the check models")


def main():
    root = pathlib.Path(__file__).resolve().parent.parent
    fraction, wire, external = read_budget(root / "syn" / "pnr" / "budget.tcl")

    # An ext output may be driven until the outside keeps its 30 %, and an
    # ext input arrives at 30 % with the wire
    def drive(split):
        return 1.0 - external if split == "ext" else fraction[split]

    def arrival(split):
        return external if split == "ext" else fraction[split] + wire

    problems = []
    checked = 0
    for top_file, units in TOPS.items():
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", (root / top_file).read_text(), flags=re.S)
        top = {
            "drivers": {},
            "assigns": dict(ASSIGN.findall(text)),
            "inputs": {name for name, direction in ports(text).items() if direction == "input"},
            "flops": set(FLOP.findall(text)),
            "registered": set(),
        }
        readers = []
        found_units = set()
        for module, instance, body in INSTANCE.findall(text):
            connections = []
            for item in split_outside(body, re.compile(",")):
                match = CONNECTION.match(item)
                if not match:
                    problems.append(f"{instance}: connection '{' '.join(item.split())}' is not named")
                    continue
                connections.append((match.group(1), " ".join(match.group(2).split())))
            if module not in units:
                top["registered"] |= {signal for port, signal in connections
                                      if port in REGISTERED.get(module, ())}
                continue
            found_units.add(module)
            sdc = root / "syn" / "pnr" / f"{module}.sdc"
            if not sdc.is_file():
                fail(f"no {sdc.relative_to(root)}")
            patterns = read_sdc(sdc)
            directions = {}
            for source in root.glob(f"rtl/**/{module}.sv"):
                directions.update(ports(source.read_text()))
            for port, signal in connections:
                if port == "clk_i":
                    continue
                direction = directions.get(port)
                split = port_class(patterns, port, direction)
                if direction is None:
                    problems.append(f"{instance}.{port}: no such port of {module}")
                    continue
                if split is None:
                    problems.append(f"{instance}.{port}: no {direction} budget in {module}.sdc")
                    continue
                if split != "ext" and split not in fraction:
                    problems.append(f"{instance}.{port}: unknown split {split}")
                    continue
                if direction == "input":
                    readers.append((instance, port, split, signal))
                elif not signal:
                    continue
                elif not re.fullmatch(r"[A-Za-z_]\w*", signal):
                    problems.append(f"{instance}.{port} drives '{signal}', not a whole signal")
                elif signal in top["drivers"]:
                    problems.append(f"{signal} is driven by {top['drivers'][signal][0]}.{top['drivers'][signal][1]} "
                                    f"and {instance}.{port}")
                else:
                    top["drivers"][signal] = (instance, port, split)
        for module in set(units) - found_units:
            fail(f"no instance of {module} in {top_file}")

        for instance, port, split, signal in readers:
            try:
                terms = sources(signal, top)
            except ValueError as error:
                problems.append(f"{instance}.{port} ({signal}): {error}")
                continue
            if "-v" in sys.argv and not terms:
                print(f"  {signal:<32} top -> {instance}.{port} {split}")
            for (sender, sender_port, sender_split), gated in terms:
                checked += 1
                late = drive(sender_split) + wire - arrival(split)
                if "-v" in sys.argv:
                    print(f"  {signal:<32} {sender}.{sender_port} {sender_split} -> {instance}.{port} {split}")
                if late > 1e-9 or (gated and late > -1e-9):
                    problems.append(f"{signal}: {sender}.{sender_port} ({sender_split}) arrives at "
                                    f"{drive(sender_split) + wire:.0%} of the cycle"
                                    f"{' through a gate of the top' if gated else ''}, but {instance}.{port} "
                                    f"({split}) takes it at {arrival(split):.0%}")

    print(f"syn_budget_check: {checked} unit-to-unit connections checked")
    for problem in problems:
        print(f"  {problem}")
    if problems:
        sys.exit(1)


if __name__ == "__main__":
    main()
