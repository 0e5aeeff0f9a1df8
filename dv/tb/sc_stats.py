"""Top-level statistics scenarios, with every statistics register expected from the statistics
model fed with the events of the same jobs."""

import copy

from gen_top import (ABORT_FIELDS, ABORTED, BAD_CODE, HOST_FIELDS, HOST_WRITE_ERROR,
                     INVALID_DESC, NAND_ERROR, OK, REG_CT_CTRL, REG_CTRL, UNCORRECTABLE,
                     standard_codes)
from grl_model import checker
from grl_model.stats import Stats
from sc_encode import encode_job, write_encodes
from sc_soft import CODE_INDEX, require, start_soft

STATS_CTRL = 0x400
STATS_JOBS = 0x404
WINDOW = range(0x400, 0x800, 4)
SNAPSHOT, CLEAR = 1, 2
OP_READ = 0x01
NAMES = ("z256", "shortened", "default")
NO_REGIONS = [0] * 8

HARD_PLANS = ([("ok",)], [("clean",)], [("fail",), ("ok",)], [("fail",), ("fail",), ("ok",)],
              [("wrong", 3), ("ok",)])


def read(sc, name, plan, **fields):
    """A read job that keeps its hard decodes by offset, for the statistics events."""
    cache = {}
    idx = sc.read_job(name, plan, code_index=CODE_INDEX[name], hard_cache=cache, **fields)
    sc.jobs[idx]["hard_cache"] = cache
    return idx


def feed(model, sc, idx):
    """The statistics events of one job. Admission completions and encode jobs have none."""
    job = sc.jobs[idx]
    if job["opcode"] != OP_READ or "outcome" not in job:
        return
    code = job["code_obj"]
    stream, page_type = job["stream"], job["page_type"]
    # an aborted job's last read is stopped in its decode
    stopped = "issued" in job
    listed = job["senses"][:job["issued"]] if stopped else job["senses"]
    # the sense in error is the last one listed, and its group is never decoded
    in_error = job["status"] == NAND_ERROR
    for n, (offset, _, group) in enumerate(listed):
        if group != 1:
            continue
        broken = in_error and n == len(listed) - 1
        model.sense_request(stream, False, page_type, offset, 0, 1)
        model.sense_done(stream, True, broken, NO_REGIONS)
        if broken or (stopped and n == len(listed) - 1):
            continue
        result = job["hard_cache"][offset]
        model.decode(False, False, result.initial_weight, result.iterations)
        if result.converged:
            model.check(checker.check(code, result.x).passed)
    soft_senses = [sense for sense in listed if sense[2] > 1]
    if soft_senses:
        soft = job["outcome"]["soft"]
        for offset, position, group in soft_senses:
            model.sense_request(stream, True, page_type, offset, position, group)
        for _, position, group in soft_senses:
            last = position == group - 1
            model.sense_done(stream, last, in_error and last, soft.histogram if last else NO_REGIONS)
        if not in_error and not stopped:
            model.decode(True, False, 0, soft.decode.iterations)
            model.check(soft.check.passed)
    cpl = job["cpl"]
    status = (cpl[0] >> 16) & 0xFF
    senses = len(listed) if stopped else (cpl[1] >> 8) & 0xFF
    model.completion(status, senses, cpl[1] >> 16 if status == OK else 0)


def feed_range(model, sc, first, last):
    for idx in range(first, last + 1):
        feed(model, sc, idx)


def compare_all(sc, model, masks=None):
    """Every address of the statistics window, mapped or not."""
    for addr in WINDOW:
        value, refused = model.read(addr)
        mask = 0xFFFF_FFFF if masks is None else masks.get(addr, 0xFFFF_FFFF)
        sc.apbr(addr, value, mask, int(refused))


def control(sc, model, value):
    sc.apbw(STATS_CTRL, value)
    model.control(bool(value & SNAPSHOT), bool(value & CLEAR))


