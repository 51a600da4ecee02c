#!/usr/bin/env python3
# ============================================================================
# sweep.py
# Random test over many generated seeds, outside CI
# ============================================================================

import argparse
import concurrent.futures
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

# Requests per kernel by test and build, as in the named seeds of each build
REQUESTS = {
    "allops":            {"top_full": 600,  "top_formal": 1500, "top_reduced": 3000},
    "mix":               {"top_full": 2000, "top_formal": 1500, "top_reduced": 2000},
    "release_bresp_mix": {"top_full": 1500, "top_formal": 800,  "top_reduced": 1000},
}


# Seed N of the mix test also varies atomics and far latency by N % 4:
# none, none, 15 %, 15 % behind a 300-cycle far memory. Backpressure comes
# from the parity of N as for every test.
def variant_args(test, number):
    if test != "mix" or number % 4 < 2:
        return []
    return ["+atomics=15"] + (["+far_latency=300"] if number % 4 == 3 else [])


def seed_args(test, build, number, extra):
    requests = REQUESTS.get(test, REQUESTS["allops"]).get(build, 1000)
    defaults = [f"+test={test}", f"+requests={requests}"] + variant_args(test, number)
    return run_tests.seed_args(number, run_tests.merge_args(defaults, extra))


def first_error(name):
    path = os.path.join(run_tests.BUILD_ROOT, "logs", name + ".log")
    with open(path, errors="replace") as log:
        lines = log.read().splitlines()[1:]
    for line in lines:
        if any(mark in line for mark in run_tests.ERROR_MARKS + ("ERROR", "FAIL")):
            return line.strip()
    return lines[-1].strip() if lines else "(empty log)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="top_formal")
    parser.add_argument("--test", default="allops")
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--rebuild", action="store_true")
    parser.add_argument("extra", nargs="*", help="plusargs that replace or add to the defaults")
    options = parser.parse_args()

    builds, _ = run_tests.read_list(os.path.join(run_tests.ROOT, "dv", "tests.list"))
    if options.build not in builds:
        sys.exit(f"sweep: unknown build '{options.build}'")
    os.makedirs(os.path.join(run_tests.BUILD_ROOT, "logs"), exist_ok=True)
    sim = os.path.join(run_tests.BUILD_ROOT, options.build, "sim")
    if options.rebuild or not os.path.exists(sim):
        ok, seconds, _, _ = run_tests.compile_build(options.build, builds[options.build],
                                                    min(options.jobs, 4), False)
        print(f"{'built' if ok else 'BUILD FAILED':14} {options.build} {seconds:7.1f} s", flush=True)
        if not ok:
            sys.exit(1)

    numbers = range(options.first, options.first + options.count)
    tests = [{"name": f"sweep_{options.build}_{options.test}_{number}", "build": options.build,
              "args": seed_args(options.test, options.build, number, options.extra)}
             for number in numbers]
    failures = []
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = {pool.submit(run_tests.run_test, test, options.timeout, False): (number, test)
                   for number, test in zip(numbers, tests)}
        for future in concurrent.futures.as_completed(futures):
            number, test = futures[future]
            reason = future.result()[0]
            if reason:
                failures.append(number)
                print(f"FAIL sweep{number} ({reason}): {first_error(test['name'])}", flush=True)
                print(f"     {' '.join(test['args'])}", flush=True)

    print(f"sweep {options.build} {options.test}: {options.count - len(failures)} passed, "
          f"{len(failures)} failed of {options.count} seeds from sweep{options.first}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
