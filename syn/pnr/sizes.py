#!/usr/bin/env python3
"""Write a copy of the package with some sizes reduced, and a file list that reads it in place of the original."""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--package", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--out", required=True, help="folder for the package copy and the file list")
    parser.add_argument("sizes", nargs="*", help="NAME=VALUE for each localparam of the package to change")
    args = parser.parse_args()

    text = open(args.package).read()
    for size in args.sizes:
        name, _, value = size.partition("=")
        pattern = re.compile(rf"(localparam\s+int\s+unsigned\s+{re.escape(name)}\s*=\s*)[^;]+;")
        text, count = pattern.subn(lambda match: f"{match.group(1)}{value};", text)
        if count != 1:
            sys.exit(f"sizes: {name} found {count} times in {args.package}")

    package_copy = f"{args.out}/hsw_pkg.sv"
    with open(package_copy, "w") as handle:
        handle.write(text)

    # Same list, with the copy in place of the package
    lines = []
    replaced = 0
    for line in open(args.filelist):
        if line.strip() == args.package:
            lines.append(package_copy + "\n")
            replaced += 1
        else:
            lines.append(line)
    if replaced != 1:
        sys.exit(f"sizes: {args.package} listed {replaced} times in {args.filelist}")
    with open(f"{args.out}/files.f", "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    main()
