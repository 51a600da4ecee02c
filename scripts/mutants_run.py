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

COPIED = ("rtl", "dv", "formal", "scripts", "lint")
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


def build_error(folder, build):
    """A Verilator or compiler error of the build, none when the build was killed."""
    log = os.path.join(folder, "build", "test", build, "build.log")
    if os.path.exists(log):
        for line in open(log, errors="replace"):
            if line.startswith("%Error") or re.search(r": error:", line):
                return line.strip()[:90]
    return ""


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


# A build that was stopped (by the out-of-memory killer, say) without an
# error message is an error of the run, never a mutant that does not build
def classify(output, folder, test, build, timeout):
    state = re.search(rf"^(pass|FAIL)\s+{re.escape(test)}\s+\S+ s(?:\s+\((.*)\))?$", output, re.M)
    if "BUILD FAILED" in output or (state and state.group(2) == "build failed"):
        error = build_error(folder, build)
        return ("nobuild", error) if error else ("error", "build stopped without an error message")
    if not state:
        return "error", output.strip().splitlines()[-1] if output.strip() else "no output"
    if state.group(1) == "pass":
        return "pass", ""
    if state.group(2) == "timeout":
        return "timeout", f"no result within {timeout} s"
    return "killed", first_error(folder, test) or state.group(2)


def run(name, row, tests, timeout, test_list, builds):
    """Return {test: (result, detail)}, seconds and CPU seconds of one copy.

    A result is pass, killed, timeout, nobuild, gone or error."""
    started = time.time()
    folder = os.path.join(WORK, name)
    copy_tree(folder)
    if row and not plant(folder, row):
        return {test: ("gone", "old text is not at that line") for test in tests}, 0.0, 0.0
    command = [sys.executable, "scripts/run_tests.py", "--jobs", "1", "--known", os.devnull,
               "--list", test_list, "--timeout", str(timeout)] + list(tests)
    # Every copy shares the compiler cache of this tree, so a mutant rebuilds
    # only the generated files that its change touches
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR") or CACHE)
    env.pop("KD_BUILD_DIR", None)
    process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=env)
    output = process.stdout.read()
    process.stdout.close()
    # The usage of the copy holds every build and test run below it
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    results = {test: classify(output, folder, test, builds[test], timeout) for test in tests}

    # Builds and long logs are dropped, because a full-size build takes about 200 MB
    tidy(folder)
    return results, time.time() - started, cpu


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def prove(row):
    """Rerun the equivalence proof of a row; return (result, detail, seconds, CPU seconds)."""
    started = time.time()
    process = subprocess.Popen(["formal/run_equiv.sh", row["id"]], cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True)
    output = process.stdout.read()
    process.stdout.close()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    verdict = re.search(rf"^equiv\s+{re.escape(row['id'])}\s+\S+\s+(\S+)$", output, re.M)
    result = "equivalent" if verdict and verdict.group(1) == "PASS" and process.returncode == 0 else "error"
    detail = verdict.group(1) if verdict else (output.strip().splitlines() or ["no output"])[-1]
    return result, detail, time.time() - started, usage.ru_utime + usage.ru_stime


def read_clean(path):
    """Return {test: (result, detail)} from the test_cpu.tsv of a finished run_tests.py."""
    clean = {}
    with open(path) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if "result" not in header:
            sys.exit(f"{path} has no result column")
        for line in handle:
            fields = dict(zip(header, line.rstrip("\n").split("\t")))
            result = fields["result"]
            clean[fields["test"]] = ("pass", "") if result == "pass" else ("FAIL", result)
    return clean


