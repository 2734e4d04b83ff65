#!/usr/bin/env python3
"""Move the C++ files of a Verilator build that hold only test processes from its fast list to its slow one.

Verilator puts the coroutines of initial blocks among the per-cycle code, which is compiled with optimization. The
test processes of the coverage build run once and spend their time waiting, but they make up about half of its C++,
so they are compiled at the slow level instead. Grouped files (--output-groups) are expanded first.
"""

import argparse
import os
import re
import sys

FUNCTION = re.compile(r"^[A-Za-z][^;{}\n]*\b(\w+)\([^;{}]*\)\s*\{\s*$", re.M)


def only_test_processes(path):
    with open(path, errors="replace") as handle:
        names = FUNCTION.findall(handle.read())
    return bool(names) and all("_eval_initial__" in name and "__Vtiming__" in name for name in names)


def expand(obj, names):
    """Each grouped file stands for the files it includes."""
    files = []
    for name in names:
        path = os.path.join(obj, name + ".cpp")
        if "_vm_classes_" in name:
            with open(path) as handle:
                files += [os.path.splitext(match)[0] for match in re.findall(r'#include "([^"]+\.cpp)"', handle.read())]
        else:
            files.append(name)
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--obj", required=True, help="the build folder (--Mdir)")
    parser.add_argument("--prefix", required=True)
    options = parser.parse_args()

    path = os.path.join(options.obj, f"{options.prefix}_classes.mk")
    with open(path) as handle:
        text = handle.read()
    lists = {}
    for kind in ("FAST", "SLOW"):
        match = re.search(rf"^VM_CLASSES_{kind} \+= \\\n((?:  \S+ \\\n)*)", text, re.M)
        if not match:
            print(f"slow_tests: no VM_CLASSES_{kind} list in {path}")
            return 1
        lists[kind] = expand(options.obj, match.group(1).split()[::2])
    fast = [name for name in lists["FAST"] if not only_test_processes(os.path.join(options.obj, name + ".cpp"))]
    moved = [name for name in lists["FAST"] if name not in fast]
    if not moved:
        print(f"slow_tests: no file of {path} holds only test processes")
        return 1
    slow = lists["SLOW"] + moved
    for kind, names in (("FAST", fast), ("SLOW", slow)):
        body = "".join(f"  {name} \\\n" for name in names)
        text = re.sub(rf"^VM_CLASSES_{kind} \+= \\\n(?:  \S+ \\\n)*", lambda _: f"VM_CLASSES_{kind} += \\\n{body}",
                      text, count=1, flags=re.M)
    with open(path, "w") as handle:
        handle.write(text)
    print(f"slow_tests: {len(moved)} files of test processes compiled as slow code, {len(fast)} fast files left")
    return 0


if __name__ == "__main__":
    sys.exit(main())
