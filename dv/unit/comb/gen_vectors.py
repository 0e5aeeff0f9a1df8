#!/usr/bin/env python3
"""Soft read groups for the combiner testbench, with regions, LLRs and histograms from the mapper model."""
import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from grl_model import mapper, sizes  # noqa: E402

Z_MAX, Z_HALF = sizes.lanes()
# a beat is half of the larger circulant, so S counts in beats
BEAT_BITS = sizes.package_constant("NAND_BEAT_W")
LLR_BITS = 5
SEED = 11
# (z512, base columns, S / 256): Z = 512 with S mod 512 of 0 and 256, Z = 256, short and long pages
SHAPES = [(1, 72, 0), (1, 72, 1), (1, 20, 5), (1, 12, 4), (1, 8, 3), (0, 40, 0), (0, 80, 7), (0, 9, 4)]


def beat_hex(bits):
    """One beat as hex, lane 0 in the least significant bit."""
    return f"{int(''.join(str(int(b)) for b in bits[::-1]), 2):0{BEAT_BITS // 4}x}"


def llr_hex(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & 0x1F) << (LLR_BITS * lane)
    return f"{word:0{BEAT_BITS * LLR_BITS // 4}x}"


def senses_for(rng, g, positions, style):
    """g sensed pages; pairs agree or differ at random so every region index occurs."""
    center = rng.integers(0, 2, positions, dtype=np.uint8)
    if style == "ones":
        center[:] = 1
    senses = [center]
    for _ in range((g - 1) // 2):
        agree = rng.random(positions) < 0.5
        upper = rng.integers(0, 2, positions, dtype=np.uint8)
        lower = np.where(agree, upper, 1 - upper).astype(np.uint8)
        if style == "ones":
            upper[:] = 1
            lower[:] = 1
        senses += [upper, lower]
    return senses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--groups", type=int, default=48)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    lines = []
    for index in range(args.groups):
        z512, n_cols, shorten = SHAPES[index % len(SHAPES)]
        z = Z_MAX if z512 else Z_HALF
        code = SimpleNamespace(n=n_cols * z, shorten=shorten * BEAT_BITS)
        positions = code.n - code.shorten
        beats = positions // BEAT_BITS
        g = mapper.GROUP_SIZES[int(rng.integers(0, 2))]
        page_type = int(rng.integers(0, 4))
        wl_group = int(rng.integers(0, 4))
        if index % 8 == 3:
            table = list(mapper.DEFAULT_TABLES[g])
        else:
            table = [int(v) for v in rng.integers(-15, 16, mapper.REGIONS)]
        style = "ones" if index % 16 == 7 else "random"
        senses = senses_for(rng, g, positions, style)

        region = mapper.regions(senses)
        llr = mapper.map_llr(code, region, table)[code.shorten:]
        counts = mapper.histogram(region)

        lines.append(f"group {z512} {n_cols} {shorten} {g} {page_type} {wl_group}")
        lines.append("table " + " ".join(str(v) for v in table))
        for sense in senses:
            for beat in range(beats):
                lines.append(beat_hex(sense[beat * BEAT_BITS:(beat + 1) * BEAT_BITS]))
        for beat in range(beats):
            lines.append(llr_hex(llr[beat * BEAT_BITS:(beat + 1) * BEAT_BITS]))
        lines.append("regions " + " ".join(str(c) for c in counts))
    lines.append("end")

    with open(os.path.join(args.out, "soft.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # one table per register slot, with its two register words
    lines = []
    for page_type in range(4):
        for wide in range(2):
            for wl_group in range(4):
                if (page_type, wl_group) == (0, 0):
                    table = list(mapper.DEFAULT_TABLES[mapper.GROUP_SIZES[wide]])
                else:
                    table = [int(v) for v in rng.integers(-15, 16, mapper.REGIONS)]
                words = mapper.table_words(table)
                lines.append(f"slot {page_type} {wide} {wl_group} {words[0]:08x} {words[1]:08x} "
                             + " ".join(str(v) for v in table))
    lines.append("end")
    with open(os.path.join(args.out, "regs.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
