"""Top-level scenarios that mix what the other tests take one at a time."""

import copy

from gen_top import (ABORT_FIELDS, ABORTED, CQ_BASE, NAND_TIMEOUT_RESET, OK, REG_CQ_TAIL,
                     REG_CT_ADDR, REG_CT_COUNT, REG_CT_CTRL, REG_CT_DATA, REG_CTRL,
                     REG_NAND_TIMEOUT, REG_SQ_HEAD, REG_STATUS, SQ_BASE, UNCORRECTABLE, load_code,
                     standard_codes, variant)
from grl_model.stats import Stats
from sc_encode import encode_job, write_encodes
from sc_soft import require, start_soft, submit_chunks
from sc_stats import (CLEAR, SNAPSHOT, STATS_CTRL, aborted_decodes, bounds, compare_all, control,
                      feed_range, read, round_jobs, run_round, traffic_config)
from sc_tmo import DIE_STOP, LIMIT, die, finish, leak_check, recover, tmo_setup

TAGS = 64
BEATS = 40


def hold(sc, value):
    for s in range(sc.streams):
        sc.cmd("hold_nand", s, value)


def mixed_job(sc, n, encode=True, **fields):
    """Hard, retry, soft and encode jobs in turn, each model-exact."""
    senses = 7 if sc.enterprise and n % 2 else 3
    kind = n % 8 if encode else n % 7
    if kind in (0, 4):
        return sc.read_job("z256", [("ok",)], **fields)
    if kind == 1:
        return sc.read_job("z256", [("fail",), ("ok",)], **fields)
    if kind == 2:
        return start_soft(sc, "z256", want=OK, senses=senses, **fields)
    if kind == 3:
        return sc.read_job("default", [("ok",)], code_index=2, **fields)
    if kind == 5:
        return start_soft(sc, "z256", want=UNCORRECTABLE, senses=senses,
                          aged_choices=((2e-2, 1.0), (3e-2, 1.0)), **fields)
    if kind == 6:
        return sc.read_job("shortened", [("fail",), ("fail",)], code_index=1, **fields)
    return encode_job(sc, "z256", **fields)


def slow_host(sc, rounds, off, on):
    """A host that leaves the completion ring full most of the time."""
    for _ in range(rounds):
        sc.cmd("consumer", 0)
        sc.cmd("wait_cycles", off)
        sc.cmd("consumer", 1)
        sc.cmd("wait_cycles", on)


def sc_tags_full(sc):
    """Every tag in flight with a completion ring of 8 entries that the host drains only in
    short bursts, and AXI reads and writes with latency and backpressure. The second wave reuses
    each tag as soon as its job has completed, while the host stays slow."""
    sc.setup(standard_codes(), sq_n=8, cq_n=3)
    sc.cmd("cfg_axi", 60, 48, 25)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    # encode jobs need no sense, so the held wave has none and keeps every tag
    hold(sc, 1)
    for n in range(TAGS):
        mixed_job(sc, n, encode=False, tag=n)
    sc.submit(0, TAGS - 1)
    sc.cmd("wait_cycles", 6000)
    sc.apbr(REG_STATUS, TAGS << 8, 0x7F07)
    sc.apbr(REG_SQ_HEAD, TAGS, 0xFFF)

    # the host stops consuming: 7 entries fill the ring and the other completions wait
    sc.cmd("consumer", 0)
    hold(sc, 0)
    sc.cmd("wait_cycles", 40000)
    sc.apbr(REG_STATUS, (TAGS - 7) << 8, 0x7F07)
    sc.apbr(REG_CQ_TAIL, 0x1_0007, 0x1_0FFF)
    slow_host(sc, 12, 1500, 150)
    sc.cmd("consumer", 1)

    # second wave, with job n reusing the tag of job n - 64 once that one completed
    first = sc.next_job
    for n in range(TAGS):
        mixed_job(sc, n + 3)
    for start in range(first, first + TAGS, 8):
        for j in range(start, start + 8):
            sc.wait_job(j - TAGS, "done", 1, 400000)
        sc.submit(start, start + 7)
        slow_host(sc, 1, 800, 100)
    sc.wait_all(1_000_000)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)
    sc.apbr(REG_SQ_HEAD, 2 * TAGS, 0xFFF)
    write_encodes(sc)