def round_jobs(sc, hard=8, soft=True, extras=True):
    """One round of mixed traffic. Each (stream, page type) pair gets at most one soft read
    without an error, so its record does not depend on the order across streams."""
    first = sc.next_job
    pairs = [(s, p) for s in range(sc.streams) for p in range(4)]
    order = sc.rng.permutation(len(pairs))
    for n, k in enumerate(order if soft else []):
        stream, page_type = pairs[k]
        name = NAMES[n % 3]
        if n % 2 == 0:
            wide = sc.enterprise and n % 4 == 2
            if n % 4 == 0:
                # a center above the best one moves the suggestion up
                start_soft(sc, name, want=OK, senses=7 if wide else 3, stream=stream,
                           page_type=page_type, center=2 if n % 8 == 0 else None)
            else:
                start_soft(sc, name, want=UNCORRECTABLE, senses=7 if wide else 3, stream=stream,
                           page_type=page_type, aged_choices=((2e-2, 1.0), (3e-2, 1.0)))
        else:
            read(sc, name, [("fail",)] * (1 + n % 3), stream=stream, page_type=page_type)
    for n in range(hard):
        name = NAMES[int(sc.rng.integers(0, 3))]
        read(sc, name, HARD_PLANS[int(sc.rng.integers(0, len(HARD_PLANS)))])
    if extras:
        # hard steps that end the job short of a soft read
        read(sc, "z256", [("fail",), ("ok",)], stop_default=1)
        read(sc, "shortened", [("fail",)] * 3, budget=3)
        read(sc, "z256", [], start_soft=1, soft_wide=1, budget=2)
        read(sc, "z256", [("wrong", 3)], stop_default=1)
        # pages far from the codeword spread W_0 over the histogram up to its last bin
        for errors in (300, 800, 1600, 20000):
            read(sc, "default", [("errors", errors)], stop_default=1)
        # a nand error in a hard read and one inside a soft group
        read(sc, "z256", [("fail",), ("ok",)], err=(1, 5))
        start_soft(sc, "default", want=OK, err=(1, 0))
        # a payload write error after a passed check
        job = read(sc, "z256", [("ok",)])
        low = sc.jobs[job]["buf"] + 32 * 2
        sc.cmd("axi_err", low, low + 32, 2, 1)
        sc.override(job, HOST_WRITE_ERROR, HOST_FIELDS)
        for n in range(2):
            encode_job(sc, NAMES[n], code_index=n)
        sc.bad_job(INVALID_DESC, retries=9)
        sc.bad_job(BAD_CODE, code=5)
    return first, sc.next_job - 1


def aborted_decodes(sc, model):
    """Aborts that stop a hard and a soft decode. Neither decode is counted, but the soft
    group, which ended before the abort, is recorded."""
    for soft in (False, True):
        if soft:
            job = start_soft(sc, "z256", want=OK, stream=0, page_type=1,
                             aged_choices=((3e-3, 1.0),))
        else:
            job = read(sc, "z256", [("fail",), ("ok",)], stream=0)
        issued = len(sc.jobs[job]["senses"]) if soft else 1
        sc.jobs[job]["issued"] = issued
        sc.override(job, ABORTED, ABORT_FIELDS)
        sc.submit(job)
        sc.wait_job(job, "nlast", issued)
        # every decode takes far longer than this
        sc.cmd("wait_cycles", 30)
        sc.cmd("abort", sc.jobs[job]["tag"])
        sc.wait_job(job, "done", 1)
        feed(model, sc, job)


def traffic_config(sc):
    sc.cmd("cfg_axi", 70, 12, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)


def run_round(sc, model, **kinds):
    first, last = round_jobs(sc, **kinds)
    sc.submit(first, last)
    sc.wait_all()
    sc.cmd("axi_err_clear")
    feed_range(model, sc, first, last)
    return first, last


def require_coverage(sc, model):
    live = model.live
    require(sum(live["soft_iter"]) > 0, "a soft decode")
    require(live["scalars"]["check_fail"] > 0, "a failed check")
    require(all(live["status"][s] > 0 for s in (OK, UNCORRECTABLE, NAND_ERROR, HOST_WRITE_ERROR)),
            "statuses OK, UNCORRECTABLE, NAND_ERROR and HOST_WRITE_ERROR")
    records = [r for row in live["records"] for r in row if r is not None]
    require(len(records) == 4 * sc.streams, "a soft read record on every stream and page type")