def write_results(path, rows, results):
    """Write the results so far into the table, so a stopped run keeps them."""
    for row in rows:
        result = results.get(row["id"])
        if result in ("killed", "nobuild", "gone") or \
                (result == "survived" and row["status"] != "waived"):
            row["status"] = result
    with open(path) as handle:
        header = [line for line in handle.read().splitlines() if line.startswith("#")]
    with open(path, "w") as handle:
        handle.write("\n".join(header + [format_row(row) for row in rows]) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table")
    parser.add_argument("units", nargs="*", help="units to run, all when none is given")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per test run")
    parser.add_argument("--list", default="dv/tests.list", help="test list, relative to the copy")
    parser.add_argument("--ids", nargs="+", default=[], help="run only these rows")
    parser.add_argument("--test", help="run the rows against this test instead of their own")
    parser.add_argument("--update", action="store_true", help="write the results into the table")
    parser.add_argument("--clean", metavar="TSV",
                        help="clean results of the tree's own make test (its build/test/test_cpu.tsv),"
                             " in place of clean runs in copies")
    options = parser.parse_args()
    if options.test and options.update:
        parser.error("--test is a trial run and does not update the table")

    sys.path.insert(0, os.path.join(ROOT, "scripts"))
    import run_tests
    _, listed = run_tests.read_list(os.path.join(ROOT, options.list))
    build_of = {test["name"]: test["build"] for test in listed}

    rows = read_table(options.table)
    selected = [row for row in rows
                if (not options.units or row["unit"] in options.units)
                and (not options.ids or row["id"] in options.ids) and row["status"] not in RETIRED]
    if not selected:
        print("no mutants selected")
        return 1
    test_of = {row["id"]: options.test or row["test"] for row in selected}
    simulated = [row for row in selected if row["status"] != "equivalent"]
    unknown = sorted({test_of[row["id"]] for row in simulated} - set(build_of))
    if unknown:
        print(f"tests not in {options.list}: {' '.join(unknown)}")
        return 1

    # Each test also runs without a fault, so a kill never comes from a test
    # that already fails. The clean runs of one build share one copy, and they
    # finish before any mutant starts, so the mutants find every file that
    # they leave unchanged in the compiler cache. make ci runs make test
    # first, whose builds are the same as those of a copy, so its results
    # serve as the clean runs and its builds fill the cache.
    recorded = read_clean(options.clean) if options.clean else {}
    by_build = {}
    for test in sorted({test_of[row["id"]] for row in simulated} - set(recorded)):
        by_build.setdefault(build_of[test], []).append(test)
    results = {}
    cpu_total = {"baseline": 0.0, "mutant": 0.0, "proof": 0.0}
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        baseline = {build: pool.submit(run, "baseline_" + build, None, tests, options.timeout,
                                       options.list, build_of)
                    for build, tests in by_build.items()}
        proofs = {pool.submit(prove, row): row for row in selected if row["status"] == "equivalent"}
        concurrent.futures.wait(baseline.values())
        clean_of = dict(recorded)
        for future in baseline.values():
            clean_of.update(future.result()[0])
        futures = {pool.submit(run, row["id"], row, [test_of[row["id"]]], options.timeout,
                               options.list, build_of): row
                   for row in simulated}
        for future in concurrent.futures.as_completed(list(futures) + list(proofs)):
            row = futures.get(future) or proofs[future]
            test = test_of[row["id"]]
            if future in proofs:
                result, detail, seconds, cpu = future.result()
                test = "formal/equiv"
                cpu_total["proof"] += cpu
            else:
                outcome, seconds, cpu = future.result()
                result, detail = outcome[test]
                cpu_total["mutant"] += cpu
                clean = clean_of[test]
                if result == "killed" and clean[0] != "pass":
                    result, detail = "untested", f"test fails without the fault ({clean[0]})"
                elif result == "pass":
                    result = "survived"
            results[row["id"]] = result
            if options.update:
                write_results(options.table, rows, results)
            print(f"{row['id']:6} {row['unit']:10} {test:30} {result:10} {seconds:6.1f} s {cpu:7.1f} s cpu"
                  f"  {row['file']}:{row['line']}  {detail}", flush=True)
        for build, future in baseline.items():
            outcome, seconds, cpu = future.result()
            cpu_total["baseline"] += cpu
            for test, (result, detail) in sorted(outcome.items()):
                print(f"clean  {build:10} {test:30} {result:10} {seconds:6.1f} s {cpu:7.1f} s cpu  {detail}",
                      flush=True)
        for test in sorted({test_of[row["id"]] for row in simulated} & set(recorded)):
            result, detail = recorded[test]
            print(f"clean  {build_of[test]:10} {test:30} {result:10} from {options.clean}  {detail}", flush=True)

    states = ("killed", "survived", "equivalent", "timeout", "nobuild", "gone", "untested", "error")
    counts = {state: list(results.values()).count(state) for state in states}
    waived = sum(1 for row in selected if row["status"] == "waived" and results[row["id"]] == "survived")
    print(", ".join(f"{state} {count}" for state, count in counts.items()) + f", waived {waived}")
    print(f"cpu {sum(cpu_total.values()):.0f} s: mutants {cpu_total['mutant']:.0f} s in {len(simulated)} copies,"
          f" clean runs {cpu_total['baseline']:.0f} s in {len(baseline)} copies,"
          f" proofs {cpu_total['proof']:.0f} s")

    print(f"{counts['killed']} killed, {counts['survived']} survived")
    unresolved = counts["survived"] - waived + counts["timeout"] + counts["untested"] + counts["error"]
    return 1 if unresolved else 0


if __name__ == "__main__":
    sys.exit(main())