def aborted_soft(sc, stage, what, count, delay=0, stream=0, bank=None):
    """A start-at-soft job aborted after a given progress; it must end ABORTED with its whole
    group sensed, since a group once started is sensed whole."""
    senses = 7 if sc.enterprise else 3
    sc.note(f"abort while {stage}")
    sc.cmd("ignored_mark")
    fields = {} if bank is None else dict(bank=bank)
    j = start_soft(sc, "z256", want=OK, senses=senses, stream=stream,
                   aged_choices=((3e-3, 1.0),), **fields)
    sc.override(j, ABORTED, ABORT_FIELDS)
    sc.submit(j)
    sc.wait_job(j, what, count)
    if delay:
        sc.cmd("wait_cycles", delay)
    sc.cmd("abort", sc.jobs[j]["tag"])
    sc.wait_job(j, "done", 1)
    sc.cmd("expect_ignored", j)
    sc.cmd("expect_reqs", j, senses)
    return j


def background(sc, count, stream, bank=None):
    first = sc.next_job
    fields = {} if bank is None else dict(bank=bank)
    for n in range(count):
        if n % 3 == 0:
            sc.read_job("z256", [("fail",), ("ok",)], stream=stream, **fields)
        else:
            start_soft(sc, "z256", want=OK, senses=7 if sc.enterprise and n % 2 else 3,
                       stream=stream, **fields)
    return first, sc.next_job - 1