def sc_stats(sc):
    """Mixed hard, retry, soft and encode traffic, then every statistics register against the
    model. Writes other than STATS_CTRL are refused, and after a clear only later jobs count."""
    sc.setup(standard_codes())
    traffic_config(sc)
    model = Stats(sc.streams)
    compare_all(sc, model)

    for _ in range(2):
        run_round(sc, model)
    aborted_decodes(sc, model)
    require_coverage(sc, model)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)

    # writes other than a whole STATS_CTRL are refused and change nothing
    for addr in WINDOW[1:]:
        sc.apbw(addr, 0xFFFF_FFFF, 1)
    sc.cmd("apbw_strb", STATS_CTRL, SNAPSHOT | CLEAR, 0x1, 1)
    compare_all(sc, model)

    # snapshot and clear together keep the values from before the clear
    control(sc, model, SNAPSHOT | CLEAR)
    compare_all(sc, model)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)

    run_round(sc, model)
    # the registers still show the snapshot of the cleared counters
    sc.apbr(STATS_JOBS, 0)
    sc.apbr(0x440, 0)
    control(sc, model, SNAPSHOT)
    require(model.snap["scalars"]["jobs"] > 0, "jobs after the clear")
    compare_all(sc, model)
    write_encodes(sc)


def bounds(before, after):
    """Masks that hold a snapshot taken between two others to the bits they share: above the
    highest differing bit for a counter, every equal bit for a record word."""
    masks = {}
    for addr in WINDOW:
        low, low_refused = before.read(addr)
        high, _ = after.read(addr)
        if low_refused:
            continue
        if addr >= 0x600:
            masks[addr] = ~(low ^ high) & 0xFFFF_FFFF
        else:
            masks[addr] = ~((1 << (low ^ high).bit_length()) - 1) & 0xFFFF_FFFF
    return masks


def sc_stats_live(sc):
    """A snapshot taken while jobs complete lies between the snapshots before and after."""
    sc.setup(standard_codes())
    traffic_config(sc)
    model = Stats(sc.streams)
    # 32 read jobs before and 31 during, so STATS_JOBS is held to 32 to 63 exactly
    first, last = round_jobs(sc, hard=32, soft=False, extras=False)
    sc.submit(first, last)
    sc.wait_all()
    feed_range(model, sc, first, last)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)
    before = copy.deepcopy(model)

    first = sc.next_job
    round_jobs(sc, hard=31 - 4 * sc.streams, extras=False)
    for n in range(2):
        encode_job(sc, NAMES[n], code_index=n)
    last = sc.next_job - 1
    sc.submit(first, last)
    sc.wait_job(first + 12, "done", 1)
    sc.apbw(STATS_CTRL, SNAPSHOT)
    sc.wait_all()
    feed_range(model, sc, first, last)
    require(model.live["scalars"]["jobs"] == 63, "63 read jobs")
    after = copy.deepcopy(model)
    after.control(True, False)
    compare_all(sc, after, bounds(before, after))

    control(sc, model, SNAPSHOT)
    compare_all(sc, model)
    write_encodes(sc)


def sc_stats_reset(sc):
    """Reset clears the counters, the records and the snapshot, and a job submitted as soon as
    the block is set up again is counted."""
    sc.setup(standard_codes())
    traffic_config(sc)
    model = Stats(sc.streams)
    run_round(sc, model, hard=4)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)

    # reset with jobs in flight, whose events must not be counted afterwards
    first, last = round_jobs(sc, hard=6, extras=False)
    sc.submit(first, last)
    sc.wait_job(first + 4 * sc.streams, "done", 1)
    sc.cmd("reset", 4, 2)
    model = Stats(sc.streams)
    compare_all(sc, model)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)

    # the banks and the retry tables survive reset, so the job goes in right after the rings
    sc.apbw(REG_CT_CTRL, 1)
    sc.rings(7, 7)
    sc.cmd("irq_mode", 1)
    sc.apbw(REG_CTRL, 1)
    job = read(sc, "z256", [("ok",)], stream=0)
    sc.submit(job)
    sc.wait_all()
    feed(model, sc, job)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)

    # a reset right after the snapshot clears it too
    sc.cmd("reset", 3, 1)
    compare_all(sc, Stats(sc.streams))
    write_encodes(sc)


STATS_SCENARIOS = {
    "stats": sc_stats,
    "stats_live": sc_stats_live,
    "stats_reset": sc_stats_reset,
}
