#!/usr/bin/env python3
"""Top-level test scenarios, with expected results from the reference model."""

import argparse
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "plant"))

from grl_model import checker, encoder, hdec, image, mapper, sdec, seqmodel  # noqa: E402
from grl_model.code import Code  # noqa: E402
import plant  # noqa: E402
import llr_check  # noqa: E402

CODES = ROOT / "dv" / "tests" / "cases" / "codes"

# status codes and steps
OK, UNCORRECTABLE, CHECK_MISMATCH, ABORTED, NAND_ERROR = 0, 1, 2, 3, 4
HOST_READ_ERROR, HOST_WRITE_ERROR, INVALID_DESC, BAD_CODE, TAG_IN_USE = 5, 6, 7, 8, 9
STEP_SOFT, STEP_NONE = 9, 15

MODE_EXACT, MODE_ANY = 0, 1
# job progress counts of the testbench's wait_job and expect_below
PROGRESS = dict(nreq=0, nbeat=1, nlast=2, aw=3, w=4, done=5, ar=6, r=7, cpl=8)

SQ_BASE = 0x0000_0001_0000_0000
CQ_BASE = 0x0000_0000_8000_0000
BUF_BASE = 0x0000_0002_0000_0000
BUF_STRIDE = 0x2000

REG_CTRL, REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE = 0x004, 0x008, 0x00C, 0x010
REG_SQ_BASE_LO, REG_SQ_BASE_HI, REG_SQ_SIZE, REG_SQ_TAIL, REG_SQ_HEAD = 0x020, 0x024, 0x028, 0x02C, 0x030
REG_CQ_BASE_LO, REG_CQ_BASE_HI, REG_CQ_SIZE, REG_CQ_HEAD, REG_CQ_TAIL = 0x040, 0x044, 0x048, 0x04C, 0x050
REG_ABORT, REG_ABORT_IGNORED = 0x060, 0x064
REG_CT_CTRL, REG_CT_COUNT, REG_CT_ADDR, REG_CT_DATA = 0x080, 0x084, 0x088, 0x08C
REG_NAND_TIMEOUT, REG_NAND_FAULT = 0x090, 0x094
NAND_TIMEOUT_RESET = 0x10_0000

ALL_FIELDS = [0xFFFF_FFFE] + [0xFFFF_FFFF] * 7
# an aborted job is checked for tag, status and cookie only
ABORT_FIELDS = [0x00FF_3F00, 0, 0, 0, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF]
# a nand error is checked for tag, status, step and senses
NAND_FIELDS = [0x0FFF_3F00, 0x0000_FF00, 0, 0, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF]
# a job caught by a time-out whose soft group may have been handed on further: no senses compared
CAUGHT_FIELDS = [0x0FFF_3F00, 0, 0, 0, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF]
# a host write error is checked like a success, less the corrected count
HOST_FIELDS = [0xFFFF_FFFE, 0x0000_FFFF] + [0xFFFF_FFFF] * 6


def s8(value):
    return value & 0xFF


def signed8(value):
    return value - 256 if value & 0x80 else value


def llr_addr(page_type, sense_set, group, word):
    return 0x200 + 0x40 * page_type + 0x20 * sense_set + 0x8 * group + 4 * word


def llr_widest_addr(page_type, group, word):
    return 0x300 + 0x40 * page_type + 0x10 * group + 4 * word


def soft_widest_addr(page_type):
    return 0x128 + 0x40 * page_type


