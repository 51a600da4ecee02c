#!/usr/bin/env python3
# ============================================================================
# gates_top.py
# Top-level test of the reduced build with unit netlists
# ============================================================================

import argparse
import os
import pathlib
import re
import shlex
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402
from syn_gates import top_ports  # noqa: E402

ROOT = pathlib.Path(run_tests.ROOT)
TESTBENCH_LIST = "dv/tb/tb.f"
TEST_LIST = "dv/tests.list"
BUILD_NAME = "gates_reduced"
# The netlists make about 1.5 kB of C++ per cell (23 MB for kd_axi), so they
# are compiled without optimization to keep the build short
BUILD_OPTIONS = ["+define+KD_CFG_REDUCED", "cxx=-O0"]

# The cell models raise one warning per timing check they cannot use. A
# wrapper's elaboration check must stop the build, which -Wno-fatal would not.
# The cell models are read last and every other file keeps the 1 ps unit of
# the RTL build, because their `timescale of 1ns/10ps would otherwise carry
# into the testbench and round its 1 ps reset delay to zero.
BUILD_FLAGS = ["-Wno-SPECIFYIGN", "-Werror-USERFATAL", "--timescale", "1ps/1ps"]

# The epoch freshness checker reads signals inside the tag pipeline and the
# epoch unit, which the netlists do not keep, so its bind is left out. The
# other slice checkers watch the slice ports and stay.
SLICE_CHECKERS = "formal/kd_l2slice_sva.sv"
DROPPED_BIND = re.compile(r"^bind\s+kd_l2slice\s+kd_epoch_fresh_sva\b.*?^\);\s*$", re.S | re.M)

FLOP_MODELS = "dv/cells"

# Each netlist is synthesized with the default parameter values
NETLIST_PARAMETERS = {"CORE_ID": "0"}

CELL = re.compile(r"^\s*\w+_ASAP7_75t_R\s", re.M)
MACRO = re.compile(r"^\s*fake\w+\s", re.M)


def fail(message):
    print(f"gates_top: {message}", file=sys.stderr)
    sys.exit(1)


# ----------------------------------------------------------------------------
# Netlists
# ----------------------------------------------------------------------------


def netlist_path(work, unit):
    return work / unit / "results" / "asap7" / unit / "base" / "1_2_yosys.v"


def rename_netlist(source, target, unit):
    text = source.read_text(errors="replace")
    modules = re.findall(r"^module\s+(\S+?)\s*\(", text, re.M)
    if modules != [unit]:
        fail(f"{source} holds modules {' '.join(modules) or 'none'}, expected {unit} alone")
    text = re.sub(rf"^module\s+{unit}\s*\(", f"module {unit}_netlist(", text, count=1, flags=re.M)
    target.write_text(text)
    return len(CELL.findall(text)), len(MACRO.findall(text))


# ----------------------------------------------------------------------------
# Wrappers
# ----------------------------------------------------------------------------


def rtl_header(path, unit):
    text = path.read_text()
    start = re.search(rf"^module\s+{unit}\b", text, re.M)
    end = re.search(r"^\);\s*$", text[start.end():], re.M) if start else None
    if not end:
        fail(f"no port list of {unit} in {path}")
    return text[start.start():start.end() + end.end()]


def unpacked_ports(header):
    found = set()
    for line in header.splitlines():
        code = line.split("//", 1)[0]
        match = re.match(r"^\s*(?:input|output)\b.*?\b(\w+)\s*\[[^\]]+\]\s*,?\s*$", code)
        if match:
            found.add(match.group(1))
    return found


def rtl_outputs(header):
    found = []
    for line in header.splitlines():
        code = line.split("//", 1)[0]
        match = re.match(r"^\s*output\s+(.*?)\b(\w+)\s*(\[[^\]]+\])?\s*,?\s*$", code)
        if match:
            found.append(match.groups())
    return found


def rtl_inputs(header):
    found = []
    for line in header.splitlines():
        code = line.split("//", 1)[0]
        match = re.match(r"^\s*input\s+.*?\b(\w+)\s*(?:\[[^\]]+\])?\s*,?\s*$", code)
        if match:
            found.append(match.group(1))
    return found


