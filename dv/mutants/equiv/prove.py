#!/usr/bin/env python3
"""Prove a mutant row equivalent with eqy: plant its fault in a copy, then run dv/mutants/equiv/<id>.eqy."""

import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.dirname(HERE))
import draw  # noqa: E402
import run  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "equiv"))
    options = parser.parse_args()
    _, rows = draw.read_table(draw.TABLE)
    by_id = {row["id"]: row for row in rows}
    failed = []
    for ident in options.ids:
        script = os.path.join(HERE, f"{ident}.eqy")
        if ident not in by_id or not os.path.exists(script):
            print(f"{ident}: no such row or no script {os.path.relpath(script, ROOT)}")
            failed.append(ident)
            continue

        # Gate is the whole rtl/ tree with the fault planted; gold reads rtl/ as shipped
        dest = os.path.abspath(os.path.join(options.out, ident))
        if os.path.exists(dest):
            shutil.rmtree(dest)
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(dest, "gate", "rtl"))
        number, note = run.apply_fault(by_id[ident], os.path.join(dest, "gate"))
        if number is None:
            print(f"{ident}: fault not planted ({note})")
            failed.append(ident)
            continue
        os.symlink(os.path.join(ROOT, "rtl"), os.path.join(dest, "rtl"))
        shutil.copy(script, os.path.join(dest, f"{ident}.eqy"))
        result = subprocess.run(["eqy", "-f", "-d", "work", f"{ident}.eqy"], cwd=dest, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace")
        with open(os.path.join(dest, "eqy.log"), "w") as log:
            log.write(result.stdout)
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        print(f"{ident}: {'equivalent' if proved else 'NOT proved'} (log {os.path.relpath(dest, ROOT)}/eqy.log)")
        if not proved:
            failed.append(ident)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
