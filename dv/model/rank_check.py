#!/usr/bin/env python3
"""Full rank of every table code's parity part over GF(2), and H c = 0 in NumPy."""
import argparse
import glob
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from grl_model.code import Code, syndrome  # noqa: E402
from grl_model.encoder import random_codeword  # noqa: E402

CODES_DIR = os.path.join(HERE, "..", "tests", "cases", "codes")
CODEWORDS_PER_CODE = 20


def circulant(z, shift):
    """Z x Z block of a base entry: check j meets lane (j + shift) mod Z."""
    block = np.zeros((z, z), dtype=np.uint8)
    block[np.arange(z), (np.arange(z) + shift) % z] = 1
    return block


def parity_matrix(code):
    size = code.m * code.z
    h = np.zeros((size, size), dtype=np.uint8)
    first = code.info_cols
    for row, col, shift in code.edges_col:
        if col >= first:
            r0, c0 = row * code.z, (col - first) * code.z
            h[r0:r0 + code.z, c0:c0 + code.z] ^= circulant(code.z, shift)
    return h


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2024)
    args = parser.parse_args()
    try:
        import galois
    except ImportError:
        print("FAIL rank-check: the galois package is not installed (pip install galois)")
        return 1

    paths = sorted(glob.glob(os.path.join(CODES_DIR, "*.json")))
    if not paths:
        print(f"FAIL rank-check: no codes in {CODES_DIR}")
        return 1
    gf2 = galois.GF(2)
    rng = np.random.default_rng(args.seed)
    failures = 0
    for path in paths:
        code = Code.load(path)
        h = parity_matrix(code)
        rank = int(np.linalg.matrix_rank(gf2(h)))
        full = rank == code.m * code.z
        bad = sum(int(syndrome(code, random_codeword(code, rng)).any())
                  for _ in range(CODEWORDS_PER_CODE))
        print(f"{code.name}: parity rank {rank} of {code.m * code.z}, "
              f"H c != 0 in {bad} of {CODEWORDS_PER_CODE} codewords")
        failures += (not full) + bad
    if failures:
        print("FAIL rank-check")
        return 1
    print("PASS rank-check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
