#!/usr/bin/env python3
"""Self-tests of the reference model."""
import argparse
import glob
import os
import subprocess
import sys
import traceback
from pathlib import Path

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "plant"))

from grl_model import image, mapper, seqmodel, sizes, stats  # noqa: E402
from grl_model.checker import check  # noqa: E402
from grl_model.code import Code, syndrome, to_columns  # noqa: E402
from grl_model.crc import bits_to_bytes, bits_to_int, crc32c  # noqa: E402
from grl_model.encoder import crc_field, encode, payload_bits_count, random_codeword  # noqa: E402
from grl_model.hdec import WRITE_DELAY, decode, decode_batch  # noqa: E402

CODES_DIR = os.path.join(HERE, "..", "tests", "cases", "codes")
CODES = {os.path.basename(p)[:-5]: Code.load(p) for p in sorted(glob.glob(os.path.join(CODES_DIR, "*.json")))}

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


@case
def crc_vectors():
    expect(crc32c(b"123456789") == 0xE3069283, "check value of 123456789")
    expect(crc32c(b"") == 0, "empty string")
    expect(crc32c(bytes(32)) == 0x8A9136AA, "32 zero bytes")
    expect(crc32c(bytes([0xFF] * 32)) == 0x62A8AB43, "32 bytes of 0xff")
    expect(crc32c(bytes(range(32))) == 0x46DD794E, "incrementing bytes")
    try:
        import crc32c as reference
    except ImportError:
        print("  crc32c package not installed, compared with fixed vectors only")
        return
    rng = case_rng(3)
    for length in (1, 7, 64, 4096, 4100):
        data = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        expect(crc32c(data) == reference.crc32c(data), f"crc32c package at length {length}")


@case
def bit_order():
    bits = np.zeros(16, dtype=np.uint8)
    bits[0] = bits[9] = 1
    expect(bits_to_bytes(bits) == b"\x01\x02", "bit 0 of a byte first")
    expect(bits_to_int(bits) == 0x0201, "bit i of a value")