def llr_words(table):
    words = [0] * (len(table) // 4)
    for e, value in enumerate(table):
        assert -15 <= value <= 15
        words[e // 4] |= (value & 0x1F) << (8 * (e % 4))
    return words


LLR_WORD_MASK = 0x1F1F_1F1F
WIDEST_THRESHOLD_RESET = 0x1FFF
WIDEST = 15
SOFT_CORES = {False: 1, True: 2}


def load_code(name):
    return Code.load(CODES / f"{name}.json")


def sense_beats(code):
    return (code.n - code.shorten) // 256


def bits_to_beats(bits):
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1)
    assert bits.size % 256 == 0
    beats = []
    for t in range(bits.size // 256):
        chunk = bits[256 * t:256 * (t + 1)]
        beats.append(int.from_bytes(np.packbits(chunk, bitorder="little").tobytes(), "little"))
    return beats


def saturate8(value):
    return max(-128, min(127, value))


def group_offsets(center, step, senses):
    """Offsets of a group in position order. A 15-sense group saturates, the others wrap."""
    offsets = [center]
    for k in range(1, (senses - 1) // 2 + 1):
        if senses == WIDEST:
            offsets += [saturate8(center + k * step), saturate8(center - k * step)]
        else:
            offsets += [signed8(s8(center + k * step)), signed8(s8(center - k * step))]
    return offsets


def soft_outcome(code, sense, center, senses, step, table):
    """The soft read by a second reading: regions and LLRs here, the decode by the model."""
    offsets = group_offsets(center, step, senses)
    reads = [np.asarray(sense(o), dtype=np.int64).reshape(-1) for o in offsets]
    agree = sum((reads[2 * k - 1] == reads[2 * k]).astype(np.int64)
                for k in range(1, (senses - 1) // 2 + 1))
    region = (8 if senses == WIDEST else 4) * reads[0] + agree
    llr = np.full(code.n, 15, dtype=np.int64)
    llr[code.shorten:] = np.asarray(table, dtype=np.int64)[region]
    result = sdec.decode(code, llr)
    x = np.asarray(result.x, dtype=np.uint8).reshape(-1)
    verdict = checker.check(code, x)
    if verdict.passed:
        status = OK
    elif result.converged:
        status = CHECK_MISMATCH
    else:
        status = UNCORRECTABLE
    corrected = int(((llr < 0).astype(np.uint8) != x).sum())
    return dict(status=status, step=STEP_SOFT, iterations=result.iterations, final=verdict.weight,
                corrected=corrected if status == OK else 0, payload=x[code.shorten:code.k],
                offsets=offsets)


def predict(code, sense, offsets, retries, budget, stop_default, enterprise, wide,
            start_soft=0, soft_wide=0, soft_center=0, soft_step=1, tables=None,
            hard_decode=None, soft_widest=0, widest=WIDEST_THRESHOLD_RESET, widest_step=0):
    """Second reading of the job flow, used to cross-check the sequence model."""

    def step_of(group):
        return widest_step if group == WIDEST else soft_step

    if start_soft:
        center = signed8(soft_center)
        asked = 15 if soft_widest else 7 if soft_wide else 3
        if budget < 3:
            group = 0
        elif enterprise and asked == 15 and budget >= 15:
            group = 15
        elif enterprise and asked >= 7 and budget >= 7:
            group = 7
        else:
            group = 3
        if group == 0:
            return dict(status=UNCORRECTABLE, step=STEP_NONE, iterations=0, senses=0,
                        corrected=0, initial=0, final=0, best=center, payload=None, sensed=0)
        soft = soft_outcome(code, sense, center, group, step_of(group), tables[group])
        return dict(status=soft["status"], step=STEP_SOFT, iterations=soft["iterations"],
                    senses=group, corrected=soft["corrected"], initial=0, final=soft["final"],
                    best=center, payload=soft["payload"], sensed=group)
    used = 0
    best_weight = None
    best_offset = 0
    first_weight = 0
    last = None
    steps = [0] if stop_default else list(range(retries + 1))
    for k in steps:
        if k > 0:
            left = budget - used
            if enterprise and best_weight > widest and left >= 15:
                need = 15
            elif enterprise and best_weight > wide:
                need = 7
            else:
                need = 3
            if left - 1 < need:
                break
        offset = signed8(offsets[k])
        result = hard_decode(offset, sense(offset))
        used += 1
        weight = result.initial_weight
        if k == 0:
            first_weight = weight
        if best_weight is None or weight < best_weight:
            best_weight, best_offset = weight, offset
        if result.converged:
            verdict = checker.check(code, result.x)
            if verdict.passed:
                return dict(status=OK, step=k, iterations=result.iterations, senses=used,
                            corrected=result.corrected, initial=first_weight, final=verdict.weight,
                            best=best_offset, payload=result.x[code.shorten:code.k], sensed=used)
            last = (CHECK_MISMATCH, k, result.iterations, verdict.weight)
        else:
            last = (UNCORRECTABLE, k, result.iterations, result.final_weight)
    status, step, iterations, final = last
    left = budget - used
    if not stop_default and left >= 3:
        if enterprise and best_weight > widest and left >= 15:
            group = 15
        elif enterprise and best_weight > wide and left >= 7:
            group = 7
        else:
            group = 3
        soft = soft_outcome(code, sense, best_offset, group, step_of(group), tables[group])
        return dict(status=soft["status"], step=STEP_SOFT, iterations=soft["iterations"],
                    senses=used + group, corrected=soft["corrected"], initial=first_weight,
                    final=soft["final"], best=best_offset, payload=soft["payload"],
                    sensed=used + group)
    return dict(status=status, step=step, iterations=iterations, senses=used, corrected=0,
                initial=first_weight, final=final, best=best_offset, payload=None, sensed=used)


class Scenario:

    def __init__(self, name, build, out, seed):
        self.name = name
        self.enterprise = build == "enterprise"
        self.streams = 2 if self.enterprise else 1
        self.out = Path(out)
        self.rng = np.random.default_rng(seed)
        self.script = []
        self.jobs = {}
        self.bounds = {}
        self.limit = NAND_TIMEOUT_RESET
        self.page_lines = []
        self.page_beats = []
        self.payload_beats = []
        self.banks = {0: {}, 1: {}}
        self.ct_files = 0
        self.next_job = 0
        self.next_page = 0x100
        self.offsets = [[s8(0)] + [s8(v) for v in (-4 - p, 4 + p, -8, 8, -12, 12, -16, 16)]
                        for p in range(4)]
        self.wide = [100, 200, 60, 4000]
        self.soft_step = [6, 4, 8, 5]
        self.codewords = {}
        self.soft_fill = (2e-3, 0.5)
        groups = 4 if self.enterprise else 1
        self.llr = {(p, t, g): list(mapper.DEFAULT_TABLES[(3, 7)[t]])
                    for p in range(4) for t in range(2) for g in range(groups)}
        # the 15-sense settings keep their reset values until a scenario writes them
        self.widest = [WIDEST_THRESHOLD_RESET] * 4
        self.widest_step = [0] * 4
        self.llr_widest = {}
        self.llr_jobs = []
        self.llr_asked = False
        if self.enterprise:
            self.llr_widest = {(p, g): list(mapper.DEFAULT_WIDEST_TABLES[p])
                               for p in range(4) for g in range(groups)}

    # script
    def cmd(self, *args):
        self.script.append(" ".join(a if isinstance(a, str) else f"{a:x}" for a in args))

    def note(self, text):
        self.script.append(f"note {text}")

    def apbw(self, addr, data, err=0):
        self.cmd("apbw", addr, data & 0xFFFF_FFFF, err)

    def apbr(self, addr, value, mask=0xFFFF_FFFF, err=0):
        self.cmd("apbr", addr, value & 0xFFFF_FFFF, mask, err)

    # setup
    def load_bank(self, bank, codes):
        """codes: code index to Code; writes every record so unused ones read invalid."""
        words = image.bank_words(codes)
        name = f"ct{self.ct_files}.txt"
        self.ct_files += 1
        with open(self.out / name, "w") as handle:
            for index in sorted(words):
                handle.write(f"{index:04x} {words[index]:08x}\n")
        self.banks[bank] = dict(codes)
        self.cmd("ctload", bank, name)
        return words

    def tables(self):
        for p in range(4):
            for k in range(9):
                self.apbw(0x100 + 0x40 * p + 4 * k, self.offsets[p][k])
            self.apbw(0x124 + 0x40 * p, self.soft_step[p] | (self.wide[p] << 16))
        for key in sorted(self.llr):
            self.llr_write(*key)

    def widest_tables(self, thresholds=None, steps=None):
        """Write SOFT_WIDEST and every LLR_WIDEST table of the enterprise build."""
        if thresholds is not None:
            self.widest = list(thresholds)
        if steps is not None:
            self.widest_step = list(steps)
        for p in range(4):
            self.soft_widest_write(p)
        for key in sorted(self.llr_widest):
            self.llr_widest_write(*key)

    def soft_widest_write(self, page_type, threshold=None, step=None):
        if threshold is not None:
            self.widest[page_type] = threshold
        if step is not None:
            self.widest_step[page_type] = step
        self.apbw(soft_widest_addr(page_type),
                  self.widest_step[page_type] | (self.widest[page_type] << 16))

    def llr_widest_write(self, page_type, group, table=None):
        if table is not None:
            self.llr_widest[(page_type, group)] = list(table)
        for w, word in enumerate(llr_words(self.llr_widest[(page_type, group)])):
            self.apbw(llr_widest_addr(page_type, group, w), word)

    def llr_write(self, page_type, sense_set, group, table=None):
        """Write one LLR table over APB, and keep it for the jobs modelled after this."""
        if table is not None:
            self.llr[(page_type, sense_set, group)] = list(table)
        for w, word in enumerate(llr_words(self.llr[(page_type, sense_set, group)])):
            self.apbw(llr_addr(page_type, sense_set, group, w), word)

    def setup(self, codes, sq_n=7, cq_n=7, irq=1, bank=1):
        """Load the codes into a bank, make it active and start the rings."""
        self.load_bank(bank, codes)
        if bank == 1:
            self.apbw(REG_CT_CTRL, 1)
            self.apbr(REG_CT_CTRL, 0x2, 0x3)
        self.active = bank
        self.tables()
        self.rings(sq_n, cq_n)
        self.cmd("irq_mode", irq)
        self.apbw(REG_CTRL, 1)

    def rings(self, sq_n, cq_n):
        self.cmd("rings", SQ_BASE, sq_n, CQ_BASE, cq_n)

    # pages
    def add_page(self, stream, addr, offset, bits, page_type, wl_group, err_beat=-1,
                 channel=(0, 0), err_sense=None):
        beats = bits_to_beats(bits)
        start = len(self.page_beats)
        self.page_beats += beats
        line = (f"{stream} {addr:08x} {offset:02x} {start} {len(beats)} "
                f"{err_beat & 0xFFFF_FFFF:08x} {page_type} {wl_group} {channel[0]} {channel[1]}")
        if err_sense is not None:
            line += f" {err_sense}"
        self.page_lines.append(line)

    def codeword(self, code):
        return encoder.random_codeword(code, self.rng)

    def corrupt(self, code, word, errors):
        received = word.copy()
        if errors:
            where = self.rng.choice(np.arange(code.shorten, code.n), errors, replace=False)
            received[where] ^= 1
        return received

    def page_of(self, code, word, kind):
        """Sensed page (N - S bits) of a kind: ('ok', iterations or None), ('fail',),
        ('clean',), ('wrong', errors), ('errors', n)."""
        tag = kind[0]
        if tag == "clean":
            return word[code.shorten:]
        if tag == "errors":
            return self.corrupt(code, word, kind[1])[code.shorten:]
        if tag == "wrong":
            other = self.codeword(code)
            wrong = word ^ other
            for _ in range(200):
                received = self.corrupt(code, wrong, kind[1])
                result = hdec.decode(code, received[code.shorten:])
                if result.converged and np.array_equal(result.x, wrong):
                    verdict = checker.check(code, result.x)
                    assert verdict.syn_zero and not verdict.crc_ok
                    return received[code.shorten:]
            raise RuntimeError("no miscorrecting page found")
        if tag == "fail":
            for _ in range(200):
                received = self.corrupt(code, word, int(self.rng.integers(30, 120)))
                result = hdec.decode(code, received[code.shorten:])
                if not result.converged:
                    return received[code.shorten:]
            raise RuntimeError("no failing page found")
        if tag == "ok":
            want = kind[1] if len(kind) > 1 else None
            for _ in range(2000):
                errors = int(self.rng.integers(1, 30)) if want != 0 else 0
                received = self.corrupt(code, word, errors)
                result = hdec.decode(code, received[code.shorten:])
                if (result.converged and np.array_equal(result.x, word)
                        and (want is None or result.iterations == want)):
                    return received[code.shorten:]
            raise RuntimeError(f"no page decoding in {want} iterations")
        raise ValueError(kind)

    # jobs
    def desc_words(self, job):
        words = [0] * 8
        words[0] = (job["opcode"] | (job["tag"] << 8) | (job["code"] << 16) | (job["stream"] << 20)
                | (job["page_type"] << 24) | (job["wl_group"] << 26) | (job["stop_default"] << 28)
                | (job["start_soft"] << 29) | (job["soft_wide"] << 30)
                | (job["soft_widest"] << 31))
        words[1] = job["page_addr"]
        words[2] = job["retries"] | (job["budget"] << 4) | (s8(job["soft_center"]) << 16)
        words[3] = job["cookie"]
        words[4] = job["buf"] & 0xFFFF_FFFF
        words[5] = job["buf"] >> 32
        for word, bits in enumerate(job.get("reserved", [])):
            words[word] |= bits
        return words

    def new_job(self, **fields):
        idx = self.next_job
        self.next_job += 1
        job = dict(opcode=1, tag=idx % 64, code=0, stream=0, page_type=0, wl_group=0,
                   stop_default=0, start_soft=0, soft_wide=0, soft_widest=0, page_addr=0, retries=0, budget=31,
                   soft_center=0, cookie=0xC0DE_0000 + idx,
                   buf=BUF_BASE + idx * BUF_STRIDE + 32 * int(self.rng.integers(0, 126)),
                   mode=MODE_EXACT, mask=0, fields=ALL_FIELDS, beats=4, pay_start=-1)
        job.update(fields)
        self.jobs[idx] = job
        return idx

    def expect(self, idx, status, step=0, iterations=0, senses=0, corrected=0, initial=0, final=0,
               best=0):
        job = self.jobs[idx]
        words = [0] * 8
        words[0] = (job["tag"] << 8) | (status << 16) | (step << 24)
        words[1] = iterations | (senses << 8) | (corrected << 16)
        words[2] = initial | (final << 16)
        words[3] = s8(best)
        words[4] = job["cookie"]
        job["cpl"] = words
        job["status"] = status
        job["mask"] |= 1 << status

    def read_job(self, code_name, plan, bank=None, code_index=0, tag=None, stream=None,
                 page_type=None, wl_group=None, retries=None, budget=31, stop_default=0,
                 err=None, aged=None, start_soft=0, soft_wide=0, soft_center=0, fault=None,
                 word=None, pages=None, cell=None, hard_cache=None, soft_widest=0,
                 err_alone=False):
        """A read job whose sense at retry entry k returns a page of plan[k]. With
        aged=(rber, retention) the plant's page answers every other offset, soft senses
        included; pages maps further offsets to given images. err=(sense, beat) flags a beat
        of the job's sense of that index, on every sense of its offset unless err_alone, and
        fault=(sense, kind, beat) breaks its channel."""
        bank = self.active if bank is None else bank
        code = self.banks[bank][code_index]
        assert code.name == code_name, (code.name, code_name)
        stream = int(self.rng.integers(0, self.streams)) if stream is None else stream
        page_type = int(self.rng.integers(0, 4)) if page_type is None else page_type
        wl_group = int(self.rng.integers(0, 4)) if wl_group is None else wl_group
        plan = plan or []
        retries = max(len(plan) - 1, 0) if retries is None else retries
        addr = self.next_page
        self.next_page += 0x10
        word = self.codeword(code) if word is None else word
        images = {}
        for k, kind in enumerate(plan):
            images[self.offsets[page_type][k]] = self.page_of(code, word, kind)
        for offset, bits in (pages or {}).items():
            images[s8(offset)] = bits
        # offsets without a given page, soft senses of hand-made jobs included, come from
        # the plant holding the same codeword
        aged = self.soft_fill if aged is None else aged
        if cell is None:
            cell = plant.make_page(code, word, page_type, aged[0], aged[1],
                                   int(self.rng.integers(0, 1 << 30)))

        def sense(offset):
            key = s8(offset)
            if key not in images:
                images[key] = cell.sense(signed8(key))
            return images[key]

        beats = (code.k - code.shorten) // 256
        fields = dict(code=code_index, stream=stream, page_type=page_type, wl_group=wl_group,
                      page_addr=addr, retries=retries, budget=budget, stop_default=stop_default,
                      start_soft=start_soft, soft_wide=soft_wide, soft_center=soft_center,
                      soft_widest=soft_widest, beats=beats)
        if tag is not None:
            fields["tag"] = tag
        idx = self.new_job(**fields)
        outcome = self.model_outcome(code, sense, page_type, wl_group, retries, budget,
                                     stop_default, start_soft, soft_wide, soft_center,
                                     {} if hard_cache is None else hard_cache, soft_widest)
        sensed = outcome["offsets"]
        assert err is None or err[0] < len(sensed), "an error beat must hit a sense of the job"
        err_at = err[0] if err is not None else None
        fault_at = fault[0] if fault is not None else None
        broken = min((at for at in (err_at, fault_at) if at is not None), default=None)
        # the sense in error ends the job once its group is taken
        ended, step = len(sensed), STEP_SOFT
        if broken is not None and outcome["groups"][broken] == 1:
            ended, step = broken + 1, broken
        # the die flags every sense of a page offset unless told the sense, so without that the
        # flagged offset must not recur among the senses the job issues (a later soft center
        # may repeat it)
        issued = sensed[:ended]
        err_offset = fault_offset = None
        if err_at is not None:
            err_offset = sensed[err_at]
            assert err_alone or issued.count(err_offset) == 1, \
                "an error beat must hit one sense only"
        if fault_at is not None:
            fault_offset = sensed[fault_at]
            assert issued.count(fault_offset) == 1, "a fault must hit one sense only"
        for key, bits in images.items():
            err_beat = err[1] if key == err_offset else -1
            err_sense = err_at if err_alone and key == err_offset else None
            channel = (fault[1], fault[2]) if key == fault_offset else (0, 0)
            self.add_page(stream, addr, key, bits, page_type, wl_group, err_beat, channel,
                          err_sense)
        self.jobs[idx]["outcome"] = outcome
        self.jobs[idx]["code_obj"] = code
        self.jobs[idx]["bank"] = bank
        if outcome["soft"] is not None:
            self.jobs[idx]["center_bits"] = sense(outcome["soft"].offsets[0])
        self.jobs[idx]["senses"] = list(zip(sensed, outcome["positions"], outcome["groups"]))
        if broken is not None:
            self.jobs[idx]["senses"] = self.jobs[idx]["senses"][:ended]
            self.expect(idx, NAND_ERROR, step=step, senses=ended)
            self.jobs[idx]["fields"] = NAND_FIELDS
            return idx
        self.expect(idx, outcome["status"], outcome["step"], outcome["iterations"],
                    outcome["senses"], outcome["corrected"], outcome["initial"], outcome["final"],
                    outcome["best"])
        if outcome["payload"] is not None:
            self.jobs[idx]["pay_start"] = len(self.payload_beats)
            self.payload_beats += bits_to_beats(outcome["payload"])
        return idx

    def llr_tables(self, page_type, wl_group):
        group = wl_group if self.enterprise else 0
        tables = {3: list(self.llr[(page_type, 0, group)]), 7: list(self.llr[(page_type, 1, group)])}
        if self.enterprise:
            tables[WIDEST] = list(self.llr_widest[(page_type, group)])
        return tables

    def model_outcome(self, code, sense, page_type, wl_group, retries, budget, stop_default,
                      start_soft, soft_wide=0, soft_center=0, hard_cache=None, soft_widest=0):
        tables = self.llr_tables(page_type, wl_group)
        hard_cache = {} if hard_cache is None else hard_cache

        # both readings share the hard decodes, which only the hard decoder model gives
        def hard_decode(offset, received):
            key = s8(offset)
            if key not in hard_cache:
                hard_cache[key] = hdec.decode(code, received)
            return hard_cache[key]

        desc = seqmodel.JobDesc(retries=retries, budget=budget, page_type=page_type,
                                stop_default=bool(stop_default), start_soft=bool(start_soft),
                                soft_wide=bool(soft_wide), soft_center=signed8(soft_center),
                                soft_widest=bool(soft_widest))
        config = seqmodel.PageConfig(offsets=[signed8(o) for o in self.offsets[page_type]],
                                     wide_threshold=self.wide[page_type],
                                     soft_step=self.soft_step[page_type], llr_tables=tables,
                                     widest_threshold=self.widest[page_type],
                                     widest_step=self.widest_step[page_type],
                                     llr_widest=tables.get(WIDEST))
        result = seqmodel.predict_read_job(code, desc, config, self.enterprise, sense, hard_decode)
        group = result.soft.senses if result.soft is not None else 0
        hard = len(result.offsets_sensed) - group
        outcome = dict(status=result.status, step=result.step, iterations=result.iterations,
                       senses=result.senses, corrected=result.corrected,
                       initial=result.initial_weight, final=result.final_weight,
                       best=result.best_offset, payload=result.payload,
                       sensed=len(result.offsets_sensed),
                       offsets=[s8(o) for o in result.offsets_sensed],
                       positions=[0] * hard + list(range(group)),
                       groups=[1] * hard + [group] * group, soft=result.soft, result=result)
        # a second reading of the flow, which stops the generator when it disagrees
        mine = predict(code, sense, self.offsets[page_type], retries, budget, stop_default,
                       self.enterprise, self.wide[page_type], start_soft, soft_wide,
                       soft_center, self.soft_step[page_type], tables, hard_decode, soft_widest,
                       self.widest[page_type], self.widest_step[page_type])
        for key in ("status", "step", "iterations", "senses", "corrected", "initial", "final",
                    "best", "sensed"):
            if mine[key] != outcome[key]:
                raise RuntimeError(f"sequence model gives {key} {outcome[key]}, flow reading {mine[key]}")
        if (mine["payload"] is None) != (outcome["payload"] is None) or (
                mine["payload"] is not None and not np.array_equal(mine["payload"], outcome["payload"])):
            raise RuntimeError("sequence model and flow reading differ in payload")
        return outcome

    def override(self, idx, status, fields):
        """Replace the model's status where the scenario decides the outcome."""
        job = self.jobs[idx]
        job["cpl"][0] = (job["cpl"][0] & ~0x00FF_0000) | (status << 16)
        job["mask"] = 1 << status
        job["fields"] = fields

    def bound(self, idx, senses_min, senses_max, cycles=None):
        """Senses a fault may leave a job reporting, and the cycles it may take from submission:
        every sense it may issue can stall for the whole limit."""
        if cycles is None:
            cycles = (senses_max + 1) * (self.limit + 4000) + 40000
        self.bounds[idx] = (senses_min, senses_max, cycles)

    def time_out(self, idx, cut, kind="caught"):
        """The completion the time-out rules give a job met by a fault at its sense cut: caught
        with the sense handed on, or refused before it."""
        job = self.jobs[idx]
        result = job["outcome"]["result"]
        if kind == "caught":
            got = seqmodel.caught_at(result, cut)
        else:
            got = seqmodel.refused_at(result, cut)
        job["mask"] = 0
        job["mode"] = MODE_EXACT
        job["pay_start"] = -1
        self.expect(idx, got.status, step=got.step, senses=got.senses_min)
        job["fields"] = NAND_FIELDS if got.senses_min == got.senses_max else CAUGHT_FIELDS
        job["senses"] = list(zip(job["outcome"]["offsets"], job["outcome"]["positions"],
                                 job["outcome"]["groups"]))[:got.senses_max]
        self.bound(idx, got.senses_min, got.senses_max)
        return got

    def time_out_any(self, idx, first, last):
        """A job whose state at the fault is known only to lie between two of its senses."""
        job = self.jobs[idx]
        outcomes = seqmodel.timeout_range(job["outcome"]["result"], first, last)
        job["mask"] = 0
        job["mode"] = MODE_EXACT
        job["pay_start"] = -1
        self.expect(idx, NAND_ERROR, step=STEP_NONE)
        job["fields"] = ABORT_FIELDS
        high = max(o.senses_max for o in outcomes)
        job["senses"] = list(zip(job["outcome"]["offsets"], job["outcome"]["positions"],
                                 job["outcome"]["groups"]))[:high]
        self.bound(idx, min(o.senses_min for o in outcomes), high)

    def check_llrs(self, first, last=None):
        """Compare the channel LLRs of the soft groups of these jobs at the combiners' outputs.
        Every soft group of the test must be among them, because any other is an extra one."""
        last = self.next_job - 1 if last is None else last
        self.llr_asked = True
        for idx in range(first, last + 1):
            if self.jobs[idx].get("outcome", {}).get("soft") is not None:
                self.llr_jobs.append(idx)

    def never(self, idx):
        """A job that must never complete (its descriptor is lost to a fatal error)."""
        self.jobs[idx]["mask"] = 0
        self.jobs[idx]["mode"] = MODE_ANY

    def allow(self, idx, *statuses):
        job = self.jobs[idx]
        job["mode"] = MODE_ANY
        for status in statuses:
            job["mask"] |= 1 << status

    def bad_job(self, status, **fields):
        """A descriptor that completes at once."""
        idx = self.new_job(**fields)
        self.expect(idx, status, step=STEP_NONE)
        return idx

    # firmware steps
    def submit(self, first, last=None, doorbell=True):
        last = first if last is None else last
        self.cmd("submit", first, last)
        if doorbell:
            self.cmd("doorbell")

    def wait_job(self, idx, what, count, limit=60000):
        self.cmd("wait_job", idx, PROGRESS[what], count, limit)

    def below(self, idx, what, bound):
        """Fail unless the job's count is still under the bound where the script reaches this."""
        self.cmd("expect_below", idx, PROGRESS[what], bound)

    def wait_all(self, limit=400000):
        self.cmd("wait_all", limit)

    # output
    def write(self):
        self.out.mkdir(parents=True, exist_ok=True)
        with open(self.out / "script.txt", "w") as handle:
            handle.write("\n".join(self.script + ["end"]) + "\n")
        with open(self.out / "jobs.txt", "w") as handle:
            for idx, job in sorted(self.jobs.items()):
                desc = self.desc_words(job)
                cpl = job.get("cpl", [0] * 8)
                handle.write(f"{idx} {job['mode']} {job['mask']:04x} "
                             f"{job['pay_start'] & 0xFFFF_FFFF:08x} {job['beats']}\n")
                handle.write(" ".join(f"{w:08x}" for w in desc) + "\n")
                handle.write(" ".join(f"{w:08x}" for w in cpl) + "\n")
                handle.write(" ".join(f"{w:08x}" for w in job["fields"]) + "\n")
                senses = job.get("senses", [])
                sense_list = [str(len(senses))] + [f"{o:02x} {p} {g}" for o, p, g in senses]
                handle.write(" ".join(sense_list) + "\n")
        if self.bounds:
            with open(self.out / "bounds.txt", "w") as handle:
                for idx, (low, high, cycles) in sorted(self.bounds.items()):
                    handle.write(f"{idx} {low} {high} {cycles}\n")
        with open(self.out / "pages.txt", "w") as handle:
            handle.write("\n".join(self.page_lines) + "\n")
        with open(self.out / "pages.hex", "w") as handle:
            for beat in self.page_beats or [0]:
                handle.write(f"{beat:064x}\n")
        with open(self.out / "payload.hex", "w") as handle:
            for beat in self.payload_beats or [0]:
                handle.write(f"{beat:064x}\n")
        # an empty expectation is written too, so llr_check.py fails a scenario with no group
        if self.llr_asked:
            self.write_llrs()

    def write_llrs(self):
        groups = []
        for idx in self.llr_jobs:
            job = self.jobs[idx]
            code = job["code_obj"]
            soft = job["outcome"]["soft"]
            groups.append(dict(job=idx, stream=job["stream"], tag=job["tag"], bank=job["bank"],
                               code=job["code"], senses=soft.senses,
                               positions=code.n - code.shorten,
                               columns=llr_check.group_columns(code, soft.llr,
                                                               job["center_bits"])))
        llr_check.write_expect(self.out / llr_check.EXPECT, groups)


def standard_codes():
    return {0: load_code("z256"), 1: load_code("shortened"), 2: load_code("default")}


# scenarios
def sc_traffic(sc):
    """Many reads in flight on every stream, out of order, default and retry successes."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 70, 12, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    kinds = [[("ok",)], [("ok",)], [("clean",)], [("fail",), ("ok",)],
             [("fail",), ("fail",), ("ok",)], [("fail",)], [("wrong", 3), ("ok",)]]
    total = 96
    for i in range(total):
        code_index = [0, 0, 0, 1, 1, 2][i % 6]
        code_name = ["z256", "shortened", "default"][code_index]
        plan = kinds[int(sc.rng.integers(0, len(kinds)))]
        sc.read_job(code_name, plan, code_index=code_index)
    chunk = 16
    for first in range(0, total, chunk):
        last = min(first + chunk, total) - 1
        # a tag is reused only once its previous job has completed
        for j in range(max(first, 64), last + 1):
            sc.wait_job(j - 64, "done", 1)
        sc.submit(first, last)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_plant(sc):
    """Retention-aged pages from the NAND plant, recovered by the default read or retries."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 40, 10, 90)
    for i in range(32):
        rber = float(sc.rng.choice([1e-4, 2e-4, 3e-4]))
        retention = float(sc.rng.choice([0.5, 1.0, 1.5]))
        budget = int(sc.rng.choice([31, 31, 12, 6]))
        sc.read_job("z256", None, retries=8, budget=budget, aged=(rber, retention),
                    page_type=i % 4)
    sc.submit(0, 31)
    sc.wait_all()


def sc_retry(sc):
    """Success at the default read and at retries, tight budgets, stop after default."""
    sc.setup(standard_codes())
    sc.cmd("cfg_nand", 0, 20, 0, 100)
    z = "z256"
    sc.read_job(z, [("ok",)])
    sc.read_job(z, [("clean",)])
    for k in range(1, 9):
        sc.read_job(z, [("fail",)] * k + [("ok",)], page_type=k % 4)
    # budget too small for the retries: the job stops once the soft read's need is reached
    sc.read_job(z, [("fail",)] * 6 + [("ok",)], budget=7)
    sc.read_job(z, [("fail",)] * 3 + [("ok",)], budget=4)
    sc.read_job(z, [("fail",)] * 2 + [("ok",)], budget=1)
    sc.read_job(z, [("fail",), ("ok",)], stop_default=1)
    sc.read_job(z, [("fail",)] * 3)
    # a job that starts at the soft read has no default read for stop after default to end
    sc.read_job(z, [], start_soft=1)
    sc.read_job(z, [], start_soft=1, stop_default=1)
    sc.read_job("shortened", [("fail",), ("ok",)], code_index=1)
    sc.submit(0, sc.next_job - 1)
    sc.wait_all()


def sc_miscorrect(sc):
    """Hard decodes that converge to a wrong codeword, caught only by the CRC."""
    sc.setup(standard_codes())
    first = sc.read_job("z256", [("wrong", 2)], stream=0)
    second = sc.read_job("z256", [("wrong", 3)], stream=0)
    sc.submit(first)
    sc.submit(second)
    sc.wait_all()
    sc.read_job("z256", [("wrong", 2), ("wrong", 4), ("ok",)], stream=0)
    sc.read_job("default", [("wrong", 5), ("ok",)], code_index=2, stream=0)
    for _ in range(6):
        sc.read_job("z256", [("ok",)], stream=0)
    sc.submit(2, sc.next_job - 1)
    sc.wait_all()


def sc_regs(sc):
    """Register reset values, access rules and every refusal."""
    version = 0x02 if sc.enterprise else 0x01
    id_value = (0x4C44_0000 | (version << 8) | int(sc.enterprise)
                | (SOFT_CORES[sc.enterprise] << 1) | (sc.streams << 4))
    sc.apbr(0x000, id_value, 0xFFFF_FF3F)
    for reg in (REG_CTRL, REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE, REG_SQ_BASE_LO,
                REG_SQ_BASE_HI, REG_SQ_SIZE, REG_SQ_TAIL, REG_SQ_HEAD, REG_CQ_BASE_LO,
                REG_CQ_BASE_HI, REG_CQ_SIZE, REG_CQ_HEAD, REG_CQ_TAIL, REG_ABORT_IGNORED,
                REG_CT_CTRL, REG_CT_COUNT, REG_CT_ADDR):
        sc.apbr(reg, 0)
    # unmapped
    unmapped = [0x014, 0x01C, 0x034, 0x054, 0x068, 0x098, 0x0FC, 0x12C, 0x13C, 0x800, 0xFFC]
    if not sc.enterprise:
        # the client build maps the tables of wordline group 0 only, and no 15-sense register
        unmapped += [0x208, 0x20C, 0x238, 0x2F8, 0x2FC, 0x128, 0x300, 0x3FC, 0x700, 0x77C]
    else:
        unmapped += [0x780, 0x7FC]
        for p in range(4):
            sc.apbr(soft_widest_addr(p), 0x1FFF_0000)
        sc.apbw(soft_widest_addr(3), 0xFFFF_FFFF)
        sc.apbr(soft_widest_addr(3), 0x1FFF_00FF)
        sc.apbw(soft_widest_addr(3), WIDEST_THRESHOLD_RESET << 16)
        sc.apbw(0x3FC, 0x0F11_1F01)
        sc.apbr(0x3FC, 0x0F11_1F01)
        sc.apbw(0x3FC, 0x0110_0101, 1)
        sc.apbr(0x3FC, 0x0F11_1F01)
    for addr in unmapped:
        sc.apbr(addr, 0, 0, 1)
        sc.apbw(addr, 0x1234_5678, 1)
    # nand time-out limit and fault state
    sc.apbr(REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET)
    sc.apbr(REG_NAND_FAULT, 0)
    sc.apbw(REG_NAND_TIMEOUT, 0, 1)
    sc.apbr(REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET)
    sc.apbw(REG_NAND_TIMEOUT, 0x12_3456)
    sc.apbr(REG_NAND_TIMEOUT, 0x12_3456, 0xFF_FFFF)
    sc.apbw(REG_NAND_TIMEOUT, 1)
    sc.apbr(REG_NAND_TIMEOUT, 1, 0xFF_FFFF)
    sc.apbw(REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET)
    sc.apbr(REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET, 0xFF_FFFF)
    # a clear of a stream not in fault is taken and changes nothing
    sc.apbw(REG_NAND_FAULT, 1)
    sc.apbw(REG_NAND_FAULT, 3)
    sc.apbw(REG_NAND_FAULT, 0)
    sc.apbr(REG_NAND_FAULT, 0)
    sc.cmd("apbw_strb", REG_NAND_TIMEOUT, 0x40, 3, 1)
    sc.apbr(REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET, 0xFF_FFFF)
    sc.apbw(REG_INT_ENABLE, 7)
    sc.apbr(REG_INT_ENABLE, 7, 7)
    sc.apbw(REG_INT_ENABLE, 0)
    sc.apbr(REG_INT_STATUS, 0)
    # read-only
    for reg in (0x000, REG_STATUS, REG_SQ_HEAD, REG_CQ_TAIL, REG_ABORT_IGNORED, REG_CT_COUNT):
        sc.apbw(reg, 0xFFFF_FFFF, 1)
    sc.apbr(REG_STATUS, 0)
    sc.apbr(REG_CQ_TAIL, 0)
    # partial strobes change nothing
    sc.cmd("apbw_strb", REG_INT_ENABLE, 3, 1, 1)
    sc.apbr(REG_INT_ENABLE, 0, 3)
    sc.cmd("apbw_strb", REG_SQ_BASE_LO, 0xFFFF_FFE0, 0xE, 1)
    sc.apbr(REG_SQ_BASE_LO, 0)
    # read-write
    sc.apbw(REG_INT_ENABLE, 3)
    sc.apbr(REG_INT_ENABLE, 3, 3)
    sc.apbw(REG_INT_ENABLE, 0)
    sc.apbw(REG_SQ_BASE_LO, 0xDEAD_BEE0)
    sc.apbw(REG_SQ_BASE_HI, 0x0000_0012)
    sc.apbr(REG_SQ_BASE_LO, 0xDEAD_BEE0)
    sc.apbr(REG_SQ_BASE_HI, 0x12)
    sc.apbw(REG_SQ_SIZE, 0, 1)
    sc.apbw(REG_SQ_SIZE, 13, 1)
    sc.apbw(REG_SQ_SIZE, 2)
    sc.apbr(REG_SQ_SIZE, 2, 0xF)
    # doorbells below the ring size only
    sc.apbw(REG_SQ_TAIL, 4, 1)
    sc.apbw(REG_SQ_TAIL, 3)
    sc.apbr(REG_SQ_TAIL, 3, 0xFFF)
    sc.apbr(REG_SQ_HEAD, 0, 0xFFF)
    sc.apbw(REG_SQ_SIZE, 3)
    sc.apbr(REG_SQ_TAIL, 0, 0xFFF)
    sc.apbw(REG_CQ_SIZE, 1)
    sc.apbr(REG_CQ_TAIL, 0x1_0000, 0x1_0FFF)
    sc.apbw(REG_CQ_HEAD, 2, 1)
    sc.apbw(REG_CQ_HEAD, 1)
    sc.apbr(REG_CQ_HEAD, 1, 0xFFF)
    sc.apbw(REG_CQ_SIZE, 1)
    sc.apbr(REG_CQ_HEAD, 0, 0xFFF)
    # abort is write-only, an abort of an idle tag is counted
    sc.apbr(REG_ABORT, 0)
    sc.apbw(REG_ABORT, 5)
    sc.apbw(REG_ABORT, 63)
    sc.apbr(REG_ABORT_IGNORED, 2)
    # retry and soft tables
    sc.apbw(0x100, 0xA5)
    sc.apbw(0x1E0, 0x5A)
    sc.apbw(0x1E4, 0x1FFF_00FF)
    sc.apbr(0x100, 0xA5, 0xFF)
    sc.apbr(0x1E0, 0x5A, 0xFF)
    sc.apbr(0x1E4, 0x1FFF_00FF, 0x1FFF_00FF)
    # every llr entry holds -15 to 15, and a word holding -16 is refused whole
    groups = 4 if sc.enterprise else 1
    for p in (0, 3):
        for t in (0, 1):
            for g in range(groups):
                table = [int(v) for v in sc.rng.integers(-15, 16, 8)]
                table[0], table[7] = 15, -15
                for w, word in enumerate(llr_words(table)):
                    sc.apbw(llr_addr(p, t, g, w), word)
                    sc.apbr(llr_addr(p, t, g, w), word, LLR_WORD_MASK)
    last = llr_addr(3, 1, groups - 1, 1)
    before = llr_words([-15, 15, 0, 1, -1, 7, -8, 3])[1]
    sc.apbw(last, before)
    for entry in range(4):
        sc.apbw(last, (before & ~(0x1F << (8 * entry))) | (0x10 << (8 * entry)), 1)
    sc.apbr(last, before, LLR_WORD_MASK)
    # code table window: active bank and unmapped indices refused, reads allowed
    sc.apbw(REG_CT_ADDR, 0x0000_0000)
    sc.apbw(REG_CT_DATA, 0x1234, 1)
    sc.apbw(REG_CT_ADDR, 0x0001_0040)
    sc.apbr(REG_CT_ADDR, 0x0001_0040, 0x0001_1FFF)
    sc.apbr(REG_CT_DATA, 0, 0, 1)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbw(REG_CT_ADDR, 0x0001_0FFF)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbw(REG_CT_ADDR, 0x0001_0000)
    sc.apbw(REG_CT_DATA, 0x1111_0001)
    sc.apbw(REG_CT_DATA, 0x2222_0002)
    sc.apbr(REG_CT_ADDR, 0x0001_0002, 0x0001_1FFF)
    sc.apbw(REG_CT_ADDR, 0x0001_0000)
    sc.apbr(REG_CT_DATA, 0x1111_0001)
    sc.apbr(REG_CT_DATA, 0x2222_0002)
    # a refused read reads as zero, whatever word its index aliases
    sc.apbw(REG_CT_ADDR, 0x0001_0040)
    sc.apbr(REG_CT_DATA, 0, 0, 1)
    sc.apbw(REG_CT_ADDR, 0x0001_1800)
    sc.apbw(REG_CT_DATA, 0x000F_FFFF)
    sc.apbw(REG_CT_ADDR, 0x0001_1800)
    sc.apbr(REG_CT_DATA, 0x000F_FFFF)
    # a flip with an empty ring is immediate, and the new active bank is then refused
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x2, 0x3)
    sc.apbw(REG_CT_ADDR, 0x0001_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbw(REG_CT_ADDR, 0x0000_0000)
    sc.apbw(REG_CT_DATA, 0)
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x0, 0x3)

    # a working block, then the rules that need it running
    sc.load_bank(1, standard_codes())
    sc.apbw(REG_CT_CTRL, 1)
    sc.active = 1
    sc.tables()
    sc.rings(3, 3)
    sc.cmd("irq_mode", 1)
    sc.apbw(REG_CTRL, 1)
    sc.apbr(REG_CTRL, 1, 1)
    sc.apbw(REG_SQ_BASE_LO, 0, 1)
    sc.apbw(REG_SQ_SIZE, 3, 1)
    sc.apbw(REG_CQ_BASE_HI, 0, 1)
    sc.apbw(REG_CQ_SIZE, 3, 1)
    sc.apbw(REG_SQ_TAIL, 8, 1)
    sc.cmd("hold_nand", 0, 1)
    held = sc.read_job("z256", [("ok",)], stream=0)
    sc.submit(held)
    sc.cmd("wait_cycles", 300)
    sc.apbw(REG_CTRL, 0)
    sc.apbr(REG_STATUS, 1 << 8, 0x7F07)
    sc.apbr(REG_CT_COUNT, 1 << 16)
    sc.apbw(REG_SQ_BASE_LO, 0, 1)
    sc.apbw(REG_CQ_SIZE, 3, 1)
    sc.apbw(REG_CT_ADDR, 0x0001_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)
    sc.apbr(REG_INT_STATUS, 0, 3)
    sc.apbr(REG_CQ_TAIL, 0x1_0001, 0x1_0FFF)
    sc.apbr(REG_SQ_HEAD, 1, 0xFFF)
    sc.apbw(REG_SQ_BASE_HI, SQ_BASE >> 32)
    sc.apbw(REG_CTRL, 1)
    sc.read_job("z256", [("ok",)])
    sc.submit(1)
    sc.wait_all()


def sc_rings(sc):
    """Wrap of both rings and a full CQ with jobs in flight, completions found by polling."""
    sc.setup(standard_codes(), sq_n=2, cq_n=2, irq=0)
    sc.cmd("cfg_axi", 80, 6, 5)
    for _ in range(14):
        sc.read_job("z256", [("ok",)])
    for i in range(14):
        sc.submit(i)
    sc.wait_all()
    sc.apbr(REG_CQ_TAIL, 0x0_0002, 0x1_0FFF)
    # stop consuming: three entries fill the ring, the rest wait in the block
    sc.cmd("consumer", 0)
    first = sc.next_job
    for _ in range(8):
        sc.read_job("z256", [("ok",)])
    sc.submit(first, first + 2)
    sc.cmd("wait_cycles", 4000)
    sc.submit(first + 3, first + 5)
    sc.cmd("wait_cycles", 4000)
    sc.apbr(REG_STATUS, 3 << 8, 0x7F00)
    sc.cmd("consumer", 1)
    sc.submit(first + 6, first + 7)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    # cq_tail index and phase after each wrap, and after a cq_size write
    size = 4

    def expect_tail():
        phase = 1 ^ ((done // size) & 1)
        sc.apbr(REG_CQ_TAIL, (phase << 16) | (done % size), 0x1_0FFF)

    done = 22
    expect_tail()
    for _ in range(2):
        idx = sc.read_job("z256", [("ok",)])
        sc.submit(idx)
        sc.wait_all()
        done += 1
        expect_tail()
    sc.apbw(REG_CTRL, 0)
    sc.cmd("wait_cycles", 50)
    sc.rings(2, 2)
    done = 0
    expect_tail()
    sc.apbw(REG_CTRL, 1)
    for _ in range(5):
        idx = sc.read_job("z256", [("ok",)])
        sc.submit(idx)
        sc.wait_all()
        done += 1
        expect_tail()


def sc_tags(sc):
    """64 tags in flight, each tag reused as soon as its job completes."""
    sc.setup(standard_codes(), sq_n=7, cq_n=7)
    for s in range(sc.streams):
        sc.cmd("hold_nand", s, 1)
    for i in range(64):
        sc.read_job("z256", [("ok",)], tag=i)
    sc.submit(0, 63)
    sc.cmd("wait_cycles", 3000)
    sc.apbr(REG_STATUS, 64 << 8, 0x7F00)
    sc.apbr(REG_SQ_HEAD, 64, 0xFFF)
    # the 65th descriptor waits for a free slot, and whether tag 7 is free by then depends on timing
    extra = sc.read_job("z256", [("ok",)], tag=7)
    sc.allow(extra, TAG_IN_USE)
    sc.submit(extra)
    sc.cmd("wait_cycles", 2000)
    sc.apbr(REG_SQ_HEAD, 64, 0xFFF)
    for s in range(sc.streams):
        sc.cmd("hold_nand", s, 0)
    sc.wait_all()
    for i in range(24):
        sc.read_job("z256", [("ok",)], tag=(i * 5) % 64)
    sc.submit(extra + 1, sc.next_job - 1)
    sc.wait_all()


def sc_desc(sc):
    """Duplicate tags, invalid descriptors and bad codes between good jobs."""
    from sc_encode import encode_job, write_encodes
    sc.setup(standard_codes())
    sc.cmd("hold_nand", 0, 1)
    held = sc.read_job("z256", [("ok",)], stream=0, tag=9)
    sc.submit(held)
    sc.cmd("wait_cycles", 500)
    sc.apbr(REG_STATUS, 1 << 8, 0x7F00)
    sc.bad_job(TAG_IN_USE, tag=9)
    sc.bad_job(TAG_IN_USE, tag=9, opcode=0x33)
    sc.bad_job(INVALID_DESC, tag=10, opcode=0x00)
    sc.bad_job(INVALID_DESC, tag=11, opcode=0x03)
    # an encode descriptor is checked for its opcode and buffer alignment only
    sc.bad_job(INVALID_DESC, tag=12, opcode=0x02, buf=BUF_BASE + 0x40_0008)
    sc.bad_job(TAG_IN_USE, tag=9, opcode=0x02, buf=BUF_BASE + 0x40_0008)
    sc.bad_job(BAD_CODE, tag=21, opcode=0x02, code=6)
    encode_job(sc, "z256", tag=22, stream=1, retries=12, budget=0)
    sc.bad_job(INVALID_DESC, tag=13, retries=9)
    sc.bad_job(INVALID_DESC, tag=14, budget=0)
    sc.bad_job(INVALID_DESC, tag=15, buf=BUF_BASE + 0x40_0010)
    if not sc.enterprise:
        sc.bad_job(INVALID_DESC, tag=16, stream=1)
    sc.bad_job(BAD_CODE, tag=17, code=5)
    sc.bad_job(BAD_CODE, tag=18, code=7)
    sc.bad_job(INVALID_DESC, tag=19, code=5, retries=12)
    sc.submit(held + 1, sc.next_job - 1)
    sc.cmd("wait_cycles", 2000)
    good = sc.read_job("z256", [("ok",)], stream=0, tag=20)
    sc.submit(good)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_all()
    sc.read_job("z256", [("ok",)], stream=0, tag=9)
    sc.read_job("z256", [("ok",)], tag=10)
    sc.submit(sc.next_job - 2, sc.next_job - 1)
    sc.wait_all()
    write_encodes(sc)


def sc_abort(sc):
    """Abort of an idle tag and at each stage of a job, with the tag reused at once."""
    sc.setup(standard_codes())
    sc.cmd("cfg_nand", 0, 200, 30, 100)
    ignored = 0
    sc.apbw(REG_ABORT, 33)
    ignored += 1
    sc.apbr(REG_ABORT_IGNORED, ignored)
    sc.cmd("ignored_mark")

    def reuse(tag):
        j = sc.read_job("z256", [("ok",)], stream=0, tag=tag)
        sc.submit(j)
        sc.wait_job(j, "done", 1)

    # waiting: the stream is held, so the job has no sense yet
    sc.cmd("hold_nand", 0, 1)
    j = sc.read_job("z256", [("ok",)], stream=0, tag=40)
    sc.override(j, ABORTED, ABORT_FIELDS)
    sc.submit(j)
    sc.cmd("wait_cycles", 500)
    sc.cmd("abort", 40)
    sc.cmd("wait_cycles", 50)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_job(j, "done", 1)
    reuse(40)

    # sensing, filling, decoding: each must end as aborted
    for stage, what, count, delay in (("sensing", "nreq", 1, 0), ("filling", "nbeat", 20, 0),
                                      ("decoding", "nlast", 1, 30)):
        sc.note(f"abort while {stage}")
        plan = [("fail",), ("ok",)] if stage == "decoding" else [("ok",)]
        j = sc.read_job("z256", plan, stream=0, tag=41)
        sc.override(j, ABORTED, ABORT_FIELDS)
        sc.submit(j)
        sc.wait_job(j, what, count)
        if delay:
            sc.cmd("wait_cycles", delay)
        sc.cmd("abort", 41)
        sc.wait_job(j, "done", 1)
        reuse(41)
        sc.cmd("expect_ignored", j)

    # checked, payload not yet accepted: the host holds every channel, so the completion cannot
    # be queued and the job must end aborted, with its payload either absent or whole
    sc.note("abort after the check")
    j = sc.read_job("z256", [("clean",)], stream=0, tag=44)
    sc.override(j, ABORTED, ABORT_FIELDS)
    sc.cmd("hold_writes", 1)
    sc.submit(j)
    sc.wait_job(j, "nlast", 1)
    sc.cmd("wait_cycles", 600)
    sc.cmd("abort", 44)
    sc.cmd("wait_cycles", 20)
    sc.cmd("hold_writes", 0)
    sc.wait_job(j, "done", 1)
    sc.cmd("expect_ignored", j)
    reuse(44)

    # payload under way: the write finishes, the job ends aborted or, when the
    # completion was already queued, ok with the abort counted
    sc.cmd("cfg_axi", 30, 20, 30)
    for beats in (0, 4):
        j = sc.read_job("z256", [("ok",)], stream=0, tag=42)
        sc.allow(j, ABORTED)
        sc.cmd("ignored_mark")
        sc.submit(j)
        sc.wait_job(j, "aw" if beats == 0 else "w", max(beats, 1))
        sc.cmd("abort", 42)
        sc.wait_job(j, "done", 1)
        sc.cmd("expect_ignored", j)
        sc.cmd("cfg_axi", 100, 0, 0)
        reuse(42)
        sc.cmd("cfg_axi", 30, 20, 30)
    sc.cmd("cfg_axi", 100, 0, 0)

    # abort after completion is ignored
    j = sc.read_job("z256", [("ok",)], stream=0, tag=43)
    sc.submit(j)
    sc.wait_job(j, "done", 1)
    sc.cmd("ignored_mark")
    sc.cmd("abort", 43)
    sc.cmd("expect_ignored", j)
    sc.wait_all()


def sc_nand_error(sc):
    """NAND error flag on the last beat and on a middle beat, other traffic unharmed."""
    sc.setup(standard_codes())
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    beats = 40
    sc.read_job("z256", [("ok",)], stream=0, err=(0, beats - 1))
    sc.read_job("z256", [("ok",)], stream=sc.streams - 1)
    sc.read_job("z256", [("fail",), ("ok",)], stream=0, err=(1, beats - 1))
    sc.read_job("z256", [("ok",)], stream=0, err=(0, 7))
    sc.read_job("default", [("ok",)], code_index=2, stream=sc.streams - 1, err=(0, 143))
    for _ in range(4):
        sc.read_job("z256", [("ok",)])
    sc.submit(0, sc.next_job - 1)
    sc.wait_all()
    # tags reused after nand errors
    sc.read_job("z256", [("ok",)], tag=0)
    sc.read_job("z256", [("ok",)], tag=2)
    sc.submit(sc.next_job - 2, sc.next_job - 1)
    sc.wait_all()


def sc_axi_errors(sc):
    """Backpressure and slave errors on payload writes."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 40, 25, 30)
    jobs = [sc.read_job("z256", [("ok",)]) for _ in range(10)]
    for j, resp in ((jobs[2], 2), (jobs[5], 3), (jobs[7], 2)):
        job = sc.jobs[j]
        low = job["buf"] + 32 * (3 + 9 * (j % 3))
        sc.cmd("axi_err", low, low + 32, resp, 1)
        sc.override(j, HOST_WRITE_ERROR, HOST_FIELDS)
    sc.submit(0, 9)
    sc.wait_all()
    sc.cmd("axi_err_clear")
    sc.read_job("z256", [("ok",)], tag=jobs[2] % 64)
    sc.submit(10)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7)


def sc_fatal(sc):
    """A fetch error, then after reset a completion write error; both are fatal."""
    sc.setup(standard_codes(), sq_n=4, cq_n=4)
    sc.read_job("z256", [("ok",)])
    sc.submit(0)
    sc.wait_all()
    # the second slot of the sq errors on its fetch
    slot = SQ_BASE + 32
    sc.cmd("axi_err", slot, slot + 32, 2, 0)
    bad = sc.read_job("z256", [("ok",)])
    sc.never(bad)
    sc.submit(bad)
    sc.cmd("wait_cycles", 3000)
    sc.apbr(REG_STATUS, 0x3, 0x7)
    sc.cmd("expect_fatal", 1)
    sc.cmd("axi_err_clear")
    sc.cmd("reset", 10, 1)
    sc.apbr(REG_STATUS, 0)
    sc.setup(standard_codes(), sq_n=4, cq_n=4)
    # the first completion entry errors, and the payload is still written
    sc.cmd("axi_err", CQ_BASE, CQ_BASE + 32, 3, 1)
    victim = sc.read_job("z256", [("ok",)])
    sc.never(victim)
    sc.submit(victim)
    sc.cmd("wait_cycles", 4000)
    sc.apbr(REG_STATUS, 0x5, 0x7)
    sc.cmd("reset", 10, 2)
    sc.cmd("axi_err_clear")
    sc.setup(standard_codes(), sq_n=4, cq_n=4)
    sc.read_job("z256", [("ok",)])
    sc.submit(sc.next_job - 1)
    sc.wait_all()


def sc_reset(sc):
    """Reset in mid-traffic, an access in the first cycle after it, then clean traffic; a reset
    with an encode's payload reads held, then its tag reused."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 60, 10, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    for _ in range(16):
        sc.read_job("z256", [("ok",)])
    sc.submit(0, 15)
    sc.wait_job(3, "nlast", 1)
    sc.cmd("wait_cycles", 150)
    sc.cmd("reset", 4, 1)
    for reg in (REG_CTRL, REG_STATUS, REG_SQ_HEAD, REG_CQ_TAIL, REG_CT_CTRL, REG_CT_COUNT):
        sc.apbr(reg, 0)
    sc.setup(standard_codes())
    for _ in range(16):
        sc.read_job("z256", [("ok",)])
    sc.submit(16, 31)
    sc.wait_job(20, "aw", 1)
    sc.cmd("reset", 3, 2)
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 100, 0, 0)
    for i in range(12):
        sc.read_job("z256", [("ok",)], tag=i)
    sc.submit(32, sc.next_job - 1)
    sc.wait_all()

    # reset with an encode's payload reads held in the host memory, then its tag reused
    from sc_encode import encode_job, write_encodes
    sc.cmd("hold_reads", 1)
    held = encode_job(sc, "z256", code_index=0, tag=5)
    sc.submit(held)
    sc.wait_job(held, "ar", 1)
    sc.cmd("wait_cycles", 20)
    sc.cmd("reset", 4, 1)
    sc.cmd("hold_reads", 0)
    sc.setup(standard_codes())
    again = encode_job(sc, "z256", code_index=0, tag=5)
    sc.submit(again)
    sc.wait_all()
    # the resets must have met a sense held by a die and a read held by the host, both dropped
    sc.cmd("expect_reset_held", 1, 1)
    write_encodes(sc)


def variant(code, name):
    """The same geometry with other information shifts, for stale-copy checks."""
    data = code.to_dict()
    data["name"] = name
    info = code.nb - code.m
    shifts = {}
    for row, col, shift in code.edges_col:
        if col < info:
            shifts[(row, col)] = (shift * 7 + 11) % code.z
    data["edges_col"] = [[row, col, shifts.get((row, col), shift)]
                         for row, col, shift in code.edges_col]
    data["edges_layer"] = [[row, col, shifts.get((row, col), shift)]
                           for row, col, shift in code.edges_layer]
    return Code.from_dict(data)


def sc_flip(sc):
    """Bank flip with jobs queued and running; refused writes; no stale local copy."""
    z256 = load_code("z256")
    other = variant(z256, "z256")
    sc.setup({0: z256, 1: load_code("shortened")})
    sc.load_bank(0, {0: other})
    sc.cmd("hold_nand", 0, 1)
    running = [sc.read_job("z256", [("ok",)], stream=0) for _ in range(4)]
    sc.submit(running[0], running[-1])
    sc.cmd("wait_cycles", 500)
    sc.apbr(REG_CT_COUNT, 4 << 16)
    # queued behind a disabled fetch, still before the flip point
    sc.apbw(REG_CTRL, 0)
    queued = [sc.read_job("z256", [("ok",)], stream=0) for _ in range(3)]
    sc.submit(queued[0], queued[-1])
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x3, 0x3)
    sc.apbw(REG_CT_CTRL, 1, 1)
    sc.apbw(REG_CT_ADDR, 0x0000_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbw(REG_CT_ADDR, 0x0001_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    new = [sc.read_job("z256", [("ok",)], stream=0, bank=0) for _ in range(3)]
    sc.submit(new[0], new[-1])
    sc.apbw(REG_CTRL, 1)
    sc.cmd("wait_cycles", 1000)
    # the flip has taken effect, and bank 1 is idle but still referenced
    sc.apbr(REG_SQ_HEAD, 10, 0xFFF)
    sc.apbr(REG_CT_CTRL, 0x0, 0x3)
    sc.apbr(REG_CT_COUNT, 3 | (7 << 16))
    sc.apbw(REG_CT_ADDR, 0x0001_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbw(REG_CT_ADDR, 0x0000_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_all()
    sc.apbr(REG_CT_COUNT, 0)
    sc.active = 0
    # bank 1 code 0 rewritten with the variant, so a decoder must not use its old copy
    sc.load_bank(1, {0: other, 1: load_code("shortened")})
    sc.apbw(REG_CT_CTRL, 1)
    sc.active = 1
    fresh = [sc.read_job("z256", [("ok",)], stream=0) for _ in range(3)]
    sc.submit(fresh[0], fresh[-1])
    sc.wait_all()
    sc.read_job("shortened", [("fail",), ("ok",)], code_index=1)
    sc.submit(sc.next_job - 1)
    sc.wait_all()


def sc_hdec_cycles(sc):
    """Back-to-back default-code reads decoding in three iterations, NAND at full rate."""
    sc.setup(standard_codes())
    sc.cmd("cfg_nand", 0, 4, 0, 100)
    count = 12
    for _ in range(count):
        sc.read_job("default", [("ok", 3)], code_index=2, stream=0)
    sc.submit(0, count - 1)
    sc.wait_all()
    sc.cmd("measure", 2, count - 1, 600, 0, 1)


SCENARIOS = {
    "traffic": sc_traffic,
    "retry": sc_retry,
    "plant": sc_plant,
    "miscorrect": sc_miscorrect,
    "regs": sc_regs,
    "rings": sc_rings,
    "tags": sc_tags,
    "desc": sc_desc,
    "abort": sc_abort,
    "nand_error": sc_nand_error,
    "axi_errors": sc_axi_errors,
    "fatal": sc_fatal,
    "reset": sc_reset,
    "flip": sc_flip,
    "hdec_cycles": sc_hdec_cycles,
}

# encode scenarios live in sc_encode.py and draw their seeds apart, so the seeds above stay put
sys.modules.setdefault("gen_top", sys.modules[__name__])
from sc_encode import ENCODE_SCENARIOS  # noqa: E402
from sc_soft import SOFT_SCENARIOS  # noqa: E402
from sc_stats import STATS_SCENARIOS  # noqa: E402
from sc_tmo import TMO_SCENARIOS  # noqa: E402
from uc3_stress import STRESS_SCENARIOS  # noqa: E402
from sc_corner import CORNER_SCENARIOS  # noqa: E402
from sc_mix import MIX_SCENARIOS  # noqa: E402
from sc_rules import RULES_SCENARIOS  # noqa: E402
from sc_gate import GATE_SCENARIOS  # noqa: E402
from sc_edge import EDGE_SCENARIOS  # noqa: E402
from sc_host import HOST_SCENARIOS  # noqa: E402
from sc_ring import RING_SCENARIOS  # noqa: E402
from sc_walk import WALK_SCENARIOS  # noqa: E402
from sc_widest import WIDEST_SCENARIOS  # noqa: E402
from sc_widest_nerr import NERR_SCENARIOS  # noqa: E402
from sc_long_rows import LONG_ROW_SCENARIOS  # noqa: E402
from sc_ct import CT_SCENARIOS  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS) + sorted(ENCODE_SCENARIOS)
                        + sorted(SOFT_SCENARIOS) + sorted(STATS_SCENARIOS)
                        + sorted(STRESS_SCENARIOS) + sorted(TMO_SCENARIOS)
                        + sorted(CORNER_SCENARIOS) + sorted(MIX_SCENARIOS)
                        + sorted(RULES_SCENARIOS) + sorted(GATE_SCENARIOS)
                        + sorted(EDGE_SCENARIOS) + sorted(HOST_SCENARIOS)
                        + sorted(RING_SCENARIOS) + sorted(WALK_SCENARIOS)
                        + sorted(WIDEST_SCENARIOS) + sorted(NERR_SCENARIOS)
                        + sorted(LONG_ROW_SCENARIOS) + sorted(CT_SCENARIOS))
    parser.add_argument("build", choices=("client", "enterprise"))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--uc3-first", type=int, default=0, help="first page of a uc3 slice")
    parser.add_argument("--uc3-pages", type=int, default=100, help="pages of a uc3 slice")
    args = parser.parse_args()
    if args.scenario in ENCODE_SCENARIOS:
        seed = args.seed * 1000 + 500 + sorted(ENCODE_SCENARIOS).index(args.scenario)
    elif args.scenario in SOFT_SCENARIOS:
        seed = args.seed * 1000 + 300 + sorted(SOFT_SCENARIOS).index(args.scenario)
    elif args.scenario in STATS_SCENARIOS:
        seed = args.seed * 1000 + 700 + sorted(STATS_SCENARIOS).index(args.scenario)
    elif args.scenario in STRESS_SCENARIOS:
        seed = args.seed * 1000 + 800 + sorted(STRESS_SCENARIOS).index(args.scenario)
    elif args.scenario in TMO_SCENARIOS:
        seed = args.seed * 1000 + 900 + sorted(TMO_SCENARIOS).index(args.scenario)
    elif args.scenario in CORNER_SCENARIOS:
        seed = args.seed * 1000 + 600 + sorted(CORNER_SCENARIOS).index(args.scenario)
    elif args.scenario in MIX_SCENARIOS:
        seed = args.seed * 1000 + 400 + sorted(MIX_SCENARIOS).index(args.scenario)
    elif args.scenario in RULES_SCENARIOS:
        seed = args.seed * 1000 + 100 + sorted(RULES_SCENARIOS).index(args.scenario)
    elif args.scenario in GATE_SCENARIOS:
        seed = args.seed * 1000 + 200 + sorted(GATE_SCENARIOS).index(args.scenario)
    elif args.scenario in EDGE_SCENARIOS:
        seed = args.seed * 1000 + 400 + sorted(EDGE_SCENARIOS).index(args.scenario)
    elif args.scenario in HOST_SCENARIOS:
        seed = args.seed * 1000 + 350 + sorted(HOST_SCENARIOS).index(args.scenario)
    elif args.scenario in RING_SCENARIOS:
        seed = args.seed * 1000 + 250 + sorted(RING_SCENARIOS).index(args.scenario)
    elif args.scenario in WALK_SCENARIOS:
        seed = args.seed * 1000 + 260 + sorted(WALK_SCENARIOS).index(args.scenario)
    elif args.scenario in WIDEST_SCENARIOS:
        seed = args.seed * 1000 + 270 + sorted(WIDEST_SCENARIOS).index(args.scenario)
    elif args.scenario in NERR_SCENARIOS:
        seed = args.seed * 1000 + 290 + sorted(NERR_SCENARIOS).index(args.scenario)
    elif args.scenario in LONG_ROW_SCENARIOS:
        seed = args.seed * 1000 + 650 + sorted(LONG_ROW_SCENARIOS).index(args.scenario)
    elif args.scenario in CT_SCENARIOS:
        seed = args.seed * 1000 + 150 + sorted(CT_SCENARIOS).index(args.scenario)
    else:
        seed = args.seed * 1000 + sorted(SCENARIOS).index(args.scenario)
    os.makedirs(args.out, exist_ok=True)
    sc = Scenario(args.scenario, args.build, args.out, seed)
    sc.args = args
    {**SCENARIOS, **ENCODE_SCENARIOS, **SOFT_SCENARIOS, **STATS_SCENARIOS,
     **STRESS_SCENARIOS, **TMO_SCENARIOS, **CORNER_SCENARIOS, **MIX_SCENARIOS,
     **RULES_SCENARIOS, **GATE_SCENARIOS, **EDGE_SCENARIOS, **HOST_SCENARIOS,
     **RING_SCENARIOS, **WALK_SCENARIOS, **WIDEST_SCENARIOS, **NERR_SCENARIOS,
     **LONG_ROW_SCENARIOS, **CT_SCENARIOS}[args.scenario](sc)
    sc.write()


if __name__ == "__main__":
    main()
