"""Top-level scenarios of the NAND channel time-out: dies that stop answering, with expected
completions from the time-out rules of the sequence model."""

from gen_top import (ABORTED, OK, REG_CT_COUNT, REG_INT_STATUS,
                     REG_NAND_FAULT, REG_NAND_TIMEOUT, REG_STATUS, NAND_TIMEOUT_RESET,
                     standard_codes)
from sc_soft import require, start_soft

# die faults of the nand model
DIE_OK, DIE_NO_READY, DIE_NO_ANSWER, DIE_STOP, DIE_EARLY_LAST, DIE_LATE = 0, 1, 2, 3, 4, 5

# a few thousand cycles, well above the die model's latency of tens of cycles
LIMIT = 2000
BEATS = {"z256": 40, "shortened": 8, "default": 144}


def tmo_setup(sc, limit=LIMIT, **fields):
    sc.setup(standard_codes(), **fields)
    sc.cmd("irq_mode", 1, 7)
    sc.apbr(REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET, 0xFF_FFFF)
    sc.apbw(REG_NAND_TIMEOUT, limit)
    sc.apbr(REG_NAND_TIMEOUT, limit, 0xFF_FFFF)
    sc.limit = limit
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 40, 0, 100)


def die(sc, stream, mode, skip=0, beat=0, delay=0):
    sc.cmd("die", stream, mode, skip, beat, delay)


def refused(sc, stream, tag=None):
    """A job for a stream in fault ends NAND_ERROR at once, without a sense."""
    j = sc.read_job("z256", [("ok",)], stream=stream, tag=tag)
    sc.time_out(j, 0, "refused")
    sc.submit(j)
    sc.wait_job(j, "done", 1, 20000)
    sc.cmd("expect_reqs", j, 0)
    return j


def recover(sc, stream, during=None):
    """The firmware's handling: wait for the fault, reset the channel, then clear the fault."""
    sc.cmd("wait_fault", stream, 4 * sc.limit + 20000)
    sc.apbr(REG_NAND_FAULT, 1 << stream, 1 << stream)
    if during is not None:
        during()
    sc.cmd("die_reset", stream)
    sc.cmd("fault_clear", 1 << stream, 20000)
    sc.apbr(REG_NAND_FAULT, 0, 0x0303)


def reuse(sc, idx, stream):
    """The caught job's tag, free again, on the stream it faulted, with a model-exact result."""
    j = sc.read_job("z256", [("fail",), ("ok",)], stream=stream, tag=sc.jobs[idx]["tag"])
    sc.submit(j)
    sc.wait_job(j, "done", 1, 60000)
    return j


def leak_check(sc, streams=None):
    """Jobs after the faults that need both hard banks, both output buffers and every soft core,
    then no job, tag or code-bank count left over."""
    streams = list(range(sc.streams)) if streams is None else streams
    for s in streams:
        sc.cmd("cfg_nand", s, 4, 0, 100)
    # back-to-back pages of one stream fill a bank while the other decodes and drains, so a
    # hard bank lost to a fault shows as loads no longer hidden behind the decodes
    first = sc.next_job
    for _ in range(12):
        sc.read_job("default", [("ok", 3)], code_index=2, stream=streams[0])
    sc.submit(first, sc.next_job - 1)
    sc.wait_all(200000)
    sc.cmd("measure", first + 2, first + 11, 600, 2, 1)
    first = sc.next_job
    for i in range(2 * len(streams)):
        sc.read_job("z256", [("fail",), ("ok",)], stream=streams[i % len(streams)])
    for i in range(2 * len(streams)):
        start_soft(sc, "z256", want=OK, senses=7 if sc.enterprise and i % 2 else 3,
                   stream=streams[i % len(streams)])
    sc.submit(first, sc.next_job - 1)
    sc.wait_all(200000)
    sc.apbr(REG_CT_COUNT, 0)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_NAND_FAULT, 0, 0x0303)
    for s in streams:
        sc.cmd("cfg_nand", s, 40, 0, 100)


def bound_all(sc):
    """Jobs the faults do not touch still complete within the bound of their budgets."""
    for idx, job in sc.jobs.items():
        if idx not in sc.bounds and job.get("outcome") is not None:
            sc.bound(idx, 0, job["budget"])


def finish(sc, faults):
    for s, count in faults.items():
        sc.cmd("expect_faults", s, count)
    sc.cmd("expect_fault_irqs", 1)
    bound_all(sc)


