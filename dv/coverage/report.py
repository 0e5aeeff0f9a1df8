#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file."""

import argparse
import collections
import pathlib
import re
import sys

TARGET = 90.0
CHECKERS = re.compile(r"(_sva\.sv$|^rtl/bind/)")
RTL_EXCLUDED = re.compile(r"(_sva\.sv$|^rtl/bind/|^rtl/lint/)")
NO_POINTS = re.compile(r"_pkg\.sv$")


class ReportError(Exception):
    pass


def parse_data(path):
    points = []
    text = pathlib.Path(path).read_text(errors="strict")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, sep, value = item.partition("\x02")
            if not sep:
                raise ReportError(f"{path}:{number}: field without a value")
            fields[key] = value
        for key in ("t", "f", "l"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: no {key} field")
        points.append((fields, int(match.group(2))))
    return points


def module_files():
    files = {}
    for path in sorted(pathlib.Path("rtl").rglob("*.sv")):
        for match in re.finditer(r"^module\s+(\w+)", path.read_text(), re.MULTILINE):
            files[match.group(1)] = str(path)
    return files


def arm_end(text, first):
    """Last line (0-based) of the case arm or block that starts at line first."""
    if not re.search(r"\bbegin\b", text[first]):
        return first
    depth = 0
    for number in range(first, len(text)):
        code = text[number].split("//")[0]
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if depth <= 0:
            return number
    raise ReportError(f"no end of the block at line {first + 1}")


def find_span(text, kind, name):
    """Line spans (1-based, inclusive) of a function or of a case default arm assigning a signal."""
    spans = []
    if kind == "function":
        for number, line in enumerate(text):
            if re.search(rf"^\s*function\b.*\b{re.escape(name)}\s*\(", line):
                last = next((n for n in range(number, len(text)) if re.match(r"^\s*endfunction\b", text[n])),
                            None)
                if last is None:
                    raise ReportError(f"function {name} has no endfunction")
                spans.append((number + 1, last + 1))
    elif kind == "default":
        assigns = re.compile(rf"\b{re.escape(name)}\b(\s*\[[^]]*\])*\s*<?=[^=]")
        for number, line in enumerate(text):
            if re.match(r"^\s*default\s*:", line):
                last = arm_end(text, number)
                if any(assigns.search(text[n].split("//")[0]) for n in range(number, last + 1)):
                    spans.append((number + 1, last + 1))
    else:
        raise ReportError(f"unknown exclusion kind {kind}")
    return spans


def parse_exclusions(path):
    files = module_files()
    exclusions = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 3)
        where = f"{path}:{number}"
        if len(parts) < 4 or parts[1] not in ("function", "default"):
            raise ReportError(f"{where}: expected module, function or default, name, reason")
        module, kind, name, reason = parts
        if module not in files:
            raise ReportError(f"{where}: no module {module} in rtl/")
        spans = find_span(pathlib.Path(files[module]).read_text().splitlines(), kind, name)
        if len(spans) != 1:
            raise ReportError(f"{where}: {kind} {name} matches {len(spans)} places in {files[module]}, "
                              "expected exactly one")
        first, last = spans[0]
        exclusions.append({"file": files[module], "first": first, "last": last, "label": f"{module} {kind} {name}",
                           "reason": reason, "where": where, "points": 0})
    return exclusions


