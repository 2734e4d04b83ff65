#!/usr/bin/env python3
"""Gather the flow's reports of each placed and routed unit into one table."""

import argparse
import os
import sys

FIELDS = ["cells", "registers", "macros", "area_um2", "die_um2", "unrouted_nets",
          "setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC"]


class Missing(Exception):
    pass


def read_summary(path):
    if not os.path.exists(path):
        raise Missing(f"{path} is missing")
    values = {}
    for line in open(path):
        words = line.split()
        if len(words) != 2:
            raise Missing(f"{path}: cannot parse '{line.strip()}'")
        values[words[0]] = float(words[1])
    for field in FIELDS:
        if field not in values:
            raise Missing(f"{path}: no {field}")
    return values


def count_drc(path):
    # The router writes one "violation type" line per marker, and an empty file when there are none
    if not os.path.exists(path):
        raise Missing(f"{path} is missing")
    return sum(1 for line in open(path) if line.lstrip().startswith("violation type"))


def read_equivalence(path):
    if not os.path.exists(path):
        return "not run"
    status = open(path).read().strip()
    return "proved" if status == "0" else f"failed ({status})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="unit work folders, each named after its module")
    args = parser.parse_args()

    header = ["unit", "cells", "registers", "macros", "area um2", "setup WC", "hold WC", "setup BC", "hold BC",
              "DRC", "routed", "equivalence", "result"]
    rows = []
    failed = False
    for folder in args.units:
        unit = os.path.basename(os.path.normpath(folder))
        base = os.path.join(folder, "flow", "{}", "asap7", unit, "base")
        try:
            values = read_summary(os.path.join(base.format("reports"), "6_unit.rpt"))
            drc = count_drc(os.path.join(base.format("reports"), "5_route_drc.rpt"))
        except Missing as error:
            print(f"pnr_table: {unit}: {error}", file=sys.stderr)
            # A flow that stopped in detailed route still leaves the router's markers
            drc_report = os.path.join(base.format("reports"), "5_route_drc.rpt")
            drc = str(count_drc(drc_report)) if os.path.exists(drc_report) else "-"
            rows.append([unit] + ["-"] * 8 + [drc, "-", "not run", "incomplete"])
            failed = True
            continue
        equivalence = read_equivalence(os.path.join(folder, "equiv", "status"))
        routed = values["unrouted_nets"] == 0
        slacks = [values[f"{kind}_slack_{corner}"] for corner in ("WC", "BC") for kind in ("setup", "hold")]
        met = routed and drc == 0 and min(slacks) >= 0 and equivalence == "proved"
        failed |= not met
        rows.append([unit, f"{values['cells']:,.0f}", f"{values['registers']:,.0f}", f"{values['macros']:.0f}",
                     f"{values['area_um2']:,.0f}"] + [f"{slack:+.1f}" for slack in
                     (values["setup_slack_WC"], values["hold_slack_WC"], values["setup_slack_BC"],
                      values["hold_slack_BC"])]
                    + [str(drc), "yes" if routed else f"no ({values['unrouted_nets']:.0f} nets)", equivalence,
                       "met" if met else "missed"])

    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) if index else cell.ljust(width)
                        for index, (cell, width) in enumerate(zip(row, widths))))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
