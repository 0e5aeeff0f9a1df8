#!/usr/bin/env python3
"""Top-level encode scenarios, and the H c = 0 check of the codewords they dump."""

import argparse
import json
import subprocess
import sys
from pathlib import Path

import numpy as np

from gen_top import (ABORTED, ALL_FIELDS, BUF_BASE, BUF_STRIDE, CODES,
                     HOST_READ_ERROR, HOST_WRITE_ERROR, OK, REG_CT_COUNT, REG_CT_CTRL, REG_CTRL,
                     REG_STATUS, STEP_NONE, bits_to_beats, load_code, standard_codes, variant)
from grl_model import encoder

OP_ENCODE = 0x02
CRC_BITS = 32
SETS = 2
PAGE_BYTES = 4096

HC_CHECK = Path(__file__).resolve().parents[1] / "model" / "hc_check.py"


def family():
    """Every code of the family, indexed in name order."""
    names = sorted(path.stem for path in CODES.glob("*.json"))
    assert 0 < len(names) <= 8, names
    return {index: load_code(name) for index, name in enumerate(names)}


def info_beats(code):
    return (code.k - code.shorten) // 256


def buffer_beats(code):
    return (code.n - code.shorten) // 256


def encode_job(sc, code_name, bank=None, code_index=0, tag=None, payload=None, buf=None,
               **ignored):
    """An encode job on a buffer that holds the payload, junk in the crc field and junk in the
    parity; the buffer must end as the model's codeword bits S to N - 1. Descriptor fields that
    an encode ignores are random unless given."""
    bank = sc.active if bank is None else bank
    code = sc.banks[bank][code_index]
    assert code.name == code_name, (code.name, code_name)
    if payload is None:
        payload = sc.rng.integers(0, 2, encoder.payload_bits_count(code), dtype=np.uint8)
    word = encoder.encode(code, payload)
    final = word[code.shorten:]
    init = final.copy()
    start = code.k - code.shorten - CRC_BITS
    init[start:] = sc.rng.integers(0, 2, init.size - start, dtype=np.uint8)
    beats = buffer_beats(code)

    fields = dict(opcode=OP_ENCODE, code=code_index, beats=beats)
    # fields an encode job ignores, none of them checked at admission
    rng = sc.rng
    fields.update(stream=int(rng.integers(0, 2)), page_type=int(rng.integers(0, 4)),
                  wl_group=int(rng.integers(0, 4)), stop_default=int(rng.integers(0, 2)),
                  start_soft=int(rng.integers(0, 2)), soft_wide=int(rng.integers(0, 2)),
                  page_addr=int(rng.integers(0, 1 << 32)), retries=int(rng.integers(0, 16)),
                  budget=int(rng.integers(0, 32)), soft_center=int(rng.integers(-128, 128)))
    fields.update(ignored)
    if tag is not None:
        fields["tag"] = tag
    idx = sc.next_job
    if buf is None:
        buf = BUF_BASE + idx * BUF_STRIDE + 32 * int(sc.rng.integers(0, 256 - beats))
    fields["buf"] = buf
    idx = sc.new_job(**fields)
    sc.expect(idx, OK, step=STEP_NONE)

    job = sc.jobs[idx]
    job["pay_start"] = len(sc.payload_beats)
    sc.payload_beats += bits_to_beats(final) + bits_to_beats(init)
    encodes(sc)[idx] = dict(code=code, word=word, info_beats=info_beats(code),
                            init_start=job["pay_start"] + beats)
    return idx


def encodes(sc):
    if not hasattr(sc, "encodes"):
        sc.encodes = {}
    return sc.encodes


def encode_outcome(sc, idx, status, fields=ALL_FIELDS, *others):
    """An encode job that ends otherwise than OK, or may end in one of several ways."""
    job = sc.jobs[idx]
    job["cpl"][0] = (job["cpl"][0] & ~0x00FF_0000) | (status << 16)
    job["status"] = status
    job["mask"] = 1 << status
    job["fields"] = fields
    if others:
        sc.allow(idx, *others)


