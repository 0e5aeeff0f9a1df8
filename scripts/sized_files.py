#!/usr/bin/env python3
"""Write a build's file list, flattened, with grl_pkg replaced by a copy at other sizes."""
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("file_list")
    parser.add_argument("sizes", nargs="+", help="NAME=value")
    args = parser.parse_args()
    root = pathlib.Path(__file__).resolve().parent.parent
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    text = (root / PACKAGE).read_text()
    for size in args.sizes:
        name, _, value = size.partition("=")
        pattern = rf"(localparam\s+int\s+unsigned\s+{name}\s*=\s*)[^;]+;"
        text, count = re.subn(pattern, rf"\g<1>{value};", text)
        if count != 1:
            sys.exit(f"sized_files: {name} is defined {count} times in {PACKAGE}")
    (out / "grl_pkg.sv").write_text(text)

    lines = expand(args.file_list, root)
    package = str(root / PACKAGE)
    if lines.count(package) != 1:
        sys.exit(f"sized_files: {PACKAGE} is not in {args.file_list} once")
    lines[lines.index(package)] = str(out / "grl_pkg.sv")
    (out / pathlib.Path(args.file_list).name).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
