#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Build and run the Verilator tests in dv/tests.list
# ============================================================================

import argparse
import concurrent.futures
import fnmatch
import os
import shlex
import shutil
import subprocess
import sys
import threading
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
# KD_BUILD_DIR lets two checkouts of one tree build apart
BUILD_ROOT = os.environ.get("KD_BUILD_DIR") or os.path.join(ROOT, "build", "test")

# Common to every build: assertions on, random initial state for X and flops.
# Warnings are left to make lint, so a width warning does not stop a test.
# Verilator joins its .cpp files into one group per build job unless the
# count is given. It is fixed, so that a mutant copy, which builds with one
# job, writes the same files as make test and finds them in the compiler
# cache. With one group the testbench coroutine also lost its -O0.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "--output-groups", "2",
    "+incdir+rtl", "lint/verilator.vlt",
]
# C++ optimization of the design code when a build line gives no cxx= word.
# Most benches run for seconds, so compile time matters more than speed.
DEFAULT_CXX_OPT = "-O1"
# Line and branch coverage of the design and the cover points of the test
# plan. Toggle coverage stays off, and the testbench files are left out by the
# configuration file, so the large testbench coroutine carries no counters.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/cover/coverage.vlt"]
COVER_DIR = os.path.join(ROOT, "dv", "cover")
PASS_LINE = "TEST PASSED"
# Builds start in this order of their top module, the largest first
BUILD_ORDER = {"tb_kd_top": 0, "tb_l2slice": 1, "tb_l2slice_bringup": 2, "tb_l1d": 3, "tb_kd_csr": 4}
# Peak memory of one build in GiB by top module, with two compile jobs, as
# measured with margin. The testbench coroutine of the slice bring-up bench
# takes 4.1 GiB alone.
BUILD_MEMORY = {"tb_kd_top": 4, "tb_l2slice_bringup": 5}
BUILD_MEMORY_DEFAULT = 2
ERROR_MARKS = ("%Error", "$error")


# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------

def read_list(path, builds=None, tests=None):
    top = builds is None
    builds = {} if builds is None else builds
    tests = [] if tests is None else tests
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = shlex.split(line.split("#", 1)[0])
            if not words:
                continue
            where = f"{path}:{number}"
            if words[0] == "include" and len(words) == 2:
                read_list(os.path.join(ROOT, words[1]), builds, tests)
            elif words[0] == "build" and len(words) >= 4:
                flags = [word for word in words[4:] if not word.startswith(("cxx=", "coverage="))]
                cxx = [word[4:] for word in words[4:] if word.startswith("cxx=")]
                builds[words[1]] = {"top": words[2], "files": words[3].split(","),
                                    "flags": flags, "cxx": cxx[-1] if cxx else DEFAULT_CXX_OPT,
                                    "coverage": "coverage=no" not in words[4:], "where": where}
            elif words[0] == "test" and len(words) >= 3:
                tests.append({"name": words[1], "build": words[2], "args": words[3:],
                              "where": where})
            elif words[0] == "seeds" and len(words) >= 5 and words[3].isdigit() and words[4].isdigit():
                first, count = int(words[3]), int(words[4])
                for number in range(first, first + count):
                    tests.append({"name": f"{words[1]}{number}", "build": words[2],
                                  "args": seed_args(number, words[5:]), "where": where})
            else:
                sys.exit(f"{where}: cannot parse '{line.strip()}'")
    if not top:
        return builds, tests
    for test in tests:
        if test["build"] not in builds:
            sys.exit(f"{test['where']}: unknown build '{test['build']}'")
    return builds, tests


# A plusarg is named by the text before its value, so a later one of the same
# name replaces it
def plusarg_name(arg):
    if arg.startswith("+verilator+"):
        return arg.rsplit("+", 1)[0]
    return arg.split("=", 1)[0]


def merge_args(defaults, extra):
    given = {plusarg_name(arg) for arg in extra}
    return [arg for arg in defaults if plusarg_name(arg) not in given] + list(extra)


