#!/usr/bin/env python3
"""Frame error rate and iterations of the hard decoder model against raw bit error rate."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from grl_model.code import Code  # noqa: E402
from grl_model.encoder import random_codeword  # noqa: E402
from grl_model.hdec import decode_batch  # noqa: E402

CODES_DIR = os.path.join(HERE, "..", "tests", "cases", "codes")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--code", default="default")
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--rates", default="5e-4,1e-3,1.5e-3,2e-3,3e-3")
    parser.add_argument("--seed", type=int, default=31)
    args = parser.parse_args()

    code = Code.load(os.path.join(CODES_DIR, f"{args.code}.json"))
    rng = np.random.default_rng(args.seed)
    print(f"code {code.name}, {args.count} codewords per point, hard limit {code.hard_iter}")
    print(f"{'raw BER':>8} {'FER':>7} {'wrong':>5} {'mean it':>7}  iterations of converged words")
    for rate in (float(r) for r in args.rates.split(",")):
        codewords = [random_codeword(code, rng) for _ in range(args.count)]
        received = []
        for cw in codewords:
            noise = (rng.random(code.n) < rate).astype(np.uint8)
            noise[:code.shorten] = 0
            received.append(cw ^ noise)
        results = decode_batch(code, received)
        ok = [r.converged and np.array_equal(r.x, cw) for r, cw in zip(results, codewords)]
        wrong = sum(r.converged and not good for r, good in zip(results, ok))
        iterations = [r.iterations for r, good in zip(results, ok) if good]
        histogram = np.bincount(iterations, minlength=code.hard_iter + 1) if iterations else []
        mean = np.mean(iterations) if iterations else float("nan")
        print(f"{rate:8.1e} {1 - np.mean(ok):7.3f} {wrong:5d} {mean:7.2f}  {[int(h) for h in histogram]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
