#!/usr/bin/env python3
# ============================================================================
# mutants_draw.py
# Draw one-line RTL faults into the mutant table
# ============================================================================

import argparse
import glob
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status", "reason"]
HEADER = [
    "# Deliberate test bugs. Each one is planted in a copy of the RTL to measure the",
    "# testbench and is never a switch in the product.",
    "# A row is pending, killed, survived, equivalent (proved by formal/run_equiv.sh, rerun in",
    "# its place), waived (argued in its reason), gone (the old text left its line) or nobuild.",
    "# " + "\t".join(COLUMNS),
]

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------

# Unit, its RTL files and the first test tried on its mutants, the smallest
# build that exercises the unit. A unit that is missing here is given as
# NAME=TEST and takes rtl/**/kd_NAME.sv.
UNITS = {
    "fifo":     (["rtl/prim/kd_fifo.sv"],                     "fifo_depth2"),
    "credit":   (["rtl/prim/kd_credit.sv"],                   "credit_max16"),
    "rr_arb":   (["rtl/prim/kd_rr_arb.sv"],                   "rr_arb_n5"),
    "prio_enc": (["rtl/prim/kd_prio_enc.sv"],                 "prio_enc"),
    "rst_sync": (["rtl/prim/kd_rst_sync.sv"],                 "rst_sync"),
    "xbar":     (["rtl/xbar/kd_xbar*.sv"],                    "xbar_formal_random"),
    "l2slice":  (["rtl/l2/kd_l2slice.sv", "rtl/l2/kd_l2ingress.sv", "rtl/l2/kd_l2rspq.sv"],
                 "l2slice_random_formal"),
    "l2tag":    (["rtl/l2/kd_l2tag.sv"],                      "l2slice_random_formal"),
    "l2data":   (["rtl/l2/kd_l2data.sv"],                     "l2slice_random_formal"),
    "mshr":     (["rtl/l2/kd_mshr.sv"],                       "l2slice_random_formal"),
    "l2action": (["rtl/l2/kd_l2action.sv"],                   "l2slice_random_formal"),
    "evict":    (["rtl/l2/kd_evict.sv"],                      "evict_formal_cfg"),
    "axi":      (["rtl/l2/kd_axi.sv"],                        "axi_formal_cfg"),
    "epoch":    (["rtl/l2/kd_epoch.sv"],                      "l2slice_wrap_formal"),
    "journal":  (["rtl/l2/kd_journal.sv"],                    "l2slice_release_formal"),
    "atomic":   (["rtl/l2/kd_atomic.sv"],                     "l2slice_atomic_formal"),
    "l1d":      (["rtl/l1/kd_l1d.sv", "rtl/l1/kd_l1_mshr.sv", "rtl/l1/kd_l1_rspbuf.sv"],
                 "l1d_formal_random"),
    "scope":    (["rtl/l1/kd_scope.sv"],                      "l1d_formal_random"),
    "csr":      (["rtl/top/kd_csr.sv"],                       "csr_formal_all"),
}

# A line is control when it is a condition (if, case) or when the name of the
# signal it assigns holds one of these words. Every other line is datapath.
CONTROL_WORDS = {
    "valid", "ready", "state", "enable", "en", "sel", "select", "count", "cnt",
    "ptr", "credit", "credits", "grant", "gnt", "req", "push", "pop", "full",
    "empty", "stall", "busy", "advance", "accept", "fire", "done", "pending",
    "free", "hit", "replay", "retry", "kill", "flush", "avail", "ack", "idle",
    "start", "stop", "we", "go",
}

# ----------------------------------------------------------------------------
# Line scanner
# ----------------------------------------------------------------------------

DECLARATION = re.compile(r"\s*(logic|bit|int|integer|automatic|static|typedef|localparam|parameter"
                         r"|wire|reg|var|genvar|\w+_t)\b")