def sc_soft_abort_mix(sc):
    """Soft reads aborted while waiting, sensing, decoding, writing and after completion, while a
    code-table flip is pending and then taken, with background traffic on every stream; then
    soft reads caught by a NAND time-out with an abort a few cycles after it, and a flip back
    while caught and aborted jobs still hold the old bank."""
    z256 = load_code("z256")
    other = variant(z256, "z256")
    shortened, default = load_code("shortened"), load_code("default")
    # the held streams below would time out at the short limit, which is set later
    tmo_setup(sc, limit=NAND_TIMEOUT_RESET)
    sc.load_bank(0, {0: other, 1: shortened, 2: default})
    senses = 7 if sc.enterprise else 3
    far = sc.streams - 1

    # jobs queued behind held streams, a flip written with fetch stopped, and jobs on the new
    # bank behind the flip point
    hold(sc, 1)
    old_first, _ = background(sc, 4, far)
    waiting = start_soft(sc, "z256", want=OK, senses=senses, stream=0)
    sc.override(waiting, ABORTED, ABORT_FIELDS)
    sc.submit(old_first, waiting)
    sc.cmd("wait_cycles", 1500)
    sc.apbw(REG_CTRL, 0)
    queued_first, queued_last = background(sc, 3, 0)
    sc.submit(queued_first, queued_last)
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x3, 0x3)
    new_first, new_last = background(sc, 4, far, bank=0)
    sc.submit(new_first, new_last)
    sc.apbw(REG_CTRL, 1)
    sc.cmd("wait_cycles", 1500)
    sc.apbr(REG_CT_CTRL, 0x0, 0x3)
    old_jobs = queued_last - old_first + 1
    sc.apbr(REG_CT_COUNT, (new_last - new_first + 1) | (old_jobs << 16))
    sc.cmd("ignored_mark")
    sc.cmd("abort", sc.jobs[waiting]["tag"])
    sc.cmd("wait_cycles", 50)
    hold(sc, 0)
    sc.wait_job(waiting, "done", 1)
    sc.cmd("expect_ignored", waiting)

    # each soft phase aborted on the new bank while the old bank's jobs still run
    sc.cmd("cfg_nand", 0, 300, 0, 100)
    aborted_soft(sc, "senses outstanding", "nreq", 1, bank=0)
    sc.cmd("cfg_nand", 0, 20, 0, 100)
    aborted_soft(sc, "merging", "nbeat", BEATS + 10, bank=0)
    aborted_soft(sc, "decoding", "nlast", senses, delay=30, bank=0)
    sc.wait_all()
    sc.apbr(REG_CT_COUNT, 0)

    # while writing, the abort wins unless the completion was queued first
    sc.cmd("cfg_axi", 30, 20, 30)
    for count in (1, 3):
        sc.cmd("ignored_mark")
        j = start_soft(sc, "z256", want=OK, senses=senses, stream=0, bank=0)
        sc.allow(j, ABORTED)
        sc.submit(j)
        sc.wait_job(j, "w", count)
        sc.cmd("abort", sc.jobs[j]["tag"])
        sc.wait_job(j, "done", 1)
        sc.cmd("expect_ignored", j)
    sc.cmd("cfg_axi", 100, 0, 0)

    # after completion the abort is ignored and counted
    j = start_soft(sc, "z256", want=OK, senses=senses, stream=0, bank=0)
    sc.submit(j)
    sc.wait_job(j, "done", 1)
    sc.cmd("ignored_mark")
    sc.cmd("abort", sc.jobs[j]["tag"])
    sc.cmd("expect_ignored", j)
    sc.wait_all()
    sc.active = 0

    # bank 1 is idle and inactive, so it takes the variant's opposite for the flip back
    sc.load_bank(1, {0: z256, 1: shortened, 2: default})
    sc.apbr(REG_CT_COUNT, 0)

    sc.apbw(REG_NAND_TIMEOUT, LIMIT)
    sc.apbr(REG_NAND_TIMEOUT, LIMIT, 0xFF_FFFF)
    sc.limit = LIMIT

    # a soft group caught by the time-out, aborted a few cycles after it: exactly one of
    # ABORTED and an ignored abort, and ABORTED when the abort came first
    faults = 0
    for after, cycles in ((0, 6), (1, 2), (1, 45), (1, 200)):
        sc.note(f"time-out at soft sense 1, abort {'after' if after else 'before'} it by "
                f"{cycles} cycles")
        sc.cmd("ignored_mark")
        die(sc, far, DIE_STOP, 1, 10)
        j = start_soft(sc, "z256", want=OK, senses=senses, stream=far)
        sc.time_out(j, 1)
        sc.allow(j, ABORTED)
        sc.submit(j)
        sc.cmd("abort_near", far, sc.jobs[j]["tag"], after, cycles, j)
        sc.wait_job(j, "done", 1, 4 * sc.limit + 20000)
        sc.cmd("abort_order", j, far)
        sc.cmd("expect_ignored", j)
        recover(sc, far)
        faults += 1

    # a caught soft job and an aborted one still hold bank 0 when the flip back is written, and
    # the jobs behind the flip point decode with bank 1's code
    sc.note("flip back with a caught and an aborted job on the old bank")
    if sc.enterprise:
        busy_first, busy_last = background(sc, 6, 0)
    die(sc, far, DIE_STOP, 2, 5)
    caught = start_soft(sc, "z256", want=OK, senses=senses, stream=far)
    sc.time_out(caught, 2)
    sc.submit(caught)
    if sc.enterprise:
        sc.submit(busy_first, busy_last)
    sc.wait_job(caught, "nbeat", 2 * BEATS + 5)
    stopped = start_soft(sc, "z256", want=OK, senses=senses, stream=0 if sc.enterprise else far)
    sc.override(stopped, ABORTED, ABORT_FIELDS)
    sc.submit(stopped)
    sc.cmd("wait_cycles", 100)
    sc.apbw(REG_CT_CTRL, 1)
    # in the client build stream 0 is the one in fault, which would refuse these jobs
    after_first, after_last = background(sc, 3, 0, bank=1)
    if sc.enterprise:
        sc.submit(after_first, after_last)
    sc.cmd("abort", sc.jobs[stopped]["tag"])
    # bank 0 is referenced, so a write to it is refused whatever the flip did
    sc.apbw(REG_CT_ADDR, 0x0000_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    recover(sc, far)
    faults += 1
    if not sc.enterprise:
        sc.submit(after_first, after_last)
    sc.wait_all()
    sc.active = 1
    sc.apbr(REG_CT_CTRL, 0x2, 0x3)
    sc.apbr(REG_CT_COUNT, 0)
    leak_check(sc)
    finish(sc, {far: faults})


def sc_stats_clear(sc):
    """Snapshots and clears while jobs run: a clear with every job of a round held before its
    first sense is exact, aborts in decodes run beside hard traffic, and a clear in the middle
    of a round leaves counts between zero and the round's own."""
    sc.setup(standard_codes())
    traffic_config(sc)
    model = Stats(sc.streams)
    run_round(sc, model, hard=6)

    # held before their first sense, the next round's jobs have no counted event yet
    hold(sc, 1)
    first, last = round_jobs(sc, hard=6, extras=False)
    sc.submit(first, last)
    sc.cmd("wait_cycles", 4000)
    sc.apbr(REG_STATUS, (last - first + 1) << 8, 0x7F07)
    control(sc, model, SNAPSHOT | CLEAR)
    compare_all(sc, model)
    hold(sc, 0)
    sc.wait_all()
    feed_range(model, sc, first, last)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)

    # hard traffic with aborted hard and soft decodes among it. Only the aborted soft read
    # reaches a record, so the records do not depend on order.
    control(sc, model, CLEAR)
    first, last = round_jobs(sc, hard=16, soft=False, extras=False)
    sc.submit(first, last)
    aborted_decodes(sc, model)
    sc.wait_all()
    feed_range(model, sc, first, last)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)

    # a clear and a snapshot written while a round completes
    control(sc, model, CLEAR)
    before = copy.deepcopy(model)
    before.control(True, False)
    first, last = round_jobs(sc, hard=10, extras=False)
    sc.submit(first, last)
    sc.wait_job(first + 6, "done", 1)
    sc.apbw(STATS_CTRL, SNAPSHOT | CLEAR)
    sc.wait_job(first + 10, "done", 1)
    sc.apbw(STATS_CTRL, SNAPSHOT)
    sc.wait_all()
    feed_range(model, sc, first, last)
    after = copy.deepcopy(model)
    after.control(True, False)
    compare_all(sc, after, bounds(before, after))
    require(after.snap["scalars"]["jobs"] == last - first + 1, "every job of the round counted")

    # once quiet, a clear is exact again
    control(sc, model, CLEAR)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)
    job = read(sc, "z256", [("fail",), ("ok",)], stream=0)
    sc.submit(job)
    sc.wait_all()
    feed_range(model, sc, job, job)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)
    write_encodes(sc)




