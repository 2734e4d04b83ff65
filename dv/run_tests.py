#!/usr/bin/env python3
"""Run the test lists in the simulator and summarize the results."""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Shipped builds as top-level parameters of the testbench, the same set as the Makefile's lint builds
BUILDS = {
    "default": [],
    "no_hot_cold": ["-GHotColdEn=0"],
    "no_wear_level": ["-GWearLevelEn=0"],
    "no_refresh": ["-GRefreshEn=0"],
    "minimal": ["-GHotColdEn=0", "-GWearLevelEn=0", "-GRefreshEn=0"],
}
ERROR_LINE = re.compile(r"^\s*(%?error|%?fatal)\b|\bFAIL\b", re.IGNORECASE)


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) < 3:
                raise ValueError(f"{path}:{number}: expected 'name | top | files [| plusargs]'")
            words = fields[3].split() if len(fields) > 3 else []
            test = {
                "name": fields[0],
                "top": fields[1],
                "files": fields[2].split(),
                "plusargs": [],
                "seeds": ["1"],
                "dut": fields[1],
                "timeout": None,
                "build": "default",
                "origin": f"{os.path.relpath(path, ROOT)}:{number}",
            }
            # seeds=, dut=, timeout= and build= belong to the runner; everything else goes to the simulator
            for word in words:
                if word.startswith("seeds="):
                    test["seeds"] = word[len("seeds="):].split(",")
                elif word.startswith("dut="):
                    test["dut"] = word[len("dut="):]
                elif word.startswith("timeout="):
                    test["timeout"] = int(word[len("timeout="):])
                elif word.startswith("build="):
                    test["build"] = word[len("build="):]
                    if test["build"] not in BUILDS:
                        raise ValueError(f"{path}:{number}: unknown build '{test['build']}'")
                    test["plusargs"] += BUILDS[test["build"]]
                else:
                    test["plusargs"].append(word)
            tests.append(test)
    return tests


def parse_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition("|")
            known[name.strip()] = reason.strip()
    return known


def run_one(test, out_dir, sim_cmd, sim_args, default_timeout):
    name = test["name"]
    log_path = os.path.join(out_dir, f"{name}.log")
    flist_path = os.path.join(out_dir, f"{name}.f")
    timeout = test["timeout"] or default_timeout
    started = time.time()

    missing = [f for f in test["files"] if not os.path.exists(os.path.join(ROOT, f))]
    if missing:
        with open(log_path, "w") as log:
            log.write(f"missing files: {' '.join(missing)}\n")
        return name, False, f"missing {' '.join(missing)}", 0.0

    c_files = [f for f in test["files"] if f.endswith((".c", ".cc", ".cpp"))]
    with open(flist_path, "w") as flist:
        for f in test["files"]:
            if f.endswith(".f"):
                flist.write(f"-f {f}\n")
            elif f not in c_files:
                flist.write(f"{f}\n")

    verdicts = []
    with open(log_path, "w") as log:
        for seed in test["seeds"]:
            args = sim_args.format(flist=flist_path, cfiles=" ".join(c_files), top=test["top"], seed=seed,
                                   dut=test["dut"], plusargs=" ".join(test["plusargs"]))
            command = shlex.split(sim_cmd) + shlex.split(args)
            log.write(f"### seed {seed}: {' '.join(command)}\n")
            log.flush()
            try:
                result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                        timeout=timeout, text=True, errors="replace")
                output = result.stdout
                log.write(output)
                if result.returncode != 0:
                    verdicts.append(f"seed {seed}: exit {result.returncode}")
                elif not re.search(r"^PASS\b", output, re.MULTILINE):
                    verdicts.append(f"seed {seed}: no PASS line")
                elif any(ERROR_LINE.search(line) for line in output.splitlines()):
                    verdicts.append(f"seed {seed}: error line in log")
            except subprocess.TimeoutExpired as expired:
                partial = expired.stdout or ""
                if isinstance(partial, bytes):
                    partial = partial.decode(errors="replace")
                log.write(partial)
                log.write(f"\n### time limit of {timeout} s reached\n")
                verdicts.append(f"seed {seed}: time limit {timeout} s")
            except OSError as error:
                log.write(f"### could not start the simulator: {error}\n")
                verdicts.append(f"seed {seed}: simulator did not start")
    return name, not verdicts, "; ".join(verdicts), time.time() - started


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="run only these tests")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "600")),
                        help="seconds per test")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--list", action="store_true", help="print the tests and exit")
    parser.add_argument("--tests", action="append", help="read this test list instead of the standard ones")
    options = parser.parse_args()

    lists = [os.path.join(ROOT, "dv", "tests.txt")] + sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*",
                                                                                     "tests.txt")))
    if options.tests:
        lists = [os.path.abspath(path) for path in options.tests]
    tests = []
    try:
        for path in lists:
            if os.path.exists(path):
                tests += parse_list(path)
    except ValueError as error:
        print(error)
        print("0 passed, 1 failed")
        return 1
    if options.names:
        unknown = set(options.names) - {t["name"] for t in tests}
        if unknown:
            print(f"unknown tests: {' '.join(sorted(unknown))}")
            print("0 passed, 1 failed")
            return 1
        tests = [t for t in tests if t["name"] in options.names]
    if options.list:
        for test in tests:
            print(f"{test['name']:28} {test['top']:20} {test['build']:14} seeds {','.join(test['seeds'])}  "
                  f"{test['origin']}")
        return 0

    sim_cmd = os.environ.get("SIM_CMD", "")
    sim_args = os.environ.get("SIM_ARGS", "")
    if not sim_cmd or not sim_args:
        print("SIM_CMD and SIM_ARGS must be set (the Makefile takes them from the tools include)")
        print(f"0 passed, {len(tests) or 1} failed")
        return 1

    known = parse_known(os.path.join(ROOT, "dv", "known_failures.txt"))
    os.makedirs(options.out, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_one, t, options.out, sim_cmd, sim_args, options.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, why, seconds = future.result()
            state = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
            print(f"{state:6} {name:28} {seconds:7.1f} s  {why}", flush=True)
            results.append((name, passed, why))

    passed = sorted(n for n, ok, _ in results if ok)
    known_failed = sorted(n for n, ok, _ in results if not ok and n in known)
    failed = sorted(n for n, ok, _ in results if not ok and n not in known)
    fixed = sorted(n for n in passed if n in known)

    print()
    for name in known_failed:
        print(f"known failure: {name} ({known[name]})")
    for name in fixed:
        print(f"listed as a known failure but passes now, remove it from dv/known_failures.txt: {name}")
    for name in failed:
        print(f"failed: {name} (log {os.path.relpath(os.path.join(options.out, name + '.log'), ROOT)})")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