CONDITION = re.compile(r"\s*(end\s+)?(else\s+)?(if|(unique\s+|priority\s+)?case[zx]?)\s*\(")
ASSIGNMENT = re.compile(r"(\s*(?:assign\s+)?(?:\w+\s*:\s*)?)"
                        r"([A-Za-z_][\w.]*(?:\[[^\]]*\])*|\{[^}]*\})\s*(<=|=)(?!=)\s*(.*)$")
CHECKER = re.compile(r"`KD_|\b(assert|assume|cover)\b|\$(error|fatal|warning|info|display)\b")
RESET = re.compile(r"\s*if\s*\(\s*!\s*\w*rst\w*\s*\)")
LITERAL = re.compile(r"(\w+')?\(?('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+|[A-Z]\w*)\)?")


def depth_change(code):
    return len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))


def reset_branch(lines):
    """Numbers of the lines inside an asynchronous reset branch."""
    inside = set()
    level = 0
    for number, code in enumerate(lines, 1):
        if level > 0:
            level -= len(re.findall(r"\bend\b", code))
            if level > 0:
                inside.add(number)
                level += len(re.findall(r"\bbegin\b", code))
        elif RESET.match(code):
            level = depth_change(code)
    return inside


def reset_values(lines):
    """Reset value of each register, and the names declared with a named type."""
    values = {"typed": set()}
    for line in lines:
        declaration = re.match(r"\s*\w+_t\b[^;=]*?\b(\w+)\s*(\[[^\]]*\]\s*)*;", line)
        if declaration:
            values["typed"].add(declaration.group(1))
    for number in sorted(reset_branch(lines)):
        match = ASSIGNMENT.match(lines[number - 1])
        if match and lines[number - 1].rstrip().endswith(";"):
            values.setdefault(re.match(r"\w*", match.group(2)).group(), match.group(4).rstrip()[:-1])
    return values


