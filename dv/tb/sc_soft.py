"""Top-level soft read scenarios, with the recovery use case."""

import json

import numpy as np

from gen_top import (ABORT_FIELDS, ABORTED, CHECK_MISMATCH, OK, REG_CTRL,
                     REG_CT_ADDR, REG_CT_COUNT, REG_CT_CTRL, REG_CT_DATA, REG_SQ_HEAD, REG_STATUS,
                     UNCORRECTABLE, group_offsets, load_code, s8, signed8, standard_codes,
                     variant)
from grl_model import checker, mapper, sdec
import plant
import uc3

# channel faults of the nand die model
FAULT_TAG, FAULT_EXTRA_LAST, FAULT_MOVED_LAST = 1, 2, 3

CODE_INDEX = {"z256": 0, "shortened": 1, "default": 2}


def soft_status(code, llr):
    return statuses(code, [llr])[0]


def group_llr(sc, code, cell, page_type, wl_group, center, senses, table=None):
    reads = [cell.sense(o) for o in group_offsets(center, sc.soft_step[page_type], senses)]
    if table is None:
        table = sc.llr_tables(page_type, wl_group)[senses]
    return mapper.map_llr(code, mapper.regions(reads), table)


def statuses(code, llrs):
    out = []
    for result in sdec.decode_batch(code, llrs):
        verdict = checker.check(code, result.x)
        if verdict.passed:
            out.append((OK, result))
        else:
            out.append((CHECK_MISMATCH if result.converged else UNCORRECTABLE, result))
    return out


