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

The 15-sense tables come from the same model with the gap of each page type
and the 15-sense step of most mutual information for that gap (widest_step).
The plant has no wordline groups, so one table serves every group unless a
caller asks for another design rate.
"""
import math
from statistics import NormalDist

import numpy as np

from .sdec import LLR_MAX

REGIONS = 8
REGIONS_WIDEST = 16
GROUP_SIZES = (3, 7)
WIDEST = 15
ENTRY_BITS = 5
ENTRIES_PER_WORD = 4

LLR_SCALE = 2.0
DEFAULT_SOFT_STEP = 6
PLANT_HALF_GAP = 32.0
PLANT_RBER = 0.01
# half gap of each page type, which the plant takes from here
PLANT_HALF_GAPS = (32.0, 28.0, 24.0, 26.0)
OFFSET_MIN = -128
OFFSET_MAX = 127
WIDEST_STEP_MAX = 18


def wrap8(value):
    return ((int(value) + 128) & 0xFF) - 128


def saturate8(value):
    return max(OFFSET_MIN, min(OFFSET_MAX, int(value)))


def region_count(g):
    """Entries of the LLR table of a group of g senses."""
    if g == WIDEST:
        return REGIONS_WIDEST
    if g in GROUP_SIZES:
        return REGIONS
    raise ValueError(f"group of {g} senses")


def sense_offsets(center, step, g):
    """Offsets of positions 0 to g - 1: o, then o + k t and o - k t. A group of 15 senses
    saturates to -128..127, the others wrap in 8 bits."""
    if g not in (1,) + GROUP_SIZES + (WIDEST,):
        raise ValueError(f"group of {g} senses")
    if g == WIDEST:
        center = wrap8(center)
        step = int(step)
        if not 0 <= step <= 255:
            raise ValueError(f"15-sense step {step}")
        limit = saturate8
    else:
        limit = wrap8
    offsets = [wrap8(center)]
    for k in range(1, (g - 1) // 2 + 1):
        offsets += [limit(center + k * step), limit(center - k * step)]
    return offsets


def regions(senses):
    """Region index of every bit from g sensed bit arrays in position order: e = 4h + a for
    3 and 7 senses, e = 8h + a for 15."""
    senses = [np.asarray(s, dtype=np.uint8).reshape(-1) for s in senses]
    g = len(senses)
    region_count(g)
    agree = np.zeros(senses[0].size, dtype=np.uint8)
    for k in range(1, (g - 1) // 2 + 1):
        agree += senses[2 * k - 1] == senses[2 * k]
    high = 8 if g == WIDEST else 4
    return (high * senses[0] + agree).astype(np.uint8)


def histogram(index, bins=REGIONS):
    """Counts of each region index. A 15-sense group needs bins=16, and an index beyond the
    bins is refused rather than dropped."""
    index = np.asarray(index).reshape(-1)
    if index.size and int(index.max()) >= bins:
        raise ValueError(f"region index {int(index.max())} beyond {bins} bins")
    return [int(c) for c in np.bincount(index, minlength=bins)[:bins]]


def map_llr(code, index, table):
    """N channel LLRs from the N - S stored region indices: +15 below S, the table entry above."""
    index = np.asarray(index).reshape(-1)
    if index.size != code.n - code.shorten:
        raise ValueError(f"expected {code.n - code.shorten} region indices, got {index.size}")
    table = np.asarray(check_table(table), dtype=np.int16)
    if index.size and int(index.max()) >= table.size:
        raise ValueError(f"region index {int(index.max())} beyond a table of {table.size}")
    return np.concatenate([np.full(code.shorten, LLR_MAX, dtype=np.int16), table[index]])


def check_table(table):
    table = [int(v) for v in table]
    if len(table) not in (REGIONS, REGIONS_WIDEST) or any(not -LLR_MAX <= v <= LLR_MAX for v in table):
        raise ValueError(f"LLR table {table}")
    return table


def table_words(table):
    """The LLR register words, two for 8 entries (LLR) and four for 16 (LLR_WIDEST): entry e in
    bits 8(e mod 4) + 4 to 8(e mod 4) of word e div 4."""
    table = check_table(table)
    words = [0] * (len(table) // ENTRIES_PER_WORD)
    for e, value in enumerate(table):
        words[e // ENTRIES_PER_WORD] |= (value & 0x1F) << (8 * (e % ENTRIES_PER_WORD))
    return words


def table_from_words(words):
    table = []
    for e in range(ENTRIES_PER_WORD * len(words)):
        raw = (words[e // ENTRIES_PER_WORD] >> (8 * (e % ENTRIES_PER_WORD))) & 0x1F
        table.append(raw - 32 if raw & 0x10 else raw)
    return table


def _bounds(g, step):
    """Upper bounds above the center and lower bounds below it of the regions a = 0 to
    (g - 1) / 2 - 1, for a center of 0; 15-sense offsets saturate."""
    steps = (g - 1) // 2
    if g == WIDEST:
        return ([min(k * step, OFFSET_MAX) for k in range(1, steps + 1)],
                [max(-k * step, OFFSET_MIN) for k in range(1, steps + 1)])
    return [k * step for k in range(1, steps + 1)], [-k * step for k in range(1, steps + 1)]


def _region_masses(g, step, sigma, mean):
    """Probability of each (h, a) for a state at `mean`; keyed by (h, a)."""
    steps = (g - 1) // 2
    above, below = _bounds(g, step)

    scale = sigma * math.sqrt(2.0)

    def below_mass(value):
        return 0.5 * math.erfc((mean - value) / scale)

    def above_mass(value):
        return 0.5 * math.erfc((value - mean) / scale)

    def mass(low, high):
        # each side of the mean is taken from its own tail, so far regions keep a mass above zero
        if low >= mean:
            return above_mass(low) - above_mass(high)
        if high <= mean:
            return below_mass(high) - below_mass(low)
        return 1.0 - below_mass(low) - above_mass(high)

    masses = {}
    for a in range(steps + 1):
        # bit 0 sits above the reference, bit 1 below
        low = above[a - 1] if a else 0.0
        high = above[a] if a < steps else math.inf
        masses[(0, a)] = mass(low, high) if high > low else 0.0
        high = below[a - 1] if a else 0.0
        low = below[a] if a < steps else -math.inf
        masses[(1, a)] = mass(low, high) if high > low else 0.0
    return masses


def region_llrs(g, step, rber=PLANT_RBER, half_gap=PLANT_HALF_GAP):
    """Natural LLR of each region for the plant's Gaussian model; None where a region cannot
    occur. 8 entries for 3 and 7 senses, 16 for 15."""
    sigma = half_gap / -NormalDist().inv_cdf(rber)
    zero = _region_masses(g, step, sigma, half_gap)
    one = _region_masses(g, step, sigma, -half_gap)
    high = 8 if g == WIDEST else 4
    llrs = [None] * region_count(g)
    for (h, a), mass in zero.items():
        if mass > 0.0 and one[(h, a)] > 0.0:
            llrs[high * h + a] = math.log(mass / one[(h, a)])
    return llrs


def mutual_information(g, step, rber=PLANT_RBER, half_gap=PLANT_HALF_GAP):
    """Bits of information per cell of a g-sense read of equiprobable bits."""
    sigma = half_gap / -NormalDist().inv_cdf(rber)
    zero = _region_masses(g, step, sigma, half_gap)
    one = _region_masses(g, step, sigma, -half_gap)
    total = 0.0
    for key in zero:
        for p, q in ((zero[key], one[key]), (one[key], zero[key])):
            if p > 0.0:
                total += 0.5 * p * math.log2(2.0 * p / (p + q))
    return total


def widest_step(page_type, rber=PLANT_RBER):
    """Default 15-sense step of a page type: the step of most mutual information for the
    plant's gap of that page type, the first one on a tie."""
    half_gap = PLANT_HALF_GAPS[page_type]
    return max(range(1, WIDEST_STEP_MAX + 1),
               key=lambda step: (mutual_information(WIDEST, step, rber, half_gap), -step))


