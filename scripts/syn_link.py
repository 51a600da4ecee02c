#!/usr/bin/env python3
# ============================================================================
# syn_link.py
# Joins unit netlists under the synthesized top shell
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module (\S+?)\s*\(")
INSTANCE_START = re.compile(r"^(\s*)(\w+) #\($")
PARAMETER_LINE = re.compile(r"^\s*\.(\w+)\((.+?)\),?$")
INSTANCE_NAME = re.compile(r"^\s*\) (\S+\s?) \($")
PLAIN_INSTANCE = re.compile(r"^(\s*)(\w+) (\S+\s?) \($")
CORE_SUFFIX = re.compile(r"^(\w+)_core(\d+)$")


def fail(message):
    print(f"syn_link: {message}", file=sys.stderr)
    sys.exit(1)


def verilog_number(text):
    match = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
    if match:
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        return int(match.group(3).replace("_", ""), base)
    if text.isdigit():
        return int(text)
    fail(f"parameter value '{text}' is not a number")


# ----------------------------------------------------------------------------
# Netlists
# ----------------------------------------------------------------------------

def read_units(paths):
    """Map each netlist to its module, and each per-core unit to its cores."""
    units = {}
    per_core = {}
    for path in paths:
        name = path.stem
        match = CORE_SUFFIX.match(name)
        module = match.group(1) if match else name
        if match:
            per_core.setdefault(module, set()).add(int(match.group(2)))
        units[name] = (module, path)
    for name, (module, _) in units.items():
        if name == module and module in per_core:
            fail(f"{module} has both a shared netlist and per-core netlists")
    return units, per_core


def read_instance(lines, index, module):
    """Parameters and name of the instance whose parameter list opens at index."""
    parameters = {}
    index += 1
    while True:
        if index >= len(lines):
            fail(f"unterminated parameter list of a {module} instance")
        line = lines[index].rstrip("\n")
        name_match = INSTANCE_NAME.match(line)
        if name_match:
            return parameters, name_match.group(1), index + 1
        parameter = PARAMETER_LINE.match(line)
        if not parameter:
            fail(f"unparsed parameter line '{line}'")
        parameters[parameter.group(1)] = verilog_number(parameter.group(2))
        index += 1


def link_netlist(name, module, path, units, per_core, instances, parameters_seen):
    """Rename a per-core module and point its unit instances at their netlists."""
    lines = path.read_text().splitlines(keepends=True)
    defined = [MODULE_LINE.match(line).group(1) for line in lines if MODULE_LINE.match(line)]
    if defined != [module]:
        fail(f"{path} defines {defined}, expected the one module {module}")
    modules = {base for base, _ in units.values()}
    output = []
    index = 0
    while index < len(lines):
        line = lines[index].rstrip("\n")
        if MODULE_LINE.match(line) and name != module:
            output.append(MODULE_LINE.sub(f"module {name} (", lines[index], count=1))
            index += 1
            continue

        plain = PLAIN_INSTANCE.match(line)
        if plain and plain.group(2) in modules:
            if plain.group(2) in per_core:
                fail(f"{plain.group(2)} instance {plain.group(3).strip()} has no CORE_ID")
            instances[plain.group(2)] = instances.get(plain.group(2), 0) + 1
        match = INSTANCE_START.match(line)
        if not match:
            output.append(lines[index])
            index += 1
            continue
        indent, unit = match.groups()
        if unit not in modules:
            fail(f"{path}: instance of {unit} has parameters and no unit netlist")
        parameters, instance, index = read_instance(lines, index, unit)

        # Every instance of a unit must carry the parameters it was
        # synthesized with, apart from the core index of a per-core unit.
        shared = {key: value for key, value in parameters.items()
                  if not (unit in per_core and key == "CORE_ID")}
        if parameters_seen.setdefault(unit, shared) != shared:
            fail(f"{unit} instances differ in parameters {shared} and {parameters_seen[unit]}")
        if unit in per_core:
            if "CORE_ID" not in parameters:
                fail(f"{unit} instance {instance.strip()} has no CORE_ID")
            core = parameters["CORE_ID"]
            if core not in per_core[unit]:
                fail(f"no netlist of {unit} for CORE_ID {core}")
            target = f"{unit}_core{core}"
        else:
            target = unit
        instances[target] = instances.get(target, 0) + 1
        output.append(f"{indent}{target} {instance} (\n")
    return "".join(output)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("netlists", type=Path, nargs="+")
    args = parser.parse_args()

    for path in args.netlists:
        if not path.is_file():
            fail(f"missing netlist {path}")
    args.out.mkdir(parents=True, exist_ok=True)

    units, per_core = read_units(args.netlists)
    if args.top not in units:
        fail(f"no netlist of the top {args.top}")
    instances = {}
    parameters_seen = {}
    for name, (module, path) in units.items():
        text = link_netlist(name, module, path, units, per_core, instances, parameters_seen)
        (args.out / f"{name}.v").write_text(text)

    for name in units:
        if name != args.top and name not in instances:
            fail(f"netlist {name} has no instance")
    for name in sorted(instances):
        print(f"syn_link: {name:<20} {instances[name]} instance(s) in the netlists above it")


if __name__ == "__main__":
    main()
