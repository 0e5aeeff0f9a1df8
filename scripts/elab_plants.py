#!/usr/bin/env python3
"""Runs the elaboration check on copies of the RTL that hold deliberate test bugs.

Each plant of dv/mutants/elab_plants.tsv is applied to its own copy under build/elab-plants,
never to the product, and the named elaboration run must fail there with the named finding.
"""

import argparse
import collections
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "elab_plants.tsv"
FINDINGS = {
    "cone": r"Assertion failed: selection is not empty: i:\*",
    "loop": r"found logic loop",
    "latch": r"Assertion failed: selection is not empty: t:\$dlatch",
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", nargs="+", help="only these plants")
    args = parser.parse_args()
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if not args.ids or row["id"] in args.ids]
    if not rows:
        print("elab plants: FAIL (no plant selected)")
        return 1
    plants = collections.OrderedDict()
    for row in rows:
        plants.setdefault(row["id"], []).append(row)
    status = 0
    for name, edits in plants.items():
        copy = ROOT / "build" / "elab-plants" / name
        shutil.rmtree(copy, ignore_errors=True)
        copy.mkdir(parents=True)
        for folder in ("rtl", "scripts"):
            shutil.copytree(ROOT / folder, copy / folder)
        for edit in edits:
            target = copy / edit["file"]
            text = target.read_text()
            if text.count(edit["old"]) != 1:
                print(f"{name}: FAIL ({edit['file']} does not hold the planted line exactly once)")
                status = 1
                break
            target.write_text(text.replace(edit["old"], edit["new"]))
        else:
            run, finding = edits[0]["failing_run"], edits[0]["finding"]
            env = dict(os.environ, ELAB_RUNS=run, ELAB_DIR=str(copy / "elab"))
            result = subprocess.run(["scripts/elab.sh"], cwd=copy, env=env, capture_output=True, text=True)
            log = copy / "elab" / f"{run}.log"
            text = log.read_text() if log.exists() else ""
            if result.returncode != 0 and re.search(FINDINGS[finding], text):
                print(f"{name}: caught, {run} reports the planted {finding}")
            else:
                print(f"{name}: FAIL ({run} did not report the planted {finding})")
                status = 1
    print("elab plants: " + ("PASS" if status == 0 else "FAIL"))
    return status


if __name__ == "__main__":
    sys.exit(main())
