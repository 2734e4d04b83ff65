#!/usr/bin/env python3
"""Lint every testbench that the test lists name, once per top, file set and define set."""

import argparse
import glob
import os
import concurrent.futures
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def benches():
    lists = [os.path.join(ROOT, "dv", "tests.txt")] + sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "tests.txt")))
    found = {}
    for path in lists:
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                fields = [field.strip() for field in line.split("|")]
                if len(fields) < 3:
                    sys.exit(f"benches: {os.path.relpath(path, ROOT)}: cannot parse '{line}'")
                top = fields[1]
                sources = tuple(name for name in fields[2].split() if name.endswith((".sv", ".svh", ".v", ".f")))
                words = fields[3].split() if len(fields) > 3 else []
                defines = tuple(sorted(word for word in words if word.startswith("+define+")))
                found.setdefault((top, sources, defines), fields[0])
    return found


def command_lines(top, sources, defines, verilator, slang, waivers):
    files = []
    for name in sources:
        files += ["-f", name] if name.endswith(".f") else [name]
    incdirs = ["+incdir+rtl/common", "+incdir+dv/tb"]
    lint = [verilator, "--lint-only", "-Wall", "--timing", "--top-module", top] + incdirs + list(defines)
    lint += waivers + files
    check = [slang, "--top", top, "-Werror"] + incdirs + list(defines) + files
    return lint, check


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--out", required=True)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--waivers", nargs="+", default=["lint/verilator.vlt", "lint/benches.vlt"])
    parser.add_argument("--only", nargs="+", default=[], help="lint only these tops")
    parser.add_argument("--no-verilator", nargs="+", default=[], help="lint these tops with slang alone")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    runs = []
    for (top, sources, defines), name in sorted(benches().items(), key=lambda item: item[1]):
        if args.only and top not in args.only:
            continue
        for tool, line in zip(("verilator", "slang"), command_lines(top, sources, defines, args.verilator, args.slang, args.waivers)):
            if tool == "verilator" and top in args.no_verilator:
                print(f"skipped   verilator {name} ({top}), run by make lint-tb")
                continue
            runs.append((name, top, tool, line, os.path.join(args.out, f"{name}.{tool}.log")))

    def lint_one(run):
        name, top, tool, line, log = run
        with open(log, "w") as handle:
            handle.write(" ".join(line) + "\n")
            handle.flush()
            return subprocess.run(line, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode

    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for run, status in zip(runs, pool.map(lint_one, runs)):
            name, top, tool, _, log = run
            print(f"{'ok' if status == 0 else 'FAILED':6} {tool:9} {name} ({top})")
            if status != 0:
                failed.append(log)
    if failed:
        print(f"{len(failed)} bench lint runs failed; logs:")
        for log in failed:
            print(f"  {log}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