def sc_tmo_accept(sc):
    """A die that never takes a request: the time-out withdraws the offered request, the job ends
    NAND_ERROR with the withdrawn sense counted, and its tag and the stream work after the clear."""
    tmo_setup(sc)
    stream = sc.streams - 1
    die(sc, stream, DIE_NO_READY)
    first_job = sc.read_job("z256", [("ok",)], stream=stream)
    sc.time_out(first_job, 0)
    sc.submit(first_job)
    recover(sc, stream, lambda: refused(sc, stream))
    reuse(sc, first_job, stream)

    # the first sense of a soft group withdrawn: any part of the group may have been handed on
    die(sc, stream, DIE_NO_READY)
    second_job = start_soft(sc, "z256", want=OK, senses=7 if sc.enterprise else 3, stream=stream)
    got = sc.time_out(second_job, 0)
    require(got.senses_max > got.senses_min, "a group caught at its first sense")
    sc.submit(second_job)
    recover(sc, stream)
    sc.cmd("expect_reqs", second_job, 0)
    reuse(sc, second_job, stream)
    leak_check(sc)
    finish(sc, {stream: 2})


def sc_tmo_answer(sc):
    """A die that takes requests and never answers, at the default read and at a retry."""
    tmo_setup(sc)
    die(sc, 0, DIE_NO_ANSWER)
    first_job = sc.read_job("z256", [("ok",)], stream=0)
    sc.time_out(first_job, 0)
    sc.submit(first_job)
    recover(sc, 0, lambda: refused(sc, 0))
    sc.cmd("expect_reqs", first_job, 1)
    reuse(sc, first_job, 0)

    # the default read is answered and fails, the first retry is never answered
    die(sc, 0, DIE_STOP, 1, 0)
    second_job = sc.read_job("shortened", [("fail",), ("ok",)], code_index=1, stream=0)
    sc.time_out(second_job, 1)
    sc.submit(second_job)
    recover(sc, 0)
    sc.cmd("expect_reqs", second_job, 2)
    reuse(sc, second_job, 0)
    leak_check(sc)
    finish(sc, {0: 2})


def sc_tmo_midpage(sc):
    """Pages that stop in the middle, three times in a row: each filling bank must be freed, or
    the hard decoder would have lost both banks by the third fault."""
    tmo_setup(sc)
    cases = [("z256", [("ok",)], 0, 5, 0), ("default", [("ok",)], 0, 70, 0),
             ("z256", [("fail",), ("ok",)], 1, BEATS["z256"] - 1, 1)]
    for name, plan, skip, beat, cut in cases:
        sc.note(f"page of {name} stops after {beat} beats")
        die(sc, 0, DIE_STOP, skip, beat)
        j = sc.read_job(name, plan, code_index={"z256": 0, "default": 2}[name], stream=0)
        sc.time_out(j, cut)
        sc.submit(j)
        sc.wait_job(j, "nbeat", skip * BEATS[name] + beat)
        recover(sc, 0)
        sc.cmd("expect_reqs", j, cut + 1)
    reuse(sc, sc.next_job - 1, 0)
    leak_check(sc)
    finish(sc, {0: 3})


def sc_tmo_early_last(sc):
    """A last flag before the page's final beat, then silence: the beat count keeps the page
    open, so the stream times out."""
    tmo_setup(sc)
    first_job = sc.read_job("z256", [("ok",)], stream=0)
    die(sc, 0, DIE_EARLY_LAST, 0, 12)
    sc.time_out(first_job, 0)
    sc.submit(first_job)
    recover(sc, 0)
    reuse(sc, first_job, 0)
    die(sc, 0, DIE_EARLY_LAST, 1, 0)
    second_job = sc.read_job("z256", [("fail",), ("ok",)], stream=0)
    sc.time_out(second_job, 1)
    sc.submit(second_job)
    recover(sc, 0)
    sc.cmd("expect_reqs", second_job, 2)
    reuse(sc, second_job, 0)
    leak_check(sc)
    finish(sc, {0: 2})


def sc_tmo_soft(sc):
    """Time-outs inside soft groups: at the center sense, after some senses were taken, and in the
    group of a job that ran hard steps first. The group is cut, so the senses handed to the
    combiner are known only to a range, which is checked."""
    tmo_setup(sc)
    senses = 7 if sc.enterprise else 3
    stream = sc.streams - 1
    for skip, beat in ((0, 5), (1, 10), (senses - 1, 30)):
        sc.note(f"soft group stops at sense {skip} beat {beat}")
        die(sc, stream, DIE_STOP, skip, beat)
        j = start_soft(sc, "z256", want=OK, senses=senses, stream=stream)
        sc.time_out(j, skip)
        sc.submit(j)
        recover(sc, stream)
    # two failing hard reads, then the group stops at its second sense
    die(sc, stream, DIE_STOP, 3, 20)
    j = sc.read_job("z256", [("fail",), ("fail",)], stream=stream)
    steps = sc.jobs[j]["outcome"]["groups"]
    require(len(steps) > 3 and steps[3] > 1, "a soft group after two hard reads")
    got = sc.time_out(j, 3)
    require(got.step == 9, "a soft step caught")
    sc.submit(j)
    recover(sc, stream)
    reuse(sc, j, stream)
    leak_check(sc)
    finish(sc, {stream: 4})


