#!/usr/bin/env python3
"""Statistics unit test vectors, with expected register values from the reference model."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from grl_model import stats  # noqa: E402

SETTLE = 3
SATURATE_JOBS = 65_540
REGIONS = 16
WIDEST = 15


class Writer:
    def __init__(self, path, streams):
        self.handle = open(path, "w")
        self.model = stats.Stats(streams)
        self.streams = streams
        self.reads = 0

    def line(self, *fields):
        self.handle.write(" ".join(str(f) for f in fields) + "\n")

    def completion(self, status, senses, corrected):
        self.model.completion(status, senses, corrected)
        self.line("C", status, senses, corrected)

    def decode(self, soft, discarded, w0, iterations):
        self.model.decode(soft, discarded, w0, iterations)
        self.line("D", int(soft), int(discarded), w0, iterations)

    def check(self, passed):
        self.model.check(passed)
        self.line("K", int(passed))

    def bundle(self, status, senses, corrected, soft, discarded, w0, iterations, passed):
        self.model.completion(status, senses, corrected)
        self.model.decode(soft, discarded, w0, iterations)
        self.model.check(passed)
        self.line("B", status, senses, corrected, int(soft), int(discarded), w0, iterations, int(passed))

    def request(self, stream, soft, page, voffset, position, size):
        self.model.sense_request(stream, soft, page, voffset, position, size)
        self.line("Q", stream, int(soft), page, voffset & 0xFF, position, size)

    def done(self, stream, last, error, regions):
        regions = list(regions) + [0] * (REGIONS - len(regions))
        self.model.sense_done(stream, last, error, regions)
        self.line("E", stream, int(last), int(error), *regions)

    def write(self, addr, value):
        self.line("I", SETTLE)
        refused = self.model.write(addr, value)
        self.line("W", f"{addr:x}", f"{value:x}", int(refused))

    def read(self, addr):
        self.line("I", SETTLE)
        value, refused = self.model.read(addr)
        self.line("G", f"{addr:x}", f"{value:x}", int(refused))
        self.reads += 1

    def read_all(self):
        for addr in range(0x400, 0x800, 4):
            self.read(addr)

    def read_record(self, stream, page):
        for word in range(5):
            self.read(0x600 + 0x80 * stream + 0x20 * page + 4 * word)
        for word in range(4):
            self.read(0x700 + 0x40 * stream + 0x10 * page + 4 * word)


def clip(value):
    return max(-128, min(127, value))


def group_offsets(size, center, step):
    """Offsets by position: 3 and 7 senses wrap, 15 senses clip to the signed range."""
    offsets = [center]
    for k in range(1, size // 2 + 1):
        for sign in (1, -1):
            offsets.append(clip(center + sign * k * step) if size == WIDEST else center + sign * k * step)
    return offsets


def region_counts(rng, size):
    """Counts of the group's region indices, the 8 above a 3/7-sense group's reported as zero."""
    meaningful = REGIONS if size == WIDEST else 8
    counts = [int(v) for v in rng.integers(0, 3000, meaningful)] + [0] * (REGIONS - meaningful)
    draw = rng.random()
    if size == WIDEST and draw < 0.3:
        # indices 4 and 8 on opposite sides of index 0, so the wrong one gives the other suggestion
        counts[0] = 1500
        counts[4], counts[8] = (2000, 1000) if rng.random() < 0.5 else (1000, 2000)
    elif draw < 0.5:
        counts[8 if size == WIDEST else 4] = counts[0]
    return counts


def soft_group(w, rng, stream, page, errors=False, size=None, center=None, step=None, counts=None):
    if size is None:
        size = int(rng.choice([3, 7, WIDEST] if w.streams > 1 else [3, 7]))
    if center is None:
        center = int(rng.integers(-128, 128)) if size == WIDEST else int(rng.integers(-40, 40))
    if step is None:
        step = int(rng.integers(0, 256)) if size == WIDEST else int(rng.integers(1, 12))
    for position, offset in enumerate(group_offsets(size, center, step)):
        w.request(stream, True, page, offset, position, size)
    error_at = int(rng.integers(0, size)) if errors else -1
    for position in range(size):
        regions = [0] * REGIONS
        if position == size - 1:
            regions = counts if counts is not None else region_counts(rng, size)
        w.done(stream, position == size - 1, position == error_at, regions)


def hard_group(w, rng, stream, page):
    w.request(stream, False, page, int(rng.integers(-60, 60)), 0, 1)
    w.done(stream, True, rng.random() < 0.05, [0] * 8)


def random_traffic(w, rng, count):
    for _ in range(count):
        kind = rng.random()
        if kind < 0.25:
            w.completion(int(rng.integers(0, 12)), int(rng.integers(1, 32)), int(rng.integers(0, 300)))
        elif kind < 0.5:
            w.decode(rng.random() < 0.4, rng.random() < 0.1, int(rng.integers(0, 4000)), int(rng.integers(0, 40)))
        elif kind < 0.6:
            w.check(rng.random() < 0.7)
        elif kind < 0.7:
            w.bundle(int(rng.integers(0, 10)), int(rng.integers(1, 32)), int(rng.integers(0, 300)),
                     rng.random() < 0.4, rng.random() < 0.1, int(rng.integers(0, 4000)),
                     int(rng.integers(0, 40)), rng.random() < 0.7)
        elif kind < 0.85:
            soft_group(w, rng, int(rng.integers(0, w.streams)), int(rng.integers(0, 4)), rng.random() < 0.15)
        else:
            hard_group(w, rng, int(rng.integers(0, w.streams)), int(rng.integers(0, 4)))
        if rng.random() < 0.1:
            w.line("I", int(rng.integers(1, 5)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector file")
    parser.add_argument("--streams", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    w = Writer(args.out, args.streams)

    # after reset every register reads zero, writes to counters are refused
    w.read_all()
    w.write(0x404, 1)
    w.write(0x7FC, 1)
    w.write(0x700, 1)
    w.write(0x73C, 1)
    # a first snapshot before any clear, so that nothing counted in reset can hide
    w.write(0x400, 1)
    w.read_all()

    # each record as a 15-sense read, then as a 7-sense read that clears the new words, with
    # index 8 above index 0 while index 4 is below it
    sizes = [WIDEST, 7] if w.streams > 1 else [3, 7]
    for stream in range(w.streams):
        for page in range(4):
            for size in sizes:
                counts = [int(v) for v in rng.integers(1, 60000, REGIONS)]
                if size != WIDEST:
                    counts[8:] = [0] * 8
                counts[0], counts[4] = 500, 400
                if size == WIDEST:
                    counts[8] = 600
                soft_group(w, rng, stream, page, size=size, center=int(rng.integers(-100, 100)),
                           step=int(rng.integers(1, 20)), counts=counts)
                w.write(0x400, 1)
                for other in range(w.streams):
                    w.read_record(other, page)
    # clipped 15-sense offsets give the step as sensed, not the register's
    if w.streams > 1:
        for stream, page, center, step in ((0, 0, 120, 20), (1, 1, -128, 255), (0, 2, 30, 20),
                                           (1, 3, 127, 200)):
            for above in (True, False):
                counts = [int(v) for v in rng.integers(0, 3000, REGIONS)]
                counts[0], counts[8] = (100, 200) if above else (200, 100)
                soft_group(w, rng, stream, page, size=WIDEST, center=center, step=step, counts=counts)
                w.write(0x400, 1)
                w.read_record(stream, page)
    w.write(0x400, 2)
    w.write(0x400, 1)
    w.read_all()

    # traffic, snapshot, traffic that the snapshot must not show, then clear
    for _ in range(3):
        random_traffic(w, rng, 400)
        w.write(0x400, 1)
        random_traffic(w, rng, 100)
        w.read_all()
        w.write(0x400, 3)
        w.read_all()
        w.write(0x400, 1)
        w.read_all()

    # saturation of the corrected total and the job count staying exact
    w.line("S", SATURATE_JOBS, 65535)
    for _ in range(SATURATE_JOBS):
        w.model.completion(0, 31, 65535)
    w.write(0x400, 1)
    w.read(0x404)
    w.read(0x408)
    w.read(0x40C)
    w.read(0x440)
    w.write(0x400, 2)
    w.write(0x400, 1)
    w.read_all()
    w.line("X")
    w.handle.close()
    print(f"stats vectors: {args.streams} streams, {w.reads} register reads")
    return 0


if __name__ == "__main__":
    sys.exit(main())