def pick_page(sc, code, page_type, wl_group, center, senses, want=None, iterations=None,
              aged_choices=((2e-3, 1.0), (3e-3, 1.0), (4e-3, 1.0)), differs=None, tries=240,
              batch=8):
    """A codeword and plant page whose soft read at this center has the wanted status (and
    iteration count); differs lists other tables under which the decode must change."""
    for _ in range(tries // batch):
        candidates = []
        for _ in range(batch):
            aged = aged_choices[int(sc.rng.integers(0, len(aged_choices)))]
            word = sc.codeword(code)
            cell = plant.make_page(code, word, page_type, aged[0], aged[1],
                                   int(sc.rng.integers(0, 1 << 30)))
            candidates.append((word, cell))
        results = statuses(code, [group_llr(sc, code, cell, page_type, wl_group, center, senses)
                                  for _, cell in candidates])
        keep = [n for n, (status, result) in enumerate(results)
                if (want is None or status == want)
                and (iterations is None or result.iterations == iterations)]
        for table in differs or []:
            if not keep:
                break
            others = statuses(code, [group_llr(sc, code, candidates[n][1], page_type, wl_group,
                                               center, senses, table) for n in keep])
            keep = [n for n, (status, other) in zip(keep, others)
                    if (status, other.iterations, other.corrected) != (
                        results[n][0], results[n][1].iterations, results[n][1].corrected)
                    or not np.array_equal(other.x, results[n][1].x)]
        if keep:
            return candidates[keep[0]]
    raise RuntimeError(f"no page with status {want} and {iterations} iterations")


def start_soft(sc, code_name, want=None, senses=3, center=None, page_type=None, wl_group=None,
               wide=None, budget=31, iterations=None, differs=None, aged_choices=None, **fields):
    """A start-at-soft job whose group decodes to the wanted status."""
    code = sc.banks[fields.get("bank", sc.active)][CODE_INDEX[code_name]]
    page_type = int(sc.rng.integers(0, 4)) if page_type is None else page_type
    wl_group = int(sc.rng.integers(0, 4)) if wl_group is None else wl_group
    center = int(sc.rng.integers(-6, -1)) if center is None else center
    if wide is None:
        wide = int(senses == 7)
    extra = {} if aged_choices is None else dict(aged_choices=aged_choices)
    word, cell = pick_page(sc, code, page_type, wl_group, center, senses, want, iterations,
                           differs=differs, **extra)
    return sc.read_job(code_name, [], code_index=CODE_INDEX[code_name], page_type=page_type,
                       wl_group=wl_group, start_soft=1, soft_wide=wide, soft_center=s8(center),
                       budget=budget, word=word, cell=cell, **fields)


def soft_jobs(sc, first):
    """Outcomes of the soft reads among jobs from first on."""
    seen = []
    for idx in range(first, sc.next_job):
        outcome = sc.jobs[idx].get("outcome")
        if outcome is not None and outcome["soft"] is not None:
            seen.append((outcome["status"], outcome["soft"].senses, idx))
    return seen


def require(condition, what):
    if not condition:
        raise RuntimeError(f"scenario does not reach: {what}")


def submit_chunks(sc, first, last, chunk=16, limit=60000):
    for start in range(first, last + 1, chunk):
        stop = min(start + chunk, last + 1) - 1
        # a tag is reused only once its previous job has completed
        for j in range(max(start, first + 64), stop + 1):
            sc.wait_job(j - 64, "done", 1, limit)
        sc.submit(start, stop)


def sc_soft(sc):
    """Soft reads after failing hard steps and from the start, model-exact: payload, status,
    iterations, weights and corrected count; the wide threshold and the budget choose."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 70, 12, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    names = ["z256", "shortened", "default"]
    total = 36 if sc.enterprise else 28
    for i in range(total):
        name = names[i % 3]
        index = CODE_INDEX[name]
        kind = (i // 3) % 4
        if kind == 0:
            start_soft(sc, name, want=OK, senses=7 if sc.enterprise and i % 2 else 3)
        elif kind == 1:
            start_soft(sc, name, want=UNCORRECTABLE, senses=7 if sc.enterprise and i % 2 else 3,
                       aged_choices=((2e-2, 1.0), (3e-2, 1.0)))
        elif kind == 2:
            tries = int(sc.rng.integers(1, 4))
            budget = int(sc.rng.choice([31, 31, 12, 8, 6, 5, 4]))
            sc.read_job(name, [("fail",)] * tries, code_index=index, budget=budget)
        else:
            sc.read_job(name, None, code_index=index, retries=8, budget=31,
                        aged=(float(sc.rng.choice([3e-3, 6e-3])), 1.0))
    # budgets with no room for a soft read, room for 3 senses and room for 7
    sc.read_job("z256", [("fail",)] * 3, budget=3)
    sc.read_job("z256", [("fail",)] * 3, budget=4)
    sc.read_job("z256", [("fail",)] * 3, budget=2, retries=2)
    if sc.enterprise:
        for budget in (6, 8, 12):
            sc.read_job("z256", [("fail",)] * 4, budget=budget, page_type=2)
    submit_chunks(sc, 0, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)

    seen = soft_jobs(sc, 0)
    require(any(st == OK for st, _, _ in seen), "a soft read that passes")
    require(any(st == UNCORRECTABLE for st, _, _ in seen), "a soft read that does not converge")
    require(any(sc.jobs[i]["outcome"]["step"] == 9 and not sc.jobs[i]["start_soft"]
                for _, _, i in seen), "a soft read after hard steps")
    require(any(sc.jobs[i]["outcome"]["status"] != OK and sc.jobs[i]["outcome"]["soft"] is None
                and sc.jobs[i]["outcome"]["step"] != 9 for i in range(sc.next_job)),
            "a job with no budget left for a soft read")
    if sc.enterprise:
        after_hard = [g for _, g, i in seen if not sc.jobs[i]["start_soft"]]
        require(3 in after_hard and 7 in after_hard, "the wide threshold choosing 3 and 7")
    else:
        sc.check_llrs(0)


def sc_soft_start(sc):
    """Start at soft: the soft wide flag, the build and the budget choose 3 or 7 senses; a
    budget under 3 ends the job without a sense; centers wrap at the offset range."""
    sc.setup(standard_codes())
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)
    cases = [
        dict(wide=0, budget=31, senses=3),
        dict(wide=1, budget=31, senses=7),
        dict(wide=1, budget=7, senses=7),
        dict(wide=1, budget=6, senses=3),
        dict(wide=0, budget=3, senses=3),
        dict(wide=1, budget=3, senses=3),
    ]
    for n, case in enumerate(cases):
        senses = case["senses"] if sc.enterprise else 3
        for name in ("z256", "shortened", "default"):
            want = OK if (n + CODE_INDEX[name]) % 3 else UNCORRECTABLE
            aged = ((4e-3, 1.0),) if want == OK else ((2e-2, 1.0), (3e-2, 1.0))
            start_soft(sc, name, want=want, senses=senses, wide=case["wide"],
                       budget=case["budget"], aged_choices=aged)
    # the group's offsets wrap at -128 and 127
    for center in (125, -126):
        senses = 7 if sc.enterprise else 3
        start_soft(sc, "z256", senses=senses, center=center, wide=1)
    # retries and stop after default play no part
    start_soft(sc, "z256", want=OK, stop_default=1)
    start_soft(sc, "shortened", want=OK, retries=5)
    # without a sense the job ends at once, with its center as the best offset
    for budget in (1, 2):
        sc.read_job("z256", [], start_soft=1, soft_wide=1, soft_center=s8(-7), budget=budget)
    submit_chunks(sc, 0, sc.next_job - 1)
    sc.wait_all()
    seen = soft_jobs(sc, 0)
    require({3, 7} <= {g for _, g, _ in seen} if sc.enterprise else {g for _, g, _ in seen} == {3},
            "both sense counts")


def alternative_tables(sc, page_type, wl_group, sense_set):
    """Tables a wrong choice would use: the other sense count, another wordline group."""
    groups = 4 if sc.enterprise else 1
    tables = [sc.llr[(page_type, 1 - sense_set, wl_group)]]
    if groups > 1:
        tables.append(sc.llr[(page_type, sense_set, (wl_group + 1) % groups)])
    tables.append(sc.llr[((page_type + 1) % 4, sense_set, wl_group)])
    return tables


def shaped(sense_set, page_type, group):
    """A table per page type, sense count and group, differing most in the weak regions."""
    if sense_set == 0:
        weak, strong = (page_type + group) % 4, 4 + (2 * page_type + 3 * group) % 6
        half = [weak, strong, strong, strong]
    else:
        weak = (page_type + 2 * group) % 3
        half = [weak, weak + 2 + group % 2, weak + 4 + page_type % 2, 8 + (page_type + group) % 6]
    return half + [-v for v in half]


def sc_soft_tables(sc):
    """LLR tables chosen by page type, sense count and wordline group, with 3-sense and
    7-sense jobs of one page type; a table written during a group applies from the next group."""
    groups = 4 if sc.enterprise else 1
    for p in range(4):
        for t in range(2):
            for g in range(groups):
                sc.llr[(p, t, g)] = shaped(t, p, g)
    sc.setup(standard_codes())
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)
    page_type = 1
    count = 20 if sc.enterprise else 10
    for i in range(count):
        senses = 7 if sc.enterprise and i % 2 else 3
        wl_group = (i // 2) % 4
        name = "default" if i % 5 == 4 else "z256"
        differs = alternative_tables(sc, page_type, wl_group if sc.enterprise else 0,
                                     int(senses == 7))
        start_soft(sc, name, senses=senses, page_type=page_type, wl_group=wl_group,
                   differs=differs, aged_choices=((4e-3, 1.0), (6e-3, 1.0)))
    submit_chunks(sc, 0, sc.next_job - 1)
    sc.wait_all()

    # the table is latched at the group's first data beat, so a write completing before that
    # beat reaches the group and one completing after it waits for the next group
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 400, 0, 100)
    senses = 7 if sc.enterprise else 3
    key = (3, int(senses == 7), 2 if sc.enterprise else 0)
    tables = [list(sc.llr[key])]
    for factor in (2, 3):
        half = [max(v // factor, 1) for v in tables[0][:4]]
        tables.append(half + [-v for v in half])
    jobs = []
    for n in (1, 1, 2):
        sc.llr[key] = tables[n]
        others = [t for m, t in enumerate(tables) if m != n]
        jobs.append(start_soft(sc, "z256", senses=senses, page_type=3, wl_group=2, stream=0,
                               differs=others, aged_choices=((4e-3, 1.0), (6e-3, 1.0))))
    sc.llr[key] = tables[0]
    sc.note("llr table written between the request and the first beat of a group")
    sc.submit(jobs[0])
    sc.wait_job(jobs[0], "nreq", 1)
    sc.llr_write(*key, tables[1])
    sc.wait_job(jobs[0], "done", 1)
    sc.note("llr table written after the first beat of a group")
    sc.submit(jobs[1])
    sc.wait_job(jobs[1], "nbeat", 1)
    sc.llr_write(*key, tables[2])
    sc.submit(jobs[2])
    sc.wait_all()


def sc_soft_miscorrect(sc):
    """Soft decodes that converge to another codeword, caught only by the CRC; the wrong
    decisions are still written."""
    sc.setup(standard_codes())
    made = 0
    for name, senses in (("z256", 3), ("default", 3), ("shortened", 7), ("z256", 7)):
        if senses == 7 and not sc.enterprise:
            senses = 3
        code = sc.banks[sc.active][CODE_INDEX[name]]
        step = sc.soft_step[0]
        center = -3
        for _ in range(100):
            wrong = sc.codeword(code) ^ sc.codeword(code)
            seen = sc.corrupt(code, wrong, int(sc.rng.integers(2, 8)))[code.shorten:]
            # every sense agrees, so every bit sits in the strongest region of its side
            pages = {o: seen for o in group_offsets(center, step, senses)}
            llr = mapper.map_llr(code, mapper.regions([seen] * senses),
                                 sc.llr_tables(0, 0)[senses])
            status, result = soft_status(code, llr)
            if status == CHECK_MISMATCH and np.array_equal(result.x, wrong):
                break
        else:
            raise RuntimeError("no soft miscorrection found")
        j = sc.read_job(name, [], code_index=CODE_INDEX[name], page_type=0, wl_group=0,
                        start_soft=1, soft_wide=int(senses == 7), soft_center=s8(center),
                        pages=pages, stream=0)
        require(sc.jobs[j]["outcome"]["status"] == CHECK_MISMATCH, "a soft miscorrection")
        made += 1
    # hard miscorrections first, then the soft read
    sc.read_job("z256", [("wrong", 2), ("wrong", 3)], stream=0)
    for _ in range(4):
        sc.read_job("z256", [("ok",)], stream=0)
    sc.submit(0, sc.next_job - 1)
    sc.wait_all()
    require(made == 4, "four soft miscorrections")


def sc_soft_nand_error(sc):
    """NAND errors inside soft groups and in a hard read before one; the group is taken to its
    end, the job completes NAND_ERROR without a write, and the tags are reused."""
    sc.setup(standard_codes())
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    beats = 40
    senses = 7 if sc.enterprise else 3
    for position, beat in ((0, beats - 1), (1, 0), (2, 17), (senses - 1, beats - 1)):
        start_soft(sc, "z256", senses=senses, want=OK, err=(position, beat), stream=0)
    start_soft(sc, "default", senses=3, want=OK, err=(1, 143), wide=0,
               stream=sc.streams - 1)
    # hard steps, then an error at the soft group's second sense
    sc.read_job("z256", [("fail",), ("fail",)], stream=0, err=(3, 5))
    # an error in a hard read ends the job before its soft read
    sc.read_job("z256", [("fail",), ("fail",)], stream=0, err=(1, 20))
    for _ in range(4):
        start_soft(sc, "z256", want=OK)
    sc.submit(0, sc.next_job - 1)
    sc.wait_all()
    for tag in (0, 1, 5):
        start_soft(sc, "z256", want=OK, tag=tag)
    sc.submit(sc.next_job - 3, sc.next_job - 1)
    sc.wait_all()


def sc_soft_abort(sc):
    """Aborts at each stage of a soft read, each tag reused at once: senses outstanding, merging,
    loading, decoding, draining and checked with writes held, writing."""
    sc.setup(standard_codes())
    senses = 7 if sc.enterprise else 3
    beats = 40
    tag = 50

    def reuse():
        j = start_soft(sc, "z256", want=OK, senses=senses, tag=tag, stream=0)
        sc.submit(j)
        sc.wait_job(j, "done", 1)

    def aborted(stage, what, count, delay=0, hold=False):
        sc.note(f"abort while {stage}")
        sc.cmd("ignored_mark")
        j = start_soft(sc, "z256", want=OK, senses=senses, tag=tag, stream=0,
                       aged_choices=((3e-3, 1.0),))
        sc.override(j, ABORTED, ABORT_FIELDS)
        if hold:
            sc.cmd("hold_writes", 1)
        sc.submit(j)
        sc.wait_job(j, what, count)
        if delay:
            sc.cmd("wait_cycles", delay)
        sc.cmd("abort", tag)
        if hold:
            sc.cmd("wait_cycles", 40)
            sc.cmd("hold_writes", 0)
        sc.wait_job(j, "done", 1)
        sc.cmd("expect_ignored", j)
        # a group once started is sensed whole
        sc.cmd("expect_reqs", j, senses)
        reuse()

    # waiting to sense, with the stream held so the group has not started on the port
    sc.note("abort while waiting to sense")
    sc.cmd("hold_nand", 0, 1)
    j = start_soft(sc, "z256", want=OK, senses=senses, tag=tag, stream=0)
    sc.override(j, ABORTED, ABORT_FIELDS)
    sc.submit(j)
    sc.cmd("wait_cycles", 500)
    sc.cmd("abort", tag)
    sc.cmd("wait_cycles", 50)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_job(j, "done", 1)
    reuse()

    sc.cmd("cfg_nand", 0, 300, 0, 100)
    aborted("senses outstanding", "nreq", 1)
    sc.cmd("cfg_nand", 0, 20, 0, 100)
    aborted("merging", "nbeat", beats + 10)
    aborted("loading", "nbeat", (senses - 1) * beats + 20)
    aborted("decoding", "nlast", senses, delay=30)
    # held writes keep the completion from being queued while the decode, drain and check go on
    for delay in (150, 300, 450, 600, 900, 1500):
        aborted(f"draining or checked, {delay} cycles after the group", "nlast", senses,
                delay=delay, hold=True)

    # while writing, the write finishes and the abort wins unless the completion was queued first
    sc.cmd("cfg_axi", 30, 20, 30)
    for count in (1, 4):
        sc.cmd("ignored_mark")
        j = start_soft(sc, "z256", want=OK, senses=senses, tag=tag, stream=0)
        sc.allow(j, ABORTED)
        sc.submit(j)
        sc.wait_job(j, "w", count)
        sc.cmd("abort", tag)
        sc.wait_job(j, "done", 1)
        sc.cmd("expect_ignored", j)
        sc.cmd("cfg_axi", 100, 0, 0)
        reuse()
        sc.cmd("cfg_axi", 30, 20, 30)
    sc.cmd("cfg_axi", 100, 0, 0)

    # a soft read after hard steps, aborted in its group
    sc.note("abort in the soft group of a job with hard steps")
    j = sc.read_job("z256", [("fail",), ("fail",)], stream=0, tag=tag)
    sc.override(j, ABORTED, ABORT_FIELDS)
    sc.submit(j)
    sc.wait_job(j, "nbeat", 2 * beats + 25)
    sc.cmd("abort", tag)
    sc.wait_job(j, "done", 1)
    reuse()
    sc.wait_all()


def sc_soft_flip(sc):
    """A bank flip while soft jobs wait in the ring: jobs before the flip point decode with the
    old bank's code, later ones with the new bank's."""
    z256 = load_code("z256")
    other = variant(z256, "z256")
    sc.setup({0: z256, 1: load_code("shortened")})
    sc.load_bank(0, {0: other})
    sc.cmd("hold_nand", 0, 1)
    running = [start_soft(sc, "z256", want=OK, stream=0) for _ in range(3)]
    sc.submit(running[0], running[-1])
    sc.cmd("wait_cycles", 500)
    sc.apbw(REG_CTRL, 0)
    queued = [start_soft(sc, "z256", want=OK, stream=0) for _ in range(3)]
    sc.submit(queued[0], queued[-1])
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x3, 0x3)
    new = [start_soft(sc, "z256", want=OK, stream=0, bank=0) for _ in range(3)]
    sc.submit(new[0], new[-1])
    sc.apbw(REG_CTRL, 1)
    sc.cmd("wait_cycles", 1000)
    sc.apbr(REG_SQ_HEAD, 9, 0xFFF)
    sc.apbr(REG_CT_CTRL, 0x0, 0x3)
    sc.apbr(REG_CT_COUNT, 3 | (6 << 16))
    sc.apbw(REG_CT_ADDR, 0x0001_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_all()
    sc.apbr(REG_CT_COUNT, 0)
    sc.active = 0
    # each group decodes otherwise under the other bank's code, so a job on the wrong bank is seen
    for idx in running + queued + new:
        soft = sc.jobs[idx]["outcome"]["soft"]
        wrong = other if idx in running + queued else z256
        status, result = soft_status(wrong, soft.llr)
        require(status != OK or not np.array_equal(result.x, soft.decode.x),
                "groups that the other bank's code decodes otherwise")


def sc_soft_reset(sc):
    """Reset in mid-soft-read, a register write in the first cycle after it, and soft jobs
    submitted as soon as the block is set up again."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 60, 10, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    senses = 7 if sc.enterprise else 3
    for i in range(12):
        if i % 3 == 2:
            sc.read_job("z256", [("fail",)])
        else:
            start_soft(sc, ("z256", "default")[i % 2], senses=senses)
    sc.submit(0, 11)
    sc.wait_job(1, "nlast", 2)
    sc.cmd("wait_cycles", 60)
    sc.cmd("reset", 4, 2)
    sc.setup(standard_codes())
    first = sc.next_job
    for i in range(8):
        start_soft(sc, ("z256", "shortened")[i % 2], senses=senses, tag=i)
    sc.submit(first, sc.next_job - 1)
    sc.wait_job(first + 2, "nlast", 1)
    sc.cmd("wait_cycles", 200)
    sc.cmd("reset", 3, 1)
    sc.setup(standard_codes())
    first = sc.next_job
    for i in range(8):
        start_soft(sc, "z256", senses=senses, tag=i)
    sc.read_job("z256", [("fail",), ("ok",)], tag=9)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()


def sc_soft_mixed(sc):
    """Both streams into both soft cores at once, with hard decodes and checks in between."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 80, 6, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 10, 0, 100)
    total = 72
    for i in range(total):
        stream = i % 2
        kind = (i // 2) % 4
        name = ("z256", "default", "shortened")[i % 3]
        if kind == 0:
            sc.read_job(name, [("ok",)], code_index=CODE_INDEX[name], stream=stream)
        elif kind == 1:
            start_soft(sc, name, senses=3, stream=stream)
        elif kind == 2:
            start_soft(sc, name, senses=7, stream=stream)
        else:
            sc.read_job(name, [("fail",), ("ok",)], code_index=CODE_INDEX[name],
                        stream=stream)
    submit_chunks(sc, 0, total - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sdec_cycles(sc, cores):
    sc.setup(standard_codes())
    count = 12 * cores
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 4, 0, 100)
    for i in range(count):
        start_soft(sc, "default", want=OK, iterations=5, senses=3, wide=0, center=-4,
                   page_type=0, wl_group=0, stream=i % sc.streams,
                   aged_choices=((3e-3, 1.0),))
    sc.submit(0, count - 1)
    sc.wait_all()
    sc.cmd("measure", 2 * cores, count - 1, 1700, 1, cores)


def sc_sdec_cycles(sc):
    """Back-to-back start-at-soft default-code reads of five iterations, NAND at full rate."""
    sdec_cycles(sc, 1)


def sc_sdec_cycles_enterprise(sc):
    """The same with both streams feeding both soft cores."""
    require(sc.enterprise, "the enterprise build")
    sdec_cycles(sc, 2)


def sc_nand_fault(sc):
    """Data beats whose echoed tag differs from the head request, and last flags on the wrong
    beat: the job of the head request completes NAND_ERROR, and the beat count ends the page."""
    sc.setup(standard_codes())
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    beats = 40
    for kind in (FAULT_TAG, FAULT_EXTRA_LAST, FAULT_MOVED_LAST):
        for beat in (0, 13, beats - 1):
            if kind != FAULT_TAG and beat == beats - 1:
                continue
            sc.read_job("z256", [("ok",)], stream=0, fault=(0, kind, beat))
        sc.read_job("z256", [("fail",), ("ok",)], stream=0, fault=(1, kind, 7))
        start_soft(sc, "z256", want=OK, stream=0, fault=(1, kind, 20))
        for _ in range(2):
            sc.read_job("z256", [("ok",)], stream=0)
    for _ in range(4):
        sc.read_job("z256", [("ok",)])
    submit_chunks(sc, 0, sc.next_job - 1)
    sc.wait_all()
    for tag in (0, 1, 2):
        sc.read_job("z256", [("ok",)], tag=tag, stream=0)
    sc.submit(sc.next_job - 3, sc.next_job - 1)
    sc.wait_all()


def sc_uc3(sc, widest=False):
    """Retention-aged plant pages read at 1.0% by their default read, through the whole flow."""
    if widest and not sc.enterprise:
        raise RuntimeError("the 15-sense flow runs in the enterprise build only")
    first = sc.args.uc3_first
    count = sc.args.uc3_pages
    sc.offsets = [[s8(v) for v in row] for row in uc3.OFFSETS]
    sc.wide = [uc3.WIDE] * 4
    sc.soft_step = [uc3.SOFT_STEP] * 4
    sc.setup(standard_codes())
    if widest:
        for page_type, group in sc.llr_widest:
            sc.llr_widest[(page_type, group)] = list(uc3.WIDEST_TABLES[page_type])
        sc.widest_tables([uc3.WIDEST] * 4, uc3.WIDEST_STEPS)
    sc.cmd("report_cpl", 1)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 0, 100)
    code, specs = uc3.page_specs(count, first)
    cells = [(spec, uc3.make_cell(code, spec)) for spec in specs]
    caches = uc3.hard_reads(code, [(spec, cell) for spec, (_, cell) in cells])
    pages = []
    seven_recovered = widest_reads = 0
    for (spec, (word, cell)), cache in zip(cells, caches):
        j = sc.read_job("default", [], code_index=2, retries=uc3.RETRIES, budget=uc3.BUDGET,
                        page_type=spec["page_type"], wl_group=spec["wl_group"],
                        stream=spec["index"] % sc.streams, word=word, cell=cell,
                        hard_cache=cache)
        outcome = sc.jobs[j]["outcome"]
        if widest:
            # the registers written above must give the flow of make uc3-model
            model_result = uc3.run_page(code, spec, cell, cache, True, widest=True)
            if (outcome["status"], outcome["senses"], outcome["final"], outcome["offsets"]) != (
                    model_result.status, model_result.senses, model_result.final_weight,
                    [o & 0xFF for o in model_result.offsets_sensed]):
                raise RuntimeError(f"page {spec['index']}: generator and 15-sense model differ")
            # a widest threshold of zero and a budget of 31 leave every soft read at 15 senses
            if outcome["soft"] is not None and outcome["soft"].senses != 15:
                raise RuntimeError(f"page {spec['index']}: soft read of "
                                   f"{outcome['soft'].senses} senses in the 15-sense flow")
            seven = uc3.run_page(code, spec, cell, cache, True)
            seven_recovered += seven.status == OK
            widest_reads += outcome["soft"] is not None and outcome["soft"].senses == 15
        pages.append(dict(spec, job=j, offsets=[signed8(o) for o in outcome["offsets"]],
                          status=outcome["status"], final=outcome["final"]))
    submit_chunks(sc, 0, sc.next_job - 1, limit=1_500_000)
    sc.wait_all(1_500_000)
    build = "widest" if widest else "enterprise" if sc.enterprise else "client"
    manifest = dict(build=build, first=first, pages=pages)
    if widest:
        manifest["seven_recovered"] = seven_recovered
    with open(sc.out / "uc3.json", "w") as handle:
        json.dump(manifest, handle, indent=1)
    recovered = sum(page["status"] == OK for page in pages)
    print(f"uc3 {build}: {recovered}/{len(pages)} recovered by the model, pages {first} to "
          f"{first + len(pages) - 1}")
    if widest:
        print(f"uc3 widest: 15-sense reads {widest_reads}, 7-sense flow {seven_recovered}/"
              f"{len(pages)} recovered by the model")


def sc_uc3_widest(sc):
    """The same pages in the 15-sense flow of the enterprise build."""
    sc_uc3(sc, widest=True)


SOFT_SCENARIOS = {
    "soft": sc_soft,
    "soft_start": sc_soft_start,
    "soft_tables": sc_soft_tables,
    "soft_miscorrect": sc_soft_miscorrect,
    "soft_nand_error": sc_soft_nand_error,
    "soft_abort": sc_soft_abort,
    "soft_flip": sc_soft_flip,
    "soft_reset": sc_soft_reset,
    "soft_mixed": sc_soft_mixed,
    "sdec_cycles": sc_sdec_cycles,
    "sdec_cycles_enterprise": sc_sdec_cycles_enterprise,
    "nand_fault": sc_nand_fault,
    "uc3": sc_uc3,
    "uc3_widest": sc_uc3_widest,
}
