#!/usr/bin/env python3
"""Frame error rate of the soft decoder model and of floating-point sum-product on BPSK over AWGN."""
import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from grl_model import bp, mapper, sdec  # noqa: E402
from grl_model.code import Code  # noqa: E402
from grl_model.encoder import encode, payload_bits_count  # noqa: E402

CODES_DIR = os.path.join(HERE, "..", "tests", "cases", "codes")
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.3
CHUNK = 128
MORE_POINTS = 3

# 7-sense path: AWGN output y (bit 0 at +1) against thresholds at 0, +-t, +-2t, +-3t,
# t being the plant's soft step over its half gap
SENSE_STEP = mapper.DEFAULT_SOFT_STEP / mapper.PLANT_HALF_GAP
# 15-sense path: thresholds at 0 and +-k t for k = 1 to 7, t being page type 0's 15-sense step
WIDEST_STEP = mapper.DEFAULT_WIDEST_STEPS[0] / mapper.PLANT_HALF_GAP

_shared = {}


def sigma_of(code, ebn0_db):
    rate = code.k / code.n
    return math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


def quantize(llr, scale):
    return np.clip(np.rint(scale * llr), -sdec.LLR_MAX, sdec.LLR_MAX).astype(np.int16)


def seven_sense_llr(y, table):
    senses = [(y < 0)]
    for k in range(1, 4):
        senses += [y < k * SENSE_STEP, y < -k * SENSE_STEP]
    index = 4 * senses[0].astype(np.int16)
    for k in range(1, 4):
        index += senses[2 * k - 1] == senses[2 * k]
    return np.asarray(table, dtype=np.int16)[index]


def widest_index(y):
    """Region index e = 8h + a of the 15-sense read of y."""
    index = 8 * (y < 0).astype(np.int16)
    for k in range(1, 8):
        index += (y < k * WIDEST_STEP) == (y < -k * WIDEST_STEP)
    return index


def widest_channel(sigma):
    """Exact LLR of each 15-sense region at this noise, the states at +-1."""
    rber = 0.5 * math.erfc(1.0 / (sigma * math.sqrt(2.0)))
    return np.asarray(mapper.region_llrs(mapper.WIDEST, WIDEST_STEP, rber=rber, half_gap=1.0),
                      dtype=np.float64)


def make_codewords(task):
    seed, count = task
    code = _shared["code"]
    rng = np.random.default_rng(seed)
    words = [encode(code, rng.integers(0, 2, payload_bits_count(code), dtype=np.uint8))
             for _ in range(count)]
    return np.packbits(np.stack(words), axis=1)


def run_chunk(task):
    """Frame errors, wrong convergences and iterations of one chunk at one point."""
    model, ebn0, chunk, settings = task
    code = _shared["code"]
    words = np.unpackbits(_shared["packed"][chunk * CHUNK:(chunk + 1) * CHUNK], axis=1,
                          count=code.n)
    sigma = sigma_of(code, ebn0)
    rng = np.random.default_rng([int(round(ebn0 * 1000)), chunk, 0x5DEC])
    y = 1.0 - 2.0 * words + sigma * rng.standard_normal(words.shape)
    llr = 2.0 * y / sigma ** 2
    if model == "bp":
        results = bp.decode_batch(code, llr, settings["limit"])
    elif model == "sdec":
        results = sdec.decode_batch(code, quantize(llr, settings["scale"]), settings["limit"],
                                    settings["offsets"])
    elif model == "sense7":
        results = sdec.decode_batch(code, seven_sense_llr(y, settings["table"]), settings["limit"],
                                    settings["offsets"])
    elif model == "sense15":
        table = np.asarray(settings["table15"], dtype=np.int16)
        results = sdec.decode_batch(code, table[widest_index(y)], settings["limit"],
                                    settings["offsets"])
    elif model == "bp15":
        results = bp.decode_batch(code, widest_channel(sigma)[widest_index(y)], settings["limit"])
    else:
        raise ValueError(f"model {model}")
    errors = wrong = iterations = 0
    for res, word in zip(results, words):
        good = res.converged and np.array_equal(res.x, word)
        errors += not good
        wrong += res.converged and not good
        iterations += res.iterations
    return errors, wrong, iterations, len(results)