def write_shadow(lines, unit, header, parameters):
    outputs = rtl_outputs(header)
    inputs = rtl_inputs(header)
    lines += ["  // RTL beside the netlist", ""]
    for kind, name, dimension in outputs:
        lines.append(f"  {kind.strip()} {name}_rtl{' ' + dimension if dimension else ''};")
    lines.append("")
    overrides = ", ".join(f".{name}({name})" for name in parameters)
    lines.append(f"  {unit}_rtl {'#(' + overrides + ') ' if overrides else ''}u_rtl (")
    connections = [f"    .{name}({name})" for name in inputs]
    connections += [f"    .{name}({name}_rtl)" for _, name, _ in outputs]
    lines += [",\n".join(connections), "  );", ""]

    # Outputs compared between the clock edges, where the testbench drives none
    lines += ["  // Netlist against RTL", "", "  int unsigned compare_cycle = 0;", ""]
    for _, name, _ in outputs:
        lines.append(f"  int unsigned {name}_differs = 0;")
    lines += ["", "  always @(negedge clk_i) begin", "    compare_cycle <= compare_cycle + 1;",
              "    if (rst_ni) begin"]
    for _, name, dimension in outputs:
        shown = "%p" if dimension else "%h"
        message = f"%t gates_compare {unit}.{name} cycle %0d netlist {shown} rtl {shown}"
        lines += [
            f"      if ({name} != {name}_rtl) begin",
            f"        if ({name}_differs < 8) begin",
            f"          $display(\"{message}\",",
            f"                   $time, compare_cycle, {name}, {name}_rtl);",
            "        end",
            f"        {name}_differs <= {name}_differs + 1;",
            "      end",
        ]
    lines += ["    end", "  end", ""]


def write_wrapper(path, unit, header, ports, compare=False):
    arrays = unpacked_ports(header)
    declared = set(re.findall(r"\b(\w+)\s*(?:\[[^\]]+\]\s*)?,?\s*(?://.*)?$", header, re.M))
    lines = [
        "// " + "=" * 76,
        f"// {path.name}",
        f"// {unit} ports around its netlist",
        "// " + "=" * 76,
        "",
        header,
        "",
    ]

    # Elaboration checks
    for name, value in NETLIST_PARAMETERS.items():
        if re.search(rf"\bparameter\b[^;,)]*\b{name}\b", header):
            lines += [
                f"  if ({name} != {value}) begin : g_netlist_{name.lower()}",
                f"    $fatal(1, \"{unit} netlist is synthesized for {name} {value}\");",
                "  end",
                "",
            ]
    for direction, name, width in ports:
        if name not in declared:
            fail(f"{unit} netlist port {name} is not in the RTL port list")
        lines += [
            f"  if ($bits({name}) != {width}) begin : g_width_{name}",
            f"    $fatal(1, \"{unit} netlist port {name} has {width} bits\");",
            "  end",
        ]
    lines.append("")

    # Unpacked arrays. Element 0 is the top bit of the netlist port.
    for direction, name, width in ports:
        if name not in arrays:
            continue
        lines += [f"  logic [{width - 1}:0] {name}_bits;", ""]
        lines += [f"  for (genvar index = 0; index < {width}; index++) begin : g_{name}"]
        if direction == "input":
            lines.append(f"    assign {name}_bits[{width - 1} - index] = {name}[index];")
        else:
            lines.append(f"    assign {name}[index] = {name}_bits[{width - 1} - index];")
        lines += ["  end", ""]

    lines.append(f"  {unit}_netlist u_netlist (")
    width = max(len(name) for _, name, _ in ports)
    connections = []
    for _, name, _ in ports:
        signal = f"{name}_bits" if name in arrays else name
        connections.append(f"    .{name:<{width}}({signal})")
    lines += [",\n".join(connections), "  );", ""]
    if compare:
        parameters = [name for name in NETLIST_PARAMETERS
                      if re.search(rf"\bparameter\b[^;,)]*\b{name}\b", header)]
        write_shadow(lines, unit, header, parameters)
    lines += ["endmodule", ""]
    path.write_text("\n".join(lines))


# ----------------------------------------------------------------------------
# File list and test list
# ----------------------------------------------------------------------------


def expand(list_path):
    items = []
    for raw in (ROOT / list_path).read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            items += expand(line[3:].strip())
        else:
            items.append(line)
    return items


