#!/usr/bin/env python3
import argparse
import csv
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def apply_bug(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) != 1:
        return f"{len(hits)} lines match"
    indent = lines[hits[0]][:len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
    lines[hits[0]] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def package_copies(copy, work):
    # the reduced packages that dv/formal/run.sh makes, here from the copy's own package
    text = (copy / "rtl/common/grl_pkg.sv").read_text()
    (work / "gen").mkdir(exist_ok=True)
    for tags, width in ((2, 1), (8, 3), (16, 4)):
        sized = text.replace("localparam int unsigned TAGS = 64;",
                             f"localparam int unsigned TAGS = {tags};")
        sized = sized.replace("localparam int unsigned TAG_W = 6;",
                              f"localparam int unsigned TAG_W = {width};")
        if f"TAGS = {tags};" not in sized or f"TAG_W = {width};" not in sized:
            return f"package copy at {tags} tags not made"
        (work / "gen" / f"grl_pkg_tags{tags}.sv").write_text(sized)
    return None


def run_row(row, out, limit):
    work = out / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    copy = work / "repo"
    for folder in ("rtl", "dv/formal"):
        shutil.copytree(ROOT / folder, copy / folder)
    problem = apply_bug(row, copy) or package_copies(copy, work)
    if problem:
        return "NOT APPLIED", problem, 0
    start = time.time()
    log = work / "sby.log"
    with open(log, "w") as handle:
        try:
            subprocess.run(["sby", "-f", "-d", "run", str(copy / "dv/formal" / f"{row['proof']}.sby"),
                            row["task"]], cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=limit)
        except subprocess.TimeoutExpired:
            return "TIMEOUT", "", time.time() - start
    seconds = time.time() - start
    text = log.read_text()
    failed = [line.split("failed assertion")[1].split(" at ")[0].strip()
              for line in text.splitlines() if "failed assertion" in line]
    if "DONE (FAIL" in text and failed:
        return "FAIL", ", ".join(sorted(set(failed))), seconds
    result = text.rsplit("DONE (", 1)[1].split(",")[0] if "DONE (" in text else "NONE"
    return result, "", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "build/formal/planted"))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    with open(ROOT / "dv/formal/planted.tsv") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    rows = [row for row in rows if not args.ids or row["id"] in args.ids]

    # a planted bug counts only when its proof fails with a counterexample
    missed = 0
    for row in rows:
        result, detail, seconds = run_row(row, out, args.timeout)
        verdict = "caught" if result == "FAIL" else "MISSED"
        missed += result != "FAIL"
        print(f"{row['id']} {row['proof']:10s} {row['task']:6s} {result:11s} {seconds:5.0f} s "
              f"{verdict} {detail}")
    print(f"formal-planted: {len(rows) - missed} of {len(rows)} caught")
    if missed or not rows:
        print("formal-planted: FAIL")
        sys.exit(1)
    print("formal-planted: PASS")


if __name__ == "__main__":
    main()