def sc_tmo_late(sc):
    """The die resumes after the time-out: the rest of the cut page and the page of a request
    behind it arrive while the stream is in fault, and are taken and discarded."""
    tmo_setup(sc)
    die(sc, 0, DIE_LATE, 0, 8, LIMIT + 600)
    first_job = sc.read_job("z256", [("ok",)], stream=0)
    second_job = sc.read_job("z256", [("ok",)], stream=0)
    sc.time_out(first_job, 0)
    # the second job may still wait to sense, or have its sense queued or outstanding
    sc.time_out_any(second_job, 0, 0)
    sc.submit(first_job, second_job)
    sc.cmd("wait_fault", 0, 4 * LIMIT + 20000)
    sc.cmd("wait_die_idle", 0, 4 * LIMIT)
    sc.cmd("expect_late", 0, BEATS["z256"] - 8)
    sc.cmd("die_reset", 0)
    sc.cmd("fault_clear", 1, 20000)
    sc.wait_all()
    reuse(sc, first_job, 0)
    reuse(sc, second_job, 0)
    leak_check(sc)
    finish(sc, {0: 1})


def sc_tmo_clear(sc):
    """A clear refused while a caught job has not completed: with the completion ring full the
    caught job's completion cannot be queued. Once firmware drains the ring the job completes
    and the clear is taken."""
    tmo_setup(sc, cq_n=2)
    stream = 0
    sc.cmd("consumer", 0)
    first = sc.next_job
    for _ in range(8):
        sc.read_job("z256", [("ok",)], stream=stream)
    sc.submit(first, sc.next_job - 1)
    sc.wait_job(sc.next_job - 1, "nlast", 1)
    sc.cmd("wait_cycles", 3000)
    die(sc, stream, DIE_STOP, 0, 6)
    faulted_job = sc.read_job("z256", [("ok",)], stream=stream)
    sc.time_out(faulted_job, 0)
    sc.submit(faulted_job)
    sc.cmd("wait_fault", stream, 4 * LIMIT + 20000)
    sc.apbr(REG_NAND_FAULT, 0x101 << stream, 0x0303)
    sc.cmd("die_reset", stream)
    sc.apbw(REG_NAND_FAULT, 1 << stream, 1)
    sc.apbw(REG_NAND_FAULT, 0x3, 1)
    if sc.enterprise:
        # a clear of the other stream, which is not in fault, is taken and changes nothing
        sc.apbw(REG_NAND_FAULT, 1 << (1 - stream))
    sc.cmd("wait_cycles", 2000)
    sc.apbr(REG_NAND_FAULT, 0x101 << stream, 0x0303)
    sc.apbw(REG_NAND_FAULT, 1 << stream, 1)
    sc.cmd("consumer", 1)
    sc.cmd("fault_clear", 1 << stream, 40000)
    sc.wait_all()
    reuse(sc, faulted_job, stream)
    leak_check(sc)
    # completions held by the full ring wait on firmware, so no cycle bound applies to them
    for idx in range(first, faulted_job):
        sc.bound(idx, 0, sc.jobs[idx]["budget"], 10_000_000)
    sc.bound(faulted_job, 1, 1, 10_000_000)
    finish(sc, {stream: 1})


def sc_tmo_abort(sc):
    """An abort and a time-out of one job a few cycles apart, in both orders. An abort taken
    before the stream can be in fault wins (ABORTED); after it, either the abort wins or it is
    ignored and counted, exactly one of the two; long after, it is ignored."""
    tmo_setup(sc)
    stream = sc.streams - 1
    # a caught job takes some tens of cycles to complete, so the later aborts step across the
    # cycle its completion is queued
    cases = [(DIE_STOP, 0, 8), (DIE_STOP, 0, 3), (DIE_STOP, 1, 1), (DIE_STOP, 1, 4),
             (DIE_NO_READY, 0, 8), (DIE_NO_READY, 1, 2)]
    cases += [(DIE_STOP, 1, after) for after in (30, 40, 45, 48, 51, 60, 120)]
    for mode, after, cycles in cases:
        sc.note(f"abort {'after' if after else 'before'} the time-out by {cycles} cycles")
        sc.cmd("ignored_mark")
        die(sc, stream, mode, 0, 9)
        j = sc.read_job("z256", [("ok",)], stream=stream)
        sc.time_out(j, 0)
        sc.allow(j, ABORTED)
        sc.submit(j)
        sc.cmd("abort_near", stream, sc.jobs[j]["tag"], after, cycles, j)
        sc.wait_job(j, "done", 1, 4 * LIMIT + 20000)
        sc.cmd("abort_order", j, stream)
        sc.cmd("expect_ignored", j)
        recover(sc, stream)
        reuse(sc, j, stream)
    # long after the caught job completed, the abort is ignored
    sc.cmd("ignored_mark")
    die(sc, stream, DIE_STOP, 0, 9)
    j = sc.read_job("z256", [("ok",)], stream=stream)
    sc.time_out(j, 0)
    sc.submit(j)
    sc.wait_job(j, "done", 1, 4 * LIMIT + 20000)
    sc.cmd("abort", sc.jobs[j]["tag"])
    sc.cmd("expect_ignored", j)
    recover(sc, stream)
    leak_check(sc)
    finish(sc, {stream: len(cases) + 1})


