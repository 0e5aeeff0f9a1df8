#!/usr/bin/env python3
"""Soft decoder model against a plain lane-by-lane reading of the same arithmetic."""
import argparse
import dataclasses
import os
import sys
import time
import traceback

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from grl_model import mapper, sdec  # noqa: E402
from grl_model.code import Code, syndrome  # noqa: E402
from grl_model.encoder import random_codeword  # noqa: E402

CODES_DIR = os.path.join(HERE, "..", "tests", "cases", "codes")


def scalar_decode(code, llr, limit, offsets, clipped=None):
    """Rows, lanes and edges in plain loops; returns (x, p, summaries, converged)."""
    z, n_total, s_bits = code.z, code.n, code.shorten
    llr = [int(v) for v in llr]
    if len(llr) == n_total - s_bits:
        llr = [15] * s_bits + llr
    p = [127 if n < s_bits else llr[n] for n in range(n_total)]

    rows = [[(c, sh) for r, c, sh in code.edges_layer if r == row] for row in range(code.m)]
    # bit of every row, check j and edge k, and the message on it
    bits = [[[c * z + (j + sh) % z for c, sh in rows[r]] for j in range(z)] for r in range(code.m)]
    messages = [[[0] * len(rows[r]) for _ in range(z)] for r in range(code.m)]

    summaries = []
    converged = False
    for it in range(1, max(limit, 1) + 1):
        beta = offsets[min(it, 16) - 1]
        weight = 0
        flips = 0
        for r in range(code.m):
            for j in range(z):
                edge_bits = bits[r][j]
                old = messages[r][j]
                q = []
                h = []
                least = second = 99
                where = -1
                parity = 0
                check = 0
                for k, n in enumerate(edge_bits):
                    v = p[n] - old[k]
                    if clipped is not None and abs(v) > 127:
                        clipped[v > 0] += 1
                    v = 127 if v > 127 else -127 if v < -127 else v
                    q.append(v)
                    h.append(p[n] < 0)
                    check ^= p[n] < 0
                    parity ^= v < 0
                    mag = min(abs(v), 31)
                    if mag < least:
                        least, second, where = mag, least, k
                    elif mag < second:
                        second = mag
                weight += check

                for k, n in enumerate(edge_bits):
                    size = max((second if k == where else least) - beta, 0)
                    value = -size if parity ^ (q[k] < 0) else size
                    old[k] = value
                    if n >= s_bits:
                        v = q[k] + value
                        p[n] = 127 if v > 127 else -127 if v < -127 else v
                    if (p[n] < 0) != h[k]:
                        flips += 1
        summaries.append((weight, flips))
        if weight == 0 and flips == 0:
            converged = True
            break
    x = [1 if v < 0 else 0 for v in p]
    return np.array(x, dtype=np.uint8), np.array(p), summaries, converged


results = []
run_seed = None


def case_rng(seed):
    """The case's own seed, mixed with the run seed when --seed is given."""
    return np.random.default_rng(seed if run_seed is None else [run_seed, seed])


def case(function):
    results.append(function)
    return function


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


def load(name):
    return Code.load(os.path.join(CODES_DIR, f"{name}.json"))


def shortened_copy(code, shorten):
    short = dataclasses.replace(code, name=f"{code.name}_s{shorten}", shorten=shorten)
    short.validate()
    return short


def noisy_llr(code, rng, codeword, sigma, scale):
    """BPSK through Gaussian noise, quantized to 5 bits."""
    y = 1.0 - 2.0 * codeword + sigma * rng.standard_normal(code.n)
    return np.clip(np.rint(scale * 2.0 * y / sigma ** 2), -15, 15).astype(np.int16)


def vectors(code, rng, count, long_limit):
    """Mixed LLR vectors with a limit and offsets each."""
    out = []
    for index in range(count):
        kind = index % 6
        cw = random_codeword(code, rng)
        if kind == 0:
            llr = noisy_llr(code, rng, cw, rng.uniform(0.35, 0.55), rng.uniform(0.5, 2.0))
        elif kind == 1:
            # wrong-sign saturated values on strong ones
            llr = np.where(cw == 1, -15, 15).astype(np.int16)
            wrong = rng.random(code.n) < rng.uniform(0.001, 0.01)
            llr[wrong] = -llr[wrong]
        elif kind == 2:
            # many zeros
            llr = noisy_llr(code, rng, cw, 0.35, 1.0)
            llr[rng.random(code.n) < rng.uniform(0.02, 0.15)] = 0
        elif kind == 3:
            llr = rng.integers(-15, 16, code.n).astype(np.int16)
        elif kind == 4:
            llr = noisy_llr(code, rng, cw, 0.35, 1.5)
            llr[rng.random(code.n) < 0.02] = 0
            wrong = rng.random(code.n) < 0.002
            llr[wrong] = np.where(cw[wrong] == 1, 15, -15)
        else:
            llr = rng.integers(-3, 4, code.n).astype(np.int16)
        if rng.random() < 0.3:
            # negative values at pinned positions must change nothing
            llr[:code.shorten] = -rng.integers(0, 16, code.shorten)
        elif rng.random() < 0.5:
            llr = llr[code.shorten:]
        if kind in (3, 5):
            limit = int(rng.choice([0, 1, 2, 3]))
        else:
            limit = int(rng.choice([2, 3, 6, long_limit], p=[0.15, 0.15, 0.2, 0.5]))
        offsets = None if rng.random() < 0.5 else rng.integers(0, 8, 16).tolist()
        out.append((llr, limit, offsets))
    return out