def scan(path):
    """Yield (line number, code, class, span start, assignment match) for logic lines."""
    lines = [line.split("//", 1)[0].rstrip() for line in open(path).read().splitlines()]
    if any(re.match(r"\s*package\b", line) for line in lines):
        return
    in_reset = reset_branch(lines)
    guards = []
    region = None
    depth = macro = paren_depth = 0
    statement = statement_class = None
    for number, code in enumerate(lines, 1):
        directive = re.match(r"\s*`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                guards.append([name, (kind == "ifndef") == (name == "SYNTHESIS") or name == "FORMAL"])
            elif kind == "endif" and guards:
                guards.pop()
            elif guards and guards[-1][0] in ("SYNTHESIS", "FORMAL"):
                guards[-1][1] = not guards[-1][1]
            continue
        if macro > 0 or "`KD_" in code:
            macro = max(0, macro + code.count("(") - code.count(")"))
            continue

        # Logic regions
        header = False
        if region is None and re.match(r"\s*(always\w*|function)\b", code):
            region, depth, header = code.split()[0], 0, True
        inside = region is not None
        if region and region.startswith("always"):
            depth += depth_change(code)
            if depth <= 0 and (not header or code.endswith(";")):
                region = None
        elif region and re.search(r"\bendfunction\b", code):
            region = None
        # The reset branch condition is the flop template itself, so it is not drawn
        if header or not code.strip() or any(guard[1] for guard in guards) or CHECKER.search(code) \
                or RESET.match(code):
            continue

        # Statements and their continuations
        assignment = ASSIGNMENT.match(code)
        if statement:
            klass, start, assignment = statement_class, 0, None
            paren_depth += code.count("(") - code.count(")")
            if (statement == "condition" and paren_depth <= 0) or \
                    (statement == "assignment" and code.endswith(";")):
                statement = None
        elif CONDITION.match(code) and inside:
            klass, start = "control", 0
            paren_depth = code.count("(") - code.count(")")
            statement = "condition" if paren_depth > 0 else None
        elif assignment and (inside or code.lstrip().startswith("assign")) \
                and not DECLARATION.match(code):
            target = re.sub(r"\[[^\]]*\]", "", assignment.group(2).lstrip("{")).split(".")[-1]
            klass = "control" if set(re.split(r"[\W_\d]+", target)) & CONTROL_WORDS else "datapath"
            start = assignment.start(4)
            statement = None if code.endswith(";") else "assignment"
            # Datapath reset values are rarely read before a write, so they give
            # mostly equivalent mutants and are not drawn
            if number in in_reset and klass == "datapath":
                continue
        else:
            continue
        statement_class = klass
        yield number, code, klass, start, assignment


# ----------------------------------------------------------------------------
# Fault operators
# ----------------------------------------------------------------------------

def balanced(text):
    return all(text.count(a) == text.count(b) for a, b in ("()", "[]", "{}"))


def replace_first(pattern, change):
    def apply(code, start, assignment, resets):
        match = re.compile(pattern).search(code, start)
        if not match:
            return None
        return code[:match.start()] + change(match.group()) + code[match.end():]
    return apply


def negate_condition(code, start, assignment, resets):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    level = 0
    for index in range(match.end() - 1, len(code)):
        level += {"(": 1, ")": -1}.get(code[index], 0)
        if level == 0:
            return f"{code[:match.end()]}!({code[match.end():index]}){code[index:]}"
    return None


def swap_mux_arms(code, start, assignment, resets):
    match = re.compile(r"\?\s*([^?:]+?)\s*:\s*([^?:]+?)\s*(;?)$").search(code, start)
    if not match or not balanced(match.group(1)) or not balanced(match.group(2)):
        return None
    return f"{code[:match.start()]}? {match.group(2)} : {match.group(1)}{match.group(3)}"


# Constants on the right are left alone, because zero or the first enum value
# may equal them and give a mutant that cannot be told apart.
def reset_value(code, start, assignment, resets):
    if not assignment or not code.endswith(";") or assignment.group(2).startswith("{") \
            or LITERAL.fullmatch(assignment.group(4)[:-1].strip()):
        return None
    target = assignment.group(2)
    name = re.match(r"\w*", target).group()
    value = resets.get(name) or resets.get(re.sub(r"_d$", "_q", name))
    if not value:
        value = f"type({target})'(0)" if "." in target or name in resets["typed"] else "'0"
    return code[:assignment.start(4)] + value + ";"


OPERATORS = [
    negate_condition,
    replace_first(r"==|!=", lambda op: {"==": "!=", "!=": "=="}[op]),
    replace_first(r"&&|\|\|", lambda op: {"&&": "||", "||": "&&"}[op]),
    replace_first(r"(?<=\s)[&|](?=\s)", lambda op: {"&": "|", "|": "&"}[op]),
    replace_first(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
                  lambda op: {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[op]),
    replace_first(r"[+-]\s*1(?:'b1|'d1)?(?![\w'])", lambda op: ("-" if op[0] == "+" else "+") + op[1:]),
    replace_first(r"\s*[+-]\s*1(?:'b1|'d1)?(?![\w'])", lambda op: ""),
    replace_first(r"1'b[01]|(?<![\w'])'[01](?!\w)", lambda op: op[:-1] + "10"[int(op[-1])]),
    replace_first(r"\[\d+\]", lambda op: f"[{int(op[1:-1]) + (1 if op == '[0]' else -1)}]"),
    swap_mux_arms,
    reset_value,
    replace_first(r"[!~](?=[\w(])", lambda op: ""),
]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

def read_table(path):
    rows = []
    if os.path.exists(path):
        for line in open(path).read().splitlines():
            if line.strip() and not line.startswith("#"):
                fields = line.split("\t")
                rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def format_row(row):
    return "\t".join(row[column] for column in COLUMNS).rstrip("\t")


def random_source(seed, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(delete=False)
    for block in range(size // 32):
        handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    handle.close()
    return handle.name


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def relocate(path, reason):
    """Follow rows whose old text moved; a row whose text left its file is gone."""
    rows = read_table(path)
    with open(path) as handle:
        header = [line for line in handle.read().splitlines() if line.startswith("#")]
    for row in rows:
        if row["status"] in ("gone", "nobuild"):
            continue
        lines = [line.strip() for line in open(os.path.join(ROOT, row["file"])).read().split("\n")]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        found = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if len(found) == 1:
            print(f"{row['id']} moved from line {number} to {found[0]}, now pending")
            row["line"], row["status"], row["reason"] = str(found[0]), "pending", ""
        elif not found:
            print(f"{row['id']} is gone from {row['file']}")
            row["status"], row["reason"] = "gone", reason
        else:
            print(f"{row['id']} text is on lines {found} of {row['file']}, left for a choice by hand")
    with open(path, "w") as handle:
        handle.write("\n".join(header + [format_row(row) for row in rows]) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Append drawn mutants to the table")
    parser.add_argument("units", nargs="*", help="unit names, or NAME=TEST for a unit not mapped")
    parser.add_argument("-n", "--count", type=int)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--relocate", metavar="REASON",
                        help="follow moved lines instead of drawing, and give REASON to rows whose line is gone")
    options = parser.parse_args()
    if options.relocate:
        relocate(options.table, options.relocate)
        return 0
    if not options.units or not options.count:
        parser.error("units and --count are needed to draw")

    sys.path.insert(0, os.path.join(ROOT, "scripts"))
    import run_tests
    known_tests = {test["name"] for test in run_tests.read_list(os.path.join(ROOT, "dv", "tests.list"))[1]}

    # Candidate lines with at least one fault
    rows = read_table(options.table)
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = {}
    for unit in options.units:
        name, _, test = unit.partition("=")
        patterns, default_test = UNITS.get(name, ([f"rtl/**/kd_{name}.sv"], None))
        test = test or default_test
        if not test:
            sys.exit(f"unit {name} has no test, give it as {name}=TEST")
        if test not in known_tests:
            print(f"warning: test {test} of unit {name} is not in dv/tests.list", file=sys.stderr)
        files = sorted({os.path.relpath(path, ROOT) for pattern in patterns
                        for path in glob.glob(os.path.join(ROOT, pattern), recursive=True)})
        if not files:
            sys.exit(f"unit {name} has no RTL files")
        for path in files:
            lines = open(os.path.join(ROOT, path)).read().splitlines()
            resets = reset_values(lines)
            for number, code, klass, start, assignment in scan(os.path.join(ROOT, path)):
                if (path, str(number)) in taken:
                    continue
                faults = [operator(code, start, assignment, resets) for operator in OPERATORS]
                faults = [fault.strip() for fault in faults if fault and fault.strip() != code.strip()]
                if faults:
                    key = f"{path}\t{number}"
                    candidates[key] = (name, path, number, lines[number - 1].strip(), klass, faults, test)

    # One shuffle, then control and datapath lines in turn
    source = random_source(options.seed)
    try:
        order = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(sorted(candidates)),
                               capture_output=True, text=True, check=True).stdout.splitlines()
    finally:
        os.unlink(source)
    wanted = {"control": (options.count + 1) // 2, "datapath": options.count // 2}
    drawn = []
    for key in order:
        name, path, number, old, klass, faults, test = candidates[key]
        if wanted[klass] > 0:
            wanted[klass] -= 1
            fault = random.Random(f"{options.seed}:{key}").choice(faults)
            drawn.append({"unit": name, "file": path, "line": str(number), "old": old,
                          "new": fault, "test": test, "status": "pending", "reason": ""})
    for klass, missing in wanted.items():
        if missing:
            print(f"warning: {missing} {klass} lines short", file=sys.stderr)

    # Append only
    next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()], default=0)
    fresh = not os.path.exists(options.table)
    with open(options.table, "a") as table:
        if fresh:
            table.write("\n".join(HEADER) + "\n")
        for offset, row in enumerate(sorted(drawn, key=lambda row: (row["file"], int(row["line"])))):
            row["id"] = f"m{next_id + offset:03d}"
            table.write(format_row(row) + "\n")
            print(format_row(row))
    return 0


if __name__ == "__main__":
    sys.exit(main())
