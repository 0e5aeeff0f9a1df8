#!/usr/bin/env python3
"""Compiles codes into the code-table bank image that firmware writes through CT_ADDR and CT_DATA.

Each code is a JSON file as written by gen_codes.py, placed at a code index of the bank. The
output has one line per image word: the word index and the word, both in hex.
"""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from grl_model.code import Code  # noqa: E402
from grl_model.image import CODES_PER_BANK, bank_words  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("codes", nargs="+", metavar="INDEX=PATH",
                        help="code index in the bank and the code's JSON file")
    parser.add_argument("--out", type=Path, help="image file (standard output when absent)")
    args = parser.parse_args()

    codes = {}
    for item in args.codes:
        index, _, path = item.partition("=")
        if not path or not index.isdigit() or int(index) >= CODES_PER_BANK:
            parser.error(f"expected INDEX=PATH with INDEX below {CODES_PER_BANK}: {item}")
        codes[int(index)] = Code.load(path)

    lines = [f"{index:04x} {word:08x}" for index, word in sorted(bank_words(codes).items())]
    text = "\n".join(lines) + "\n"
    if args.out:
        args.out.write_text(text)
    else:
        sys.stdout.write(text)


if __name__ == "__main__":
    main()
