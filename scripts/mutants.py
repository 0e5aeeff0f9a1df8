#!/usr/bin/env python3
"""Draws and runs one-line RTL mutants.

The table dv/mutants/mutants.tsv lists deliberate test bugs. Each is applied to a
copy of the repository, never to the product, and the named test is run there.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# processor seconds of a row in a mutant copy at one compile job, build included, so the
# longest rows start first; a killed row's test stops early, so its build takes most of it
TEST_COST = {"test-top-rings": 220, "test-sdec": 140, "test-sdec-smoke": 125, "test-hdec": 105,
             "test-disp": 70, "test-hif": 65, "test-hdec-smoke": 65, "test-comb": 60, "test-seq": 55,
             "test-chk": 45, "test-enc": 40, "test-ct": 35, "test-stats": 30, "test-cshift": 15}
PROOF_COST = {"equiv": 380}
SBY_PROOF_COST = 60

# fixed operator list, tried in this order on a drawn line; " <= " is left out because it is
# mostly the nonblocking assignment
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'1", "'0"),
    ("'0", "'1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|free|pending|count|enable|start|done|last|first|stop|grant|"
    r"abort|error|fatal|full|empty|phase|head|tail|ptr|owner|active|flip|release|drain")

SKIP = re.compile(r"^\s*(//|input|output|logic|localparam|parameter|typedef|import|module|"
                  r"endmodule|end\b|begin\b|assign\s+\w+\s*=\s*\w+;$|`)")

UNITS = {
    "fifo": ["rtl/common/grl_fifo.sv"],
    "cshift": ["rtl/common/grl_cshift.sv"],
    "ct": "rtl/ct",
    "hif": "rtl/hif",
    "seq": "rtl/seq",
    "comb": "rtl/comb",
    "disp": "rtl/disp",
    "hdec": "rtl/hdec",
    "chk": "rtl/chk",
    "sdec": "rtl/sdec",
    "enc": "rtl/enc",
    "stats": "rtl/stats",
}


def unit_files(unit):
    spec = UNITS[unit]
    if isinstance(spec, list):
        return [ROOT / path for path in spec]
    return sorted(path for path in (ROOT / spec).glob("*.sv") if not path.name.endswith("_sva.sv"))


def first_operator(text):
    for old, new in OPERATORS:
        if old == "!" and re.search(r"!(?!=)", text):
            return "!", ""
        if old != "!" and old in text:
            return old, new
    return None


def candidates(unit):
    rows = []
    for path in unit_files(unit):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0].rstrip()
            if not code or SKIP.match(code) or "assert" in code:
                continue
            if first_operator(code) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((str(path.relative_to(ROOT)), number, kind, code))
    return rows


def shuf(lines, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    source_path = ROOT / "build" / "mutants" / f"random_{seed}"
    source_path.parent.mkdir(parents=True, exist_ok=True)
    source_path.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={source_path}"],
                            input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def added_lines(since):
    """(path, line) of every line added to the rtl since a commit."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", "rtl"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    added = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            start, _, count = re.match(r"@@ -\S+ \+(\d+)(,(\d+))? @@", line).groups()
            count = 1 if count is None else int(count)
            added.update((path, number) for number in range(int(start), int(start) + count))
    return added


def draw(args):
    rows = read_table()
    # a unit that has rows gets more only for the lines added since a named commit
    if any(row["unit"] == args.unit for row in rows) and not args.since:
        sys.exit(f"{args.unit} already has rows; later draws only add rows for new units or new lines")
    pool = candidates(args.unit)
    drawn = {(row["file"], int(row["line"])) for row in rows}
    if args.since:
        added = added_lines(args.since)
        pool = [entry for entry in pool if (entry[0], entry[1]) in added and (entry[0], entry[1]) not in drawn]
    key = f"{args.unit}-{args.since}" if args.since else args.unit
    chosen = []
    for kind, share in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
        keyed = [f"{path}:{number}" for path, number, line_kind, _ in pool if line_kind == kind]
        chosen += shuf(keyed, f"{key}-{kind}")[:share]
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    lookup = {f"{path}:{number}": (path, number, kind, code) for path, number, kind, code in pool}
    for key in chosen:
        path, number, kind, code = lookup[key]
        old, new = first_operator(code)
        old_text = code.strip()
        if old == "!":
            new_text = re.sub(r"!(?!=)", "", old_text, count=1)
        else:
            new_text = old_text.replace(old, new, 1)
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": number,
                     "kind": kind, "old": old_text, "new": new_text, "test": args.test})
        next_id += 1
    write_table(rows)
    print(f"drew {len(chosen)} rows for {args.unit}")


