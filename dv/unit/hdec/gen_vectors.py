#!/usr/bin/env python3
"""Hard decoder test vectors from the reference model."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from grl_model import sizes  # noqa: E402
from grl_model.code import syndrome, to_columns  # noqa: E402
from grl_model.encoder import random_codeword  # noqa: E402
from grl_model.hdec import decode_batch  # noqa: E402
from grl_model.image import column_words, record_words  # noqa: E402

CODE_NAMES = ("default", "z256", "shortened", "limits")
CODES_DIR = os.path.join(ROOT, "dv", "tests", "cases", "codes")

# codewords per code and the raw error rates drawn for them
MIX = {"default": 500, "z256": 700, "shortened": 650, "limits": 150}
RATES = (0.0, 2e-4, 5e-4, 1e-3, 1.5e-3, 2e-3, 4e-3)
RATE_WEIGHTS = (0.05, 0.28, 0.37, 0.20, 0.05, 0.03, 0.02)
STOP_FRACTION = 0.05
STOP_DELAY_MAX = 700


Z_MAX, Z_HALF = sizes.lanes()


def column_hex(column):
    value = int.from_bytes(np.packbits(column, bitorder="little").tobytes(), "little")
    return f"{value:0{Z_MAX // 4}x}"


def write_codes(path, codes):
    with open(path, "w") as handle:
        handle.write(f"{len(codes)}\n")
        for code in codes:
            words = column_words(code)
            handle.write(" ".join(f"{w:08x}" for w in record_words(code)) + f" {len(words)}\n")
            handle.write(" ".join(f"{w:08x}" for w in words) + "\n")


def received_word(code, rng, rate, errors=None):
    codeword = random_codeword(code, rng)
    noise = np.zeros(code.n, dtype=np.uint8)
    if errors is not None:
        noise[rng.choice(np.arange(code.shorten, code.n), errors, replace=False)] = 1
    else:
        noise[code.shorten:] = rng.random(code.n - code.shorten) < rate
    return codeword ^ noise


def write_cases(path, entries):
    """entries: (code index, code, received, result, stop delay) in load order."""
    with open(path, "w") as handle:
        handle.write(f"{len(entries)}\n")
        for code_index, code, received, result, stop in entries:
            first = code.shorten // code.z
            handle.write(f"C {code_index} {stop} {int(result.converged)} {result.iterations} "
                         f"{result.weights[0]} {result.weights[-1]} {result.corrected} {len(result.weights)}\n")
            handle.write("W " + " ".join(str(w) for w in result.weights) + "\n")
            y = to_columns(code, received)
            x = to_columns(code, result.x)
            handle.write("".join(f"Y {column_hex(y[c])}\n" for c in range(first, code.nb)))
            if result.converged:
                handle.write("".join(f"X {column_hex(x[c])}\n" for c in range(code.nb)))


def random_cases(codes, seed):
    rng = np.random.default_rng(seed)
    entries = []
    for code_index, code in enumerate(codes):
        words = []
        for i in range(MIX[code.name]):
            if i < 4:
                words.append(received_word(code, rng, 0.0, errors=i))
            else:
                words.append(received_word(code, rng, rng.choice(RATES, p=RATE_WEIGHTS)))
        for received, result in zip(words, decode_batch(code, words)):
            if result.weights[0] != int(syndrome(code, received).sum()):
                raise RuntimeError("first pass weight differs from H y")
            stop = int(rng.integers(0, STOP_DELAY_MAX)) if rng.random() < STOP_FRACTION else -1
            entries.append((code_index, code, received, result, stop))
    # runs of one code, so the decoder's two local copies are reloaded now and then
    pools = [[e for e in entries if e[0] == index] for index in range(len(codes))]
    for pool in pools:
        rng.shuffle(pool)
    ordered = []
    while any(pools):
        pool = pools[rng.choice([i for i, p in enumerate(pools) if p])]
        run = int(rng.integers(1, 17))
        ordered += pool[:run]
        del pool[:run]
    return ordered


def cycle_cases(codes, seed, count):
    """Default codewords that take exactly three iterations."""
    rng = np.random.default_rng(seed)
    code_index = CODE_NAMES.index("default")
    code = codes[code_index]
    chosen = []
    while len(chosen) < count:
        words = [received_word(code, rng, 1e-3) for _ in range(64)]
        for received, result in zip(words, decode_batch(code, words)):
            if result.converged and result.iterations == 3 and len(chosen) < count:
                chosen.append((code_index, code, received, result, -1))
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--cycle-count", type=int, default=24)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    # the codes are carried over to the lane counts of the package the test is built with
    codes = [sizes.load(os.path.join(CODES_DIR, f"{name}.json"), Z_HALF) for name in CODE_NAMES]
    write_codes(os.path.join(args.out, "codes.txt"), codes)
    entries = random_cases(codes, args.seed)
    write_cases(os.path.join(args.out, "cases.txt"), entries)
    write_cases(os.path.join(args.out, "cycles.txt"), cycle_cases(codes, args.seed + 1, args.cycle_count))
    converged = sum(e[3].converged for e in entries)
    stops = sum(e[4] >= 0 for e in entries)
    print(f"{len(entries)} codewords, {converged} converge, {stops} with a stop request, seed {args.seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
