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
from grl_model.sdec import LLR_MAX  # noqa: E402

Z_MAX, Z_HALF = sizes.lanes()
# a beat is half of the larger circulant, so S counts in beats
BEAT_BITS = sizes.package_constant("NAND_BEAT_W")
REGIONS = sizes.package_constant("REGIONS")
REGIONS_NARROW = sizes.package_constant("REGIONS_NARROW")
SENSES_WIDEST = sizes.package_constant("SENSES_WIDEST")

# the expected tables and counts are sized from the package, so a wrong constant there must
# stop the vectors rather than follow the design
SPEC_SIZES = {"NAND_BEAT_W": 256, "REGIONS": 16, "REGIONS_NARROW": 8, "SENSES_WIDEST": 15}
for name, value in SPEC_SIZES.items():
    if sizes.package_constant(name) != value:
        raise SystemExit(f"grl_pkg {name} is {sizes.package_constant(name)}, the interface "
                         f"specification gives {value}")
LLR_BITS = 5
SEED = 11
# (z512, base columns, S / 256): Z = 512 with S mod 512 of 0 and 256, Z = 256, short and long pages
SHAPES = [(1, 72, 0), (1, 72, 1), (1, 20, 5), (1, 12, 4), (1, 8, 3), (0, 40, 0), (0, 80, 7), (0, 9, 4)]
DEFAULT_SHAPE = (1, 72, 0)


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


def widest_regions(senses):
    """e = 8h + a of a 15-sense group, computed here from the soft read rules to check the model."""
    agree = np.zeros(senses[0].size, dtype=np.uint8)
    for k in range(1, (SENSES_WIDEST - 1) // 2 + 1):
        agree += senses[2 * k - 1] == senses[2 * k]
    return (8 * senses[0] + agree).astype(np.uint8)


def widest_llr(code, index, table):
    return np.concatenate([np.full(code.shorten, LLR_MAX, dtype=np.int16),
                           np.asarray(table, dtype=np.int16)[index]])


def expected(code, senses, table):
    """Region indices, channel LLRs of positions S up and the 16 region counts of a group."""
    region = np.asarray(mapper.regions(senses)).reshape(-1)
    llr = np.asarray(mapper.map_llr(code, region, table))[code.shorten:]
    counts = list(mapper.histogram(region, bins=REGIONS))
    if len(senses) == SENSES_WIDEST:
        check = widest_regions(senses)
        if not np.array_equal(region, check):
            raise SystemExit("mapper model and the soft read rules disagree on 15-sense regions")
        if not np.array_equal(llr, widest_llr(code, check, table)[code.shorten:]):
            raise SystemExit("mapper model and the soft read rules disagree on 15-sense LLRs")
        if counts != [int(c) for c in np.bincount(check, minlength=REGIONS)]:
            raise SystemExit("mapper model and the soft read rules disagree on 15-sense counts")
    return llr, counts


def random_table(rng, g):
    size = REGIONS if g == SENSES_WIDEST else REGIONS_NARROW
    return [int(v) for v in rng.integers(-LLR_MAX, LLR_MAX + 1, size)]


def group_lines(rng, shape, g, make_table, style):
    z512, n_cols, shorten = shape
    z = Z_MAX if z512 else Z_HALF
    code = SimpleNamespace(n=n_cols * z, shorten=shorten * BEAT_BITS)
    positions = code.n - code.shorten
    beats = positions // BEAT_BITS
    page_type = int(rng.integers(0, 4))
    wl_group = int(rng.integers(0, 4))
    table = make_table()
    senses = senses_for(rng, g, positions, style)
    llr, counts = expected(code, senses, table)

    lines = [f"group {z512} {n_cols} {shorten} {g} {page_type} {wl_group}",
             "table " + " ".join(str(v) for v in table)]
    for sense in senses:
        for beat in range(beats):
            lines.append(beat_hex(sense[beat * BEAT_BITS:(beat + 1) * BEAT_BITS]))
    for beat in range(beats):
        lines.append(llr_hex(llr[beat * BEAT_BITS:(beat + 1) * BEAT_BITS]))
    lines.append("regions " + " ".join(str(c) for c in counts))
    return lines


def write(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines + ["end"]) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--groups", type=int, default=48)
    parser.add_argument("--widest-groups", type=int, default=24)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    # 3 and 7 senses
    lines = []
    for index in range(args.groups):
        g = mapper.GROUP_SIZES[int(rng.integers(0, 2))]
        if index % 8 == 3:
            make_table = lambda g=g: list(mapper.DEFAULT_TABLES[g])
        else:
            make_table = lambda g=g: random_table(rng, g)
        style = "ones" if index % 16 == 7 else "random"
        lines += group_lines(rng, SHAPES[index % len(SHAPES)], g, make_table, style)
    write(os.path.join(args.out, "soft.txt"), lines)

    # one table per register slot, with its two register words
    lines = []
    for page_type in range(4):
        for wide in range(2):
            for wl_group in range(4):
                if (page_type, wl_group) == (0, 0):
                    table = list(mapper.DEFAULT_TABLES[mapper.GROUP_SIZES[wide]])
                else:
                    table = random_table(rng, mapper.GROUP_SIZES[wide])
                words = mapper.table_words(table)
                lines.append(f"slot {page_type} {wide} {wl_group} {words[0]:08x} {words[1]:08x} "
                             + " ".join(str(v) for v in table))
    write(os.path.join(args.out, "regs.txt"), lines)

    # 15 senses on every shape, with extreme tables and an all-ones page among them
    lines = []
    for index in range(args.widest_groups):
        if index % 6 == 4:
            make_table = lambda: [LLR_MAX if e % 2 else -LLR_MAX for e in range(REGIONS)]
        else:
            make_table = lambda: random_table(rng, SENSES_WIDEST)
        style = "ones" if index % 12 == 9 else "random"
        lines += group_lines(rng, SHAPES[index % len(SHAPES)], SENSES_WIDEST, make_table, style)
    write(os.path.join(args.out, "widest.txt"), lines)

    # the default code at each group size for the throughput measurement
    lines = []
    for g in mapper.GROUP_SIZES + (SENSES_WIDEST,):
        lines += group_lines(rng, DEFAULT_SHAPE, g, lambda g=g: random_table(rng, g), "random")
    write(os.path.join(args.out, "cycles.txt"), lines)


if __name__ == "__main__":
    main()