def find_test(name):
    _, tests = run_tests.read_list(str(ROOT / TEST_LIST))
    for test in tests:
        if test["name"] == name:
            return test
    fail(f"no test {name} in {TEST_LIST} or the lists it includes")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--syn", required=True, help="synthesis work folder, one folder per unit")
    parser.add_argument("--out", required=True, help="folder for the wrappers, lists and build")
    parser.add_argument("--cells", required=True, help="folder of the platform's cell models")
    parser.add_argument("--test", required=True, help="reduced-build test of the test lists")
    parser.add_argument("--timeout", type=int, default=3600, help="test time limit in seconds")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--compare", action="store_true",
                        help="run each unit's RTL beside its netlist and print differing outputs")
    parser.add_argument("units", nargs="*",
                        help="units run as netlists, none for the RTL with the ASAP7 RAMs")
    args = parser.parse_args()

    syn = pathlib.Path(args.syn).resolve()
    out = pathlib.Path(args.out).resolve()
    netlists = out / "netlists"
    netlists.mkdir(parents=True, exist_ok=True)

    # The flops come from dv/cells, because Verilator runs the sequential
    # UDPs of the platform models without nonblocking updates
    cells = pathlib.Path(args.cells)
    platform_models = [path for path in sorted(cells.glob("*RVT*.v")) if "_SEQ_" not in path.name]
    flop_models = sorted((ROOT / FLOP_MODELS).glob("*.v"))
    cell_models = platform_models + flop_models + [cells / "empty.v"]
    if not platform_models or not flop_models or not all(path.is_file() for path in cell_models):
        fail(f"cell models missing in {cells} or {FLOP_MODELS}")

    test = find_test(args.test)
    if test["build"] != "top_reduced":
        fail(f"{args.test} runs on {test['build']}, not on the reduced build")

    # Netlists and wrappers
    design = expand("rtl/kd_units.f")
    replaced = {}
    print(f"{'unit':<12} {'cells':>8} {'macros':>7}  netlist")
    for unit in args.units:
        source = netlist_path(syn, unit)
        if not source.is_file():
            fail(f"no netlist of {unit}, expected {source}")
        rtl = [item for item in design if pathlib.Path(item).name == f"{unit}.sv"]
        if len(rtl) != 1:
            fail(f"no single RTL file of {unit} in rtl/kd_units.f")
        renamed = netlists / f"{unit}_netlist.v"
        count, macros = rename_netlist(source, renamed, unit)
        wrapper = netlists / f"{unit}_wrap.sv"
        write_wrapper(wrapper, unit, rtl_header(ROOT / rtl[0], unit), top_ports(source, unit),
                      args.compare)
        replaced[rtl[0]] = [renamed, wrapper]
        if args.compare:
            shadow = netlists / f"{unit}_rtl.sv"
            text = (ROOT / rtl[0]).read_text()
            shadow.write_text(re.sub(rf"^module\s+{unit}\b", f"module {unit}_rtl", text,
                                     count=1, flags=re.M))
            replaced[rtl[0]].append(shadow)
        print(f"{unit:<12} {count:>8} {macros:>7}  {os.path.relpath(source, ROOT)}")

    # The RAM wrappers and macro models of the ASAP7 build take the place of
    # the behavioral RAMs, as in the netlists
    checkers = out / "kd_l2slice_sva.sv"
    text = (ROOT / SLICE_CHECKERS).read_text()
    text, count = DROPPED_BIND.subn("", text)
    if count != 1:
        fail(f"epoch freshness bind not found in {SLICE_CHECKERS}")
    checkers.write_text(text)

    sim_rams = expand("rtl/kd_ram_sim.f")
    entries = ["+incdir+rtl", "+incdir+dv/tb"]
    for item in expand(TESTBENCH_LIST):
        if item == sim_rams[0]:
            entries += [ram for ram in expand("rtl/kd_ram_asap7.f") if not ram.startswith("+")]
        if item in sim_rams or (item.startswith("+") and item in entries):
            continue
        if item in replaced:
            entries += map(str, replaced.pop(item))
        elif item == SLICE_CHECKERS:
            entries.append(str(checkers))
        else:
            entries.append(item)
    if replaced:
        fail(f"{' '.join(replaced)} not in {TESTBENCH_LIST}")
    entries += map(str, cell_models)
    file_list = out / "tb_gates.f"
    file_list.write_text("\n".join(entries) + "\n")

    # One build and the chosen test, run by the test runner
    gate_test = f"gates_{args.test}"
    test_list = out / "tests.list"
    build_words = [BUILD_NAME, "tb_kd_top", os.path.relpath(file_list, ROOT)]
    build_words += BUILD_OPTIONS + BUILD_FLAGS
    test_list.write_text(
        "build " + " ".join(build_words) + "\n"
        + "test " + " ".join([gate_test, BUILD_NAME] + [shlex.quote(arg) for arg in test["args"]])
        + "\n")
    print(f"test {gate_test}: {' '.join(test['args'])}", flush=True)

    environment = dict(os.environ, KD_BUILD_DIR=str(out / "test"))
    command = [sys.executable, str(ROOT / "scripts" / "run_tests.py"), "--list", str(test_list),
               "--known", os.devnull, "--no-coverage", "--jobs", str(args.jobs),
               "--timeout", str(args.timeout), gate_test]
    status = subprocess.run(command, cwd=ROOT, env=environment).returncode
    if status:
        fail(f"{gate_test} failed, see {out / 'test'}")


if __name__ == "__main__":
    main()
