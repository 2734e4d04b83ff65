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


def read_list(path, tests):
    """Each line names a test of dv/tests.txt and optionally the seeds to run, a subset of its own."""
    by_name = {test["name"]: test for test in tests}
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            where = f"{os.path.relpath(path, ROOT)}:{number}"
            test = by_name.get(words[0])
            if test is None:
                raise ValueError(f"{where}: {words[0]} is not a test of dv/tests.txt")
            if test["top"] != "hsw_tb_top" or test["build"] != "default":
                raise ValueError(f"{where}: {words[0]} is not a default-build top-level test")
            if any(arg.startswith("+define+") for arg in test["plusargs"]):
                raise ValueError(f"{where}: {words[0]} needs its own defines, which the coverage build does not set")
            seeds = test["seeds"]
            for word in words[1:]:
                if not word.startswith("seeds="):
                    raise ValueError(f"{where}: cannot parse '{word}'")
                seeds = word[len("seeds="):].split(",")
                if not set(seeds) <= set(test["seeds"]):
                    raise ValueError(f"{where}: seeds {','.join(seeds)} are not all seeds of {words[0]}")
            for seed in seeds:
                runs.append((test, seed))
    return runs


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
    parser.add_argument("--list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per run")
    parser.add_argument("names", nargs="*", help="run only these tests of the list")
    options = parser.parse_args()

    try:
        tests = run_tests.parse_list(os.path.join(ROOT, "dv", "tests.txt"))
        runs = read_list(options.list, tests)
    except ValueError as error:
        print(f"coverage: {error}")
        return 1
    if options.names:
        runs = [(test, seed) for test, seed in runs if test["name"] in options.names]
    if not runs:
        print("coverage: no test to run")
        return 1
    if not os.access(options.binary, os.X_OK):
        print(f"coverage: {options.binary} is missing")
        return 1

    for folder in ("logs", "data"):
        os.makedirs(os.path.join(options.out, folder), exist_ok=True)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_one, options.binary, test, seed, options.out, options.timeout)
                   for test, seed in runs]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, seconds = future.result()
            print(f"{'PASS' if not verdict else 'FAIL':5} {name:32} {seconds:7.1f} s  {verdict}", flush=True)
            if verdict:
                failed.append(name)
    print(f"{len(runs) - len(failed)} passed, {len(failed)} failed")
    for name in sorted(failed):
        print(f"failed: {name} (log {os.path.relpath(os.path.join(options.out, 'logs', name + '.log'), ROOT)})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
