"""Soft read: sense offsets of a group, region indices, LLR mapping and table words.

The default tables are log-likelihood ratios of the regions for the plant's
threshold model of page type 0, fresh, at a raw bit error rate of 1.0%: the
two states are Gaussians at -32 (bit 1) and +32 (bit 0) offset steps with a
common sigma of 32 / Q^-1(0.01) = 13.76 steps (read noise folded in), sensed
around a center of 0 with a soft step of DEFAULT_SOFT_STEP. The ratio of each
region, ln P(e | 0) / P(e | 1), is multiplied by LLR_SCALE, rounded and
clipped to -15..15. With 3 senses the regions of a = 2 and 3 cannot occur and
repeat the a = 1 entry. LLR_SCALE is the quantizer scale chosen with
sdec_sweep.py, and DEFAULT_SOFT_STEP is the step of most mutual information
that serves both group sizes (the best for 3 senses alone is 10, for 7 senses 5).
"""
import math
from statistics import NormalDist

import numpy as np

from .sdec import LLR_MAX

REGIONS = 8
GROUP_SIZES = (3, 7)
ENTRY_BITS = 5
ENTRIES_PER_WORD = 4

LLR_SCALE = 2.0
DEFAULT_SOFT_STEP = 6
PLANT_HALF_GAP = 32.0
PLANT_RBER = 0.01


def wrap8(value):
    return ((int(value) + 128) & 0xFF) - 128


def sense_offsets(center, step, g):
    """Offsets of positions 0 to g - 1: o, then o + k t and o - k t."""
    if g not in (1,) + GROUP_SIZES:
        raise ValueError(f"group of {g} senses")
    offsets = [wrap8(center)]
    for k in range(1, (g - 1) // 2 + 1):
        offsets += [wrap8(center + k * step), wrap8(center - k * step)]
    return offsets


def regions(senses):
    """Region index e = 4h + a of every bit from g sensed bit arrays in position order."""
    senses = [np.asarray(s, dtype=np.uint8).reshape(-1) for s in senses]
    if len(senses) not in GROUP_SIZES:
        raise ValueError(f"group of {len(senses)} senses")
    agree = np.zeros(senses[0].size, dtype=np.uint8)
    for k in range(1, (len(senses) - 1) // 2 + 1):
        agree += senses[2 * k - 1] == senses[2 * k]
    return (4 * senses[0] + agree).astype(np.uint8)


def histogram(index):
    return [int(c) for c in np.bincount(np.asarray(index).reshape(-1), minlength=REGIONS)[:REGIONS]]


def map_llr(code, index, table):
    """N channel LLRs from the N - S stored region indices: +15 below S, the table entry above."""
    index = np.asarray(index).reshape(-1)
    if index.size != code.n - code.shorten:
        raise ValueError(f"expected {code.n - code.shorten} region indices, got {index.size}")
    table = np.asarray(check_table(table), dtype=np.int16)
    return np.concatenate([np.full(code.shorten, LLR_MAX, dtype=np.int16), table[index]])


def check_table(table):
    table = [int(v) for v in table]
    if len(table) != REGIONS or any(not -LLR_MAX <= v <= LLR_MAX for v in table):
        raise ValueError(f"LLR table {table}")
    return table


def table_words(table):
    """The two LLR register words: entry e in bits 8(e mod 4) + 4 to 8(e mod 4) of word e div 4."""
    table = check_table(table)
    words = [0, 0]
    for e, value in enumerate(table):
        words[e // ENTRIES_PER_WORD] |= (value & 0x1F) << (8 * (e % ENTRIES_PER_WORD))
    return words


def table_from_words(words):
    table = []
    for e in range(REGIONS):
        raw = (words[e // ENTRIES_PER_WORD] >> (8 * (e % ENTRIES_PER_WORD))) & 0x1F
        table.append(raw - 32 if raw & 0x10 else raw)
    return table


def region_llrs(g, step, rber=PLANT_RBER, half_gap=PLANT_HALF_GAP):
    """Natural LLR of each region for the plant's Gaussian model; None where a region cannot occur."""
    normal = NormalDist()
    sigma = half_gap / -normal.inv_cdf(rber)
    steps = (g - 1) // 2
    bounds = [k * step for k in range(1, steps + 1)]

    def mass(low, high, mean):
        return normal.cdf((high - mean) / sigma) - normal.cdf((low - mean) / sigma)

    llrs = [None] * REGIONS
    for h in (0, 1):
        for a in range(steps + 1):
            low = bounds[a - 1] if a else 0.0
            high = bounds[a] if a < steps else math.inf
            if h:
                low, high = -high, -low
            # bit 0 sits above the reference, bit 1 below
            llrs[4 * h + a] = math.log(mass(low, high, half_gap) / mass(low, high, -half_gap))
    return llrs


def channel_table(g, step=DEFAULT_SOFT_STEP, scale=LLR_SCALE, rber=PLANT_RBER,
                  half_gap=PLANT_HALF_GAP):
    natural = region_llrs(g, step, rber, half_gap)
    table = []
    for h in (0, 1):
        last = None
        for a in range(4):
            value = natural[4 * h + a]
            if value is None:
                value = last
            last = value
            table.append(max(-LLR_MAX, min(LLR_MAX, int(round(scale * value)))))
    return table


DEFAULT_TABLES = {g: channel_table(g) for g in GROUP_SIZES}