def channel_table(g, step=DEFAULT_SOFT_STEP, scale=LLR_SCALE, rber=PLANT_RBER,
                  half_gap=PLANT_HALF_GAP):
    """Quantized table of a group of g senses; a region that cannot occur repeats the entry of
    the region before it."""
    natural = region_llrs(g, step, rber, half_gap)
    high = 8 if g == WIDEST else 4
    table = []
    for h in (0, 1):
        last = None
        for a in range(high):
            value = natural[high * h + a]
            if value is None:
                value = last
            last = value
            table.append(max(-LLR_MAX, min(LLR_MAX, int(round(scale * value)))))
    return table


def widest_table(page_type, rber=PLANT_RBER, step=None):
    """16-entry LLR_WIDEST table of a page type at a design rate, at its default 15-sense step
    unless another is given."""
    step = widest_step(page_type) if step is None else step
    return channel_table(WIDEST, step, rber=rber, half_gap=PLANT_HALF_GAPS[page_type])


DEFAULT_TABLES = {g: channel_table(g) for g in GROUP_SIZES}
DEFAULT_WIDEST_STEPS = tuple(widest_step(p) for p in range(len(PLANT_HALF_GAPS)))
DEFAULT_WIDEST_TABLES = tuple(widest_table(p) for p in range(len(PLANT_HALF_GAPS)))
