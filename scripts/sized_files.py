#!/usr/bin/env python3
"""Write a build's file list, flattened, with its packages replaced by copies at other sizes.

A size NAME=value is looked up in grl_pkg first, then in the other packages of the file list
(files named *_pkg.sv), and must be defined exactly once among them. Each package that a size
changes is written to the output folder under its own name, and the file list points at it.
With --tree, each changed package is also written over its own file in that copy of the
repository, so a test run there builds at the same sizes.
"""
import argparse
import pathlib
import re
import sys

PACKAGE = "rtl/common/grl_pkg.sv"


def expand(file_list, root):
    lines = []
    for line in (root / file_list).read_text().split("\n"):
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("-f "):
            lines += expand(line[3:].strip(), root)
        elif line.startswith("-"):
            lines.append(line)
        else:
            lines.append(str(root / line))
    return lines


def pattern(name):
    return rf"(localparam\s+int\s+unsigned\s+{name}\s*=\s*)[^;]+;"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("file_list")
    parser.add_argument("sizes", nargs="+", help="NAME=value")
    parser.add_argument("--tree", help="a copy of the repository whose packages take the sizes")
    args = parser.parse_args()
    root = pathlib.Path(__file__).resolve().parent.parent
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    lines = expand(args.file_list, root)
    package = str(root / PACKAGE)
    if lines.count(package) != 1:
        sys.exit(f"sized_files: {PACKAGE} is not in {args.file_list} once")

    # grl_pkg first, then the units' packages in file list order
    packages = [package] + [line for line in lines
                            if line.endswith("_pkg.sv") and line != package]
    texts = {path: pathlib.Path(path).read_text() for path in packages}
    changed = {package}
    for size in args.sizes:
        name, _, value = size.partition("=")
        if not name or not value:
            sys.exit(f"sized_files: {size} is not NAME=value")
        if re.search(pattern(name), texts[package]):
            found = [package]
        else:
            found = [path for path in packages[1:] if re.search(pattern(name), texts[path])]
        if len(found) != 1:
            sys.exit(f"sized_files: {name} is defined in {len(found)} packages of "
                     f"{args.file_list}")
        texts[found[0]], count = re.subn(pattern(name), rf"\g<1>{value};", texts[found[0]])
        if count != 1:
            sys.exit(f"sized_files: {name} is defined {count} times in {found[0]}")
        changed.add(found[0])

    for path in changed:
        copy = out / pathlib.Path(path).name
        copy.write_text(texts[path])
        lines[lines.index(path)] = str(copy)
        if args.tree:
            (pathlib.Path(args.tree) / pathlib.Path(path).relative_to(root)).write_text(texts[path])
    (out / pathlib.Path(args.file_list).name).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