def sc_rings_edge(sc):
    """Rings whose bases sit just below a 4 KiB boundary, so fetch bursts and completion writes
    split there and at the ring's end, then the smallest rings of one usable entry, then the
    largest rings of 4,096 entries."""
    sq_base = SQ_BASE + 0x1000 - 5 * 32
    cq_base = CQ_BASE + 0x1000 - 3 * 32
    sc.setup(standard_codes(), sq_n=4, cq_n=4)
    sc.apbw(REG_CTRL, 0)
    sc.cmd("rings", sq_base, 6, cq_base, 4)
    sc.apbw(REG_CTRL, 1)
    sc.cmd("cfg_axi", 70, 24, 20)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)
    first = sc.next_job
    for n in range(80):
        mixed_job(sc, n)
    # chunks of uneven length start fetch bursts at every place in the ring
    start = first
    for size in (1, 3, 17, 2, 9, 16, 5, 11, 7, 9):
        stop = start + size - 1
        for j in range(max(start, first + TAGS), stop + 1):
            sc.wait_job(j - TAGS, "done", 1)
        sc.submit(start, stop)
        start = stop + 1
    require(start == sc.next_job, "every job submitted")
    sc.wait_all()
    sc.apbr(REG_SQ_HEAD, 80 % 64, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0, 0x1_0FFF)

    # one usable entry in each ring: every job waits for the previous one's slot
    sc.apbw(REG_CTRL, 0)
    sc.cmd("rings", sq_base + 0x40, 1, cq_base + 0x40, 1)
    sc.apbw(REG_CTRL, 1)
    first = sc.next_job
    for n in range(12):
        mixed_job(sc, n)
    for j in range(first, sc.next_job):
        sc.submit(j)
    sc.wait_all()
    sc.apbr(REG_SQ_HEAD, 0, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0x1_0000, 0x1_0FFF)

    # the largest rings, based 1 KiB below a boundary
    sc.apbw(REG_CTRL, 0)
    sc.cmd("rings", SQ_BASE + 0x10_0000 - 0x400, 12, CQ_BASE + 0x10_0000 - 0x400, 12)
    sc.apbw(REG_CTRL, 1)
    first = sc.next_job
    for n in range(72):
        mixed_job(sc, n + 5)
    submit_chunks(sc, first, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_SQ_HEAD, 72, 0xFFF)
    sc.apbr(REG_CQ_TAIL, (1 << 16) | 72, 0x1_0FFF)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)
    write_encodes(sc)


