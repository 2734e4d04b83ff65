#!/usr/bin/env python3
"""Run the coverage test list on the Verilator build of the top-level testbench."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run_tests  # noqa: E402


# The sources of the coverage build, and the probe defines it is compiled with (Makefile, COVERAGE_DEFINES)
SOURCES = ["rtl/hsw_ftl.f", "dv/tb/hsw_tb.f", "dv/cmodel/hsw_ref.c"]


def select(tests, defines):
    """Every top-level test of dv/tests.txt that the coverage build can run, on all its seeds, and the others with
    the reason each one is left out."""
    runs = []
    skipped = []
    for test in tests:
        if test["top"] != "hsw_tb_top":
            continue
        wanted = [arg[len("+define+"):] for arg in test["plusargs"] if arg.startswith("+define+")]
        if test["build"] != "default":
            skipped.append((test["name"], f"runs the {test['build']} build, whose parameters the coverage build "
                                          "does not take"))
        elif test["files"] != SOURCES:
            skipped.append((test["name"], "compiles other sources (" + " ".join(sorted(set(test["files"])
                                                                                   - set(SOURCES))) + ")"))
        elif not set(wanted) <= set(defines):
            skipped.append((test["name"], "needs " + " ".join(sorted(set(wanted) - set(defines)))
                            + ", which the coverage build does not define"))
        else:
            runs += [(test, seed) for seed in test["seeds"]]
    return runs, skipped


def run_one(binary, test, seed, out_dir, timeout):
    name = f"{test['name']}.{seed}"
    log_path = os.path.join(out_dir, "logs", f"{name}.log")
    data_path = os.path.join(out_dir, "data", f"{name}.dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    # Verilator sees no reset edge at time zero, so a design started from random values runs its first clock edge
    # with the datapath reset released and assertions on, and OneFirstPerCycle fired there. The runs start from zeros.
    command = [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+0",
               f"+verilator+coverage+file+{data_path}"] + test["plusargs"]
    started = time.time()
    verdict = ""
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    timeout=timeout, text=True, errors="replace")
            log.write(result.stdout)
            if result.returncode != 0:
                verdict = f"exit {result.returncode}"
            elif not re.search(r"^PASS\b", result.stdout, re.MULTILINE):
                verdict = "no PASS line"
            elif any(run_tests.ERROR_LINE.search(line) for line in result.stdout.splitlines()):
                verdict = "error line in log"
            elif not os.path.exists(data_path):
                verdict = "no coverage data written"
        except subprocess.TimeoutExpired:
            log.write(f"\n### time limit of {timeout} s reached\n")
            verdict = f"time limit {timeout} s"
    # A failed run's data stays out of the merge
    if verdict and os.path.exists(data_path):
        os.replace(data_path, data_path + ".failed")
    return name, verdict, time.time() - started


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--define", action="append", default=[], help="a define of the coverage build")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800,
                        help="seconds per run, or the test's own timeout= when that is longer")
    parser.add_argument("names", nargs="*", help="run only these tests")
    options = parser.parse_args()

    try:
        tests = run_tests.parse_list(os.path.join(ROOT, "dv", "tests.txt"))
        runs, skipped = select(tests, options.define)
        known = run_tests.parse_known(os.path.join(ROOT, "dv", "known_failures.txt"))
    except ValueError as error:
        print(f"coverage: {error}")
        return 1
    # A known failure's data would stay out of the merge, so it is not run
    skipped += sorted({(test["name"], "a known failure (dv/known_failures.txt)") for test, _ in runs
                       if test["name"] in known})
    runs = [(test, seed) for test, seed in runs if test["name"] not in known]
    if options.names:
        unknown = set(options.names) - {test["name"] for test, _ in runs}
        if unknown:
            print(f"coverage: not in the coverage build's list: {' '.join(sorted(unknown))}")
            return 1
        runs = [(test, seed) for test, seed in runs if test["name"] in options.names]
    else:
        for name, reason in skipped:
            print(f"left out {name}: {reason}")
    if not runs:
        print("coverage: no test to run")
        return 1
    if not os.access(options.binary, os.X_OK):
        print(f"coverage: {options.binary} is missing")
        return 1

    # Longest first, by the simulator's recorded times
    times = run_tests.read_times(run_tests.TIMES)
    runs.sort(key=lambda run: -times.get(run[0]["name"], 0))

    for folder in ("logs", "data"):
        os.makedirs(os.path.join(options.out, folder), exist_ok=True)
    failed = []
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_one, options.binary, test, seed, options.out,
                               max(options.timeout, test["timeout"] or 0))
                   for test, seed in runs]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, seconds = future.result()
            print(f"{'PASS' if not verdict else 'FAIL':5} {name:40} {seconds:7.1f} s  {verdict}", flush=True)
            if verdict:
                failed.append(name)
    print(f"coverage runs took {time.time() - started:.0f} s with {options.jobs} at a time")
    for name in sorted(failed):
        print(f"failed: {name} (log {os.path.relpath(os.path.join(options.out, 'logs', name + '.log'), ROOT)})")
    print(f"{len(runs) - len(failed)} passed, {len(failed)} failed, {len(skipped)} tests left out")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
