#!/usr/bin/env python3
"""Prove a mutant row equivalent: plant its fault in a copy, then run dv/mutants/equiv/<id>.eqy with eqy,
<id>.sby with sby or <id>.ys with yosys. Files named <id>_*.sv beside the script are copied along with it."""

import argparse
import glob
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
        scripts = [os.path.join(HERE, f"{ident}.{kind}") for kind in ("eqy", "sby", "ys")]
        scripts = [path for path in scripts if os.path.exists(path)]
        if ident not in by_id or len(scripts) != 1:
            print(f"{ident}: no such row, or not exactly one of {ident}.eqy, .sby and .ys")
            failed.append(ident)
            continue
        script = scripts[0]
        kind = script.rsplit(".", 1)[1]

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
        shutil.copy(script, dest)
        for extra in glob.glob(os.path.join(HERE, f"{ident}_*.sv")):
            shutil.copy(extra, dest)
        if kind == "ys":
            command = ["yosys", "-s", os.path.basename(script)]
        else:
            command = [kind, "-f", "-d", "work", os.path.basename(script)]
        result = subprocess.run(command, cwd=dest, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                errors="replace")
        with open(os.path.join(dest, f"{kind}.log"), "w") as log:
            log.write(result.stdout)
        if kind == "ys":
            proved = result.returncode == 0 and "Equivalence successfully proven!" in result.stdout
        elif kind == "eqy":
            proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        else:
            # Only an unbounded proof counts: a bounded check that passes ends in PASS as well
            with open(script) as handle:
                unbounded = any(line.split() == ["mode", "prove"] for line in handle)
            proved = unbounded and result.returncode == 0 and "DONE (PASS, rc=0)" in result.stdout
        print(f"{ident}: {'equivalent' if proved else 'NOT proved'} (log {os.path.relpath(dest, ROOT)}/{kind}.log)")
        if not proved:
            failed.append(ident)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