# Generated seed N of a seeds line and of scripts/sweep.py. Even seeds take
# the lighter backpressure and odd ones the heavier, and each seed has its
# own random initial state. Verilator takes a seed from 1 to 2**31 - 1, so
# the seed 7919 N + 13 wraps into that range from N = 271182 up and is
# unchanged below.
def seed_args(number, extra=()):
    ready, far_ready = (70, 60) if number % 2 == 0 else (50, 40)
    verilator_seed = (7919 * number + 12) % (2**31 - 1) + 1
    return merge_args([f"+seed=sweep{number}", f"+ready={ready}", f"+far_ready={far_ready}",
                       f"+verilator+seed+{verilator_seed}", "+verilator+rand+reset+2"], extra)


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split(None, 1)
                if words:
                    known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------

# Compiler cache shared by every build and mutant copy. The Verilator
# runtime library and unchanged generated files are then compiled once.
# Contents are still hashed, so the relaxed checks only skip the date tests
# that freshly generated headers would fail.
def cache_settings():
    if os.environ.get("KD_CCACHE", "1") == "0" or not shutil.which("ccache"):
        return [], {}
    env = {
        "CCACHE_DIR": os.environ.get("CCACHE_DIR") or os.path.join(ROOT, "build", "ccache"),
        "CCACHE_BASEDIR": ROOT,
        "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
    }
    return ["OBJCACHE=ccache"], env


def source_files(items):
    found = []
    for item in items:
        if item.endswith(".f"):
            with open(os.path.join(ROOT, item)) as handle:
                words = [word for line in handle for word in line.split("//", 1)[0].split()]
            nested = [words[index + 1] for index, word in enumerate(words[:-1]) if word == "-f"]
            plain = [word for index, word in enumerate(words)
                     if word != "-f" and not word.startswith("+")
                     and (index == 0 or words[index - 1] != "-f")]
            found += source_files(nested) + plain
        else:
            found.append(item)
    return found


# A cover file dv/cover/<module>_cover.sv binds into <module>, so it joins
# every build that compiles rtl/.../<module>.sv
def cover_files(build):
    modules = {os.path.basename(item)[:-3] for item in source_files(build["files"])
               if item.startswith("rtl/") and item.endswith(".sv")}
    names = sorted(os.listdir(COVER_DIR)) if os.path.isdir(COVER_DIR) else []
    return [os.path.join("dv", "cover", name) for name in names
            if name.endswith("_cover.sv") and name[:-len("_cover.sv")] in modules]


def compile_build(name, build, build_jobs, coverage):
    folder = os.path.join(BUILD_ROOT, name)
    os.makedirs(folder, exist_ok=True)
    make_vars, cache_env = cache_settings()
    top = build["top"]
    command = ["verilator"] + [flag for flag in VERILATOR_FLAGS if flag != "--binary"]
    command += ["--main", "--exe", "-j", str(build_jobs)]
    for item in build["files"]:
        command += ["-f", item] if item.endswith(".f") else [item]
    if coverage:
        command += COVERAGE_FLAGS + cover_files(build)
    command += build["flags"]
    command += ["--top-module", top, "--Mdir", folder, "-o", "sim"]
    started = time.time()
    cpu = 0.0
    peak = 0
    with open(os.path.join(folder, "build.log"), "w") as log:
        for step in ("generate", "compile"):
            if step == "compile":
                command = ["make", "-C", folder, "-f", f"V{top}.mk", "-j", str(build_jobs)]
                command += make_vars + testbench_levels(folder, top, build["cxx"])
            log.write(" ".join(command) + "\n")
            log.flush()
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       env=dict(os.environ, **cache_env))
            _, status, usage = os.wait4(process.pid, 0)
            cpu += usage.ru_utime + usage.ru_stime
            # ru_maxrss is the peak of the largest single process, the
            # compiler of the largest file, in KiB
            peak = max(peak, usage.ru_maxrss)
            if os.waitstatus_to_exitcode(status) != 0:
                return False, time.time() - started, cpu, peak
    return True, time.time() - started, cpu, peak


