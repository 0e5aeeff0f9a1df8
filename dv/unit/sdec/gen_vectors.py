#!/usr/bin/env python3
"""Soft decoder test vectors from the reference model."""
import argparse
import dataclasses
import multiprocessing
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from grl_model import sizes  # noqa: E402
from grl_model.code import Code, to_columns  # noqa: E402
from grl_model.encoder import random_codeword  # noqa: E402
from grl_model.image import layer_words, record_words  # noqa: E402
from grl_model.sdec import decode_batch  # noqa: E402
from gen_codes import SOFT_OFFSETS, build  # noqa: E402
from gen_conflict_code import conflict_code  # noqa: E402

CODES_DIR = os.path.join(ROOT, "dv", "tests", "cases", "codes")
LLR_MAX = 15
LLR_BITS = 5
Z_MAX, Z_HALF = sizes.lanes()

# the table codes and variants of their records, one per code-table slot
VARIANTS = (
    ("default", "default", {}),
    ("z256", "z256", {}),
    ("shortened", "shortened", {}),
    ("limits", "limits", {}),
    ("sdec_conflict", "sdec_conflict", {}),
    ("default_l5", "default", {"soft_iter": 5}),
    ("z256_offsets", "z256", {"soft_iter": 24,
                              "offsets": [1, 2, 3, 4, 5, 6, 7, 0, 0, 1, 1, 2, 1, 0, 1, 3]}),
    ("shortened_l0", "shortened", {"soft_iter": 0}),
)
CODE_NAMES = tuple(v[0] for v in VARIANTS)

# the codes with the longest rows, a row of 79 edges and one of 65, beside four table codes
ROW_VARIANTS = (
    ("limits_row", "limits_row", {}),
    ("limits_row_l1", "limits_row", {"soft_iter": 1}),
    ("row65", "row65", {}),
    ("row65_l1", "row65", {"soft_iter": 1}),
    ("default", "default", {}),
    ("limits", "limits", {}),
    ("z256", "z256", {}),
    ("shortened", "shortened", {}),
)

# random codewords per code at 2,000 in all, and the noise drawn for them
MIX = {"default": 480, "z256": 430, "shortened": 380, "limits": 190, "sdec_conflict": 280,
       "default_l5": 80, "z256_offsets": 100, "shortened_l0": 60}
ROW_MIX = {"limits_row": 80, "limits_row_l1": 20, "row65": 80, "row65_l1": 20, "default": 10,
           "limits": 10, "z256": 10, "shortened": 10}
SIGMAS = (0.30, 0.38, 0.42, 0.45, 0.47, 0.49, 0.52)
SIGMA_WEIGHTS = (0.08, 0.14, 0.24, 0.24, 0.15, 0.10, 0.05)
STOP_FRACTION = 0.06
DECODE_CHUNK = 64
CYCLE_SIGMAS = (0.43, 0.44, 0.42, 0.45, 0.41, 0.46)

# stop phases, as numbered in the testbench
STOP_NONE = 0
STOP_QUEUED = 1
STOP_EARLY = 2
STOP_MID = 3
STOP_LATE = 4
STOP_BOUNDARY = 5
STOP_OFFERED = 6
STOP_REPORTED = 7
RELEASE = 8
IN_DECODE = (STOP_EARLY, STOP_MID, STOP_LATE, STOP_BOUNDARY)


@dataclasses.dataclass
class Case:
    code_index: int
    llr: np.ndarray
    group: str
    stop: int = STOP_NONE
    stop_after: int = 0
    result: object = None
    expected: list = None
    returns: int = 0


def row65_code():
    """Z = 256, M = 4, N_b = 67, every information column in row 0 and one other row."""
    m, info_cols = 4, 63
    forced = [(0, 1 + c % (m - 1)) for c in range(info_cols)]
    return build("row65", 1101, 256, m, [2] * info_cols, a=19, mid=2, spread=False, forced=forced,
                 soft_iter=20, offsets=SOFT_OFFSETS)


