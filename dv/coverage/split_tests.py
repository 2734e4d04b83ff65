#!/usr/bin/env python3
"""Write a copy of the testbench top in which every test of the coverage build runs in its own process.

Verilator inlines every task that the main process calls, so the main process of the testbench top becomes one C++
coroutine of about 1.5 million lines, which the C++ compilers here ran out of memory on. The copy replaces the test
dispatch of the main process by one initial block per listed test, started once the main process has reset the
block, so each test becomes a coroutine of its own and tests that the build cannot run are left out. Everything else in
the file is kept as it is.
"""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run_tests  # noqa: E402

sys.path.insert(0, os.path.join(ROOT, "dv", "coverage"))

import run as coverage_run  # noqa: E402

CASE_OPEN = "    case (test_name)\n"
CASE_CLOSE = "    endcase\n"


def case_items(body):
    """The items of a case body as (labels, statement), the default item with labels None."""
    items = []
    for item in body.split(";"):
        item = item.strip()
        if not item:
            continue
        head, colon, statement = item.partition(":")
        if not colon:
            raise ValueError(f"cannot parse the case item '{item}'")
        head = head.strip()
        labels = None if head == "default" else re.findall(r'"([A-Za-z0-9_]+)"', head)
        items.append((labels, statement.strip() + ";"))
    return items


def dispatchers(texts):
    """Tasks of the form 'task automatic NAME(input string name); case (name) ... endcase endtask'."""
    found = {}
    pattern = re.compile(r"task automatic (\w+)\(input string name\);\s*case \(name\)(.*?)endcase\s*endtask", re.S)
    for text in texts:
        for match in pattern.finditer(text):
            table = {}
            for labels, statement in case_items(match.group(2)):
                for label in labels if labels is not None else [None]:
                    table[label] = statement
            found[match.group(1)] = table
    return found


def resolve(statement, label, inner):
    """Follow a call of a dispatcher task down to the statement that runs the test."""
    call = re.fullmatch(r"(\w+)\((?:test_)?name\);", statement)
    if not call or call.group(1) not in inner:
        return statement
    table = inner[call.group(1)]
    if label in table:
        return resolve(table[label], label, inner)
    if None in table and re.fullmatch(r"(\w+)\(name\);", table[None]):
        return resolve(table[None], label, inner)
    raise ValueError(f"{label} is not a case of {call.group(1)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--define", action="append", default=[], help="a define of the coverage build")
    parser.add_argument("--out", required=True)
    parser.add_argument("names", nargs="*", help="build only these tests")
    options = parser.parse_args()

    top_path = os.path.join(ROOT, "dv", "tb", "hsw_tb_top.sv")
    with open(top_path) as handle:
        text = handle.read()
    includes = []
    for name in re.findall(r'`include "(hsw_tb_tests_\w+\.svh)"', text):
        with open(os.path.join(ROOT, "dv", "tb", name)) as handle:
            includes.append(handle.read())

    try:
        tests = run_tests.parse_list(os.path.join(ROOT, "dv", "tests.txt"))
        runs, _ = coverage_run.select(tests, options.define)
        if options.names:
            unknown = set(options.names) - {test["name"] for test, _ in runs}
            if unknown:
                raise ValueError(f"not in the coverage build's list: {' '.join(sorted(unknown))}")
            runs = [(test, seed) for test, seed in runs if test["name"] in options.names]
        if text.count(CASE_OPEN) != 1 or text.count(CASE_CLOSE) < 1:
            raise ValueError("the test dispatch of hsw_tb_top.sv is not where it was expected")
        start = text.index(CASE_OPEN)
        end = text.index(CASE_CLOSE, start)
        items = case_items(text[start + len(CASE_OPEN):end])
        inner = dispatchers(includes)
        statements = {}
        for labels, statement in items:
            for label in labels or []:
                statements[label] = resolve(statement, label, inner)
        wanted = []
        for test, _ in runs:
            names = [arg[len("+test="):] for arg in test["plusargs"] if arg.startswith("+test=")]
            name = names[-1] if names else "smoke"
            if name not in statements:
                raise ValueError(f"{test['name']} runs +test={name}, which the testbench does not dispatch")
            if name not in wanted:
                wanted.append(name)
    except ValueError as error:
        print(f"split_tests: {error}")
        return 1

    # The main process hands over after reset and waits for the test's process
    main_start = text.rindex("  initial begin\n", 0, start)
    main_end = text.index("\n  end\n", end) + len("\n  end\n")
    blocks = ["\n  // One process per test of the coverage list\n"]
    for name in wanted:
        blocks.append(f"  initial begin\n    wait (coverage_go);\n    if (test_name == \"{name}\") begin\n"
                      f"      {statements[name]}\n      coverage_done = 1;\n    end\n  end\n\n")
    listed = ", ".join(f'"{name}"' for name in wanted)
    blocks.append("  initial begin\n    wait (coverage_go);\n"
                  f"    if (!(test_name inside {{{listed}}})) begin\n"
                  "      tb_error($sformatf(\"test %s is not in the coverage build\", test_name));\n"
                  "      coverage_done = 1;\n    end\n  end\n")
    copy = (text[:main_start] + "  bit coverage_go = 0;\n  bit coverage_done = 0;\n\n" + text[main_start:start]
            + "    coverage_go = 1;\n    wait (coverage_done);\n" + text[end + len(CASE_CLOSE):main_end]
            + "".join(blocks) + text[main_end:])

    # Files are rewritten only when they change, so that a new seed in the list does not rebuild the model
    files = {"hsw_tb_top.sv": "// Written by dv/coverage/split_tests.py from dv/tb/hsw_tb_top.sv for the coverage "
                              "build\n" + copy}
    with open(os.path.join(ROOT, "dv", "tb", "hsw_tb.f")) as source:
        lines = [line.strip() for line in source]
    top_copy = os.path.relpath(os.path.join(options.out, "hsw_tb_top.sv"), ROOT)
    files["hsw_tb.f"] = "".join((top_copy if line.endswith("hsw_tb_top.sv") else line) + "\n" for line in lines)
    os.makedirs(options.out, exist_ok=True)
    for name, content in files.items():
        path = os.path.join(options.out, name)
        if os.path.exists(path):
            with open(path) as handle:
                if handle.read() == content:
                    continue
        with open(path, "w") as handle:
            handle.write(content)
    print(f"split_tests: {len(wanted)} tests in their own processes: {' '.join(wanted)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
