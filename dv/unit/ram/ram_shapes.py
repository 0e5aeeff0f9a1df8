#!/usr/bin/env python3
"""Fails when a ram shape of either build, with its HOLD_READ, is missing from the ram testbench's list."""
import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

WRAPPERS = ("grl_ram_1r1w", "grl_ram_1rw")
TAGS = {"grl_ram_1r1w": "1R1W", "grl_ram_1rw": "1RW"}


def value(text):
    match = re.fullmatch(r"(?:\d*'s?([bdh]))?([0-9a-fA-F]+)", str(text))
    if not match:
        sys.exit(f"unparsed parameter value {text}")
    return int(match.group(2), {"b": 2, "d": 10, "h": 16, None: 10}[match.group(1)])


def walk(node, path, found):
    if isinstance(node, list):
        for item in node:
            walk(item, path, found)
        return
    if not isinstance(node, dict):
        return
    kind = node.get("kind")
    if kind == "Instance" and isinstance(node.get("body"), dict):
        body = node["body"]
        here = path + [node.get("name", "")]
        if body.get("name") in WRAPPERS:
            params = {m["name"]: m.get("value") for m in body.get("members", [])
                      if m.get("kind") == "Parameter"}
            found.add((body["name"], value(params["WIDTH"]), value(params["DEPTH"]),
                       value(params["HOLD_READ"]), ".".join(here)))
        walk(body, here, found)
        return
    if kind in ("GenerateBlock", "GenerateBlockArray"):
        if node.get("isUninstantiated"):
            return
        if node.get("name"):
            path = path + [node["name"]]
        elif node.get("branchKind") == "LoopIteration":
            path = path[:-1] + [f"{path[-1]}[{node['constructIndex']}]"]
    for item in node.values():
        walk(item, path, found)


def design_shapes(build, build_dir):
    ast = build_dir / f"ast_{build}.json"
    command = ["slang", "-q", "-f", f"rtl/{build}.f", "--top", "grl_top", "--ast-json", str(ast)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"slang failed on the {build} build:\n{result.stdout}{result.stderr}")
    found = set()
    walk(json.loads(ast.read_text()), [], found)
    if not found:
        sys.exit(f"no ram instances found in the {build} build")
    return found


def testbench_shapes(path):
    text = Path(path).read_text()
    shapes = set()
    for wrapper, tag in TAGS.items():
        match = re.search(rf"SHAPE_{tag}\[CASES_{tag}\] = '\{{(.*?)\n  \}};", text, re.S)
        if not match:
            sys.exit(f"SHAPE_{tag} not found in {path}")
        entries = re.findall(r"'\{\s*(\d+),\s*(\d+),\s*1'b([01])\s*\}", match.group(1))
        shapes |= {(wrapper, int(width), int(depth), int(hold)) for width, depth, hold in entries}
    return shapes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--testbench", required=True)
    args = parser.parse_args()
    build_dir = Path(args.build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    listed = testbench_shapes(args.testbench)
    missing = 0
    for build in ("client", "enterprise"):
        found = design_shapes(build, build_dir)
        shapes = sorted({shape[:4] for shape in found})
        print(f"{build}: {len(shapes)} ram shapes")
        for wrapper, width, depth, hold in shapes:
            print(f"  {wrapper} {width}x{depth} HOLD_READ={hold}")
        for wrapper, width, depth, hold, instance in sorted(found):
            if (wrapper, width, depth, hold) not in listed:
                print(f"missing from the testbench: {wrapper} {width}x{depth} HOLD_READ={hold} at {instance}")
                missing += 1
    if missing:
        sys.exit(1)
    print("every ram shape is in the testbench")


if __name__ == "__main__":
    main()
