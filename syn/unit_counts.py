#!/usr/bin/env python3
"""Count cells, registers and RAM macros in each module of a structural netlist, and in total."""

import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\?\S+?)\s*[(;]")
INSTANCE = re.compile(r"^\s*(\\?[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\].]*)\s*\(")
REGISTER = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC)")
MACRO = re.compile(r"^fake(ram|regfile)")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule", "reg", "supply0", "supply1"}


def parse(path):
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                current = modules.setdefault(match.group(1), [])
                continue
            if current is None:
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                current.append(match.group(1))
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    modules = parse(args.netlist)
    if args.top not in modules:
        sys.exit(f"unit_counts: module {args.top} not found in {args.netlist}")

    # A module's count includes the modules below it, so the top's is the whole design
    totals = {}

    def count(name, stack=()):
        if name in totals:
            return totals[name]
        if name in stack:
            sys.exit(f"unit_counts: module {name} instantiates itself")
        cells = registers = macros = 0
        for cell in modules[name]:
            if cell in modules:
                below = count(cell, stack + (name,))
                cells += below[0]
                registers += below[1]
                macros += below[2]
            elif MACRO.match(cell):
                macros += 1
            else:
                cells += 1
                registers += bool(REGISTER.match(cell))
        totals[name] = (cells, registers, macros)
        return totals[name]

    count(args.top)
    children = [cell for cell in dict.fromkeys(modules[args.top]) if cell in modules]
    own = [cell for cell in modules[args.top] if cell not in modules]
    print(f"{'module':<24} {'cells':>9} {'registers':>10} {'macros':>7}")
    for name in sorted(children):
        cells, registers, macros = totals[name]
        print(f"{name:<24} {cells:>9,} {registers:>10,} {macros:>7}")
    own_cells = sum(1 for cell in own if not MACRO.match(cell))
    own_registers = sum(1 for cell in own if REGISTER.match(cell))
    own_macros = sum(1 for cell in own if MACRO.match(cell))
    print(f"{'(top-level logic)':<24} {own_cells:>9,} {own_registers:>10,} {own_macros:>7}")
    cells, registers, macros = totals[args.top]
    print(f"{'total':<24} {cells:>9,} {registers:>10,} {macros:>7}")


if __name__ == "__main__":
    main()
