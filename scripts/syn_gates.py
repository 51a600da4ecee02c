#!/usr/bin/env python3
# ============================================================================
# syn_gates.py
# Reset check of the routed block netlists in Icarus
# ============================================================================

import argparse
import os
import pathlib
import re
import subprocess
import sys

# Control outputs are the handshake, credit, status, stall and event outputs,
# chosen by the ending of their names: every 1-bit output ending in one of
# CONTROL_ENDINGS, and the per-entry flag vectors and the slice epoch of
# CONTROL_VECTORS. Payloads that happen to share an ending (done_o of
# kd_evict is a write response) are wider than one bit and are left out.
# Every bit of a control output must be known from the first cycle after
# reset until the end of the run.
CONTROL_ENDINGS = (
    "valid_o",
    "ready_o",
    "credit_o",
    "hit_o",
    "busy_o",
    "done_o",
    "stall_o",
    "clear_o",
    "current_o",
    "urgent_o",
    "replay_o",
    "pass_o",
    "take_o",
    "hold_o",
    "park_o",
    "advance_o",
    "miss_o",
    "stamp_o",
)
CONTROL_VECTORS = ("busy_o", "free_o", "current_o", "epoch_o")

# Inputs of one bit are the neighbours' valid, ready and pulse signals and
# are held low, as every neighbour keeps them low in and after reset. Wider
# inputs are payloads and are left unknown, except the configuration inputs
# that a neighbour drives from reset registers or ties off.
CONFIG_INPUTS = ("slice_id_i", "journal_limit_i", "journal_watermark_i")
CLOCK = "clk_i"
RESET = "rst_ni"

RESET_CYCLES = 4
RUN_CYCLES = 300

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);")


def fail(message):
    print(f"syn_gates: {message}", file=sys.stderr)
    sys.exit(1)


# ----------------------------------------------------------------------------
# Netlists
# ----------------------------------------------------------------------------


def top_ports(netlist, top):
    text = netlist.read_text(errors="replace")
    start = re.search(rf"^module\s+{re.escape(top)}\b", text, re.M)
    if not start:
        fail(f"no module {top} in {netlist}")
    end = text.index("endmodule", start.end())
    ports = []
    for line in text[start.end():end].splitlines():
        match = PORT.match(line)
        if match:
            direction, high, low, names = match.groups()
            width = abs(int(high) - int(low)) + 1 if high is not None else 1
            for name in names.split(","):
                ports.append((direction, name.strip(), width))
    if not ports:
        fail(f"no ports of {top} in {netlist}")
    return ports


def synth_sources(work, unit):
    netlist = work / unit / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
    if not netlist.is_file():
        fail(f"no synthesized netlist of {unit}")
    return [netlist], netlist


def block_sources(work, unit):
    netlist = work / unit / "results" / "asap7" / unit / "base" / "6_final.v"
    if not netlist.is_file():
        fail(f"no routed netlist of {unit}")
    return [netlist], netlist


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


def is_control(name, width):
    return (width == 1 and name.endswith(CONTROL_ENDINGS)) or name in CONTROL_VECTORS


def write_bench(path, top, ports):
    lines = ["`timescale 1ns / 1ps", "", "module tb_gates;", ""]
    connections = []
    controls = []
    for direction, name, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "input":
            if name == CLOCK:
                lines.append(f"  reg {name} = 1'b0;")
            elif name == RESET:
                lines.append(f"  reg {name} = 1'b0;")
            elif width == 1 or name in CONFIG_INPUTS:
                lines.append(f"  reg {vector}{name} = '0;")
            else:
                lines.append(f"  reg {vector}{name} = 'x;")
        else:
            lines.append(f"  wire {vector}{name};")
            if is_control(name, width):
                controls.append((name, width))
        connections.append(f"    .{name}({name})")
    if not controls:
        fail(f"{top} has no control outputs")
    lines += ["", f"  {top} dut (", ",\n".join(connections), "  );", ""]
    lines += [
        f"  always #1 {CLOCK} = ~{CLOCK};",
        "",
        "  integer cycle;",
        "  integer unknown;",
        "",
        "  initial begin",
        "    unknown = 0;",
        f"    repeat ({RESET_CYCLES}) @(posedge {CLOCK});",
        f"    #0.5 {RESET} = 1'b1;",
        f"    for (cycle = 1; cycle <= {RUN_CYCLES}; cycle = cycle + 1) begin",
        f"      @(negedge {CLOCK});",
    ]
    for name, width in controls:
        lines += [
            f"      if ((^{name}) === 1'bx) begin",
            "        if (unknown < 50)",
            f"          $display(\"unknown %s = %b in cycle %0d\", \"{name}\", {name}, cycle);",
            "        unknown = unknown + 1;",
            "      end",
        ]
    lines += [
        "    end",
        f"    $display(\"controls {len(controls)} bits {sum(w for _, w in controls)}"
        f" cycles {RUN_CYCLES} unknown %0d\", unknown);",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    path.write_text("\n".join(lines) + "\n")
    return controls


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="layout work folder, one folder per block")
    parser.add_argument("--out", required=True, help="folder for the benches and logs")
    parser.add_argument("--cells", required=True, help="folder of the platform's cell models")
    parser.add_argument("--macros", required=True, help="folder of the macro models")
    parser.add_argument("--synth", action="store_true",
                        help="take each unit's synthesized netlist from the work folder")
    parser.add_argument("units", nargs="+", help="units, each laid out as one block")
    args = parser.parse_args()

    work = pathlib.Path(args.work)
    cells = sorted(pathlib.Path(args.cells).glob("*RVT*.v")) + [pathlib.Path(args.cells) / "empty.v"]
    macros = sorted(pathlib.Path(args.macros).glob("*.sv"))
    if len(cells) < 2 or not macros:
        fail("cell or macro models missing")

    failures = []
    print(f"{'unit':<12} {'controls':>8} {'bits':>6} {'unknown':>8}  result")
    for unit in args.units:
        out = pathlib.Path(args.out) / unit
        out.mkdir(parents=True, exist_ok=True)
        sources, top_file = (synth_sources if args.synth else block_sources)(work, unit)
        ports = top_ports(top_file, unit)
        bench = out / "tb_gates.v"
        controls = write_bench(bench, unit, ports)
        binary = out / "sim.vvp"
        compile_log = out / "compile.log"
        command = ["iverilog", "-g2012", "-o", str(binary), "-s", "tb_gates",
                   *map(str, cells), *map(str, macros), *map(str, sources), str(bench)]
        with open(compile_log, "w") as log:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
        if status:
            print(f"{unit:<12} {len(controls):>8} {'':>6} {'':>8}  compile failed, see {compile_log}")
            failures.append(unit)
            continue
        run = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True)
        (out / "sim.log").write_text(run.stdout + run.stderr)
        summary = re.search(r"controls (\d+) bits (\d+) cycles (\d+) unknown (\d+)", run.stdout)
        if run.returncode or not summary:
            print(f"{unit:<12} {len(controls):>8} {'':>6} {'':>8}  run failed, see {out / 'sim.log'}")
            failures.append(unit)
            continue
        unknown = int(summary.group(4))
        result = "known" if unknown == 0 else f"unknown outputs, see {out / 'sim.log'}"
        print(f"{unit:<12} {summary.group(1):>8} {summary.group(2):>6} {unknown:>8}  {result}")
        if unknown:
            failures.append(unit)

    if failures:
        fail(f"failed: {' '.join(failures)}")


if __name__ == "__main__":
    main()