def sc_abort_storm(sc):
    """Half the tags aborted back to back while every tag is in flight, in every phase of hard,
    soft and encode jobs, among aborts of tags already done; each aborted job ends ABORTED or as
    the model says, and every tag then runs a clean job."""
    sc.setup(standard_codes(), sq_n=8, cq_n=4)
    sc.cmd("cfg_axi", 60, 30, 20)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    for n in range(TAGS):
        mixed_job(sc, n, tag=n)
    sc.submit(0, TAGS - 1)
    sc.wait_job(TAGS // 2, "nreq", 1)
    sc.cmd("wait_cycles", 1500)
    for tag in sc.rng.permutation(TAGS):
        if tag % 2:
            sc.allow(int(tag), ABORTED)
            sc.cmd("abort", int(tag))
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)
    first = sc.next_job
    for n in range(TAGS):
        mixed_job(sc, n + 1)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)
    write_encodes(sc)


def sc_cq_full_abort(sc):
    """Aborts while the completion ring is full: of jobs whose payload is written and whose
    completion waits in the block or sits in the ring, and of jobs still decoding, which must
    end ABORTED. The last abort of a finished job is checked for its one outcome after the host
    has drained the ring."""
    sc.setup(standard_codes(), cq_n=2)
    sc.cmd("cfg_axi", 80, 10, 10)
    sc.cmd("consumer", 0)
    done = [sc.read_job("z256", [("ok",)], stream=0) for _ in range(8)]
    sc.submit(done[0], done[-1])
    for j in done:
        sc.wait_job(j, "w", sc.jobs[j]["beats"])
    sc.cmd("wait_cycles", 400)
    # three entries fill the ring, and their tags are free
    sc.apbr(REG_STATUS, 5 << 8, 0x7F07)
    for j in done:
        sc.allow(j, ABORTED)
        if j == done[-1]:
            sc.cmd("ignored_mark")
        sc.cmd("abort", sc.jobs[j]["tag"])

    # jobs behind the full ring aborted while decoding
    running = []
    for n in range(3):
        if n < 2:
            j = start_soft(sc, "z256", want=OK, senses=7 if sc.enterprise else 3, stream=0)
        else:
            j = sc.read_job("z256", [("fail",), ("ok",)], stream=0)
        running.append(j)
        sc.override(j, ABORTED, ABORT_FIELDS)
        sc.submit(j)
        sc.wait_job(j, "nlast", len(sc.jobs[j]["senses"]))
        sc.cmd("wait_cycles", 30)
        sc.cmd("abort", sc.jobs[j]["tag"])
        sc.cmd("wait_cycles", 2000)
    sc.cmd("consumer", 1)
    sc.wait_all()
    sc.cmd("expect_ignored", done[-1])
    for j in running:
        sc.cmd("expect_reqs", j, len(sc.jobs[j]["senses"]))
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)
    first = sc.next_job
    for j in done + running:
        sc.read_job("z256", [("fail",), ("ok",)], tag=sc.jobs[j]["tag"])
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()


