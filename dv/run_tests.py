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
# Error and fatal lines of the testbench, of assertions and of the simulator. The simulator puts a file and line, or
# its own name, before a run-time fault that does not stop the run, such as a failed $cast.
ERROR_LINE = re.compile(r"^(\S+:\s*)?(\d+:\s*)?%?(error|fatal)\b|\bFAIL\b", re.IGNORECASE)
# A testbench's closing line with its error count ("FAIL: smoke with 2 errors", or a bench's $fatal with
# "FAIL: 2 errors"). A run cut short at the error limit ("FAIL: stopping after 20 errors") does not close this way.
CLOSING_LINE = re.compile(r"^(%?fatal:?\s+(\S+:\d+:\s+)?)?FAIL\b(?!: stopping after).*\b\d+ errors$", re.IGNORECASE)
TIMES = os.path.join(ROOT, "dv", "test_times.tsv")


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
    """Entries of the known-failure list by test name, each with the message its failure must show."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in re.split(r"\s\|\s", line, maxsplit=2)]
            where = f"{os.path.relpath(path, ROOT)}:{number}"
            if len(fields) < 3 or not all(fields):
                raise ValueError(f"{where}: expected 'name | message | reason'")
            name, message, reason = fields
            if name in known:
                raise ValueError(f"{where}: {name} is listed twice")
            pattern = None
            if len(message) > 2 and message.startswith("/") and message.endswith("/"):
                try:
                    pattern = re.compile(message[1:-1])
                except re.error as error:
                    raise ValueError(f"{where}: bad regular expression {message}: {error}")
            known[name] = {"message": message, "pattern": pattern, "reason": reason, "origin": where}
    return known


def shows_message(entry, line):
    if entry["pattern"] is not None:
        return entry["pattern"].search(line) is not None
    return entry["message"] in line


def known_verdict(entry, seeds):
    """Whether every failing seed failed on the entry's message alone, and otherwise the first thing seen instead."""
    for seed in seeds:
        if seed["ok"]:
            continue
        if not seed["ended"]:
            return False, f"seed {seed['seed']}: {seed['why']}"
        others = [line for line in seed["errors"] if not shows_message(entry, line)]
        if others:
            return False, f"seed {seed['seed']}: {others[0]}"
        if not seed["errors"]:
            return False, f"seed {seed['seed']}: {seed['why']}, no error line"
        if not seed["closed"]:
            return False, f"seed {seed['seed']}: no closing FAIL line with the error count"
    return True, ""


def read_times(path):
    """Seconds per test from an earlier run, used only to start the longest tests first."""
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, _, seconds = line.partition("\t")
                    times[name.strip()] = float(seconds)
    return times