def write_encodes(sc):
    """enc.txt for the testbench, enc_check.json for the H c check."""
    jobs = encodes(sc)
    with open(sc.out / "enc.txt", "w") as handle:
        for idx, job in sorted(jobs.items()):
            handle.write(f"{idx} {job['info_beats']} {job['init_start']}\n")
    codes = {}
    of_job = {}
    for idx, job in sorted(jobs.items()):
        code = job["code"]
        data = dict(name=code.name, z=code.z, m=code.m, nb=code.nb, k=code.k,
                    shorten=code.shorten, edges_col=[list(e) for e in code.edges_col])
        key = json.dumps(data, sort_keys=True)
        name = next((n for n, d in codes.items() if json.dumps(d, sort_keys=True) == key),
                    f"code{len(codes)}")
        codes[name] = data
        of_job[str(idx)] = name
    required = [idx for idx in sorted(jobs) if sc.jobs[idx]["mask"] == 1 << OK]
    with open(sc.out / "enc_check.json", "w") as handle:
        json.dump(dict(codes=codes, jobs=of_job, required=required), handle)


def read_of_word(sc, code_name, word, plan, code_index, stream=0):
    """A read job of pages sensed from a known codeword. Each page image holds only its error
    pattern, and the testbench xors an encoded buffer into it before the sense."""
    start = len(sc.page_beats)
    idx = sc.read_job(code_name, plan, code_index=code_index, stream=stream, word=word)
    code = sc.banks[sc.active][code_index]
    beats = buffer_beats(code)
    clean = bits_to_beats(word[code.shorten:])
    starts = list(range(start, len(sc.page_beats), beats))
    for first in starts:
        for b in range(beats):
            sc.page_beats[first + b] ^= clean[b]
    return idx, starts


# scenarios
def sc_enc_codes(sc):
    """Encode of every code of the family, with backpressure and random gaps on every channel."""
    codes = family()
    sc.setup(codes)
    sc.cmd("cfg_axi", 70, 12, 10)
    for repeat in range(3):
        for index, code in codes.items():
            payload = None
            if repeat == 1 and index == 0:
                payload = np.zeros(encoder.payload_bits_count(code), dtype=np.uint8)
            if repeat == 2 and index == 0:
                payload = np.ones(encoder.payload_bits_count(code), dtype=np.uint8)
            encode_job(sc, code.name, code_index=index, payload=payload)
    sc.submit(0, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)
    sc.cmd("enc_sets", SETS)
    sc.cmd("enc_order")


def sc_enc_cycles(sc):
    """Back-to-back default-code encodes with no backpressure, measured against the read rate."""
    sc.setup(standard_codes())
    count = 12
    for _ in range(count):
        encode_job(sc, "default", code_index=2)
    sc.submit(0, count - 1)
    sc.wait_all()
    sc.cmd("enc_measure", 2, count - 1, info_beats(load_code("default")))
    sc.cmd("enc_sets", SETS)
    sc.cmd("enc_order")


def sc_enc_stall(sc):
    """A write stall across three encodes: the third reads its payload only once a set is free."""
    sc.setup(standard_codes())
    beats = info_beats(load_code("default"))
    sc.cmd("hold_writes", 1)
    first, second, third = (encode_job(sc, "default", code_index=2) for _ in range(3))
    sc.submit(first, third)
    sc.wait_job(second, "r", beats)
    sc.cmd("wait_cycles", 500)
    sc.cmd("enc_expect_ars", third, 0)
    sc.apbr(REG_STATUS, 3 << 8, 0x7F00)
    sc.apbr(REG_CT_COUNT, 3 << 16)
    sc.cmd("hold_writes", 0)
    sc.wait_all()
    sc.cmd("enc_sets", SETS)
    # the same stall with a read job behind it
    sc.cmd("hold_writes", 1)
    more = [encode_job(sc, "z256", code_index=0) for _ in range(4)]
    more.append(sc.read_job("z256", [("ok",)], stream=0))
    sc.submit(more[0], more[-1])
    sc.cmd("wait_cycles", 700)
    sc.cmd("hold_writes", 0)
    sc.wait_all()
    sc.cmd("enc_sets", SETS)
    sc.cmd("enc_order")