@case
def code_family():
    expect(set(CODES) >= {"default", "z256", "shortened", "limits"}, "test codes present")
    default = CODES["default"]
    expect((default.z, default.m, default.nb) == (512, 8, 72) and default.edges <= 220, "default geometry")
    expect(default.k == 32768 and default.n - default.k == 4096, "default sizes")
    expect(CODES["z256"].z == 256, "z256 code")
    shortened = CODES["shortened"]
    expect(shortened.z == 512 and (shortened.shorten // 256) % 2 == 1, "S an odd multiple of 256")
    limits = CODES["limits"]
    base = limits.base() >= 0
    expect(limits.nb == 80 and limits.edges == 256 and limits.m == 8, "limits geometry")
    expect(base.sum(axis=1).max() == 64 and base.sum(axis=0).max() == 8, "limits weights")
    for code in CODES.values():
        expect(code.edges_col == sorted(code.edges_col, key=lambda e: (e[1], e[0])), f"{code.name} column-major")
        for r in range(code.m):
            layer = [c for row, c, _ in code.edges_layer if row == r]
            nxt = {c for row, c, _ in code.edges_col if row == (r + 1) % code.m}
            prv = {c for row, c, _ in code.edges_col if row == (r - 1) % code.m}
            ranks = [0 if (c in nxt and c not in prv) else 2 if (c in prv and c not in nxt) else 1
                     for c in layer]
            expect(ranks == sorted(ranks), f"{code.name} layer {r} order")


@case
def committed_codes_match_generator():
    import gen_codes
    for builder in gen_codes.BUILDERS:
        code = builder()
        expect(code == CODES[code.name], f"{code.name} differs from gen_codes.py output")


@case
def json_round_trip():
    for code in CODES.values():
        path = os.path.join(BUILD, f"{code.name}_copy.json")
        code.save(path)
        expect(Code.load(path) == code, f"{code.name} save and load")


@case
def encoder_codewords():
    rng = case_rng(11)
    for code in CODES.values():
        for _ in range(4):
            payload = rng.integers(0, 2, payload_bits_count(code), dtype=np.uint8)
            cw = encode(code, payload)
            expect(cw.size == code.n, "codeword length")
            expect(not syndrome(code, cw).any(), f"{code.name} H c = 0")
            expect(not cw[:code.shorten].any(), "shortened bits zero")
            expect(np.array_equal(cw[code.shorten:code.k - 32], payload), "payload in place")
            crc = crc32c(bits_to_bytes(payload))
            expect(bits_to_int(cw[code.k - 32:code.k]) == crc == crc_field(code, cw), "CRC field")
            verdict = check(code, cw)
            expect(verdict.syn_zero and verdict.crc_ok and verdict.weight == 0, "checker passes")
            bad = cw.copy()
            bad[code.shorten] ^= 1
            verdict = check(code, bad)
            expect(not verdict.syn_zero and not verdict.crc_ok, "checker sees a flipped bit")


@case
def checker_crc_only():
    # a nonzero codeword of the code with a broken CRC: syndrome zero, CRC refused
    code = CODES["z256"]
    rng = case_rng(12)
    cw = random_codeword(code, rng)
    other = random_codeword(code, rng)
    mixed = cw ^ other
    verdict = check(code, mixed)
    expect(verdict.syn_zero, "sum of codewords is a codeword")
    expect(verdict.crc_ok == (crc_field(code, mixed) == bits_to_int(mixed[code.k - 32:code.k])), "CRC verdict")


def hdec_slow(code, y):
    """Lane-by-lane schedule without vector operations."""
    z = code.z
    edges = code.edges_col
    last = code.col_last()
    slots = [edges[i:i + 2] for i in range(0, len(edges), 2)]
    lasts = [last[i:i + 2] for i in range(0, len(edges), 2)]
    ycols = to_columns(code, y).astype(int).tolist()
    pinned = [[c * z + j < code.shorten for j in range(z)] for c in range(code.nb)]
    s = [[0] * z for _ in range(code.m)]
    for r, c, a in edges:
        for j in range(z):
            s[r][j] ^= ycols[c][(j + a) % z]
    x = [col[:] for col in ycols]
    weights = [sum(map(sum, s))]
    iterations = 0
    for iteration in range(1, code.hard_iter + 1):
        if weights[-1] == 0:
            break
        iterations = iteration
        band = sum(1 for b in code.bounds if weights[-1] >= b)
        column_weight = [sum(1 for _, col, _ in edges if col == c) for c in range(code.nb)]
        u = [0] * z
        flips = {}
        for t in range(len(slots) + WRITE_DELAY):
            if t < len(slots):
                for (r, c, a), is_last in zip(slots[t], lasts[t]):
                    for j in range(z):
                        u[j] += s[r][(j - a) % z]
                    if is_last:
                        threshold = code.thresholds[band][min(column_weight[c], 4) - 2]
                        f = [int(u[j] + code.chan_weight * (x[c][j] ^ ycols[c][j]) >= threshold
                                 and not pinned[c][j]) for j in range(z)]
                        x[c] = [x[c][j] ^ f[j] for j in range(z)]
                        flips[c] = f
                        u = [0] * z
            if t >= WRITE_DELAY:
                for r, c, a in slots[t - WRITE_DELAY]:
                    for j in range(z):
                        s[r][j] ^= flips[c][(j + a) % z]
        weights.append(sum(map(sum, s)))
    return np.array(x, dtype=np.uint8).reshape(-1), weights, iterations


@case
def hdec_matches_lane_model():
    rng = case_rng(13)
    for name, rate in (("z256", 3e-3), ("z256", 8e-3), ("shortened", 2e-3)):
        code = CODES[name]
        cw = random_codeword(code, rng)
        noise = (rng.random(code.n) < rate).astype(np.uint8)
        noise[:code.shorten] = 0
        y = cw ^ noise
        fast = decode(code, y)
        x, weights, iterations = hdec_slow(code, y)
        expect(fast.weights == weights, f"{name} weights {fast.weights} against {weights}")
        expect(fast.iterations == iterations, f"{name} iterations")
        expect(np.array_equal(fast.x, x), f"{name} decisions")


@case
def hdec_light_errors():
    rng = case_rng(14)
    for code in CODES.values():
        cws = [random_codeword(code, rng) for _ in range(8)]
        ys = []
        for cw in cws:
            y = cw.copy()
            positions = rng.choice(np.arange(code.shorten, code.n), 6, replace=False)
            y[positions] ^= 1
            ys.append(y)
        for cw, y, result in zip(cws, ys, decode_batch(code, ys)):
            expect(result.weights[0] == int(syndrome(code, y).sum()), f"{code.name} W_0 is the weight of H y")
            expect(1 <= result.iterations <= code.hard_iter, "iteration count")
            if not (result.converged and np.array_equal(result.x, cw)):
                # a few patterns sit on a trapping set, which the lane-by-lane reading must not correct either
                x, weights, _ = hdec_slow(code, y)
                expect(not np.array_equal(x, cw), f"{code.name} light errors corrected")
                expect(np.array_equal(x, result.x) and weights == result.weights,
                       f"{code.name} uncorrected pattern equal to the lane-by-lane reading")
                continue
            expect(result.corrected == 6, f"{code.name} corrected count")
        clean = decode(code, cws[0])
        expect(clean.converged and clean.iterations == 0 and clean.weights == [0], "zero syndrome")


@case
def hdec_pins_shortened():
    code = CODES["shortened"]
    rng = case_rng(15)
    cw = random_codeword(code, rng)
    y = cw ^ (rng.random(code.n) < 0.02).astype(np.uint8)
    y[:code.shorten] = 0
    result = decode(code, y)
    expect(not result.x[:code.shorten].any(), "positions below S never flip")
    expect(len(result.weights) == result.iterations + 1, "one weight per pass")


@case
def image_round_trip():
    codes = {0: CODES["default"], 3: CODES["z256"], 5: CODES["shortened"], 7: CODES["limits"]}
    words = image.bank_words(codes)
    expect(all(0 <= w < 1 << 32 for w in words.values()), "32-bit words")
    expect(all(words[8 * c + w] == 0 for c in (1, 2, 4, 6) for w in range(8)), "absent codes all zero")
    for index, code in codes.items():
        back = image.code_from_bank(words, index, code.name)
        back.comment = code.comment
        expect(back == code, f"{code.name} fields survive the image")
        last_col = [bool((words[0x1800 + 256 * index + e] >> 19) & 1) for e in range(code.edges)]
        expect(last_col == code.col_last(), "column last flags")
        expect(sum(last_col) == code.nb, "one last flag per column")
        last_row = [bool((words[0x1000 + 256 * index + e] >> 19) & 1) for e in range(code.edges)]
        expect(sum(last_row) == code.m and last_row[-1], "one last flag per row")
    word0 = words[0]
    expect(word0 & 3 == 3 and (word0 >> 4) & 0xF == 8 and (word0 >> 8) & 0x7F == 72, "default record word 0")
    expect(words[8 * 3] & 2 == 0, "Z = 256 clears z512")


@case
def reduced_codes():
    rng = case_rng(16)
    for code in CODES.values():
        expect(sizes.reduced(code, 256) is code, f"{code.name} unchanged at the product's sizes")
        for half in (32, 16):
            small = sizes.reduced(code, half)
            expect(small.z == (2 * half if code.z == 512 else half), f"{code.name} Z at {half}")
            expect((small.base() >= 0).tolist() == (code.base() >= 0).tolist(), "base matrix kept")
            expect(all(s == c % small.z for (_, _, s), (_, _, c) in zip(small.edges_col, code.edges_col)),
                   f"{code.name} shifts modulo Z")
            expect(small.shorten // half == code.shorten // 256, f"{code.name} shortened blocks")
            cw = random_codeword(small, rng)
            expect(not syndrome(small, cw).any() and check(small, cw).passed, f"{code.name} at {half} encodes")
            words = image.bank_words({2: small})
            back = image.code_from_bank(words, 2, small.name, half)
            back.comment = small.comment
            expect(back == small, f"{code.name} at {half} survives the image")
    z_max, z_half = sizes.lanes()
    expect(z_max == 2 * z_half, "package lane counts")


@case
def compiler_output():
    root = Path(__file__).resolve().parent
    out = subprocess.run([sys.executable, str(root / "compile_codes.py"),
                          f"2={root.parent / 'tests/cases/codes/default.json'}"],
                         capture_output=True, text=True, check=True).stdout
    words = {int(index, 16): int(word, 16) for index, word in (line.split() for line in out.splitlines())}
    expect(words == image.bank_words({2: CODES["default"]}), "compiler writes the bank image")
    back = image.code_from_bank(words, 2, "default")
    back.comment = CODES["default"].comment
    expect(back == CODES["default"], "compiled code reads back")


class ListPage:
    """Sense answers from a table of received words by offset, with a word for every other offset."""

    def __init__(self, code, words, other=None):
        self.code = code
        self.words = words
        self.other = other
        self.calls = []

    def __call__(self, offset):
        self.calls.append(offset)
        word = self.words.get(offset, self.other)
        return word[self.code.shorten:]


@case
def sequencer_rules():
    code = CODES["z256"]
    rng = case_rng(16)
    cw = random_codeword(code, rng)
    bad = cw ^ (rng.random(code.n) < 0.05).astype(np.uint8)
    light = cw.copy()
    light[[5, 900, 4000]] ^= 1
    offsets = [0, -3, 3, -6, 6, -9, 9, -12, 12]
    config = seqmodel.PageConfig(offsets=offsets, wide_threshold=100)

    # default read succeeds
    page = ListPage(code, {o: light for o in offsets})
    result = seqmodel.predict_read_job(code, {"retries": 8, "budget": 31, "page_type": 0, "flags": 0}, config, False,
                                       page)
    expect(result.status == seqmodel.ST_OK and result.step == 0 and result.senses == 1, "default read passes")
    expect(np.array_equal(result.payload, cw[code.shorten:code.k]) and result.corrected == 3, "payload and corrected")

    # retry 2 succeeds, best offset follows the lowest initial weight
    words = {o: bad for o in offsets}
    words[3] = light
    page = ListPage(code, words)
    result = seqmodel.predict_read_job(code, {"retries": 8, "budget": 31, "flags": 0}, config, False, page)
    expect(result.status == seqmodel.ST_OK and result.step == 2 and result.senses == 3, "retry 2 passes")
    expect(result.best_offset == 3 and page.calls == [0, -3, 3], "best offset and senses")

    # budget of 6: retries stop while 3 senses must stay for the soft read, centred on the first read
    page = ListPage(code, {o: bad for o in offsets}, bad)
    result = seqmodel.predict_read_job(code, {"retries": 8, "budget": 6, "flags": 0}, config, False, page)
    expect(result.senses == 6 and result.status == seqmodel.ST_UNCORRECTABLE and result.step == seqmodel.STEP_SOFT,
           "narrow budget rule")
    expect(page.calls == [0, -3, 3, 0, 1, -1], "soft group after two retries")
    expect(result.payload is not None, "a soft read writes its decisions")

    # enterprise and a weight above the wide threshold keep 7 senses
    page = ListPage(code, {o: bad for o in offsets}, bad)
    result = seqmodel.predict_read_job(code, {"retries": 8, "budget": 10, "flags": 0}, config, True, page)
    expect(result.senses == 10 and page.calls[3:] == [0, 1, -1, 2, -2, 3, -3], "wide budget rule")

    # stop after default, start at soft
    result = seqmodel.predict_read_job(code, {"retries": 8, "budget": 31, "flags": 1 << 28}, config, False,
                                       ListPage(code, {o: bad for o in offsets}, bad))
    expect(result.senses == 1 and result.step == 0 and result.status == seqmodel.ST_UNCORRECTABLE, "stop after default")
    result = seqmodel.predict_read_job(code, {"retries": 8, "budget": 31, "flags": 1 << 29}, config, False,
                                       ListPage(code, {}, light))
    expect(result.senses == 3 and result.step == seqmodel.STEP_SOFT and result.status == seqmodel.ST_OK,
           "start at soft")
    result = seqmodel.predict_read_job(code, {"retries": 8, "budget": 2, "flags": 1 << 29}, config, False,
                                       ListPage(code, {}, light))
    expect(result.senses == 0 and result.status == seqmodel.ST_UNCORRECTABLE, "start at soft without the budget")

    # a wrong codeword that only the CRC refuses
    wrong = cw ^ random_codeword(code, rng)
    words = {o: bad for o in offsets}
    words[0] = wrong
    result = seqmodel.predict_read_job(code, {"retries": 1, "budget": 31, "flags": 0}, config, False,
                                       ListPage(code, words, bad))
    expected_crc = crc_field(code, wrong) == bits_to_int(wrong[code.k - 32:code.k])
    if not expected_crc:
        expect(result.step == seqmodel.STEP_SOFT and result.senses == 5, "miscorrection moves on to the soft read")
    result = seqmodel.predict_read_job(code, {"retries": 0, "budget": 31, "flags": 0}, config, False,
                                       ListPage(code, {}, wrong))
    if not expected_crc:
        expect(result.status == seqmodel.ST_CHECK_MISMATCH and result.final_weight == 0 and result.senses == 4,
               "check mismatch after the soft read")


@case
def timeout_rules():
    code = CODES["z256"]
    rng = case_rng(17)
    cw = random_codeword(code, rng)
    bad = cw ^ (rng.random(code.n) < 0.05).astype(np.uint8)
    config = seqmodel.PageConfig(offsets=[0, -3, 3, -6, 6, -9, 9, -12, 12], wide_threshold=100)
    result = seqmodel.predict_read_job(code, {"retries": 1, "budget": 31, "flags": 0}, config, False,
                                       ListPage(code, {}, bad))
    expect(seqmodel.sense_steps(result) == [0, 1, 9, 9, 9], "two hard steps, then a group of 3")
    got = seqmodel.caught_at(result, 1)
    expect((got.status, got.step, got.senses_min, got.senses_max) == (seqmodel.ST_NAND_ERROR, 1, 2, 2),
           "a hard sense caught counts up to itself")
    got = seqmodel.caught_at(result, 3, aborted=True)
    expect((got.status, got.step, got.senses_min, got.senses_max) == (seqmodel.ST_ABORTED, 9, 4, 5),
           "a group caught counts up to its end at most")
    got = seqmodel.refused_at(result, 2)
    expect((got.step, got.senses_min, got.senses_max) == (1, 2, 2), "a group refused before its first sense")
    got = seqmodel.refused_at(result, 0)
    expect((got.step, got.senses_min) == (seqmodel.STEP_NONE, 0), "a job refused before its first sense")
    try:
        seqmodel.refused_at(result, 3)
        expect(False, "a refusal inside a group")
    except ValueError:
        pass
    outcomes = seqmodel.timeout_range(result, 2, 3)
    expect(sorted((o.senses_min, o.senses_max) for o in outcomes) == [(2, 2), (3, 5), (4, 5)],
           "every outcome between two senses")


@case
def plant_calibration():
    from plant import make_page
    code = CODES["default"]
    rng = case_rng(17)
    cw = random_codeword(code, rng)
    fresh = make_page(code, cw, 0, 0.01, 0.0, 5)
    stored = cw[code.shorten:]
    rate = float((fresh.sense(0) != stored).mean())
    expect(0.008 < rate < 0.012, f"fresh page at offset 0 gives {rate:.4f}")
    expect(np.array_equal(fresh.sense(0), fresh.sense(0)), "senses repeat")
    aged = make_page(code, cw, 0, 0.01, 1.0, 5)
    expect(aged.best_offset() < 0, "retention moves the best offset down")
    rates = {o: float((aged.sense(o) != stored).mean()) for o in (0, aged.best_offset())}
    expect(rates[aged.best_offset()] < rates[0], "best offset beats the default")


@case
def sequencer_on_plant():
    from plant import make_page
    code = CODES["z256"]
    rng = case_rng(18)
    offsets = [0, -2, -4, -6, -8, 2, 4, -10, -12]
    config = seqmodel.PageConfig(offsets=offsets, wide_threshold=60)
    outcomes = set()
    for index in range(12):
        cw = random_codeword(code, rng)
        page = make_page(code, cw, index % 4, 3e-4, 1.0, 100 + index)
        result = seqmodel.predict_read_job(code, {"retries": 8, "budget": 12, "flags": 0}, config, True, page.sense)
        outcomes.add(result.status)

        # a soft read ran last when the step is 9, its group the last 3 or 7 senses around the best hard read
        hard = result.senses
        if result.step == 9:
            for group in (3, 7):
                head = result.senses - group
                if head < 1 or result.offsets_sensed[:head] != offsets[:head]:
                    continue
                weights = [int(syndrome(code, page.sense(o)).sum()) for o in offsets[:head]]
                center = offsets[int(np.argmin(weights))]
                pairs = [center + sign * k * config.soft_step for k in range(1, group // 2 + 1) for sign in (1, -1)]
                if result.offsets_sensed[head:] == [(o + 128) % 256 - 128 for o in [center] + pairs]:
                    hard = head
            expect(hard < result.senses, "soft senses around the best offset")

        expect(result.offsets_sensed[:hard] == offsets[:hard], "senses follow the retry table")
        first_weights = [int(syndrome(code, page.sense(o)).sum()) for o in result.offsets_sensed[:hard]]
        expect(result.initial_weight == first_weights[0], "initial weight of the default read")
        expect(result.best_offset == result.offsets_sensed[int(np.argmin(first_weights))],
               "best offset, ties to the earlier")
        need = 7 if min(first_weights) > config.wide_threshold else 3
        if hard < result.senses:
            expect(result.senses - hard == (7 if need == 7 and 12 - hard >= 7 else 3), "soft group size")
            expect(result.payload is not None, "a soft read writes its decisions")
        if result.status == seqmodel.ST_OK:
            expect(np.array_equal(result.payload, cw[code.shorten:code.k]), "payload of a passing job")
            expect(result.step == (9 if hard < result.senses else result.senses - 1), "step of a passing job")
        elif hard == result.senses:
            expect(result.payload is None, "no payload")
        if result.status != seqmodel.ST_OK or hard < result.senses:
            expect(hard == 9 or 12 - hard - 1 < need, "retries end by count or budget")
    expect(seqmodel.ST_OK in outcomes, "some aged pages recovered")


@case
def widest_offsets():
    expect(mapper.sense_offsets(30, 20, 15) ==
           [30, 50, 10, 70, -10, 90, -30, 110, -50, 127, -70, 127, -90, 127, -110], "o = +30, t = 20 saturates")
    expect(mapper.sense_offsets(-120, 3, 15) ==
           [-120, -117, -123, -114, -126, -111, -128, -108, -128, -105, -128, -102, -128, -99, -128],
           "o = -120, t = 3 saturates below")
    expect(mapper.sense_offsets(0, 255, 15) == [0] + [127, -128] * 7, "largest step")
    expect(mapper.sense_offsets(-5, 0, 15) == [-5] * 15, "zero step")
    expect(mapper.sense_offsets(125, 5, 3) == [125, -126, 120], "3 senses still wrap")
    expect(mapper.sense_offsets(-126, 2, 7)[6] == 124, "7 senses still wrap")
    for bad in (-1, 256):
        try:
            mapper.sense_offsets(0, bad, 15)
            expect(False, f"15-sense step {bad} accepted")
        except ValueError:
            pass


@case
def widest_regions():
    # one bit per column: h, then the pairs of k = 1 to 7 as (o + k t, o - k t)
    patterns = [
        (1, [(1, 1), (0, 1), (0, 0), (1, 0), (1, 1), (0, 0), (0, 1)], 12),
        (0, [(0, 0)] * 7, 7),
        (1, [(1, 0)] * 7, 8),
        (0, [(1, 0)] * 7, 0),
        (1, [(1, 1)] * 7, 15),
        (0, [(0, 0), (0, 0), (1, 0), (1, 0), (1, 0), (1, 0), (1, 0)], 2),
    ]
    senses = np.zeros((15, len(patterns)), dtype=np.uint8)
    for bit, (center, pairs, _) in enumerate(patterns):
        senses[0, bit] = center
        for k, (plus, minus) in enumerate(pairs, 1):
            senses[2 * k - 1, bit] = plus
            senses[2 * k, bit] = minus
    index = mapper.regions(list(senses))
    expect([int(v) for v in index] == [e for _, _, e in patterns], f"e = 8h + a, got {list(index)}")
    counts = mapper.histogram(index, mapper.region_count(15))
    expect(len(counts) == 16 and counts[12] == 1 and counts[7] == 1 and sum(counts) == len(patterns),
           "16-bin histogram")
    try:
        mapper.histogram(index)
        expect(False, "an index of 8 or more in 8 bins")
    except ValueError:
        pass

    rng = case_rng(41)
    senses = [rng.integers(0, 2, 4096).astype(np.uint8) for _ in range(15)]
    index = mapper.regions(senses)
    for bit in range(0, 4096, 53):
        agree = sum(senses[2 * k - 1][bit] == senses[2 * k][bit] for k in range(1, 8))
        expect(index[bit] == 8 * senses[0][bit] + agree, f"region of bit {bit}")
    expect(mapper.regions(senses[:7]).max() < 8 and mapper.regions(senses[:3]).max() < 6,
           "3 and 7 senses keep e = 4h + a")


@case
def widest_tables():
    table = [0, 1, 2, 3, -1, -2, 15, -15, 4, 5, 6, 7, -4, -5, -6, -7]
    words = mapper.table_words(table)
    expect(words == [0x03020100, 0x110F1E1F, 0x07060504, 0x191A1B1C], f"words {[hex(w) for w in words]}")
    expect(mapper.table_from_words(words) == table, "words back to entries")
    expect(mapper.table_words(table[:8]) == words[:2], "8 entries keep two words")
    try:
        mapper.table_words(table[:15] + [-16])
        expect(False, "-16 accepted in a 16-entry table")
    except ValueError:
        pass

    code = CODES["shortened"]
    rng = case_rng(42)
    index = rng.integers(0, 16, code.n - code.shorten)
    llr = mapper.map_llr(code, index, table)
    expect((llr[:code.shorten] == 15).all() and np.array_equal(llr[code.shorten:], np.array(table)[index]),
           "16-entry lookup")
    try:
        mapper.map_llr(code, index, table[:8])
        expect(False, "an index of 8 or more in an 8-entry table")
    except ValueError:
        pass

    expect(mapper.DEFAULT_TABLES == {3: [2, 12, 12, 12, -2, -12, -12, -12], 7: [2, 6, 10, 15, -2, -6, -10, -15]},
           "3- and 7-sense tables of release 1.0")
    from plant import HALF_GAP
    expect([HALF_GAP[p] for p in range(4)] == list(mapper.PLANT_HALF_GAPS), "generator and plant share the gaps")
    for page_type in range(4):
        step = mapper.widest_step(page_type)
        gap = mapper.PLANT_HALF_GAPS[page_type]
        best = mapper.mutual_information(15, step, half_gap=gap)
        expect(all(mapper.mutual_information(15, other, half_gap=gap) <= best for other in (step - 1, step + 1)
                   if other > 0), f"step {step} of page type {page_type} is a maximum")
        table = mapper.widest_table(page_type)
        expect(len(table) == 16 and table == mapper.DEFAULT_WIDEST_TABLES[page_type], "default table")
        expect(all(0 < a <= b for a, b in zip(table[:7], table[1:8])), f"h = 0 entries rise: {table}")
        expect(table[8:] == [-v for v in table[:8]], "h = 1 mirrors h = 0")
    natural = mapper.region_llrs(15, 3)
    expect(all(v is not None for v in natural), "every 15-sense region occurs at step 3")
    natural = mapper.region_llrs(15, 40)
    expect(natural[3] is not None and natural[4] is None and natural[6] is None and natural[7] is not None,
           "regions between saturated offsets cannot occur")


@case
def widest_sequencer():
    code = CODES["z256"]
    rng = case_rng(43)
    cw = random_codeword(code, rng)
    bad = cw ^ (rng.random(code.n) < 0.05).astype(np.uint8)
    light = cw.copy()
    light[[7, 700, 3000]] ^= 1
    weight = int(syndrome(code, bad).sum())
    offsets = [120, -3, 3, -6, 6, -9, 9, -12, 12]

    def run(budget, wide, widest, enterprise=True, retries=0, flags=0, word=bad, step=5):
        config = seqmodel.PageConfig(offsets=offsets, wide_threshold=wide, soft_step=2,
                                     widest_threshold=widest, widest_step=step)
        page = ListPage(code, {}, word)
        result = seqmodel.predict_read_job(code, {"retries": retries, "budget": budget, "flags": flags,
                                                  "soft_center": -120}, config, enterprise, page)
        return result, page

    # width after the hard steps, each rule alone
    above, level = weight - 1, weight
    for budget, wide, widest, enterprise, senses in (
            (16, above, above, True, 15), (15, above, above, True, 7), (14, above, above, True, 7),
            (16, above, level, True, 7), (16, level, above, True, 15), (15, level, above, True, 3),
            (14, level, level, True, 3), (16, above, above, False, 3)):
        result, page = run(budget, wide, widest, enterprise)
        expect(result.soft is not None and result.soft.senses == senses,
               f"budget {budget}, wide {wide}, widest {widest}, W {weight}: {senses} senses")
    result, page = run(16, above, above)
    expect(page.calls == [120] + mapper.sense_offsets(120, 5, 15), "15-sense group saturates at 127")
    expect(page.calls[1:6] == [120, 125, 115, 127, 110], "the group's first offsets")
    expect(len(result.soft.histogram) == 16 and sum(result.soft.histogram) == code.n - code.shorten,
           "16 region counts")
    expect(result.status in (seqmodel.ST_UNCORRECTABLE, seqmodel.ST_CHECK_MISMATCH), "the bad word stays bad")

    # retry need
    for budget, hard in ((16, 1), (17, 2), (20, 5), (14, 7)):
        result, page = run(budget, above, above, retries=8)
        expect(result.senses == budget and result.senses - result.soft.senses == hard,
               f"budget {budget}: {hard} hard reads, got {result.senses - result.soft.senses}")
    result, _ = run(20, above, seqmodel.WIDEST_THRESHOLD_RESET, retries=8)
    expect(result.senses - result.soft.senses == 9 and result.soft.senses == 7,
           "the reset threshold keeps release 1.0")

    # start at soft: no threshold, bit 31 asks for 15 whatever bit 30 holds
    start, wide_bit, widest_bit = 1 << 29, 1 << 30, 1 << 31
    for budget, flags, enterprise, senses in (
            (15, start | widest_bit, True, 15), (31, start | widest_bit | wide_bit, True, 15),
            (14, start | widest_bit, True, 7), (10, start | wide_bit, True, 7), (6, start | widest_bit, True, 3),
            (31, start | widest_bit, False, 3), (2, start | widest_bit, True, 0)):
        result, page = run(budget, seqmodel.WIDEST_THRESHOLD_RESET, seqmodel.WIDEST_THRESHOLD_RESET,
                           enterprise, flags=flags, word=light)
        expect(result.senses == senses and len(page.calls) == senses, f"start at soft, budget {budget}: {senses}")
        if senses == 0:
            expect(result.status == seqmodel.ST_UNCORRECTABLE and result.best_offset == -120, "no sense")
        else:
            expect(result.status == seqmodel.ST_OK and result.best_offset == -120, "start at soft passes")
    result, page = run(15, 0, 0, flags=start | widest_bit, word=light)
    expect(page.calls == mapper.sense_offsets(-120, 5, 15) and page.calls[6] == -128, "saturates at -128")
    expect(np.array_equal(result.payload, cw[code.shorten:code.k]), "15-sense payload")

    # the job's own table
    table = [3, 5, 7, 9, 11, 13, 15, 15, -3, -5, -7, -9, -11, -13, -15, -15]
    config = seqmodel.PageConfig(offsets=offsets, widest_step=4, llr_widest=table)
    soft = seqmodel.soft_read(code, 0, 15, config, ListPage(code, {}, light))
    index = mapper.regions([light[code.shorten:]] * 15)
    expect(np.array_equal(soft.llr[code.shorten:], np.array(table)[index]), "LLR_WIDEST lookup")
    expect(soft.histogram[7] + soft.histogram[15] == code.n - code.shorten, "equal senses give a = 7")


@case
def widest_statistics():
    def group(model, stream, page, center, step, senses, regions, error=False):
        offsets = mapper.sense_offsets(center, step, senses)
        for position, offset in enumerate(offsets):
            model.sense_request(stream, True, page, offset, position, senses)
        for position in range(senses):
            last = position == senses - 1
            model.sense_done(stream, last, error and last, regions if last else [0] * 16)

    def snap_read(model, addr):
        model.control(True, False)
        return model.read(addr)

    counts = [100 + e for e in range(16)]
    enterprise = stats.Stats(2)
    group(enterprise, 1, 2, 10, 3, 15, counts)
    base, widest = 0x600 + 0x80 + 0x40, 0x700 + 0x40 + 0x20
    expect([snap_read(enterprise, base + 4 * w)[0] for w in range(4)] ==
           [100 | 101 << 16, 102 | 103 << 16, 108 | 109 << 16, 110 | 111 << 16], "STATS_REGION of 15 senses")
    expect([snap_read(enterprise, widest + 4 * w)[0] for w in range(4)] ==
           [104 | 105 << 16, 106 | 107 << 16, 112 | 113 << 16, 114 | 115 << 16], "STATS_REGION_WIDEST")
    expect(snap_read(enterprise, base + 16) == (13 | 1 << 8 | 15 << 12, False), "offset, recorded, 15 senses")

    # index 8 against 0, not 4, and the step as sensed after saturation
    counts = [50] + [0] * 3 + [900] + [0] * 3 + [40] + [0] * 7
    group(enterprise, 0, 1, 120, 20, 15, counts)
    expect(snap_read(enterprise, 0x600 + 0x20 + 16)[0] == ((113 & 0xFF) | 1 << 8 | 15 << 12),
           "suggestion 120 - 7 from indices 8 and 0")

    # a 7-sense record replaces it
    group(enterprise, 1, 2, 10, 3, 7, [7] * 8 + [0] * 8)
    expect(all(snap_read(enterprise, widest + 4 * w) == (0, False) for w in range(4)), "widest words zero")
    expect(snap_read(enterprise, base + 16)[0] >> 12 == 7, "7 senses recorded")
    expect(snap_read(enterprise, 0x780)[1] and snap_read(enterprise, 0x6F4)[1], "beyond two streams refused")

    client = stats.Stats(1)
    group(client, 0, 0, 4, 2, 3, [1] * 8)
    expect(snap_read(client, 0x600 + 16)[0] == (4 | 1 << 8), "client word 4 without a sense count")
    expect(all(snap_read(client, addr)[1] for addr in (0x700, 0x704, 0x73C)), "client refuses the widest words")
    expect(client.write(0x700, 1), "widest words are read-only")


@case
def widest_plant():
    from plant import make_page
    code = CODES["z256"]
    cw = random_codeword(code, case_rng(44))
    page = make_page(code, cw, 2, 0.01, 0.5, 9)
    reads = page.sense_group(mapper.sense_offsets(-120, 3, 15))
    expect(len(reads) == 15 and np.array_equal(reads[6], reads[8]), "saturated senses repeat")
    expect(reads[6].sum() <= reads[0].sum() <= reads[1].sum() < reads[0].size // 2, "ones grow with the offset")
    for offset in (-129, 128):
        try:
            page.sense(offset)
            expect(False, f"offset {offset} accepted")
        except ValueError:
            pass
    try:
        page.sense_group([0] * 16)
        expect(False, "a group of 16")
    except ValueError:
        pass


def main():
    global BUILD, run_seed
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int)
    run_seed = parser.parse_args().seed
    BUILD = os.path.join(HERE, "..", "..", "build", "model", "self_test")
    os.makedirs(BUILD, exist_ok=True)
    failed = 0
    for function in results:
        try:
            function()
            print(f"ok   {function.__name__}")
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc(limit=3)
    print(f"{len(results) - failed} passed, {failed} failed")
    if failed:
        print("FAIL test-model")
        return 1
    print("PASS test-model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
