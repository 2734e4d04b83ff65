#!/usr/bin/env python3
"""Run the SymbiYosys tasks of formal/proofs.txt and fail unless every one ends as its kind expects."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

FORMAL = pathlib.Path(__file__).resolve().parent


def read_list(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 4:
            sys.exit(f"{path}: cannot parse line: {line}")
        rows.append(dict(zip(("name", "sby", "task", "kind"), fields)))
    return rows


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition("|")
                known[name.strip()] = reason.strip()
    return known


def run(row, sby, out, timeout):
    sby_file = FORMAL / row["sby"]
    workdir = out / row["name"]
    command = [sby, "-f", "-d", str(workdir), sby_file.name]
    if row["task"] != "-":
        command.append(row["task"])
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=sby_file.parent, capture_output=True, text=True, timeout=timeout)
        log = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        log = (expired.stdout or b"").decode() if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        code = None
    elapsed = time.monotonic() - start
    out.mkdir(parents=True, exist_ok=True)
    (out / f"{row['name']}.log").write_text(log)
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", log)
    # A reach task states what the unit must be able to do as an assertion that the bounded search has to break
    # (sby's expect fail), so only a trace passes it
    wanted = "FAIL" if row["kind"].startswith("reach") else "PASS"
    if code is None:
        status = "TIMEOUT"
    elif done and done[-1] == (wanted, "0") and code == 0:
        status = "PASS"
    elif done and wanted == "FAIL" and done[-1][0] == "PASS":
        status = "UNREACHED"
    elif done:
        status = done[-1][0]
    else:
        status = "ERROR"
    failed = re.findall(r"failed assertion \S+\.(\w+)", log)
    return status, elapsed, sorted(set(failed))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    rows = read_list(FORMAL / "proofs.txt")
    known = read_known(FORMAL / "known_failures.txt")
    if args.names:
        missing = set(args.names) - {row["name"] for row in rows}
        if missing:
            sys.exit(f"unknown proofs: {' '.join(sorted(missing))}")
        rows = [row for row in rows if row["name"] in args.names]

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda row: run(row, args.sby, out, args.timeout), rows))

    passed = failed = listed = 0
    for row, (status, elapsed, asserts) in zip(rows, results):
        note = f" ({', '.join(asserts)})" if asserts else ""
        if status == "PASS":
            passed += 1
        elif row["name"] in known:
            listed += 1
            note += " known: " + known[row["name"]]
        else:
            failed += 1
        print(f"{row['name']:36s} {row['kind']:28s} {status:8s} {elapsed:7.1f} s{note}", flush=True)

    print(f"{passed} passed, {failed} failed, {listed} known failures, {time.monotonic() - start:.0f} s wall time")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
