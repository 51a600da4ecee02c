#!/usr/bin/env python3
# ============================================================================
# mutants_run.py
# Run each mutant against its test in a copy
# ============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

from mutants_draw import ROOT, TABLE, format_row, read_table

COPIED = ("rtl", "dv", "scripts", "lint")
WORK = os.path.join(ROOT, "build", "mutants")
CACHE = os.path.join(ROOT, "build", "ccache")
RETIRED = ("gone", "nobuild")
LOG_LIMIT = 1 << 20


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

def copy_tree(folder):
    shutil.rmtree(folder, ignore_errors=True)
    for item in COPIED:
        shutil.copytree(os.path.join(ROOT, item), os.path.join(folder, item),
                        ignore=shutil.ignore_patterns("__pycache__"))


def plant(folder, row):
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def first_error(folder, test):
    log = os.path.join(folder, "build", "test", "logs", test + ".log")
    if os.path.exists(log):
        for line in open(log, errors="replace"):
            if "%Error" in line or "TEST FAILED" in line:
                return line.strip()[:90]
    return ""


def tidy(folder):
    built = os.path.join(folder, "build", "test")
    for entry in os.listdir(built) if os.path.isdir(built) else []:
        if entry != "logs":
            shutil.rmtree(os.path.join(built, entry), ignore_errors=True)
    for log in glob.glob(os.path.join(built, "logs", "*.log")):
        if os.path.getsize(log) > LOG_LIMIT:
            with open(log, errors="replace") as handle:
                head = handle.read(LOG_LIMIT)
            with open(log, "w") as handle:
                handle.write(head + "\n[log cut]\n")


def classify(output, folder, test, timeout):
    state = re.search(rf"^(pass|FAIL)\s+{re.escape(test)}\s+\S+ s(?:\s+\((.*)\))?$", output, re.M)
    if "BUILD FAILED" in output or (state and state.group(2) == "build failed"):
        return "nobuild", ""
    if not state:
        return "error", output.strip().splitlines()[-1] if output.strip() else "no output"
    if state.group(1) == "pass":
        return "pass", ""
    if state.group(2) == "timeout":
        return "timeout", f"no result within {timeout} s"
    return "killed", first_error(folder, test) or state.group(2)


def run(name, row, test, timeout, test_list):
    """Return (result, detail, seconds); result is pass, killed, timeout, nobuild, gone or error."""
    started = time.time()
    folder = os.path.join(WORK, name)
    copy_tree(folder)
    if row and not plant(folder, row):
        return "gone", "old text is not at that line", 0.0
    command = [sys.executable, "scripts/run_tests.py", "--jobs", "1", "--known", os.devnull,
               "--list", test_list, "--timeout", str(timeout), test]
    # Every copy shares the compiler cache of this tree, so a mutant rebuilds
    # only the generated files that its change touches
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR") or CACHE)
    output = subprocess.run(command, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, env=env).stdout
    result, detail = classify(output, folder, test, timeout)

    # Builds and long logs are dropped, because a full-size build takes about 200 MB
    tidy(folder)
    return result, detail, time.time() - started


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table")
    parser.add_argument("units", nargs="*", help="units to run, all when none is given")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per test run")
    parser.add_argument("--list", default="dv/tests.list", help="test list, relative to the copy")
    parser.add_argument("--update", action="store_true", help="write the results into the table")
    options = parser.parse_args()

    rows = read_table(options.table)
    selected = [row for row in rows
                if (not options.units or row["unit"] in options.units) and row["status"] not in RETIRED]
    if not selected:
        print("no mutants selected")
        return 1
    tests = sorted({row["test"] for row in selected})

    # Each test also runs without a fault, so a kill never comes from a test that already fails
    results = {}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        baseline = {test: pool.submit(run, "baseline_" + test, None, test, options.timeout, options.list)
                    for test in tests}
        futures = {pool.submit(run, row["id"], row, row["test"], options.timeout, options.list): row
                   for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result, detail, seconds = future.result()
            clean = baseline[row["test"]].result()
            if result == "killed" and clean[0] != "pass":
                result, detail = "untested", f"test fails without the fault ({clean[0]})"
            elif result == "pass":
                result = "survived"
            results[row["id"]] = result
            print(f"{row['id']:6} {row['unit']:10} {row['test']:22} {result:9} {seconds:6.1f} s"
                  f"  {row['file']}:{row['line']}  {detail}", flush=True)

    counts = {state: list(results.values()).count(state)
              for state in ("killed", "survived", "timeout", "nobuild", "gone", "untested", "error")}
    waived = sum(1 for row in selected if row["status"] == "waived" and results[row["id"]] == "survived")
    print(", ".join(f"{state} {count}" for state, count in counts.items()) + f", waived {waived}")

    if options.update:
        for row in selected:
            result = results[row["id"]]
            if result in ("killed", "nobuild", "gone") or \
                    (result == "survived" and row["status"] != "waived"):
                row["status"] = result
        with open(options.table) as handle:
            header = [line for line in handle.read().splitlines() if line.startswith("#")]
        with open(options.table, "w") as handle:
            handle.write("\n".join(header + [format_row(row) for row in rows]) + "\n")

    print(f"{counts['killed']} killed, {counts['survived']} survived")
    unresolved = counts["survived"] - waived + counts["timeout"] + counts["untested"] + counts["error"]
    return 1 if unresolved else 0


if __name__ == "__main__":
    sys.exit(main())
