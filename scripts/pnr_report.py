#!/usr/bin/env python3
"""Figures of the units' finished layouts (scripts/pnr.sh), checked against the release's
layout rule and optionally written into the readme's unit layout table."""
import argparse
import json
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
ANCHOR = "The table is written by `make pnr-report`"
NUMBERS = ("cells", "macros", "area", "wc_setup", "wc_hold", "bc_setup", "bc_hold", "unrouted")


class ReportError(Exception):
    pass


def read_layout(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {}
    for line in path.read_text().splitlines():
        name, _, value = line.partition(" ")
        if name.endswith("_path"):
            figures[name] = value
            continue
        if name not in NUMBERS or not re.fullmatch(r"-?\d+(\.\d+)?", value):
            raise ReportError(f"unparsed line in {path}: {line!r}")
        figures[name] = float(value)
    missing = [name for name in NUMBERS if name not in figures]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return figures


def read_drc(reports, logs):
    """Router violations from its report and from its metrics, which must agree."""
    report = reports / "5_route_drc.rpt"
    metrics = logs / "5_2_route.json"
    if not report.is_file() or not metrics.is_file():
        raise ReportError(f"missing {report if not report.is_file() else metrics}")
    listed = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type"))
    counted = json.loads(metrics.read_text()).get("detailedroute__route__drc_errors")
    if not isinstance(counted, int):
        raise ReportError(f"{metrics} has no detailedroute__route__drc_errors")
    if listed != counted:
        raise ReportError(f"{report} lists {listed} violations, {metrics} counts {counted}")
    return listed


def unit_row(unit):
    work = ROOT / "build" / "pnr" / unit
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    size_file = work / "size.txt"
    if not size_file.is_file():
        raise ReportError(f"missing {size_file}")
    figures = read_layout(reports / "layout.txt")
    figures["drc"] = read_drc(reports, logs)
    figures["size"] = size_file.read_text().strip()
    return figures


def failures(unit, figures):
    found = []
    for check in ("wc_setup", "wc_hold", "bc_setup", "bc_hold"):
        if figures[check] < 0:
            found.append(f"{check} {figures[check]:+.3f} ps, {figures[check + '_path']}")
    if figures["unrouted"]:
        found.append(f"{int(figures['unrouted'])} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} router violations")
    return [f"{unit}: {text}" for text in found]


def table(rows):
    lines = [
        "| unit | size | cells | macros | area (square microns) | setup WC | hold WC | setup BC | hold BC | unrouted nets | router violations |",
        "|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|",
    ]
    for unit, figures in rows:
        slacks = " | ".join(f"{figures[check]:+,.1f} ps" for check in ("wc_setup", "wc_hold", "bc_setup", "bc_hold"))
        lines.append(
            f"| `{unit}` | {figures['size'] or 'whole'} | {int(figures['cells']):,} | {int(figures['macros'])} "
            f"| {figures['area']:,.0f} | {slacks} | {int(figures['unrouted'])} | {figures['drc']} |"
        )
    return lines


def write_readme(path, rows):
    lines = path.read_text().split("\n")
    anchors = [index for index, line in enumerate(lines) if line.startswith(ANCHOR)]
    if len(anchors) != 1:
        raise ReportError(f"{path} has no single line starting {ANCHOR!r}")
    start = anchors[0] + 1
    while start < len(lines) and not lines[start].strip():
        start += 1
    end = start
    while end < len(lines) and lines[end].startswith("|"):
        end += 1
    if start == end:
        raise ReportError(f"no table after {ANCHOR!r} in {path}")

    # rows of units not given here stay, so runs from several checkouts share one table
    units = {unit for unit, _ in rows}
    kept = {}
    for line in lines[start + 2 : end]:
        unit = line.split("|")[1].strip().strip("`")
        if unit not in units:
            kept[unit] = line
    new = dict(zip((unit for unit, _ in rows), table(rows)[2:]))
    merged = {**kept, **new}
    lines[start:end] = table([])[:2] + [merged[unit] for unit in sorted(merged)]
    path.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--readme", type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    try:
        rows = [(unit, unit_row(unit)) for unit in args.units]
        if args.readme:
            write_readme(args.readme, rows)
    except ReportError as error:
        print(f"FAIL pnr report: {error}")
        return 1
    print("\n".join(table(rows)))
    problems = [text for unit, figures in rows for text in failures(unit, figures)]
    for text in problems:
        print(f"FAIL {text}")
    if problems:
        return 1
    print(f"PASS pnr: {', '.join(unit for unit, _ in rows)} routed and timed at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())
