#!/usr/bin/env python3
"""H c = 0 for every codeword in a file, with H built from the code's base matrix.

A codewords file holds one codeword a line as a hexadecimal number whose bit n is codeword
bit n (N bits), or with --stored the N - S bits from bit S up as a host buffer holds them.
Blank lines and lines starting with # are skipped. An empty file fails.
"""
import argparse
import json
import sys

import numpy as np


def parity_check(code):
    """Rows and columns of the ones of H: check j of row r meets lane (j + s) mod Z of column c."""
    z = code["z"]
    lanes = np.arange(z)
    rows, cols = [], []
    for row, col, shift in code["edges_col"]:
        rows.append(row * z + lanes)
        cols.append(col * z + (lanes + shift) % z)
    return np.concatenate(rows), np.concatenate(cols)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--code", required=True, help="code JSON file")
    parser.add_argument("--stored", action="store_true", help="lines hold bits S to N - 1")
    parser.add_argument("codewords")
    args = parser.parse_args()

    with open(args.code) as handle:
        code = json.load(handle)
    z, m, nb, shorten = code["z"], code["m"], code["nb"], code["shorten"]
    n = nb * z
    width = n - shorten if args.stored else n
    h_rows, h_cols = parity_check(code)

    checked = failed = 0
    with open(args.codewords) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            try:
                value = int(line, 16)
            except ValueError:
                print(f"FAIL hc-check {args.codewords}:{number}: not a hexadecimal number")
                return 1
            if value >> width:
                print(f"FAIL hc-check {args.codewords}:{number}: more than {width} bits")
                return 1
            raw = np.frombuffer(value.to_bytes((width + 7) // 8, "little"), dtype=np.uint8)
            bits = np.unpackbits(raw, bitorder="little")[:width]
            if args.stored:
                bits = np.concatenate([np.zeros(shorten, dtype=np.uint8), bits])
            elif bits[:shorten].any():
                print(f"FAIL hc-check {args.codewords}:{number}: shortened bits are not zero")
                failed += 1
            syndrome = np.zeros(m * z, dtype=np.uint8)
            np.bitwise_xor.at(syndrome, h_rows, bits[h_cols])
            weight = int(syndrome.sum())
            if weight:
                print(f"codeword on line {number}: syndrome weight {weight}")
                failed += 1
            checked += 1

    if checked == 0:
        print(f"FAIL hc-check {args.codewords}: no codewords")
        return 1
    if failed:
        print(f"FAIL hc-check {args.codewords}: {failed} of {checked} codewords fail H c = 0")
        return 1
    print(f"hc-check {code['name']}: H c = 0 for {checked} codewords")
    return 0


if __name__ == "__main__":
    sys.exit(main())