def load_codes(variants=VARIANTS):
    if Code.load(os.path.join(CODES_DIR, "sdec_conflict.json")) != conflict_code():
        raise RuntimeError("sdec_conflict.json differs from gen_conflict_code.py output")
    codes = []
    for name, base, changes in variants:
        if base == "row65":
            code = row65_code()
        else:
            code = Code.load(os.path.join(CODES_DIR, f"{base}.json"))
        code = dataclasses.replace(code, name=name, **changes)
        code.validate()
        # carried over to the lane counts of the package the test is built with
        codes.append(sizes.reduced(code, Z_HALF))
    return codes


def channel(code, rng, sigma, codeword=None):
    """BPSK over Gaussian noise, LLR 2 y / sigma^2 rounded to 5 bits."""
    if codeword is None:
        codeword = random_codeword(code, rng)
    y = 1.0 - 2.0 * codeword + sigma * rng.standard_normal(code.n)
    llr = np.clip(np.rint(2.0 * y / sigma ** 2), -LLR_MAX, LLR_MAX).astype(np.int16)
    llr[:code.shorten] = LLR_MAX
    return llr


def llr_hex(column):
    lanes = np.zeros(Z_MAX, dtype=np.uint8)
    lanes[:column.size] = column.astype(np.int16) & 0x1F
    bits = np.unpackbits(lanes[:, None], axis=1, bitorder="little")[:, :LLR_BITS]
    value = int.from_bytes(np.packbits(bits.reshape(-1), bitorder="little").tobytes(), "little")
    return f"{value:0{Z_MAX * LLR_BITS // 4}x}"


def bits_hex(column):
    value = int.from_bytes(np.packbits(column, bitorder="little").tobytes(), "little")
    return f"{value:0{Z_MAX // 4}x}"


def write_codes(path, codes):
    with open(os.path.join(os.path.dirname(path), "names.txt"), "w") as handle:
        handle.writelines(f"{code.name}\n" for code in codes)
    with open(path, "w") as handle:
        handle.write(f"{len(codes)}\n")
        for code in codes:
            words = layer_words(code)
            handle.write(" ".join(f"{w:08x}" for w in record_words(code)) + f" {len(words)}\n")
            handle.write(" ".join(f"{w:08x}" for w in words) + "\n")


def write_cases(path, codes, cases):
    with open(path, "w") as handle:
        handle.write(f"{len(cases)}\n")
        for case in cases:
            code = codes[case.code_index]
            res = case.result
            first = code.shorten // code.z
            handle.write(f"C {case.code_index} {case.stop} {case.stop_after} {int(res.converged)} "
                         f"{res.iterations} {res.final_weight} {res.corrected} {len(res.summaries)}\n")
            handle.write("S " + " ".join(f"{c} {d}" for c, d in res.summaries) + "\n")
            llr = case.llr.reshape(code.nb, code.z)
            handle.write("".join(f"L {llr_hex(llr[c])}\n" for c in range(first, code.nb)))
            x = to_columns(code, res.x)
            handle.write("".join(f"X {bits_hex(x[c])}\n" for c in range(code.nb)))


def sign_returns(code, llr):
    """Summaries and, per iteration, posteriors whose sign changes and changes back in one iteration.

    A plain reading of the arithmetic, kept apart from the model, that picks
    cases for the old-sign test and checks the model's summaries on them.
    """
    z = code.z
    lanes = np.arange(z)
    p = llr.astype(np.int64)
    p[:code.shorten] = 127
    pinned = np.arange(code.n) < code.shorten
    rows = [[(k, c, s) for k, (r, c, s) in enumerate(code.edges_layer) if r == row]
            for row in range(code.m)]
    messages = np.zeros((len(code.edges_layer), z), dtype=np.int64)
    summaries = []
    returns = []
    for iteration in range(1, max(code.soft_iter, 1) + 1):
        beta = code.offsets[min(iteration, 16) - 1]
        flipped = np.zeros(code.n, dtype=bool)
        checks = changes = back = 0
        for edges in rows:
            index = [c * z + (lanes + s) % z for _, c, s in edges]
            q = np.array([np.clip(p[i] - messages[k], -127, 127) for (k, _, _), i in zip(edges, index)])
            hard = np.array([p[i] < 0 for i in index])
            magnitude = np.minimum(np.abs(q), 31)
            least = magnitude.min(axis=0)
            where = magnitude.argmin(axis=0)
            masked = magnitude.copy()
            masked[where, lanes] = 99
            second = masked.min(axis=0)
            sigma = np.bitwise_xor.reduce(q < 0, axis=0)
            for e, ((k, _, _), i) in enumerate(zip(edges, index)):
                m = np.where(where == e, second, least)
                r = np.maximum(m - beta, 0) * np.where((q[e] < 0) ^ sigma, -1, 1)
                messages[k] = r
                new = np.clip(q[e] + r, -127, 127)
                new[pinned[i]] = 127
                p[i] = new
                changed = (new < 0) != hard[e]
                changes += int(changed.sum())
                back += int((changed & flipped[i]).sum())
                flipped[i] ^= changed
            checks += int(np.bitwise_xor.reduce(hard, axis=0).sum())
        summaries.append((checks, changes))
        returns.append(back)
        if checks == 0 and changes == 0:
            break
    return summaries, returns


