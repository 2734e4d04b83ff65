#!/usr/bin/env python3
"""Run the planted faults of the mutant table, each in its own copy of the RTL."""

import argparse
import concurrent.futures
import fcntl
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv"))
import draw  # noqa: E402
import run_tests  # noqa: E402

MAX_WAIVERS = 2
EQUIV = os.path.join(HERE, "equiv")
RECORDED = ("killed", "survived", "no-build", "line gone", "timeout")
SLANG_ERROR = re.compile(r"^(\S+?):(\d+):(\d+): error: (.*)$", re.MULTILINE)


def copy_tree(test, dest):
    """rtl/, include/ and every folder that holds one of the test's own files."""
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    folders = {"rtl", "include"}
    for f in test["files"] + test["all_files"]:
        if not f.startswith("rtl/"):
            folders.add(os.path.dirname(f))
    for folder in sorted(folders):
        source = os.path.join(ROOT, folder)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(dest, folder), dirs_exist_ok=True)


def write_flist(test, dest):
    c_files = [f for f in test["files"] if f.endswith((".c", ".cc", ".cpp"))]
    with open(os.path.join(dest, "test.f"), "w") as flist:
        for f in test["files"]:
            if f.endswith(".f"):
                flist.write(f"-f {f}\n")
            elif f not in c_files:
                flist.write(f"{f}\n")
    return "test.f", c_files


def apply_fault(row, dest):
    """Plant the row's change in the copy. Returns (line number used, note) or (None, reason)."""
    path = os.path.join(dest, row["file"])
    if not os.path.exists(path):
        return None, "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # An edit above can move the line; take it only where its text is still unique in the file
        found = [k + 1 for k, line in enumerate(lines) if line.strip() == row["old"]]
        if len(found) != 1:
            return None, "line gone"
        note = f"moved from line {number} to {found[0]}"
        number = found[0]
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"]
    if lines[number - 1] == original:
        return None, "old and new text are the same"
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number, note


def include_dirs(dest):
    dirs = set()
    for folder, _, names in os.walk(os.path.join(dest, "rtl")):
        if any(name.endswith(".svh") for name in names):
            dirs.add(os.path.relpath(folder, dest))
    return sorted(dirs)


def build_errors(test, dest, slang):
    """Error lines from an elaboration of the test's sources by slang, or None if it could not run."""
    flist, _ = write_flist(test, dest)
    command = [slang, "--top", test["top"], "-f", flist]
    for folder in include_dirs(dest):
        command += ["-I", folder]
    try:
        result = subprocess.run(command, cwd=dest, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                errors="replace", timeout=300)
    except (OSError, subprocess.TimeoutExpired) as error:
        return None, str(error)
    errors = {f"{m.group(1)}:{m.group(2)}: {m.group(4)}" for m in SLANG_ERROR.finditer(result.stdout)}
    if result.returncode != 0 and not errors:
        return None, result.stdout.strip().splitlines()[-1:] or ["no output"]
    return errors, result.stdout


def simulate(test, dest, sim_cmd, sim_args, timeout, log_path):
    """Run every seed. Returns ('pass'|'fail'|'timeout', reason, seconds per seed)."""
    flist, c_files = write_flist(test, dest)
    failures = []
    timeouts = []
    times = []
    with open(log_path, "w") as log:
        for seed in test["seeds"]:
            args = sim_args.format(flist=flist, cfiles=" ".join(c_files), top=test["top"], seed=seed,
                                   dut=test["dut"], plusargs=" ".join(test["plusargs"]))
            command = shlex.split(sim_cmd) + shlex.split(args)
            log.write(f"### seed {seed}: {' '.join(command)}\n")
            log.flush()
            started = time.time()
            try:
                result = subprocess.run(command, cwd=dest, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                        timeout=timeout, text=True, errors="replace")
            except subprocess.TimeoutExpired:
                log.write(f"\n### wall-clock limit of {timeout:.0f} s reached\n")
                timeouts.append(f"seed {seed}: wall-clock limit {timeout:.0f} s")
                times.append(time.time() - started)
                continue
            times.append(time.time() - started)
            output = result.stdout
            log.write(output)
            first_error = next((line.strip() for line in output.splitlines()
                                if run_tests.ERROR_LINE.search(line)), "")
            if result.returncode != 0:
                failures.append(f"seed {seed}: exit {result.returncode} {first_error}".strip())
            elif not re.search(r"^PASS\b", output, re.MULTILINE):
                failures.append(f"seed {seed}: no PASS line")
            elif first_error:
                failures.append(f"seed {seed}: {first_error}")
            if failures:
                break
    if failures:
        return "fail", failures[0], times
    if timeouts:
        return "timeout", timeouts[0], times
    return "pass", "", times


def run_baseline(test, out, sim_cmd, sim_args, slang, timeout):
    dest = os.path.join(out, "base", test["name"])
    copy_tree(test, dest)
    errors, detail = build_errors(test, dest, slang)
    if errors is None:
        return {"ok": False, "why": f"slang did not run: {detail}", "errors": set(), "time": 0.0}
    verdict, why, times = simulate(test, dest, sim_cmd, sim_args, timeout,
                                   os.path.join(out, "base", f"{test['name']}.log"))
    return {"ok": verdict == "pass", "why": why, "errors": errors, "time": max(times, default=0.0)}