def sc_enc_abort(sc):
    """Abort of an encode at every stage, each tag reused at once."""
    sc.setup(standard_codes())
    beats = info_beats(load_code("default"))

    def reuse(tag):
        j = encode_job(sc, "default", code_index=2, tag=tag)
        sc.submit(j)
        sc.wait_job(j, "done", 1)

    sc.note("abort while waiting for an accumulator set")
    sc.cmd("hold_writes", 1)
    first, second, waiting = (encode_job(sc, "default", code_index=2, tag=t) for t in (45, 46, 47))
    encode_outcome(sc, waiting, ABORTED)
    sc.submit(first, waiting)
    sc.wait_job(second, "r", beats)
    sc.cmd("wait_cycles", 200)
    sc.cmd("enc_expect_ars", waiting, 0)
    sc.cmd("abort", 47)
    sc.cmd("wait_cycles", 100)
    sc.cmd("hold_writes", 0)
    sc.wait_job(waiting, "done", 1)
    sc.cmd("enc_expect_ars", waiting, 0)
    sc.wait_all()
    reuse(47)

    sc.note("abort with payload reads outstanding")
    sc.cmd("hold_reads", 1)
    j = encode_job(sc, "default", code_index=2, tag=50)
    encode_outcome(sc, j, ABORTED)
    sc.submit(j)
    sc.wait_job(j, "ar", 1)
    sc.cmd("wait_cycles", 20)
    sc.cmd("abort", 50)
    sc.cmd("wait_cycles", 300)
    sc.cmd("hold_reads", 0)
    sc.wait_job(j, "done", 1)
    reuse(50)

    sc.note("abort while accumulating")
    sc.cmd("cfg_axi", 100, 0, 70)
    j = encode_job(sc, "default", code_index=2, tag=51)
    encode_outcome(sc, j, ABORTED)
    sc.submit(j)
    sc.wait_job(j, "r", beats // 3)
    sc.cmd("abort", 51)
    sc.wait_job(j, "done", 1)
    sc.cmd("cfg_axi", 100, 0, 0)
    reuse(51)

    # the first job's write holds the port, so the second job's parity waits behind it
    sc.note("abort with the parity waiting for the write path")
    sc.cmd("hold_writes", 1)
    ahead = encode_job(sc, "z256", code_index=0, tag=55)
    j = encode_job(sc, "default", code_index=2, tag=52)
    encode_outcome(sc, j, ABORTED)
    sc.submit(ahead, j)
    sc.wait_job(j, "r", beats)
    sc.cmd("wait_cycles", 300)
    sc.cmd("abort", 52)
    sc.cmd("wait_cycles", 50)
    sc.cmd("hold_writes", 0)
    sc.wait_job(j, "done", 1)
    sc.wait_all()
    reuse(52)

    # taken before the last write response, the abort always wins
    sc.note("abort while the crc and parity are written")
    sc.cmd("cfg_axi", 40, 0, 0)
    for count in (1, 6):
        j = encode_job(sc, "default", code_index=2, tag=53)
        encode_outcome(sc, j, ABORTED)
        sc.cmd("ignored_mark")
        sc.submit(j)
        sc.wait_job(j, "w", count)
        sc.cmd("abort", 53)
        sc.wait_job(j, "done", 1)
        sc.cmd("expect_ignored", j)
        reuse(53)

    # at the last beat the completion may already be queued, and the abort is then counted
    sc.note("abort at the last write")
    code = load_code("default")
    j = encode_job(sc, "default", code_index=2, tag=53)
    encode_outcome(sc, j, ABORTED, ALL_FIELDS, OK)
    sc.cmd("ignored_mark")
    sc.submit(j)
    sc.wait_job(j, "w", buffer_beats(code) - info_beats(code) + 1)
    sc.cmd("abort", 53)
    sc.wait_job(j, "done", 1)
    sc.cmd("expect_ignored", j)
    reuse(53)
    sc.cmd("cfg_axi", 100, 0, 0)

    sc.note("abort after the completion")
    j = encode_job(sc, "z256", code_index=0, tag=54)
    sc.submit(j)
    sc.wait_job(j, "done", 1)
    sc.cmd("ignored_mark")
    sc.cmd("abort", 54)
    sc.cmd("expect_ignored", j)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_enc_errors(sc):
    """Slave and decode errors on an encode's payload reads and on its crc and parity writes."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 70, 10, 10)
    names = ["default", "z256", "shortened"]
    jobs = [encode_job(sc, names[i % 3], code_index=[2, 0, 1][i % 3]) for i in range(9)]
    # job, beat of its buffer, response, write
    faults = []
    for j, where, resp, write in ((jobs[1], "first", 2, 0), (jobs[2], "crc", 3, 0),
                                  (jobs[4], "parity", 2, 1), (jobs[6], "crc", 3, 1),
                                  (jobs[8], "last", 2, 1)):
        beat = dict(first=0, crc=encodes(sc)[j]["info_beats"] - 1,
                    parity=encodes(sc)[j]["info_beats"] + 1, last=sc.jobs[j]["beats"] - 1)[where]
        low = sc.jobs[j]["buf"] + 32 * beat
        sc.cmd("axi_err", low, low + 32, resp, write)
        encode_outcome(sc, j, HOST_WRITE_ERROR if write else HOST_READ_ERROR)
        faults.append(j)
    sc.submit(jobs[0], jobs[-1])
    sc.wait_all()
    sc.cmd("axi_err_clear")
    reused = [encode_job(sc, names[i % 3], code_index=[2, 0, 1][i % 3], tag=sc.jobs[j]["tag"])
              for i, j in enumerate(faults)]
    reused.append(sc.read_job("z256", [("ok",)]))
    sc.submit(reused[0], reused[-1])
    sc.wait_all()

    # an abort outranks both errors
    sc.note("abort of a job whose writes fail")
    sc.cmd("cfg_axi", 40, 0, 0)
    j = encode_job(sc, "default", code_index=2, tag=60)
    low = sc.jobs[j]["buf"] + 32 * encodes(sc)[j]["info_beats"]
    sc.cmd("axi_err", low, low + 32, 2, 1)
    encode_outcome(sc, j, ABORTED)
    sc.submit(j)
    sc.wait_job(j, "w", 2)
    sc.cmd("abort", 60)
    sc.wait_job(j, "done", 1)
    sc.cmd("axi_err_clear")
    sc.note("abort of a job whose reads fail")
    sc.cmd("cfg_axi", 100, 0, 0)
    sc.cmd("hold_reads", 1)
    j = encode_job(sc, "default", code_index=2, tag=61)
    low = sc.jobs[j]["buf"]
    sc.cmd("axi_err", low, low + 32, 3, 0)
    encode_outcome(sc, j, ABORTED)
    sc.submit(j)
    sc.wait_job(j, "ar", 1)
    sc.cmd("abort", 61)
    sc.cmd("wait_cycles", 100)
    sc.cmd("hold_reads", 0)
    sc.wait_job(j, "done", 1)
    sc.cmd("axi_err_clear")
    for tag in (60, 61):
        k = encode_job(sc, "default", code_index=2, tag=tag)
        sc.submit(k)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7)


def sc_enc_mixed(sc):
    """Encode and read jobs interleaved on every stream, read outcomes model-exact."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 70, 12, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    kinds = [[("ok",)], [("clean",)], [("fail",), ("ok",)], [("wrong", 3), ("ok",)]]
    names = ["z256", "shortened", "default"]
    for _ in range(48):
        index = int(sc.rng.integers(0, 3))
        if sc.rng.random() < 0.5:
            encode_job(sc, names[index], code_index=index)
        else:
            plan = kinds[int(sc.rng.integers(0, len(kinds)))]
            sc.read_job(names[index], plan, code_index=index)
    for first in range(0, 48, 12):
        sc.submit(first, first + 11)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.cmd("enc_sets", SETS)
    sc.cmd("enc_order")


def sc_enc_flip(sc):
    """A bank flip while encodes wait in the submission ring: each keeps the code of its bank."""
    z256 = load_code("z256")
    other = variant(z256, "z256")
    sc.setup({0: z256, 1: load_code("shortened")})
    sc.load_bank(0, {0: other, 1: load_code("default")})
    sc.apbw(REG_CTRL, 0)
    old = [encode_job(sc, "z256") for _ in range(3)]
    old.append(encode_job(sc, "shortened", code_index=1))
    sc.submit(old[0], old[-1])
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x3, 0x3)
    new = [encode_job(sc, "z256", bank=0) for _ in range(3)]
    new.append(encode_job(sc, "default", bank=0, code_index=1))
    sc.submit(new[0], new[-1])
    sc.apbw(REG_CTRL, 1)
    sc.wait_all()
    sc.apbr(REG_CT_CTRL, 0x0, 0x3)
    sc.apbr(REG_CT_COUNT, 0)
    sc.cmd("enc_order")