def run_point(pool, model, ebn0, count, settings):
    tasks = [(model, ebn0, c, settings) for c in range(math.ceil(count / CHUNK))]
    totals = np.sum(pool.map(run_chunk, tasks), axis=0)
    errors, wrong, iterations, frames = (int(v) for v in totals)
    return errors / frames, wrong, iterations / frames, frames


def crossing(points):
    """Eb/N0 where the FER crosses the target, linear in log FER between neighbours."""
    points = sorted(points)
    for (x0, f0), (x1, f1) in zip(points, points[1:]):
        if f0 >= TARGET_FER > f1:
            if f1 == 0:
                return None
            t = (math.log10(TARGET_FER) - math.log10(f0)) / (math.log10(f1) - math.log10(f0))
            return x0 + t * (x1 - x0)
    return None


def sweep(pool, label, model, grid, count, settings):
    """FER over the grid, then extra points until a crossing is bracketed by two counted FERs."""
    print(f"\n{label}")
    print(f"{'Eb/N0 dB':>8} {'FER':>8} {'errors':>6} {'wrong':>5} {'mean it':>7}")
    points = {}

    def run(ebn0):
        start = time.time()
        fer, wrong, mean_it, frames = run_point(pool, model, ebn0, count, settings)
        points[ebn0] = fer
        print(f"{ebn0:8.3f} {fer:8.2e} {round(fer * frames):6d} {wrong:5d} {mean_it:7.2f}"
              f"  ({time.time() - start:.0f} s)", flush=True)

    for ebn0 in grid:
        run(ebn0)
    step = grid[1] - grid[0] if len(grid) > 1 else 0.1
    for _ in range(MORE_POINTS):
        ordered = sorted(points.items())
        if ordered[0][1] < TARGET_FER:
            run(round(ordered[0][0] - step, 3))
        elif ordered[-1][1] >= TARGET_FER:
            run(round(ordered[-1][0] + step, 3))
        else:
            # a zero count cannot be interpolated on a log scale, so halve the interval
            upper = next(x for x, f in ordered if f < TARGET_FER)
            lower = max(x for x, f in ordered if x < upper)
            if points[upper] > 0:
                break
            run(round((lower + upper) / 2, 3))
    at = crossing(sorted(points.items()))
    print(f"Eb/N0 at FER {TARGET_FER:g}: " + (f"{at:.3f} dB" if at is not None else "not bracketed"))
    return at


def candidates(stage):
    """Quantizer scales and offset schedules tried by --search."""
    if stage == "coarse":
        found = [(scale, [beta] * 16) for scale in (1.0, 1.5, 2.0, 3.0) for beta in (0, 1, 2)]
        return found + [(2.0, [2] * 3 + [1] * 13), (2.0, [1] * 8 + [2] * 8), (3.0, [2] * 3 + [1] * 13)]
    schedules = ([1] * 16, [2] + [1] * 15, [1] * 8 + [0] * 8)
    return [(scale, list(offsets)) for scale in (1.5, 2.0, 2.5) for offsets in schedules]


