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


def soft_group(w, rng, stream, page, errors=False):
    size = int(rng.choice([3, 7]))
    center = int(rng.integers(-40, 40))
    step = int(rng.integers(1, 12))
    offsets = [center] + [center + sign * k * step for k in range(1, size // 2 + 1) for sign in (1, -1)]
    for position, offset in enumerate(offsets):
        w.request(stream, True, page, offset, position, size)
    error_at = int(rng.integers(0, size)) if errors else -1
    for position in range(size):
        regions = [0] * 8
        if position == size - 1:
            regions = [int(v) for v in rng.integers(0, 3000, 8)]
            if rng.random() < 0.2:
                regions[4] = regions[0]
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