def compare(code, rng, count, long_limit=20):
    cases = vectors(code, rng, count, long_limit)
    fresh = [sdec.decode(code, llr, limit, offsets) for llr, limit, offsets in cases[:4]]
    groups = {}
    for index, (_, limit, offsets) in enumerate(cases):
        groups.setdefault((limit, tuple(offsets) if offsets else None), []).append(index)
    batch = [None] * count
    for (limit, offsets), members in groups.items():
        done = sdec.decode_batch(code, [cases[i][0] for i in members], limit,
                                 list(offsets) if offsets else None, chunk=5)
        for i, res in zip(members, done):
            batch[i] = res

    converged = 0
    for index, (llr, limit, offsets) in enumerate(cases):
        res = batch[index]
        offs = list(code.offsets if offsets is None else offsets)
        x, p, summaries, conv = scalar_decode(code, llr, limit, offs)
        tag = f"{code.name} vector {index}"
        expect(summaries == res.summaries, f"{tag}: summaries {summaries[:3]} against {res.summaries[:3]}")
        expect(np.array_equal(p, res.p), f"{tag}: posteriors")
        expect(np.array_equal(x, res.x), f"{tag}: decisions")
        expect(conv == res.converged, f"{tag}: convergence")
        expect(res.iterations == len(summaries) <= max(limit, 1), f"{tag}: iterations")
        expect(res.final_weight == summaries[-1][0], f"{tag}: final weight")
        expect(not res.x[:code.shorten].any(), f"{tag}: pinned decisions")
        full = sdec.channel_llr(code, llr)
        hard = (full < 0).astype(np.uint8)
        expect(res.corrected == int((res.x ^ hard)[code.shorten:].sum()), f"{tag}: corrected count")
        if res.converged:
            expect(res.final_weight == int(syndrome(code, res.x).sum()), f"{tag}: converged weight")
        converged += res.converged
    for res, index in zip(fresh, range(4)):
        expect(res.summaries == batch[index].summaries and np.array_equal(res.p, batch[index].p),
               f"{code.name}: decode and decode_batch agree on vector {index}")
    expect(0 < converged < count, f"{code.name}: {converged} of {count} converged, want a mix")
    print(f"  {code.name}: {count} vectors, {converged} converged")


@case
def scalar_z256():
    compare(load("z256"), case_rng(11), 180)


@case
def scalar_z256_shortened():
    compare(shortened_copy(load("z256"), 5 * 256), case_rng(12), 48)


@case
def scalar_limits():
    compare(load("limits"), case_rng(13), 32, long_limit=8)


@case
def scalar_shortened():
    compare(load("shortened"), case_rng(14), 40, long_limit=10)


@case
def posterior_saturation():
    # q leaves -127..127 only where a column weight reaches 5, so the weight-8 column of limits
    code = load("limits")
    rng = case_rng(15)
    clipped = [0, 0]
    for scale in (2.0, 4.0, 2.0, 4.0):
        llr = noisy_llr(code, rng, random_codeword(code, rng), 0.4, scale)
        x, p, summaries, _ = scalar_decode(code, llr, 6, [0] * 16, clipped)
        res = sdec.decode(code, llr, 6, [0] * 16)
        expect(summaries == res.summaries and np.array_equal(p, res.p), "saturated posteriors")
    expect(min(clipped) > 0, f"q clipped {clipped[0]} times below and {clipped[1]} above")


@case
def strong_codeword_converges_at_once():
    rng = case_rng(21)
    for name in ("default", "z256", "limits", "shortened"):
        code = load(name)
        for _ in range(3):
            cw = random_codeword(code, rng)
            llr = np.where(cw == 1, -15, 15)
            res = sdec.decode(code, llr[code.shorten:])
            expect(res.converged and res.iterations == 1, f"{name}: one iteration")
            expect(res.summaries == [(0, 0)] and res.final_weight == 0, f"{name}: C_1 = D_1 = 0")
            expect(np.array_equal(res.x, cw) and res.corrected == 0, f"{name}: decisions")