def random_cases(codes, rng, total, mix=MIX):
    scale = total / sum(mix.values())
    cases = []
    for code_index, code in enumerate(codes):
        count = max(1, round(mix[code.name] * scale))
        for i in range(count):
            sigma = 0.25 if i == 0 else rng.choice(SIGMAS, p=SIGMA_WEIGHTS)
            cases.append(Case(code_index, channel(code, rng, sigma), "random"))
    # runs of one code, so the two local copies are reloaded now and then
    pools = [[c for c in cases if c.code_index == index] for index in range(len(codes))]
    ordered = []
    while any(pools):
        pool = pools[rng.choice([i for i, p in enumerate(pools) if p])]
        run = int(rng.integers(1, 17))
        ordered += pool[:run]
        del pool[:run]
    return ordered


def directed_cases(codes, rng):
    """Groups of cases that stay together in the load order."""
    index = {code.name: i for i, code in enumerate(codes)}
    groups = []

    # zero-llr erasures, down to an all-erased word
    group = []
    for name in ("default", "z256", "shortened"):
        code = codes[index[name]]
        for fraction in (0.02, 0.08, 0.2):
            llr = channel(code, rng, 0.42)
            llr[code.shorten:][rng.random(code.n - code.shorten) < fraction] = 0
            group.append(Case(index[name], llr, "erasure"))
        llr = np.zeros(code.n, dtype=np.int16)
        llr[:code.shorten] = LLR_MAX
        group.append(Case(index[name], llr, "erasure"))
    groups.append(group)

    # saturated llrs, some with the wrong sign
    group = []
    for name in ("default", "z256", "limits", "shortened"):
        code = codes[index[name]]
        for wrong in (0, 1, 8, 40, 120):
            codeword = random_codeword(code, rng)
            llr = np.where(codeword == 1, -LLR_MAX, LLR_MAX).astype(np.int16)
            llr[rng.choice(np.arange(code.shorten, code.n), wrong, replace=False)] *= -1
            group.append(Case(index[name], llr, "saturated"))
    groups.append(group)

    # easy codewords that converge early, back to back with hard ones on alternating banks
    group = []
    names = ("default", "limits", "sdec_conflict", "z256", "shortened")
    for i in range(30):
        name = names[i % len(names)]
        sigma = (0.3, 0.46, 0.25, 0.48)[i % 4]
        group.append(Case(index[name], channel(codes[index[name]], rng, sigma), "alternating"))
    groups.append(group)

    # posteriors that change sign and change back within an iteration
    group = []
    for name, sigma in (("default", 0.47), ("z256", 0.48), ("sdec_conflict", 0.47), ("limits", 0.46)):
        code = codes[index[name]]
        found = 0
        for _ in range(12):
            llr = channel(code, rng, sigma)
            summaries, returns = sign_returns(code, llr)
            if sum(returns) > 0:
                group.append(Case(index[name], llr, "old sign", expected=summaries,
                                  returns=sum(returns)))
                found += 1
            if found == 3:
                break
        if found == 0:
            raise RuntimeError(f"no sign change and return found for {name}")
    groups.append(group)

    # stop in every phase, each followed by a clean decode on the same code
    group = []
    for phase in (STOP_QUEUED, STOP_EARLY, STOP_MID, STOP_LATE, STOP_BOUNDARY, STOP_OFFERED,
                  STOP_REPORTED, RELEASE):
        for name in ("default", "z256", "limits"):
            code = codes[index[name]]
            group.append(Case(index[name], channel(code, rng, 0.47), "stop", stop=phase))
            group.append(Case(index[name], channel(code, rng, 0.42), "after stop"))
    groups.append(group)
    return groups