def misplaced(rows):
    """Rows whose named line does not hold their old text."""
    found = []
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if number > len(lines) or row["old"] not in lines[number - 1]:
            found.append(f"{row['id']}: {row['file']}:{number} does not hold {row['old']!r}")
    return found


def apply_in_copy(row, workdir):
    if workdir.exists():
        shutil.rmtree(workdir)
    ignore = shutil.ignore_patterns("build", ".git")
    shutil.copytree(ROOT, workdir, ignore=ignore)
    target = workdir / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))


def run_test(row, test, limit):
    workdir = ROOT / "build" / "mutants" / row["id"]
    log = workdir / "mutant.log"
    # the copies share the checkout's compiler cache, so unchanged simulator files are not compiled again
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")))
    with log.open("w") as handle:
        try:
            result = subprocess.run(["make", "--no-print-directory", test], cwd=workdir, env=env,
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=limit)
        except subprocess.TimeoutExpired:
            return "timed out"
    text = log.read_text()
    if result.returncode == 0 and text.rstrip().endswith(f"PASS {test}"):
        return "survived"
    if re.search(r"%Error: Exiting due to \d+ error", text):
        return "build error"
    # a test that could not start is no kill
    if re.search(r"command not found|No rule to make target", text):
        return "did not run"
    return "killed"


def file_list(root, listing):
    """Absolute source paths of a .f list under root, nested lists expanded."""
    files = []
    for line in (root / listing).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            files += file_list(root, line[3:].strip())
        elif line and not line.startswith(("-", "//")):
            files.append(str(root / line))
    return files


def prove_unused(row, entry, limit):
    """SymbiYosys proof on a copy of the mutated repository that the changed value is never used."""
    workdir = ROOT / "build" / "mutants" / row["id"]
    proof = workdir / "proof"
    shutil.rmtree(proof, ignore_errors=True)
    for folder in ("rtl", "dv/mutants"):
        shutil.copytree(workdir / folder, proof / "repo" / folder)
    # the proof may run on a smaller copy of a queue, named in the table as old and new text
    if entry["cut"] != "-":
        old, new = entry["cut"].split(" => ")
        modules = [path for path in (proof / "repo" / "rtl").rglob("*.sv")
                   if re.search(rf"^module\s+{entry['module']}\b", path.read_text(), re.MULTILINE)]
        if len(modules) != 1 or modules[0].read_text().count(old) != 1:
            return "not proven"
        modules[0].write_text(modules[0].read_text().replace(old, new))
    # every task of the file must pass, its cover tasks included, one task at a time
    config = proof / "repo" / entry["proof"]
    tasks = subprocess.run(["sby", "--dumptasks", str(config)], cwd=proof, capture_output=True,
                           text=True).stdout.split() or [""]
    log = proof / "sby.log"
    with log.open("w") as handle:
        try:
            subprocess.run(["sby", "-f", "--sequential", "--prefix", "run", str(config)], cwd=proof,
                           stdout=handle, stderr=subprocess.STDOUT, timeout=limit)
        except subprocess.TimeoutExpired:
            return "not proven"
    text = log.read_text()
    passed = [task for task in tasks
              if re.search(rf"\[run{'_' + task if task else ''}\] DONE \(PASS", text)]
    return "equivalent" if len(passed) == len(tasks) else "not proven"