def write_times(path, results):
    with open(path, "w") as handle:
        handle.write("# Generated by dv/run_tests.py --record-times: wall-clock seconds of each test, all seeds together,\n")
        handle.write("# from the last run that recorded it. The runner starts the longest tests first; nothing else reads it.\n")
        for name, seconds in sorted(results.items()):
            handle.write(f"{name}\t{seconds:.0f}\n")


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
        return name, False, f"missing {' '.join(missing)}", 0.0, [
            {"seed": "-", "ok": False, "why": "missing files", "ended": False, "errors": [], "closed": False}]

    c_files = [f for f in test["files"] if f.endswith((".c", ".cc", ".cpp"))]
    with open(flist_path, "w") as flist:
        for f in test["files"]:
            if f.endswith(".f"):
                flist.write(f"-f {f}\n")
            elif f not in c_files:
                flist.write(f"{f}\n")

    seeds = []
    with open(log_path, "w") as log:
        for seed in test["seeds"]:
            args = sim_args.format(flist=flist_path, cfiles=" ".join(c_files), top=test["top"], seed=seed,
                                   dut=test["dut"], plusargs=" ".join(test["plusargs"]))
            command = shlex.split(sim_cmd) + shlex.split(args)
            log.write(f"### seed {seed}: {' '.join(command)}\n")
            log.flush()
            result = {"seed": seed, "ok": False, "why": "", "ended": False, "errors": [], "closed": False}
            try:
                run = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                     timeout=timeout, text=True, errors="replace")
                output = run.stdout
                log.write(output)
                lines = [line.strip() for line in output.splitlines()]
                result["ended"] = True
                result["closed"] = any(CLOSING_LINE.search(line) for line in lines)
                result["errors"] = [line for line in lines if ERROR_LINE.search(line) and not CLOSING_LINE.search(line)]
                if run.returncode != 0:
                    result["why"] = f"exit {run.returncode}"
                elif not re.search(r"^PASS\b", output, re.MULTILINE):
                    result["why"] = "no PASS line"
                elif result["errors"] or result["closed"]:
                    result["why"] = "error line in log"
                else:
                    result["ok"] = True
            except subprocess.TimeoutExpired as expired:
                partial = expired.stdout or ""
                if isinstance(partial, bytes):
                    partial = partial.decode(errors="replace")
                log.write(partial)
                log.write(f"\n### time limit of {timeout} s reached\n")
                result["why"] = f"time limit {timeout} s"
            except OSError as error:
                log.write(f"### could not start the simulator: {error}\n")
                result["why"] = "simulator did not start"
            seeds.append(result)
    why = "; ".join(f"seed {r['seed']}: {r['why']}" for r in seeds if not r["ok"])
    return name, all(r["ok"] for r in seeds), why, time.time() - started, seeds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="run only these tests")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "600")),
                        help="seconds per test")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--list", action="store_true", help="print the tests and exit")
    parser.add_argument("--tests", action="append", help="read this test list instead of the standard ones")
    parser.add_argument("--record-times", action="store_true",
                        help=f"write every test's run time to {os.path.relpath(TIMES, ROOT)}")
    options = parser.parse_args()

    standard = [os.path.join(ROOT, "dv", "tests.txt")] + sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*",
                                                                                        "tests.txt")))
    lists = [os.path.abspath(path) for path in options.tests] if options.tests else standard
    tests = []
    listed_names = set()
    try:
        for path in lists:
            if os.path.exists(path):
                tests += parse_list(path)
        for path in standard:
            if os.path.exists(path):
                listed_names |= {t["name"] for t in parse_list(path)}
        known = parse_known(os.path.join(ROOT, "dv", "known_failures.txt"))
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

    os.makedirs(options.out, exist_ok=True)

    # Longest first, so that no long test starts last. A test with no recorded time counts as the longest.
    times = read_times(TIMES)
    tests.sort(key=lambda t: -times.get(t["name"], float("inf")))
    results = []
    seconds_by_test = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_one, t, options.out, sim_cmd, sim_args, options.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, why, seconds, seeds = future.result()
            is_known = False
            if not passed and name in known:
                entry = known[name]
                is_known, seen = known_verdict(entry, seeds)
                if not is_known:
                    why += f"; listed failure expected \"{entry['message']}\", seen \"{seen}\""
            state = "PASS" if passed else ("KNOWN" if is_known else "FAIL")
            print(f"{state:6} {name:28} {seconds:7.1f} s  {why}", flush=True)
            results.append((name, state, why))
            seconds_by_test[name] = seconds
    with open(os.path.join(options.out, "times.tsv"), "w") as handle:
        for name, seconds in sorted(seconds_by_test.items(), key=lambda item: -item[1]):
            handle.write(f"{name}\t{seconds:.1f}\n")
    if options.record_times:
        write_times(TIMES, {**times, **seconds_by_test})

    passed = sorted(n for n, state, _ in results if state == "PASS")
    known_failed = sorted(n for n, state, _ in results if state == "KNOWN")
    failed = sorted(n for n, state, _ in results if state == "FAIL")
    fixed = sorted(n for n in passed if n in known)
    unmatched = sorted(n for n in known if n not in listed_names)

    print()
    for name in known_failed:
        print(f"known failure: {name} ({known[name]['reason']})")
    for name in fixed:
        print(f"listed as a known failure but passes now, remove it from dv/known_failures.txt: {name}")
    for name in unmatched:
        print(f"listed as a known failure but in no test list: {name} ({known[name]['origin']})")
    for name in failed:
        print(f"failed: {name} (log {os.path.relpath(os.path.join(options.out, name + '.log'), ROOT)})")
    print(f"{len(passed)} passed, {len(failed) + len(unmatched)} failed")
    return 1 if failed or unmatched else 0


if __name__ == "__main__":
    sys.exit(main())