# Verilator inlines the testbench tasks into one timing coroutine of several
# megabytes, which takes many minutes at -O1, so the testbench files alone are
# compiled without optimization and without the precompiled header, which
# holds only for the level it was built with. The coroutine usually lands in
# the first root file, but a design inlined ahead of it can push it into a
# later one, which is found by its count of co_await. Pattern-specific values
# are used because a value on the make command line would override them.
def testbench_levels(folder, top, level):
    with open(os.path.join(folder, f"V{top}_classes.mk")) as handle:
        words = handle.read().split()
    roots = [word for word in words if word.startswith(f"V{top}___024root__") and "Slow" not in word]
    awaits = {}
    for root in roots:
        with open(os.path.join(folder, root + ".cpp"), errors="replace") as handle:
            awaits[root] = handle.read().count("co_await")
    patterns = [f"V{top}_{top}__%.o", f"V{top}___024root__0.o"]
    if awaits and max(awaits.values()) > 0:
        patterns.append(max(sorted(awaits), key=awaits.get) + ".o")
    flags = [f"--eval=%.o:OPT_FAST={level}", f"--eval=%.o:OPT_SLOW={level}"]
    for pattern in dict.fromkeys(patterns):
        flags += [f"--eval={pattern}:OPT_FAST=-O0", f"--eval={pattern}:OPT_SLOW=-O0",
                  f"--eval={pattern}:VK_PCH_I_FAST=", f"--eval={pattern}:VK_PCH_I_SLOW="]
    return flags