def sc_enc_roundtrip(sc):
    """Encoded buffers become the NAND pages of later reads, whose payloads must come back."""
    sc.setup(standard_codes())
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    plans = [[("clean",)], [("ok",)], [("fail",), ("ok",)]]
    names = ["z256", "shortened", "default"]
    pairs = []
    for index, name in enumerate(names):
        for plan in plans:
            encoded = encode_job(sc, name, code_index=index)
            readback, starts = read_of_word(sc, name, encodes(sc)[encoded]["word"], plan, index,
                                            stream=int(sc.rng.integers(0, sc.streams)))
            pairs.append((encoded, readback, starts))
    for encoded, _, _ in pairs:
        sc.submit(encoded)
    sc.wait_all()
    for encoded, readback, starts in pairs:
        for start in starts:
            sc.cmd("enc_to_page", encoded, start)
        sc.submit(readback)
    sc.wait_all()
    sc.cmd("enc_order")


def sc_enc_edge(sc):
    """Buffers that end at the end of a mapped region: reads of K - S bits, nothing past N - S."""
    codes = family()
    sc.setup(codes)
    sc.cmd("cfg_axi", 80, 6, 5)
    for index, code in codes.items():
        beats = buffer_beats(code)
        region = BUF_BASE + sc.next_job * BUF_STRIDE
        end = region + PAGE_BYTES
        j = encode_job(sc, code.name, code_index=index, buf=end - 32 * beats)
        # the host refuses any access past the end of the region
        sc.cmd("axi_err", end, end + PAGE_BYTES, 3, 0)
        sc.cmd("axi_err", end, end + PAGE_BYTES, 3, 1)
        sc.submit(j)
        # and a buffer that starts on a 4 KiB boundary with its end past the next one
        j = encode_job(sc, code.name, code_index=index,
                       buf=BUF_BASE + sc.next_job * BUF_STRIDE)
        sc.submit(j)
    sc.wait_all()
    sc.cmd("axi_err_clear")
    sc.cmd("enc_order")


