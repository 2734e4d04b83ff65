#!/usr/bin/env python3
"""Line and branch coverage of the RTL per unit, with exclusions, and the cover points, from merged Verilator data."""

import argparse
import collections
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TARGET = 90.0

# Line points that stand for one arm of a decision; every other line point is a plain block
ARMS = {"if", "else", "elsif", "case", "default"}


def parse_data(path):
    """Return the points of a Verilator coverage file as dictionaries of their keys, with the count."""
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise ValueError(f"{path}:{number}: cannot parse the line")
            fields = match.group(1).split("\x01")[1:]
            keys = {}
            for field in fields:
                key, _, value = field.partition("\x02")
                keys[key] = value
            keys["count"] = int(match.group(2))
            points.append(keys)
    return points


def span_lines(keys):
    lines = set()
    for part in keys.get("S", keys.get("l", "")).split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def source_path(name):
    path = os.path.normpath(name if os.path.isabs(name) else os.path.join(ROOT, name))
    return os.path.relpath(path, ROOT)


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "top"


def read_exclusions(path):
    """Each line is 'file | lines | reason', lines being a range (10-20), one line, or /regex/ on the source text."""
    rules = []
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|", 2)]
            where = f"{os.path.relpath(path, ROOT)}:{number}"
            if len(fields) < 3 or not fields[2]:
                problems.append(f"{where}: exclusion without a reason")
                continue
            name, lines, reason = fields
            rule = {"where": where, "file": os.path.normpath(name), "reason": reason, "hits": 0}
            if lines.startswith("/") and lines.endswith("/") and len(lines) > 2:
                rule["pattern"] = re.compile(lines[1:-1])
            elif re.fullmatch(r"\d+(-\d+)?", lines):
                low, _, high = lines.partition("-")
                rule["range"] = (int(low), int(high or low))
            else:
                problems.append(f"{where}: cannot parse the line range or pattern '{lines}'")
                continue
            if not os.path.exists(os.path.join(ROOT, rule["file"])):
                problems.append(f"{where}: {rule['file']} does not exist")
                continue
            rules.append(rule)
    return rules, problems


class Sources:
    def __init__(self):
        self.cache = {}

    def line(self, path, number):
        if path not in self.cache:
            with open(os.path.join(ROOT, path), errors="replace") as handle:
                self.cache[path] = handle.read().splitlines()
        text = self.cache[path]
        return text[number - 1] if 0 < number <= len(text) else ""


def excluded(rules, sources, path, number):
    for rule in rules:
        if rule["file"] != path:
            continue
        if "range" in rule:
            if rule["range"][0] <= number <= rule["range"][1]:
                return rule
        elif rule["pattern"].search(sources.line(path, number)):
            return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-file", required=True, help="source of the test plan's cover points")
    parser.add_argument("--out", required=True, help="folder for the summary and the list of missed lines")
    options = parser.parse_args()

    failures = []
    try:
        points = parse_data(options.data)
    except (OSError, ValueError) as error:
        print(f"coverage report: {error}")
        return 1
    rules, problems = read_exclusions(options.exclusions)
    failures += problems
    sources = Sources()

    # Merge the instances of each module: a point counts once, hit when any instance hit it
    lines = collections.defaultdict(int)
    arms = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    cover_file = os.path.normpath(options.cover_file)
    for keys in points:
        path = source_path(keys.get("f", ""))
        kind = keys.get("t", "")
        if kind == "user" or kind == "covergroup":
            if path == cover_file or path.startswith("rtl" + os.sep):
                name = keys.get("h", "").replace("hsw_tb_top.", "", 1)
                covers[(path, name)] += keys["count"]
            continue
        if not path.startswith("rtl" + os.sep):
            continue
        if kind not in ("line", "branch"):
            failures.append(f"point of unknown type '{kind}' in {path}")
            continue
        for number in span_lines(keys):
            lines[(path, number)] = max(lines[(path, number)], keys["count"])
        if kind == "branch" or keys.get("o", "") in ARMS:
            arms[(path, int(keys["l"]), keys.get("n", ""), keys.get("o", ""))] += keys["count"]

    if not lines:
        failures.append("no line points of rtl/ in the data")

    # Exclusions
    excluded_lines = collections.Counter()
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = collections.defaultdict(list)
    for (path, number), count in lines.items():
        rule = excluded(rules, sources, path, number)
        if rule:
            rule["hits"] += 1
            excluded_lines[path] += 1
            continue
        row = table[unit_of(path)]
        row[0] += 1
        row[1] += count > 0
        if count == 0:
            missed[path].append(number)
    for (path, number, _, _), count in arms.items():
        rule = excluded(rules, sources, path, number)
        if rule:
            rule["hits"] += 1
            continue
        row = table[unit_of(path)]
        row[2] += 1
        row[3] += count > 0
    for rule in rules:
        if rule["hits"] == 0:
            failures.append(f"{rule['where']}: exclusion matches no coverage point")

    # Tables
    os.makedirs(options.out, exist_ok=True)
    out = []
    out.append(f"{'unit':10} {'lines':>7} {'hit':>7} {'line %':>7} {'branches':>9} {'hit':>7} {'branch %':>9}")
    total = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        out.append(f"{unit:10} {row[0]:7} {row[1]:7} {percent(row[1], row[0]):7.1f} {row[2]:9} {row[3]:7} "
                   f"{percent(row[3], row[2]):9.1f}")
    line_total = percent(total[1], total[0])
    branch_total = percent(total[3], total[2])
    out.append(f"{'total':10} {total[0]:7} {total[1]:7} {line_total:7.1f} {total[2]:9} {total[3]:7} "
               f"{branch_total:9.1f}")
    out.append("")
    out.append(f"{sum(excluded_lines.values())} lines excluded by {len(rules)} rules of "
               f"{os.path.relpath(options.exclusions, ROOT)}")
    out.append("")
    out.append("files with the most missed lines:")
    for path in sorted(missed, key=lambda p: -len(missed[p]))[:15]:
        out.append(f"  {len(missed[path]):5}  {path}")
    out.append("")

    out.append(f"{'cover point':64} {'count':>9}")
    unhit = []
    for (path, name), count in sorted(covers.items()):
        origin = "plan" if path == cover_file else "rtl"
        out.append(f"{origin + ' ' + name:64} {count:9}")
        if count == 0 and path == cover_file:
            unhit.append(name)
    if not any(path == cover_file for path, _ in covers):
        failures.append(f"no cover points of {cover_file} in the data")
    for name in unhit:
        failures.append(f"cover point {name} was never hit")

    if total[0] and line_total < TARGET:
        failures.append(f"line coverage {line_total:.1f}% is below {TARGET:.0f}%")
    if total[2] and branch_total < TARGET:
        failures.append(f"branch coverage {branch_total:.1f}% is below {TARGET:.0f}%")

    with open(os.path.join(options.out, "missed_lines.txt"), "w") as handle:
        for path in sorted(missed):
            for number in sorted(missed[path]):
                handle.write(f"{path}:{number}: {sources.line(path, number).strip()}\n")
    out += [f"FAILED: {failure}" for failure in failures]
    out.append("coverage " + ("failed" if failures else "passed"))
    with open(os.path.join(options.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