def run_test(test, timeout, coverage):
    folder = os.path.join(BUILD_ROOT, test["build"])
    log_path = os.path.join(BUILD_ROOT, "logs", test["name"] + ".log")
    args = list(test["args"])
    if not any(arg.startswith("+verilator+seed+") for arg in args):
        args.append(f"+verilator+seed+{zlib.crc32(test['name'].encode()) % 1000000 + 1}")
    if not any(arg.startswith("+verilator+rand+reset+") for arg in args):
        args.append("+verilator+rand+reset+2")
    if coverage:
        data = os.path.join(BUILD_ROOT, "coverage", test["name"] + ".dat")
        if os.path.exists(data):
            os.remove(data)
        args.append(f"+verilator+coverage+file+{data}")

    # The simulator writes straight into the log and is reaped by wait4, so
    # its own CPU time is known. A timer kills it at the timeout.
    started = time.time()
    expired = []
    with open(log_path, "w") as log:
        log.write(" ".join(args) + "\n")
        log.flush()
        process = subprocess.Popen([os.path.join(folder, "sim")] + args, cwd=ROOT,
                                   stdout=log, stderr=subprocess.STDOUT)

        def stop():
            expired.append(True)
            process.kill()

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        if expired:
            log.write(f"\ntimeout after {timeout} s\n")
    cpu = usage.ru_utime + usage.ru_stime
    peak = usage.ru_maxrss
    with open(log_path, errors="replace") as log:
        output = log.read().split("\n", 1)[-1]
    lines = [line.strip() for line in output.splitlines()]
    if expired:
        reason = "timeout"
    elif any(mark in output for mark in ERROR_MARKS):
        reason = "error reported"
    elif process.returncode != 0:
        reason = f"exit status {process.returncode}"
    elif PASS_LINE not in lines:
        reason = "no pass line"
    else:
        reason = ""
    return reason, time.time() - started, cpu, peak


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="test names or glob patterns")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--no-coverage", dest="coverage", action="store_false",
                        help="build without coverage counters")
    parser.add_argument("--cxx", help="C++ optimization of the design code of every build,"
                                      " in place of the level of its line")
    options = parser.parse_args()

    builds, tests = read_list(options.list)
    if options.cxx:
        for build in builds.values():
            build["cxx"] = options.cxx
    known = read_known(options.known)
    if options.patterns:
        tests = [test for test in tests
                 if any(fnmatch.fnmatch(test["name"], pattern) for pattern in options.patterns)]
    os.makedirs(os.path.join(BUILD_ROOT, "logs"), exist_ok=True)
    os.makedirs(os.path.join(BUILD_ROOT, "coverage"), exist_ok=True)

    # Each build compiles with two jobs and counts as two of the jobs, so half
    # as many builds run at once. A single build takes every job. Builds at
    # once are held to three quarters of the memory as well, by their peak.
    needed = {test["build"] for test in tests}
    build_jobs = options.jobs if len(needed) == 1 else min(2, options.jobs)
    build_slots = max(1, options.jobs // build_jobs)
    memory_budget = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES") * 3 / 4 / (1 << 30)

    def build_memory(name):
        return BUILD_MEMORY.get(builds[name]["top"], BUILD_MEMORY_DEFAULT)

    # The top-level and slice builds take longest, so they start first, and
    # the tests of a build start as soon as it is built
    waiting = sorted(needed, key=lambda name: (BUILD_ORDER.get(builds[name]["top"], 9), name))
    queued = []
    running = {}
    busy = 0
    build_cpu = test_cpu = 0.0
    passed = failed = known_count = 0
    costs = []
    with concurrent.futures.ThreadPoolExecutor(options.jobs + build_slots) as pool:
        while waiting or queued or running:
            compiling = [name for kind, name in running.values() if kind == "build"]
            while waiting and len(compiling) < build_slots \
                    and busy + build_jobs <= max(options.jobs, build_jobs):
                # The first waiting build that fits in memory, or any when none runs
                fits = [name for name in waiting
                        if not compiling or sum(map(build_memory, compiling + [name])) <= memory_budget]
                if not fits:
                    break
                name = fits[0]
                waiting.remove(name)
                future = pool.submit(compile_build, name, builds[name], build_jobs,
                                     options.coverage and builds[name]["coverage"])
                running[future] = ("build", name)
                busy += build_jobs
                compiling.append(name)
            while queued and busy < options.jobs:
                test = queued.pop(0)
                coverage = options.coverage and builds[test["build"]]["coverage"]
                running[pool.submit(run_test, test, options.timeout, coverage)] = ("test", test)
                busy += 1
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                kind, item = running.pop(future)
                if kind == "build":
                    busy -= build_jobs
                    ok, seconds, cpu, peak = future.result()
                    build_cpu += cpu
                    state = "built" if ok else "BUILD FAILED"
                    print(f"{state:14} {item:32} {seconds:7.1f} s  {cpu:7.1f} s cpu"
                          f"  {peak / (1 << 20):5.1f} GiB peak", flush=True)
                    mine = [test for test in tests if test["build"] == item]
                    if ok:
                        queued += mine
                    else:
                        for test in mine:
                            failed += test["name"] not in known
                            known_count += test["name"] in known
                            state = "known failure" if test["name"] in known else "FAIL"
                            print(f"{state:14} {test['name']:32} {0.0:7.1f} s  (build failed)",
                                  flush=True)
                    continue
                busy -= 1
                test = item
                reason, seconds, cpu, peak = future.result()
                test_cpu += cpu
                if test["name"] in known:
                    known_count += 1
                    state = "known failure" if reason else "known, passed"
                    reason = reason or "remove it from the known failures"
                elif reason:
                    failed += 1
                    state = "FAIL"
                else:
                    passed += 1
                    state = "pass"
                detail = f"  ({reason})" if reason else ""
                costs.append((cpu, seconds, test["name"], test["build"], peak, reason or "pass"))
                print(f"{state:14} {test['name']:32} {seconds:7.1f} s{detail}", flush=True)

    # CPU and result per test go into a table, and the costliest are named
    # here. The mutant runner of make ci takes its clean results from the
    # table, and parses the pass lines of its copies, so both keep their format.
    costs.sort(reverse=True)
    with open(os.path.join(BUILD_ROOT, "test_cpu.tsv"), "w") as table:
        table.write("test\tbuild\twall_s\tcpu_s\tpeak_mib\tresult\n")
        for cpu, seconds, name, build, peak, result in costs:
            table.write(f"{name}\t{build}\t{seconds:.1f}\t{cpu:.1f}\t{peak // 1024}\t{result}\n")
    for cpu, seconds, name, build, *_ in costs[:8]:
        print(f"{'cpu':14} {name:32} {cpu:7.1f} s on {build}")
    print(f"cpu: builds {build_cpu:.1f} s, tests {test_cpu:.1f} s")
    if known_count:
        print(f"{known_count} known failures, counted apart")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