def sc_enc_random(sc):
    """Encodes and reads under backpressure, with aborts and host errors at random points."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 60, 16, 20)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    names = ["z256", "shortened", "default"]
    kinds = [[("ok",)], [("clean",)], [("fail",), ("ok",)]]
    rng = sc.rng
    aborts = {}
    # the first three jobs are encodes that end in a read error, a write error and an abort
    for i in range(48):
        index = 2 if i == 2 else int(rng.integers(0, 3))
        if i < 3 or rng.random() < 0.6:
            j = encode_job(sc, names[index], code_index=index)
            enc = encodes(sc)[j]
            fault = (0.0, 0.2, 0.5)[i] if i < 3 else rng.random()
            if fault < 0.15:
                beat = int(rng.integers(0, enc["info_beats"]))
                status, write = HOST_READ_ERROR, 0
            elif fault < 0.3:
                beat = int(rng.integers(enc["info_beats"] - 1, sc.jobs[j]["beats"]))
                status, write = HOST_WRITE_ERROR, 1
            else:
                status = None
            if status is not None:
                low = sc.jobs[j]["buf"] + 32 * beat
                sc.cmd("axi_err", low, low + 32, int(rng.integers(2, 4)), write)
        else:
            j = sc.read_job(names[index], kinds[int(rng.integers(0, len(kinds)))],
                            code_index=index)
            status = sc.jobs[j]["status"]
        faulty = j in encodes(sc) and status is not None
        if i == 2 or (i > 2 and rng.random() < 0.3):
            aborts[j] = 150 if i == 2 else int(rng.integers(0, 600))
            if faulty:
                encode_outcome(sc, j, status, ALL_FIELDS, ABORTED)
            else:
                sc.allow(j, ABORTED)
        elif faulty:
            encode_outcome(sc, j, status)
    for first in range(0, 48, 8):
        sc.submit(first, first + 7)
        elapsed = 0
        for j in sorted((k for k in aborts if first <= k < first + 8), key=aborts.get):
            sc.cmd("wait_cycles", aborts[j] - elapsed)
            elapsed = aborts[j]
            sc.cmd("abort", sc.jobs[j]["tag"])
    sc.wait_all()
    sc.cmd("axi_err_clear")
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.cmd("enc_order")
    sc.cmd("enc_reached", (1 << OK) | (1 << ABORTED) | (1 << HOST_READ_ERROR)
           | (1 << HOST_WRITE_ERROR))


SCENARIOS = {
    "enc_codes": sc_enc_codes,
    "enc_cycles": sc_enc_cycles,
    "enc_stall": sc_enc_stall,
    "enc_abort": sc_enc_abort,
    "enc_errors": sc_enc_errors,
    "enc_mixed": sc_enc_mixed,
    "enc_flip": sc_enc_flip,
    "enc_roundtrip": sc_enc_roundtrip,
    "enc_edge": sc_enc_edge,
    "enc_random": sc_enc_random,
}


def with_encodes(scenario):
    def run(sc):
        scenario(sc)
        write_encodes(sc)
    run.__doc__ = scenario.__doc__
    return run


ENCODE_SCENARIOS = {name: with_encodes(fn) for name, fn in SCENARIOS.items()}


# the dumped buffers: H c = 0 by the model's checker, the crc field by a bitwise crc-32c
def crc32c_bitwise(bits):
    value = 0xFFFF_FFFF
    for bit in bits:
        feedback = (value ^ int(bit)) & 1
        value = (value >> 1) ^ (0x82F6_3B78 if feedback else 0)
    return value ^ 0xFFFF_FFFF


def read_dump(path):
    """Job index to the buffer as one number, bit p holding codeword bit S + p."""
    dump = {}
    lines = path.read_text().split()
    pos = 0
    while pos < len(lines):
        idx, beats = int(lines[pos]), int(lines[pos + 1])
        values = [int(v, 16) for v in lines[pos + 2:pos + 2 + beats]]
        pos += 2 + beats
        if len(values) != beats:
            raise ValueError(f"job {idx} is cut short in {path}")
        dump[idx] = sum(v << (256 * b) for b, v in enumerate(values))
    return dump


def check(out):
    out = Path(out)
    spec = json.loads((out / "enc_check.json").read_text())
    dump = read_dump(out / "enc_dump.txt")
    failures = []
    missing = [idx for idx in spec["required"] if idx not in dump]
    if missing:
        failures.append(f"no dumped codeword for jobs {missing}")
    if not dump:
        failures.append("no codeword dumped")
    by_code = {}
    for idx, value in sorted(dump.items()):
        name = spec["jobs"][str(idx)]
        code = spec["codes"][name]
        by_code.setdefault(name, []).append(value)
        k, shorten = code["k"], code["shorten"]
        raw = value.to_bytes((code["nb"] * code["z"] - shorten) // 8, "little")
        bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
        crc = sum(int(b) << i for i, b in enumerate(bits[k - shorten - CRC_BITS:k - shorten]))
        if crc32c_bitwise(bits[:k - shorten - CRC_BITS]) != crc:
            failures.append(f"job {idx}: crc field does not match")
    for name, values in sorted(by_code.items()):
        (out / f"hc_{name}.json").write_text(json.dumps(spec["codes"][name]))
        (out / f"hc_{name}.txt").write_text("".join(f"{v:x}\n" for v in values))
        result = subprocess.run([sys.executable, str(HC_CHECK), "--stored", "--code",
                                 str(out / f"hc_{name}.json"), str(out / f"hc_{name}.txt")],
                                capture_output=True, text=True)
        print(result.stdout.strip())
        if result.returncode != 0:
            failures.append(f"H c check of {name} failed {result.stderr.strip()}".strip())
    for line in failures:
        print(f"ERROR: {line}")
    if failures:
        return 1
    print(f"crc field matches on {len(dump)} codewords")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("check",))
    parser.add_argument("out")
    args = parser.parse_args()
    sys.exit(check(args.out))


if __name__ == "__main__":
    main()
