#!/usr/bin/env python3
"""Checker test vectors from the reference model: codes, drained codewords and verdicts."""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from grl_model import checker, encoder, image, sizes  # noqa: E402
from grl_model.crc import int_to_bits  # noqa: E402

CODES_DIR = os.path.join(ROOT, "dv", "tests", "cases", "codes")
# table slot, bank and code index of each test code
CODES = [("default", 0, 2), ("z256", 0, 5), ("shortened", 1, 2), ("limits", 1, 7)]
SLOT_WORDS = 8 + 256
SEED = 7


def info_with_bad_crc(code, rng):
    """Information bits with a wrong crc field; the parity still satisfies every check."""
    info = np.zeros(code.k, dtype=np.uint8)
    payload = rng.integers(0, 2, encoder.payload_bits_count(code), dtype=np.uint8)
    info[code.shorten:code.k - encoder.CRC_BITS] = payload
    wrong = encoder.crc_field(code, info) ^ int(rng.integers(1, 1 << 32))
    info[code.k - encoder.CRC_BITS:] = int_to_bits(wrong, encoder.CRC_BITS)
    return np.concatenate([info, encoder.parity(code, info).reshape(-1)])


def with_errors(code, x, rng, count):
    x = x.copy()
    positions = rng.choice(np.arange(code.shorten, code.n), size=count, replace=False)
    x[positions] ^= 1
    return x


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("--count", type=int, default=12, help="codewords per code and kind")
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    # the codes are carried over to the lane counts of the package the test is built with
    z_max, z_half = sizes.lanes()
    codes = [sizes.load(os.path.join(CODES_DIR, name + ".json"), z_half) for name, _, _ in CODES]

    # code table contents: record words, then the column-major list
    with open(os.path.join(args.out_dir, "codes.hex"), "w") as handle:
        for code in codes:
            words = image.record_words(code) + image.column_words(code)
            words += [0] * (SLOT_WORDS - len(words))
            handle.writelines(f"{w:08x}\n" for w in words)

    cases = []
    for slot, code in enumerate(codes):
        for _ in range(args.count):
            cases.append((slot, encoder.random_codeword(code, rng)))
            cases.append((slot, with_errors(code, encoder.random_codeword(code, rng), rng,
                                            int(rng.integers(1, 40)))))
            cases.append((slot, info_with_bad_crc(code, rng)))
        # a single error in the parity part and one in the crc field
        x = encoder.random_codeword(code, rng)
        x[code.n - 1] ^= 1
        cases.append((slot, x))
        x = encoder.random_codeword(code, rng)
        x[code.k - 1] ^= 1
        cases.append((slot, x))
    order = rng.permutation(len(cases))
    # a run of default codewords back to back for the throughput figure
    order = np.concatenate([order, [i for i, (slot, _) in enumerate(cases) if slot == 0][:8]])

    summary = {}
    with open(os.path.join(args.out_dir, "cw_meta.hex"), "w") as meta, \
            open(os.path.join(args.out_dir, "cw_cols.hex"), "w") as cols:
        meta.write(f"{len(order):08x}\n")
        for number, index in enumerate(order):
            slot, x = cases[index]
            code = codes[slot]
            result = checker.check(code, x)
            _, bank, code_index = CODES[slot]
            tag = number % 64
            flags = int(result.syn_zero) | (int(result.crc_ok) << 1)
            meta.write(f"{slot:08x}\n{bank << 3 | code_index:08x}\n{tag:08x}\n"
                       f"{result.weight:08x}\n{flags:08x}\n")
            columns = x.reshape(code.nb, code.z)
            for column in columns:
                lanes = np.zeros(z_max, dtype=np.uint8)
                lanes[:code.z] = column
                if code.z < z_max:
                    # lanes above Z carry junk, which the checker must ignore
                    lanes[code.z:] = rng.integers(0, 2, z_max - code.z)
                value = int.from_bytes(np.packbits(lanes, bitorder="little").tobytes(), "little")
                cols.write(f"{value:0{z_max // 4}x}\n")
            key = (code.name, result.syn_zero, result.crc_ok)
            summary[key] = summary.get(key, 0) + 1
    for (name, syn_zero, crc_ok), count in sorted(summary.items()):
        print(f"{name:10s} syn_zero {int(syn_zero)} crc_ok {int(crc_ok)}: {count}")


if __name__ == "__main__":
    main()