def row_tests(row):
    return [name.strip() for name in row["test"].split(",") if name.strip()]


def run_row(row, tests, baseline, out, sim_cmd, sim_args, slang, timeouts):
    """Plant the fault and run the row's tests in turn until one of them fails."""
    started = time.time()
    outcome = []
    shutil.rmtree(os.path.join(out, row["id"]), ignore_errors=True)
    for name in row_tests(row):
        test = tests[name]
        dest = os.path.join(out, row["id"], name)
        copy_tree(test, dest)
        number, note = apply_fault(row, dest)
        if number is None:
            status = "line gone" if note in ("line gone", "file gone") else "error"
            return row["id"], status, note, time.time() - started
        errors, detail = build_errors(test, dest, slang)
        if errors is None:
            return row["id"], "error", f"slang did not run: {detail}", time.time() - started
        new_errors = sorted(errors - baseline[name]["errors"])
        if new_errors:
            return row["id"], "no-build", new_errors[0], time.time() - started
        verdict, why, _ = simulate(test, dest, sim_cmd, sim_args, timeouts[name],
                                   os.path.join(out, row["id"], f"{name}.log"))
        outcome.append((verdict, f"{name}: {why}" if why else "", note))
        if verdict == "fail":
            break
    verdicts = [v for v, _, _ in outcome]
    status = "killed" if "fail" in verdicts else ("timeout" if "timeout" in verdicts else "survived")
    note = outcome[-1][2] if outcome else ""
    why = next((w for v, w, _ in outcome if v == ("fail" if status == "killed" else "timeout")), "")
    return row["id"], status, "; ".join(x for x in (note, why) if x), time.time() - started


def record(table, results):
    with open(table, "r+") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        comments, rows = draw.read_table(table)
        for row in rows:
            if row["id"] in results and results[row["id"]] in RECORDED:
                row["status"] = results[row["id"]]
        draw.write_table(table, comments, rows)
        fcntl.flock(handle, fcntl.LOCK_UN)