def assign_stops(cases, rng):
    for case in cases:
        if case.group == "random" and rng.random() < STOP_FRACTION:
            case.stop = int(rng.integers(STOP_QUEUED, RELEASE + 1))
        if case.stop in IN_DECODE:
            if case.result.iterations < 2:
                case.stop = STOP_QUEUED
            else:
                case.stop_after = int(rng.integers(1, case.result.iterations))


def decode_chunk(code, llrs):
    return decode_batch(code, llrs)


def decode_all(codes, cases, jobs=1):
    chunks = []
    for code_index, code in enumerate(codes):
        chosen = [c for c in cases if c.code_index == code_index]
        chunks += [chosen[i:i + DECODE_CHUNK] for i in range(0, len(chosen), DECODE_CHUNK)]
    work = [(codes[chunk[0].code_index], [c.llr for c in chunk]) for chunk in chunks]
    if jobs > 1 and len(work) > 1:
        with multiprocessing.Pool(jobs) as pool:
            results = pool.starmap(decode_chunk, work)
    else:
        results = [decode_chunk(*w) for w in work]
    for chunk, chunk_results in zip(chunks, results):
        for case, result in zip(chunk, chunk_results):
            case.result = result
            code = codes[case.code_index]
            if case.expected is not None and case.expected != result.summaries:
                raise RuntimeError(f"model and the plain reading differ on {code.name}: "
                                   f"{result.summaries} and {case.expected}")


def cycle_cases(codes, rng, count):
    """Default codewords that take exactly five iterations."""
    code_index = CODE_NAMES.index("default")
    code = codes[code_index]
    chosen = []
    for sigma in np.repeat(CYCLE_SIGMAS, 4):
        cases = [Case(code_index, channel(code, rng, sigma), "cycles") for _ in range(32)]
        decode_all(codes, cases)
        chosen += [c for c in cases if c.result.converged and c.result.iterations == 5]
        if len(chosen) >= count:
            return chosen[:count]
    raise RuntimeError(f"only {len(chosen)} default codewords at 5 iterations found")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--codewords", type=int, default=2000)
    parser.add_argument("--cycle-count", type=int, default=12)
    parser.add_argument("--no-directed", action="store_true")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cycles-only", action="store_true")
    parser.add_argument("--long-rows", action="store_true",
                        help="random codewords of the codes with the longest rows, no directed cases")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    codes = load_codes(ROW_VARIANTS if args.long_rows else VARIANTS)
    write_codes(os.path.join(args.out, "codes.txt"), codes)
    if args.cycles_only:
        cycles = cycle_cases(codes, rng, args.cycle_count)
        write_cases(os.path.join(args.out, "cycles.txt"), codes, cycles)
        print(f"{len(cycles)} default codewords at 5 iterations, seed {args.seed}")
        return 0

    cases = random_cases(codes, rng, args.codewords, ROW_MIX if args.long_rows else MIX)
    groups = [] if args.no_directed or args.long_rows else directed_cases(codes, rng)
    decode_all(codes, cases + [c for g in groups for c in g], args.jobs)
    assign_stops(cases, rng)
    for group in groups:
        for case in group:
            if case.stop in IN_DECODE:
                case.stop_after = max(1, case.result.iterations // 2)
                if case.result.iterations < 2:
                    case.stop = STOP_QUEUED
        at = int(rng.integers(0, len(cases) + 1))
        cases[at:at] = group
    write_cases(os.path.join(args.out, "cases.txt"), codes, cases)

    converged = sum(c.result.converged for c in cases)
    iterations = sum(c.result.iterations for c in cases)
    stops = sum(c.stop != STOP_NONE for c in cases)
    returns = sum(c.returns for c in cases)
    print(f"{len(cases)} codewords, {converged} converge, {iterations} iterations, "
          f"{stops} with a stop or release, seed {args.seed}")
    if groups:
        print(f"{sum(len(g) for g in groups)} directed codewords, "
              f"{returns} sign changes undone within an iteration in the old-sign group")
    return 0


if __name__ == "__main__":
    sys.exit(main())
