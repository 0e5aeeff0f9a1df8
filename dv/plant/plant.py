#!/usr/bin/env python3
"""Seeded NAND plant: page images sensed at reference-voltage offsets."""
import argparse
import json
import os
import sys
from statistics import NormalDist

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from grl_model.code import Code  # noqa: E402
from grl_model.encoder import random_codeword  # noqa: E402
from grl_model.mapper import OFFSET_MAX, OFFSET_MIN, PLANT_HALF_GAPS  # noqa: E402

BEAT_BITS = 256
GROUP_MAX = 15

# threshold voltages in offset steps, the erased state (bit 1) below the read reference; the
# LLR table generator reads the same gaps
HALF_GAP = dict(enumerate(PLANT_HALF_GAPS))
# mean loss per unit of retention, programmed and erased state
DRIFT = {0: (6.0, 1.0), 1: (6.5, 1.0), 2: (7.0, 1.5), 3: (6.5, 1.2)}
SIGMA_GROWTH = 0.05


def _q_inverse(probability):
    return -NormalDist().inv_cdf(probability)


def _q(value):
    return 1.0 - NormalDist().cdf(value)


class Page:
    """One stored page of N - S bits with a fixed threshold voltage per cell."""

    def __init__(self, code, codeword_bits, page_type, rber, retention, seed, read_noise=0.3):
        if not 0.0 < rber < 0.5:
            raise ValueError("raw bit error rate must be in (0, 0.5)")
        bits = np.asarray(codeword_bits, dtype=np.uint8).reshape(-1)
        if bits.size == code.n:
            bits = bits[code.shorten:]
        if bits.size != code.n - code.shorten:
            raise ValueError("codeword length does not match the code")
        self.code = code
        self.bits = bits.copy()
        self.page_type = page_type
        self.seed = seed
        self.read_noise = read_noise

        gap = HALF_GAP[page_type]
        drift_programmed, drift_erased = DRIFT[page_type]
        # fresh page: both states at +-gap, read noise folded into sigma
        total_sigma = gap / _q_inverse(rber)
        cell_sigma = np.sqrt(max(total_sigma ** 2 - read_noise ** 2, 1e-6))
        self.sigma = cell_sigma * (1.0 + SIGMA_GROWTH * retention)
        self.mean_programmed = gap - retention * drift_programmed
        self.mean_erased = -gap - retention * drift_erased

        rng = np.random.default_rng([seed, page_type, 0x5EED])
        means = np.where(self.bits == 1, self.mean_erased, self.mean_programmed)
        self.vt = means + self.sigma * rng.standard_normal(self.bits.size)

    def sense(self, offset):
        """N - S sensed bits at reference plus offset steps."""
        offset = int(offset)
        # the read noise is seeded by the offset's 8 bits, so an offset out of range would
        # alias another one
        if not OFFSET_MIN <= offset <= OFFSET_MAX:
            raise ValueError(f"offset {offset} outside {OFFSET_MIN}..{OFFSET_MAX}")
        rng = np.random.default_rng([self.seed, self.page_type, offset & 0xFF, 0xBEEF])
        noise = self.read_noise * rng.standard_normal(self.bits.size)
        return (self.vt + noise < offset).astype(np.uint8)

    def sense_group(self, offsets):
        """The senses of one soft read group, in position order."""
        if not 1 <= len(offsets) <= GROUP_MAX:
            raise ValueError(f"group of {len(offsets)} senses")
        return [self.sense(offset) for offset in offsets]

    def expected_rber(self, offset):
        sigma = np.hypot(self.sigma, self.read_noise)
        wrong_erased = _q((offset - self.mean_erased) / sigma)
        wrong_programmed = _q((self.mean_programmed - offset) / sigma)
        return 0.5 * (wrong_erased + wrong_programmed)

    def best_offset(self, low=-128, high=127):
        return min(range(low, high + 1), key=self.expected_rber)


def make_page(code, codeword_bits, page_type, rber, retention, seed):
    return Page(code, codeword_bits, page_type, rber, retention, seed)


def beats_hex(bits):
    """Page bits as 256-bit beats, one hex line each, bit 0 in the last digit."""
    bits = np.asarray(bits, dtype=np.uint8)
    lines = []
    for start in range(0, bits.size, BEAT_BITS):
        beat = bits[start:start + BEAT_BITS]
        value = int.from_bytes(np.packbits(beat, bitorder="little").tobytes(), "little")
        lines.append(f"{value:064x}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--code", required=True, help="code JSON file")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--offsets", default="0", help="comma-separated signed offsets")
    parser.add_argument("--count", type=int, default=1, help="codewords")
    parser.add_argument("--page-type", type=int, default=0)
    parser.add_argument("--rber", type=float, default=0.01)
    parser.add_argument("--retention", type=float, default=0.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    code = Code.load(args.code)
    offsets = [int(o) for o in args.offsets.split(",")]
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng([args.seed, 0xC0DE])
    pages = []
    for index in range(args.count):
        codeword = random_codeword(code, rng)
        page = make_page(code, codeword, args.page_type, args.rber, args.retention,
                         args.seed * 1000003 + index)
        stored = codeword[code.shorten:]
        with open(os.path.join(args.out, f"page{index}_stored.hex"), "w") as handle:
            handle.write("\n".join(beats_hex(stored)) + "\n")
        measured = {}
        for offset in offsets:
            sensed = page.sense(offset)
            measured[offset] = float((sensed != stored).mean())
            name = f"page{index}_o{offset & 0xFF:02x}.hex"
            with open(os.path.join(args.out, name), "w") as handle:
                handle.write("\n".join(beats_hex(sensed)) + "\n")
        pages.append({"index": index, "best_offset": page.best_offset(),
                      "rber": {str(o): r for o, r in measured.items()}})
        print(f"page {index}: best offset {page.best_offset()}, "
              + ", ".join(f"rber at {o}: {r:.4f}" for o, r in measured.items()))
    manifest = {
        "code": os.path.basename(args.code),
        "beats": (code.n - code.shorten) // BEAT_BITS,
        "page_type": args.page_type,
        "rber": args.rber,
        "retention": args.retention,
        "seed": args.seed,
        "offsets": offsets,
        "pages": pages,
    }
    with open(os.path.join(args.out, "manifest.json"), "w") as handle:
        json.dump(manifest, handle, indent=2)
        handle.write("\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
