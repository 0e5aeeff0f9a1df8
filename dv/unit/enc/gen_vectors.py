#!/usr/bin/env python3
"""Encoder test vectors from the reference model: codes, jobs, input columns, crc and parity."""
import argparse
import glob
import os
import sys

import numpy as np

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from grl_model import encoder, image, sizes  # noqa: E402
from grl_model.crc import bits_to_int  # noqa: E402

CODES_DIR = os.path.join(ROOT, "dv", "tests", "cases", "codes")
SLOTS_MAX = 8
SLOT_WORDS = 8 + 256
SEED = 11
NO_DROP = 0xFFFFFFFF
CYCLE_JOBS = 10


Z_MAX, Z_HALF = sizes.lanes()


def lanes_hex(lanes):
    value = int.from_bytes(np.packbits(lanes, bitorder="little").tobytes(), "little")
    return f"{value:0{Z_MAX // 4}x}\n"


def job_columns(code, info, rng):
    """Input columns from the first one holding bit S, with junk where the encoder must not look."""
    first_col = code.shorten // code.z
    columns = []
    for col in range(first_col, code.info_cols):
        lanes = np.zeros(Z_MAX, dtype=np.uint8)
        lanes[:code.z] = info[col * code.z:(col + 1) * code.z]
        if code.z < Z_MAX:
            lanes[code.z:] = rng.integers(0, 2, Z_MAX - code.z)
        if col * code.z < code.shorten:
            lanes[:code.shorten - col * code.z] = rng.integers(0, 2, code.shorten - col * code.z)
        if col == code.info_cols - 1:
            lanes[code.z - encoder.CRC_BITS:code.z] = rng.integers(0, 2, encoder.CRC_BITS)
        columns.append(lanes)
    return first_col, columns


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("--count", type=int, default=12, help="codewords per code")
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    # every code of the family, slot i at bank i mod 2 and index i div 2
    names = sorted(os.path.basename(path)[:-5] for path in glob.glob(os.path.join(CODES_DIR, "*.json")))
    if not 0 < len(names) <= SLOTS_MAX:
        sys.exit(f"{len(names)} codes in {CODES_DIR}, the testbench takes 1 to {SLOTS_MAX}")
    # the codes are carried over to the lane counts of the package the test is built with, and
    # the codeword check reads them from the vector folder
    codes = [sizes.load(os.path.join(CODES_DIR, name + ".json"), Z_HALF) for name in names]
    os.makedirs(os.path.join(args.out_dir, "codes"), exist_ok=True)
    for name, code in zip(names, codes):
        code.save(os.path.join(args.out_dir, "codes", name + ".json"))
    slots = [(name, i % 2, i // 2) for i, name in enumerate(names)]
    default_slot = names.index("default")

    with open(os.path.join(args.out_dir, "codes.hex"), "w") as handle:
        for code in codes:
            words = image.record_words(code) + image.column_words(code)
            words += [0] * (SLOT_WORDS - len(words))
            handle.writelines(f"{w:08x}\n" for w in words)

    # jobs of every code in random order, some dropped part way, then a default run
    plan = [(slot, False) for slot in range(len(codes)) for _ in range(args.count)]
    plan += [(slot, True) for slot in range(len(codes)) for _ in range(2)]
    plan = [plan[i] for i in rng.permutation(len(plan))]
    plan += [(default_slot, False)] * CYCLE_JOBS

    jobs, cols, expect = [], [], []
    for number, (slot, drop) in enumerate(plan):
        code = codes[slot]
        _, bank, code_index = slots[slot]
        cw = encoder.random_codeword(code, rng)
        info = cw[:code.k].copy()
        first_col, columns = job_columns(code, info, rng)
        drop_at = int(rng.integers(0, len(columns))) if drop else NO_DROP
        cycle_run = number >= len(plan) - CYCLE_JOBS
        jobs.append([slot, bank << 3 | code_index, number % 64, drop_at, first_col,
                     len(columns), int(cycle_run)])
        cols.extend(columns)
        crc = bits_to_int(cw[code.k - encoder.CRC_BITS:code.k])
        expect.append(f"{crc:08x}\n")
        parity = cw[code.k:].reshape(code.m, code.z)
        for row in range(8):
            lanes = np.zeros(Z_MAX, dtype=np.uint8)
            if row < code.m:
                lanes[:code.z] = parity[row]
            expect.append(lanes_hex(lanes))

    # codeword files the testbench writes, with the code each one is checked against
    with open(os.path.join(args.out_dir, "dumps.txt"), "w") as handle:
        handle.writelines(f"cw_slot{slot}.txt {name}\n" for slot, (name, _, _) in enumerate(slots))
    with open(os.path.join(args.out_dir, "jobs.hex"), "w") as handle:
        handle.write(f"{len(jobs):08x}\n{len(codes):08x}\n")
        for job in jobs:
            handle.writelines(f"{value:08x}\n" for value in job)
    with open(os.path.join(args.out_dir, "cols.hex"), "w") as handle:
        handle.writelines(lanes_hex(lanes) for lanes in cols)
    with open(os.path.join(args.out_dir, "expect.hex"), "w") as handle:
        handle.writelines(expect)
    print(f"{len(jobs)} jobs, {len(cols)} columns, "
          f"{sum(1 for s, d in plan if d)} dropped, {CYCLE_JOBS} in the cycle run")


if __name__ == "__main__":
    main()