def check(rows, problems):
    tests = {t["name"] for t in draw.load_tests(ROOT)}
    for row in rows:
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = [line.strip() for line in handle.read().split("\n")]
        number = int(row["line"])
        found = [k + 1 for k, line in enumerate(lines) if line == row["old"]]
        if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
            where = "line matches"
        elif len(found) == 1:
            where = f"moved to line {found[0]}"
        else:
            where = "line gone"
            problems.append(f"line gone: {row['id']}")
        unknown = [name for name in row_tests(row) if name not in tests]
        if unknown or not row_tests(row):
            problems.append(f"{row['id']}: unknown tests {' '.join(unknown)}")
        print(f"{row['id']:5} {row['unit']:7} {row['file']}:{row['line']:5} {where}")
    for line in problems:
        print(line)
    print(f"{len(rows)} rows checked, {len(problems)} problems")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="run only these rows")
    parser.add_argument("--table", default=draw.TABLE)
    parser.add_argument("--units", nargs="+", default=[os.environ.get("MUTANT_UNITS", "all")],
                        help="units to run, separated by commas or spaces, or 'all'")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--timeout", type=float,
                        help="wall-clock seconds per seed (default ten times the unplanted run, at least 60)")
    parser.add_argument("--no-record", action="store_true", help="leave the status column of the table alone")
    parser.add_argument("--check", action="store_true",
                        help="only check that each row's line and tests are found; nothing is planted or run")
    options = parser.parse_args()

    if not os.path.exists(options.table):
        print(f"{options.table} is missing")
        print("0 killed, 0 survived, 0 no-build")
        return 1
    _, rows = draw.read_table(options.table)
    missing = [c for c in draw.COLUMNS if rows and c not in rows[0]]
    if missing:
        print(f"table lacks columns: {' '.join(missing)}")
        print("0 killed, 0 survived, 0 no-build")
        return 1
    waived = [r for r in rows if r.get("waiver", "").strip()]
    problems = []
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} rows are waived, at most {MAX_WAIVERS} may be")

    units = " ".join(options.units).replace(",", " ").split()
    if units and units != ["all"]:
        unknown = set(units) - set(draw.UNITS)
        if unknown:
            print(f"unknown units: {' '.join(sorted(unknown))}")
            print("0 killed, 0 survived, 0 no-build")
            return 1
        rows = [r for r in rows if r["unit"] in units]
    if options.ids:
        unknown = set(options.ids) - {r["id"] for r in rows}
        if unknown:
            print(f"no such rows in the selection: {' '.join(sorted(unknown))}")
            print("0 killed, 0 survived, 0 no-build")
            return 1
        rows = [r for r in rows if r["id"] in options.ids]
    if not rows:
        print("no rows selected")
        print("0 killed, 0 survived, 0 no-build")
        return 1

    if options.check:
        return check(rows, problems)

    sim_cmd = os.environ.get("SIM_CMD", "")
    sim_args = os.environ.get("SIM_ARGS", "")
    if not sim_cmd or not sim_args:
        print("SIM_CMD and SIM_ARGS must be set (the Makefile takes them from the tools include)")
        print(f"0 killed, 0 survived, 0 no-build")
        return 1
    slang = os.environ.get("SLANG", "slang")

    tests = {t["name"]: t for t in draw.load_tests(ROOT)}
    unknown = sorted({name for r in rows for name in row_tests(r)} - set(tests))
    if unknown:
        print(f"tests named in the table but in no test list: {' '.join(unknown)}")
        print("0 killed, 0 survived, 0 no-build")
        return 1

    out = os.path.abspath(options.out)
    os.makedirs(out, exist_ok=True)
    jobs = max(1, options.jobs)

    # Each test first runs without a fault: a kill means nothing if the test fails anyway
    needed = sorted({name for r in rows for name in row_tests(r)})
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_baseline, tests[name], out, sim_cmd, sim_args, slang,
                               options.timeout or 600): name for name in needed}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            baseline[name] = future.result()
            state = "passes" if baseline[name]["ok"] else f"FAILS ({baseline[name]['why']})"
            print(f"unplanted {name:28} {state}, {baseline[name]['time']:.1f} s", flush=True)

    results = {}
    details = {}
    seconds = {}
    runnable = []
    for row in rows:
        failing = [name for name in row_tests(row) if not baseline[name]["ok"]]
        if not row_tests(row):
            results[row["id"]] = "error"
            details[row["id"]] = "no test named"
        elif not failing:
            runnable.append(row)
        else:
            results[row["id"]] = "baseline fails"
            details[row["id"]] = f"{', '.join(failing)} fails without the fault"
            seconds[row["id"]] = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = []
        timeouts = {name: options.timeout or tests[name]["timeout"] or max(60.0, 10 * baseline[name]["time"])
                    for name in needed}
        for row in runnable:
            futures.append(pool.submit(run_row, row, tests, baseline, out, sim_cmd, sim_args, slang, timeouts))
        for future in concurrent.futures.as_completed(futures):
            try:
                ident, status, detail, spent = future.result()
            except Exception as error:  # a crash in one row is reported, never a pass
                problems.append(f"runner error: {error}")
                continue
            results[ident] = status
            details[ident] = detail
            seconds[ident] = spent
            print(f"{ident:5} {status:14} {spent:6.1f} s  {detail}", flush=True)

    if not options.no_record:
        record(options.table, results)
    with open(os.path.join(out, "results.tsv"), "w") as handle:
        handle.write("id\tunit\ttest\tstatus\tdetail\n")
        for row in rows:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{results.get(row['id'], 'not run')}\t"
                         f"{details.get(row['id'], '')}\n")

    print()
    print(f"{'id':5} {'unit':7} {'class':8} {'operator':10} {'test':26} {'status':14} {'time':>7}  detail")
    for row in rows:
        status = results.get(row["id"], "not run")
        print(f"{row['id']:5} {row['unit']:7} {row['class']:8} {row['operator']:10} {row['test']:26} {status:14} "
              f"{seconds.get(row['id'], 0):6.1f}s  {details.get(row['id'], '')}")
    print()

    counts = {}
    for row in rows:
        counts.setdefault(results.get(row["id"], "not run"), []).append(row)
    proofs = proof_scripts()
    for row in counts.get("survived", []):
        if row["id"] in proofs:
            print(f"proved equivalent: {row['id']} (dv/mutants/equiv/{proofs[row['id']]}, run by prove.py)")
        elif row.get("waiver", "").strip():
            print(f"waived: {row['id']} ({row['waiver'].strip()})")
        else:
            problems.append(f"survived: {row['id']} {row['file']}:{row['line']} against {row['test']}")
    for ident in sorted(proofs):
        if results.get(ident, "not run") not in ("survived", "not run"):
            problems.append(f"{ident} has an equivalence proof but was {results[ident]}: remove its proof")
    for status, why in (("no-build", "does not build, remove the row"),
                        ("line gone", "line no longer in the RTL, remove the row"),
                        ("timeout", "wall-clock limit reached, which is not a kill"),
                        ("baseline fails", "its test fails without the fault"),
                        ("error", "could not run"),
                        ("not run", "not run")):
        for row in counts.get(status, []):
            problems.append(f"{status}: {row['id']} {why} ({details.get(row['id'], '')})")
    for line in problems:
        print(line)
    print(f"{len(counts.get('killed', []))} killed, {len(counts.get('survived', []))} survived, "
          f"{len(counts.get('no-build', []))} no-build")
    return 1 if problems else 0


def proof_scripts():
    """Rows with an equivalence proof in dv/mutants/equiv/, which prove.py runs; such a row is handled, not waived."""
    proofs = {}
    for name in sorted(os.listdir(EQUIV)):
        ident, _, kind = name.partition(".")
        if kind in ("eqy", "sby", "ys"):
            proofs[ident] = name
    return proofs


if __name__ == "__main__":
    sys.exit(main())