def sc_tmo_crowd(sc):
    """A NAND time-out with 40 jobs queued behind the caught one on its stream and the host not
    consuming: every queued job is refused or caught at its first sense, the clear waits for
    all of them, and in the enterprise build the other stream's traffic completes model-exact
    meanwhile. Every tag is reused afterwards."""
    tmo_setup(sc, cq_n=3)
    stream = 0
    die(sc, stream, DIE_STOP, 0, 9)
    caught = sc.read_job("z256", [("ok",)], stream=stream)
    sc.time_out(caught, 0)
    sc.submit(caught)
    sc.wait_job(caught, "nbeat", 9)
    sc.cmd("consumer", 0)
    crowd_first = sc.next_job
    for n in range(40):
        if n % 4 == 1:
            j = start_soft(sc, "z256", want=OK, senses=7 if sc.enterprise and n % 8 == 1 else 3,
                           stream=stream)
        else:
            j = sc.read_job("z256", [("fail",), ("ok",)] if n % 4 == 2 else [("ok",)],
                            stream=stream)
        sc.time_out_any(j, 0, 0)
    crowd_last = sc.next_job - 1
    if sc.enterprise:
        other_first, other_last = background(sc, 12, 1)
    sc.submit(crowd_first, crowd_last)
    if sc.enterprise:
        sc.submit(other_first, other_last)
    sc.cmd("wait_fault", stream, 4 * sc.limit + 20000)
    sc.cmd("wait_cycles", 500)
    sc.cmd("consumer", 1)
    recover(sc, stream)
    sc.wait_all()
    reuse_first = sc.next_job
    for j in range(crowd_first, crowd_last + 1):
        sc.read_job("z256", [("ok",)], stream=stream, tag=sc.jobs[j]["tag"])
    sc.submit(reuse_first, sc.next_job - 1)
    sc.wait_all()
    leak_check(sc)
    finish(sc, {stream: 1})


def sc_tags_reset(sc):
    """Reset with 64 jobs submitted, 7 of them in the full completion ring and the others in
    flight, then a full wave of jobs on every tag: nothing of the jobs from before the reset is
    written or completed after it."""
    sc.setup(standard_codes(), sq_n=8, cq_n=3)
    sc.cmd("cfg_axi", 60, 24, 20)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    sc.cmd("consumer", 0)
    for n in range(TAGS):
        mixed_job(sc, n, tag=n)
    sc.submit(0, TAGS - 1)
    sc.cmd("wait_cycles", 30000)
    sc.apbr(REG_CQ_TAIL, 0x1_0007, 0x1_0FFF)
    sc.cmd("reset", 4, 1)
    for reg in (REG_CTRL, REG_STATUS, REG_SQ_HEAD, REG_CQ_TAIL, REG_CT_COUNT):
        sc.apbr(reg, 0)
    sc.setup(standard_codes(), sq_n=8, cq_n=3)
    sc.cmd("consumer", 1)
    first = sc.next_job
    for n in range(TAGS):
        mixed_job(sc, n + 2)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)
    write_encodes(sc)


MIX_SCENARIOS = {
    "tags_full": sc_tags_full,
    "soft_abort_mix": sc_soft_abort_mix,
    "stats_clear": sc_stats_clear,
    "rings_edge": sc_rings_edge,
    "abort_storm": sc_abort_storm,
    "cq_full_abort": sc_cq_full_abort,
    "tmo_crowd": sc_tmo_crowd,
    "tags_reset": sc_tags_reset,
}