@case
def zero_llrs():
    for name in ("z256", "shortened"):
        code = load(name)
        res = sdec.decode(code, np.zeros(code.n, dtype=np.int16))
        expect(res.converged and res.iterations == 1 and not res.x.any(), f"{name}: all-zero input")
        expect(not res.p[code.shorten:].any() and (res.p[:code.shorten] == 127).all(), f"{name}: posteriors")


@case
def pinned_positions():
    code = load("shortened")
    rng = case_rng(22)
    llr = rng.integers(-15, 16, code.n)
    llr[:code.shorten] = -15
    res = sdec.decode(code, llr, limit=3)
    expect(not res.x[:code.shorten].any(), "pinned decisions are 0")
    expect((res.p[:code.shorten] == 127).all(), "pinned posteriors stay 127")


@case
def limit_zero_runs_one_iteration():
    code = load("z256")
    rng = case_rng(23)
    llr = rng.integers(-15, 16, code.n)
    res = sdec.decode(code, llr, limit=0)
    expect(res.iterations == 1 and not res.converged, "limit 0")


@case
def noisy_words_are_corrected():
    code = load("default")
    rng = case_rng(24)
    words = [random_codeword(code, rng) for _ in range(8)]
    llrs = [noisy_llr(code, rng, cw, 0.42, 1.0) for cw in words]
    done = sdec.decode_batch(code, llrs)
    for cw, llr, res in zip(words, llrs, done):
        expect(res.converged and np.array_equal(res.x, cw), "default code at a raw error rate near 1%")
        expect(res.corrected == int(((llr < 0) != cw).sum()), "corrected equals channel errors")


@case
def llr_range_refused():
    code = load("z256")
    for bad in (16, -16):
        llr = np.zeros(code.n, dtype=np.int16)
        llr[5] = bad
        try:
            sdec.decode(code, llr)
        except ValueError:
            continue
        raise AssertionError(f"LLR {bad} accepted")


@case
def mapper_rules():
    expect(mapper.sense_offsets(0, 3, 3) == [0, 3, -3], "three senses")
    expect(mapper.sense_offsets(10, 4, 7) == [10, 14, 6, 18, 2, 22, -2], "seven senses")
    expect(mapper.sense_offsets(125, 5, 3) == [125, -126, 120], "wrap above 127")
    expect(mapper.sense_offsets(-126, 2, 7)[6] == 124, "wrap below -128")

    rng = case_rng(31)
    for g in (3, 7):
        senses = [rng.integers(0, 2, 2048).astype(np.uint8) for _ in range(g)]
        index = mapper.regions(senses)
        for bit in range(0, 2048, 97):
            agree = sum(senses[2 * k - 1][bit] == senses[2 * k][bit] for k in range(1, (g - 1) // 2 + 1))
            expect(index[bit] == 4 * senses[0][bit] + agree, f"region of bit {bit}, {g} senses")
        counts = mapper.histogram(index)
        expect(len(counts) == 8 and sum(counts) == 2048, "histogram")
        expect(all(counts[e] == int((index == e).sum()) for e in range(8)), "histogram counts")
        if g == 3:
            expect(counts[2] == counts[3] == counts[6] == counts[7] == 0, "three senses use four regions")

    code = load("shortened")
    index = rng.integers(0, 8, code.n - code.shorten)
    table = [15, 9, 3, 1, -1, -3, -9, -15]
    llr = mapper.map_llr(code, index, table)
    expect(llr.size == code.n and (llr[:code.shorten] == 15).all(), "pinned positions get +15")
    expect(np.array_equal(llr[code.shorten:], np.array(table)[index]), "table lookup")

    words = mapper.table_words([0, 1, 2, 3, -1, -2, 15, -15])
    expect(words == [0x03020100, 0x110F1E1F], f"table words {words[0]:08x} {words[1]:08x}")
    try:
        mapper.table_words([0, 0, 0, 0, 0, 0, 0, -16])
    except ValueError:
        pass
    else:
        raise AssertionError("-16 accepted")

    for g, table in mapper.DEFAULT_TABLES.items():
        expect(len(table) == 8 and all(-15 <= v <= 15 for v in table), f"default table of {g} senses")
        expect(all(v > 0 for v in table[:4]) and all(v < 0 for v in table[4:]), "signs follow h")


def main():
    global run_seed
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int)
    run_seed = parser.parse_args().seed
    failed = 0
    for function in results:
        start = time.time()
        try:
            function()
            print(f"ok   {function.__name__} ({time.time() - start:.1f} s)")
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc(limit=3)
    print(f"{len(results) - failed} passed, {failed} failed")
    if failed:
        print("FAIL test-model-sdec")
        return 1
    print("PASS test-model-sdec")
    return 0


if __name__ == "__main__":
    sys.exit(main())