def sc_tmo_reset(sc):
    """Reset while a stream is in fault, with a read in the first cycle after it; then reset while
    a stream has counted half its limit, with a write in the first cycle after it. Reset clears
    the fault, the counters and the limit."""
    tmo_setup(sc)
    die(sc, 0, DIE_STOP, 0, 5)
    first_job = sc.read_job("z256", [("ok",)], stream=0)
    sc.time_out(first_job, 0)
    sc.submit(first_job)
    sc.cmd("wait_fault", 0, 4 * LIMIT + 20000)
    sc.cmd("wait_cycles", 40)
    die(sc, 0, DIE_OK)
    sc.cmd("reset", 4, 1)
    for reg, value in ((REG_NAND_FAULT, 0), (REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET),
                       (REG_INT_STATUS, 0), (REG_STATUS, 0), (REG_CT_COUNT, 0)):
        sc.apbr(reg, value)

    tmo_setup(sc)
    die(sc, 0, DIE_STOP, 0, 5)
    second_job = sc.read_job("z256", [("ok",)], stream=0)
    sc.time_out(second_job, 0)
    sc.submit(second_job)
    sc.wait_job(second_job, "nbeat", 5)
    sc.cmd("wait_cycles", LIMIT // 2)
    die(sc, 0, DIE_OK)
    sc.cmd("reset", 3, 2)
    for reg, value in ((REG_NAND_FAULT, 0), (REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET),
                       (REG_STATUS, 0)):
        sc.apbr(reg, value)

    # the counter starts again from zero: a fault now takes the whole limit
    tmo_setup(sc)
    die(sc, 0, DIE_STOP, 0, 5)
    third_job = sc.read_job("z256", [("ok",)], stream=0, tag=sc.jobs[first_job]["tag"])
    sc.time_out(third_job, 0)
    sc.submit(third_job)
    recover(sc, 0)
    reuse(sc, second_job, 0)
    leak_check(sc)
    finish(sc, {0: 2})


def sc_tmo_other_stream(sc):
    """A time-out on stream 0 while stream 1 carries hard and soft traffic that must complete
    model-exact; jobs for stream 0 while it is in fault end at once."""
    require(sc.enterprise, "the enterprise build")
    tmo_setup(sc)
    sc.cmd("cfg_nand", 1, 10, 10, 90)
    die(sc, 0, DIE_STOP, 0, 11)
    faulted_job = sc.read_job("default", [("ok",)], code_index=2, stream=0)
    sc.time_out(faulted_job, 0)
    first = sc.next_job
    for i in range(24):
        kind = i % 4
        if kind == 0:
            sc.read_job("z256", [("ok",)], stream=1)
        elif kind == 1:
            sc.read_job("default", [("fail",), ("ok",)], code_index=2, stream=1)
        else:
            start_soft(sc, "z256", senses=7 if kind == 3 else 3, stream=1)
    sc.submit(faulted_job)
    sc.submit(first, sc.next_job - 1)
    sc.cmd("wait_fault", 0, 4 * LIMIT + 20000)
    refused(sc, 0)
    refused(sc, 0)
    sc.wait_all()
    sc.cmd("die_reset", 0)
    sc.cmd("fault_clear", 1, 20000)
    reuse(sc, faulted_job, 0)
    leak_check(sc)
    finish(sc, {0: 1, 1: 0})


TMO_SCENARIOS = {
    "tmo_accept": sc_tmo_accept,
    "tmo_answer": sc_tmo_answer,
    "tmo_midpage": sc_tmo_midpage,
    "tmo_early_last": sc_tmo_early_last,
    "tmo_soft": sc_tmo_soft,
    "tmo_late": sc_tmo_late,
    "tmo_clear": sc_tmo_clear,
    "tmo_abort": sc_tmo_abort,
    "tmo_reset": sc_tmo_reset,
    "tmo_other_stream": sc_tmo_other_stream,
}