def search(pool, args):
    """FER of candidate quantizer scales and offset schedules at one point."""
    print(f"{args.stage} search at {args.search} dB, {args.count} codewords, limit {args.limit}")
    for scale, offsets in candidates(args.stage):
        fer, _, mean_it, _ = run_point(pool, "sdec", args.search, args.count,
                                       {"scale": scale, "offsets": offsets, "limit": args.limit})
        print(f"scale {scale:4.1f} offsets {offsets}: FER {fer:.4f} mean it {mean_it:.2f}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--code", default="default")
    parser.add_argument("--count", type=int, default=5000)
    parser.add_argument("--grid", default="3.6,3.7,3.8", help="Eb/N0 points of the soft decoder model")
    parser.add_argument("--grid-bp", default="3.5,3.6,3.7", help="Eb/N0 points of sum-product")
    parser.add_argument("--grid7", default="3.7,3.8,3.9,4.0", help="Eb/N0 points of the 7-sense path")
    parser.add_argument("--grid15", default="3.6,3.7,3.8", help="Eb/N0 points of the 15-sense path")
    parser.add_argument("--grid15-bp", default="3.6,3.7",
                        help="Eb/N0 points of sum-product on the 15-sense regions")
    parser.add_argument("--paths", choices=("all", "widest"), default="all",
                        help="widest: the 7- and 15-sense paths only")
    parser.add_argument("--limit", type=int, default=None)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=47)
    parser.add_argument("--search", type=float, default=None, help="rank candidate settings at this Eb/N0")
    parser.add_argument("--stage", choices=("coarse", "fine"), default="coarse")
    args = parser.parse_args()

    started = time.time()
    code = Code.load(os.path.join(CODES_DIR, f"{args.code}.json"))
    args.limit = code.soft_iter if args.limit is None else args.limit
    _shared["code"] = code
    context = multiprocessing.get_context("fork")
    with context.Pool(args.jobs) as pool:
        chunks = math.ceil(args.count / CHUNK)
        sizes = [min(CHUNK, args.count - c * CHUNK) for c in range(chunks)]
        tasks = [((args.seed, c), n) for c, n in enumerate(sizes)]
        _shared["packed"] = np.concatenate(pool.map(make_codewords, tasks))

    # workers fork after the codewords exist so that they share them
    with context.Pool(args.jobs) as pool:
        if args.search is not None:
            search(pool, args)
            return 0

        settings = {"scale": mapper.LLR_SCALE, "offsets": list(code.offsets), "limit": args.limit}
        grid = [float(v) for v in args.grid.split(",")]
        grid_bp = [float(v) for v in args.grid_bp.split(",")]
        print(f"code {code.name}, N {code.n}, K {code.k}, rate {code.k / code.n:.4f}, "
              f"{args.count} codewords per point, iteration limit {args.limit} for both models")
        print(f"channel LLR 2y / sigma^2; soft decoder input round({mapper.LLR_SCALE:g} x LLR) "
              f"clipped to -15..15; offsets {list(code.offsets)}")
        print("sum-product: floating point, tanh rule, same layer order and stopping rule")
        fixed = floating = None
        if args.paths == "all":
            fixed = sweep(pool, "soft decoder model (offset min-sum, 5-bit input)", "sdec", grid,
                          args.count, settings)
            floating = sweep(pool, "floating-point layered sum-product", "bp", grid_bp, args.count,
                             settings)

        table = mapper.DEFAULT_TABLES[7]
        settings7 = dict(settings, table=table)
        print(f"\n7-sense input: thresholds at y = 0, +-{SENSE_STEP:.4f}, +-{2 * SENSE_STEP:.4f}, "
              f"+-{3 * SENSE_STEP:.4f}, default LLR table {table}")
        seven = sweep(pool, "soft decoder model through the 7-sense regions (no target)", "sense7",
                      [float(v) for v in args.grid7.split(",")], args.count, settings7)

        table15 = mapper.DEFAULT_WIDEST_TABLES[0]
        settings15 = dict(settings, table15=table15)
        print(f"\n15-sense input: thresholds at y = 0 and +-k x {WIDEST_STEP:.5f} for k = 1 to 7, "
              f"LLR_WIDEST table of page type 0 {table15}; sum-product takes the exact LLR of "
              "each region at the point's sigma")
        fixed15 = sweep(pool, "soft decoder model through the 15-sense regions", "sense15",
                        [float(v) for v in args.grid15.split(",")], args.count, settings15)
        floating15 = sweep(pool, "floating-point layered sum-product on the 15-sense regions",
                           "bp15", [float(v) for v in args.grid15_bp.split(",")], args.count,
                           settings15)

    print()
    status = 0
    pairs = [("15-sense gap", fixed15, floating15)]
    if args.paths == "all":
        pairs.insert(0, ("gap", fixed, floating))
    for label, ours, theirs in pairs:
        if ours is None or theirs is None:
            print(f"{label}: not measured, a crossing was not bracketed by the grid")
            status = 1
            continue
        gap = ours - theirs
        verdict = "meets" if gap <= TARGET_GAP_DB else "misses"
        print(f"{label} at FER {TARGET_FER:g}: {gap:.3f} dB ({verdict} the target of {TARGET_GAP_DB} dB)")
        status |= int(gap > TARGET_GAP_DB)
    if seven is None or fixed15 is None:
        print("15-sense gain over 7 senses: not measured")
        status = 1
    else:
        print(f"15-sense gain over 7 senses at FER {TARGET_FER:g}: {seven - fixed15:.3f} dB "
              f"({seven:.3f} dB against {fixed15:.3f} dB)")
    print(f"run time {time.time() - started:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