def prove_equivalent(row, module):
    """Yosys equivalence of the mutated module against the original, its submodules as black boxes."""
    workdir = ROOT / "build" / "mutants" / row["id"]
    script = []
    for name, root in (("gold", ROOT), ("gate", workdir)):
        sources = " ".join(file_list(root, "rtl/units.f"))
        # a loop bound past an array in a generate loop indexes out of range with constants,
        # which slang refuses unless told that such writes are dropped, as the language says
        script += [f"read_slang --keep-hierarchy -Wno-error=index-oob {sources} --top {module}",
                   f"hierarchy -top {module}", "blackbox A:top %n", "proc", "opt_clean",
                   f"rename {module} {name}", f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "async2sync", "equiv_make gold gate equiv", "hierarchy -top equiv",
               "equiv_simple -seq 2", "equiv_induct", "equiv_status -assert"]
    (workdir / "equiv.ys").write_text("\n".join(script) + "\n")
    log = workdir / "equiv.log"
    result = subprocess.run(["yosys", "-ql", str(log), str(workdir / "equiv.ys")],
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    proven = result.returncode == 0 and "Equivalence successfully proven" in log.read_text()
    return "equivalent" if proven else "not proven"


def run_row(row, test, limit, entry):
    """Outcome and wall time of one row, with the copy's build folders removed afterwards."""
    workdir = ROOT / "build" / "mutants" / row["id"]
    start = time.monotonic()
    outcome = judge_row(row, test, limit, entry)
    # a row's simulator build takes about 180 MB, 12 GB over the table, so its logs, proof and
    # sources stay and its build folder goes, unless MUTANTS_KEEP_BUILD is set
    if not os.environ.get("MUTANTS_KEEP_BUILD"):
        shutil.rmtree(workdir / "build", ignore_errors=True)
    return row["id"], outcome, time.monotonic() - start


def judge_row(row, test, limit, entry):
    """Outcome of one row; a row with a proof runs its test only if the proof fails."""
    apply_in_copy(row, ROOT / "build" / "mutants" / row["id"])
    # a mutant proved equivalent can't fail any test, so its test is left out
    if entry is not None:
        if entry["proof"] == "equiv":
            outcome = prove_equivalent(row, entry["module"])
        else:
            outcome = prove_unused(row, entry, limit)
        if outcome == "equivalent":
            return outcome
    outcome = run_test(row, test, limit)
    if outcome == "survived" and entry is not None:
        outcome = "not proven"
    return outcome


def run(args):
    missing = [tool for tool in ("make", "verilator", "yosys", "sby") if shutil.which(tool) is None]
    if missing:
        sys.exit("mutants: FAIL (not found: " + " ".join(missing) + ")")
    rows = [row for row in read_table()
            if row["unit"] in args.units and (not args.ids or row["id"] in args.ids)]
    if not rows:
        sys.exit("no mutant rows for the requested units")
    # a row is planted only on its own line; a line that moved is renumbered in the table
    stale = misplaced(rows)
    if stale:
        sys.exit("mutants: FAIL (line moved)\n" + "\n".join(stale))
    # rows listed as equivalent count only when their proof succeeds on this run; a row run
    # against another test to check a kill runs that test alone
    equivalent = {}
    if EQUIVALENT.exists() and not args.test:
        with EQUIVALENT.open() as handle:
            equivalent = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}

    def cost(row):
        if row["id"] in equivalent:
            return PROOF_COST.get(equivalent[row["id"]]["proof"], SBY_PROOF_COST)
        return TEST_COST.get(args.test or row["test"], 0)

    # the longest rows start first
    order = sorted(rows, key=cost, reverse=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = list(pool.map(lambda row: run_row(row, args.test or row["test"], args.timeout,
                                                 equivalent.get(row["id"])), order))
    results = {name: outcome for name, outcome, _ in done}
    seconds = {name: elapsed for name, _, elapsed in done}
    killed = 0
    for row in rows:
        outcome = results[row["id"]]
        killed += outcome == "killed"
        print(f"{row['id']} {row['unit']:6} {row['kind']:7} {outcome:11} {seconds[row['id']]:5.0f} s "
              f"{args.test or row['test']:16} {row['file']}:{row['line']}")
    with WAIVED.open() as handle:
        waived = {row["id"] for row in csv.DictReader(handle, delimiter="\t")}
    proved = sum(results[row["id"]] == "equivalent" for row in rows)
    survivors = [row["id"] for row in rows if results[row["id"]] not in ("killed", "equivalent")]
    unwaived = [name for name in survivors if name not in waived]
    print(f"mutants: {killed} killed of {len(rows)}, {proved} proved equivalent, "
          f"{len(survivors) - len(unwaived)} waived")
    if unwaived:
        print("not killed: " + " ".join(unwaived))
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit", choices=sorted(UNITS))
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("test")
    draw_parser.add_argument("--since", help="draw only from lines added since this commit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("units", nargs="+")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--ids", nargs="+", help="only these rows")
    run_parser.add_argument("--test", help="run this test instead of each row's own, to check a kill")
    run_parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one row in seconds")
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