def parse_points(path):
    points = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            raise ReportError(f"{path}:{number}: expected a cover name and its plan item")
        points.append((parts[0], parts[1]))
    return points


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def check_runs(logs, runs, no_sim):
    problems = []
    tests = sorted(p.stem for p in pathlib.Path(logs).glob("*.rc"))
    if not tests:
        raise ReportError(f"{logs}: no test results")
    files = [p.name for p in pathlib.Path(runs).glob("*.dat")]
    failed = 0
    for test in tests:
        rc = pathlib.Path(logs, f"{test}.rc").read_text().split()
        passed = rc and rc[0] == "0"
        failed += not passed
        count = sum(1 for name in files if name.startswith(test + "."))
        if test in no_sim:
            continue
        if count == 0 and passed:
            problems.append(f"{test}: passed but wrote no coverage data")
        elif count == 0:
            print(f"note: {test} failed and wrote no coverage data")
    return tests, len(files), failed, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--no-sim", default="")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    tests, run_files, failed, problems = check_runs(args.logs, args.runs, args.no_sim.split())
    data = parse_data(args.data)
    exclusions = parse_exclusions(args.exclusions)
    cover_points = parse_points(args.points)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # line and branch points of the design, merged over instances and builds
    merged = {}
    for fields, count in data:
        name = fields["f"]
        if fields["t"] not in ("line", "branch") or not name.startswith("rtl/") or RTL_EXCLUDED.search(name):
            continue
        key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        entry = merged.setdefault(key, {"count": 0, "span": fields.get("S", fields["l"])})
        entry["count"] += count

    rtl_files = sorted(str(p) for p in pathlib.Path("rtl").rglob("*.sv") if not RTL_EXCLUDED.search(str(p)))
    seen_files = {key[0] for key in merged}
    contradicted = []
    units = collections.OrderedDict()
    uncovered = collections.defaultdict(list)
    for key in sorted(merged):
        name, anchor, _, kind, comment = key
        entry = merged[key]
        unit = units.setdefault(unit_of(name), {"total": 0, "hit": 0, "excluded": 0})
        excluded = None
        for exclusion in exclusions:
            if exclusion["file"] == name and exclusion["first"] <= anchor <= exclusion["last"]:
                excluded = exclusion
                break
        if excluded and entry["count"] == 0:
            excluded["points"] += 1
            unit["excluded"] += 1
            continue
        if excluded:
            excluded["points"] += 1
            contradicted.append(f"{name}:{anchor} {kind} {comment} hit {entry['count']} times, "
                                f"excluded by {excluded['where']}")
        unit["total"] += 1
        if entry["count"] > 0:
            unit["hit"] += 1
        else:
            uncovered[unit_of(name)].append((name, anchor, kind, comment, entry["span"]))

    stale = [e for e in exclusions if e["points"] == 0]
    for exclusion in stale:
        problems.append(f"{exclusion['where']}: {exclusion['label']} ({exclusion['file']} lines "
                        f"{exclusion['first']}-{exclusion['last']}) matches no coverage point")

    # bound checkers, reported apart and outside the target
    checker_units = collections.OrderedDict()
    checker_points = {}
    for fields, count in data:
        name = fields["f"]
        if fields["t"] not in ("line", "branch") or not name.startswith("rtl/") or not CHECKERS.search(name):
            continue
        key = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        checker_points[key] = checker_points.get(key, 0) + count
    for key, count in sorted(checker_points.items()):
        figures = checker_units.setdefault(unit_of(key[0]), {"total": 0, "hit": 0})
        figures["total"] += 1
        figures["hit"] += count > 0

    # cover points named by the test plan, summed over instances and builds
    cover_counts = collections.defaultdict(lambda: None)
    for fields, count in data:
        if fields["t"] == "user":
            names = [fields.get("o", "")]
        elif fields["t"] == "covergroup":
            names = [fields.get("h", "")]
        else:
            continue
        for name in names:
            cover_counts[name] = (cover_counts[name] or 0) + count

    source_cache = {}

    def source_line(name, line):
        if name not in source_cache:
            source_cache[name] = pathlib.Path(name).read_text().splitlines()
        text = source_cache[name]
        return text[line - 1].strip() if 0 < line <= len(text) else ""

    summary = []
    summary.append(f"tests run: {len(tests)}, failed: {failed}, coverage data files: {run_files}")
    summary.append("line and branch coverage of the RTL (Verilator line coverage, one point per block and "
                   "per branch arm), excluding bound checkers")
    summary.append(f"{'unit':<8} {'points':>7} {'hit':>7} {'excluded':>8} {'coverage':>9}")
    total = hit = excluded = 0
    missed = []
    for unit, figures in units.items():
        percent = 100.0 * figures["hit"] / figures["total"] if figures["total"] else 0.0
        flag = "" if percent >= TARGET else "  below 90%"
        summary.append(f"{unit:<8} {figures['total']:>7} {figures['hit']:>7} {figures['excluded']:>8} "
                       f"{percent:>8.1f}%{flag}")
        if flag:
            missed.append(f"coverage of rtl/{unit} is {percent:.1f}%, under the 90% target")
        total += figures["total"]
        hit += figures["hit"]
        excluded += figures["excluded"]
    percent = 100.0 * hit / total if total else 0.0
    summary.append(f"{'all':<8} {total:>7} {hit:>7} {excluded:>8} {percent:>8.1f}%"
                   f"{'' if percent >= TARGET else '  below 90%'}")
    if percent < TARGET:
        missed.append(f"coverage of the whole RTL is {percent:.1f}%, under the 90% target")
    absent = [name for name in rtl_files if name not in seen_files and not NO_POINTS.search(name)]
    if absent:
        summary.append("RTL files with no coverage point in any simulator: " + " ".join(absent))
        problems.append("RTL files with no coverage point: " + " ".join(absent))

    summary.append("bound checkers (rtl/*/*_sva.sv, rtl/common/*_sva.sv, rtl/bind), line and branch points, "
                   "reported apart and not part of the 90% target")
    for unit, figures in checker_units.items():
        percent = 100.0 * figures["hit"] / figures["total"] if figures["total"] else 0.0
        summary.append(f"{unit:<8} {figures['total']:>7} {figures['hit']:>7} {'':>8} {percent:>8.1f}%")
    if not checker_units:
        problems.append("no coverage point of any bound checker")
    summary.append("exclusions (points excluded, rule)")
    for exclusion in exclusions:
        summary.append(f"  {exclusion['points']:>3} {exclusion['label']}: {exclusion['reason']}")
    summary.append("cover points of the test plan (hits summed over instances and builds)")
    for name, item in cover_points:
        count = cover_counts[name]
        if count is None:
            problems.append(f"cover point {name} is not in the coverage data")
            summary.append(f"  {name:<34} absent   {item}")
        else:
            summary.append(f"  {name:<34} {count:>8} {item}{'  MISSED' if count == 0 else ''}")
            if count == 0:
                missed.append(f"cover point {name} ({item}) was never hit")
    for line in contradicted:
        summary.append("exclusion contradicted: " + line)
    summary.append(f"uncovered lines by unit: {out}/uncovered-<unit>.txt")

    for unit in units:
        with open(out / f"uncovered-{unit}.txt", "w") as handle:
            for name, anchor, kind, comment, span in uncovered.get(unit, []):
                handle.write(f"{name}:{anchor} {kind} {comment} (lines {span}): {source_line(name, anchor)}\n")

    report = "\n".join(summary + [f"missed target: {line}" for line in missed]
                       + [f"error: {line}" for line in problems])
    (out / "summary.txt").write_text(report + "\n")
    print(report)
    if problems or missed:
        print("coverage: FAIL")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError, UnicodeDecodeError) as error:
        print(f"error: {error}")
        sys.exit(1)
