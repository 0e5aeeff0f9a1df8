"""Top-level scenario of NAND errors inside 15-sense groups of the enterprise build."""

from gen_top import ALL_FIELDS, NAND_ERROR, REG_STATUS, STEP_SOFT, WIDEST, s8, signed8
from grl_model.stats import Stats
from sc_host import hard_steps
from sc_soft import require
from sc_stats import compare_all, control, feed_range
from sc_widest import BEATS, heavy_read, shape, soft_job, widest_setup

SNAPSHOT, CLEAR = 1, 2

HARD_READS = 3
FIRST_TAG = 40

# flagged position and beat on streams 0 and 1, for start-at-soft jobs and for jobs with hard
# reads first. The center of a group after hard reads repeats a hard offset, so the die is told
# the flagged sense by its index in the job and leaves that hard read clean.
START_CASES = ((0, 0, BEATS - 1), (7, BEATS // 2, 5), (WIDEST - 1, BEATS - 1, 0))
HARD_CASES = ((7, BEATS - 1, 0), (WIDEST - 1, 20, BEATS - 1), (0, 0, BEATS - 1))


def record_of(sc, j):
    return sc.jobs[j]["outcome"]["soft"].histogram


def errored(sc, j):
    """The completion of a job whose 15-sense group carries an error flag: NAND_ERROR at the soft
    step with the whole group counted, and the iterations, weights and best offset of the hard
    decodes before it (none and the soft center for a start-at-soft job)."""
    job = sc.jobs[j]
    outcome = job["outcome"]
    hard, group = shape(sc, j)
    require(group == WIDEST, "a 15-sense group")
    iterations = initial = final = 0
    best = outcome["best"]
    if hard:
        pages = [(o, job["cell"].sense(signed8(o))) for o in outcome["offsets"][:hard]]
        iterations, initial, final, best = hard_steps(job["code_obj"], pages)
        require(initial == outcome["initial"] and s8(best) == s8(outcome["best"]),
                "the hard decodes agree with the sequence model")
    else:
        require(s8(best) == job["soft_center"], "a start-at-soft job's best offset is its center")
    sc.expect(j, NAND_ERROR, step=STEP_SOFT, iterations=iterations, senses=hard + WIDEST,
              initial=initial, final=final, best=best)
    job["mask"] = 1 << NAND_ERROR
    job["fields"] = ALL_FIELDS
    require(len(job["senses"]) == hard + WIDEST, "the whole group requested")


def snapshot(sc, model, first):
    feed_range(sc=sc, model=model, first=first, last=sc.next_job - 1)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)


def sc_widest_nand_error(sc):
    """An error flag on the center, the eighth and the last sense of a 15-sense group, in
    start-at-soft jobs and after three failing hard reads, on both streams. The center after
    hard reads repeats the offset of one of them, which stays unflagged. Every sense of the
    group is requested and its last beat taken before the completion, which is NAND_ERROR with
    every field from the model. The statistics count the job but no soft decode, and the record
    of its stream and page type keeps the clean group before it. Each tag then runs a 15-sense
    job that completes model-exact, and the records follow those groups."""
    widest_setup(sc)
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    model = Stats(sc.streams, enterprise=True)
    control(sc, model, CLEAR)

    # a clean record on every stream and page type
    first = sc.next_job
    records = {}
    for stream in range(2):
        for page_type in range(4):
            j = soft_job(sc, stream, page_type=page_type, wl_group=int(sc.rng.integers(0, 4)),
                         center=int(sc.rng.integers(-5, 1)))
            records[(stream, page_type)] = record_of(sc, j)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    snapshot(sc, model, first)

    # error flags inside groups, one case on both streams at a time
    first = sc.next_job
    tag = FIRST_TAG
    cases = [(0, c) for c in START_CASES] + [(HARD_READS, c) for c in HARD_CASES]
    for n, (hard, (position, *beats)) in enumerate(cases):
        pair = []
        for stream in range(2):
            page_type = (n + 2 * stream) % 4
            wl_group = int(sc.rng.integers(0, 4))
            err = (hard + position, beats[stream])
            cache = {}
            if hard:
                j = heavy_read(sc, stream, page_type, retries=HARD_READS - 1, budget=31,
                               wl_group=wl_group, tag=tag, err=err, err_alone=True,
                               hard_cache=cache)
            else:
                j = soft_job(sc, stream, page_type=page_type, wl_group=wl_group,
                             center=int(sc.rng.integers(-5, 1)), tag=tag, err=err,
                             err_alone=True)
            sc.jobs[j]["hard_cache"] = cache
            require(shape(sc, j) == (hard, WIDEST), f"{hard} hard reads, then 15 senses")
            offsets = sc.jobs[j]["outcome"]["offsets"]
            require(not hard or offsets[hard] in offsets[:hard],
                    "a center after hard reads at the offset of one of them")
            errored(sc, j)
            require(record_of(sc, j) != records[(stream, page_type)],
                    "a group whose record would differ from the clean one")
            pair.append(j)
            tag += 1
        sc.note(f"error on position {position} after {hard} hard reads, both streams")
        sc.submit(pair[0], pair[1])
        for j in pair:
            senses = len(sc.jobs[j]["senses"])
            sc.wait_job(j, "cpl", 1, 200000)
            sc.wait_job(j, "nlast", senses, 0)
    sc.wait_all()
    for j in range(first, sc.next_job):
        sc.cmd("expect_reqs", j, len(sc.jobs[j]["senses"]))
    snapshot(sc, model, first)
    sc.apbr(REG_STATUS, 0, 0x7F07)

    # every tag reused by a clean 15-sense job, at most one job of a stream and page type in a
    # batch, so that the records do not depend on the order across streams
    errors = list(range(first, sc.next_job))
    first = sc.next_job
    for batch in (errors[:8], errors[8:]):
        start = sc.next_job
        for k, j in enumerate(batch):
            stream = sc.jobs[j]["stream"]
            page_type = k // 2
            again = soft_job(sc, stream, page_type=page_type, wl_group=int(sc.rng.integers(0, 4)),
                             center=int(sc.rng.integers(-5, 1)), tag=sc.jobs[j]["tag"])
            require(record_of(sc, again) != records[(stream, page_type)],
                    "a clean group whose record differs from the one before")
            records[(stream, page_type)] = record_of(sc, again)
        sc.submit(start, sc.next_job - 1)
        sc.wait_all()
    for j in range(first, sc.next_job):
        sc.cmd("expect_reqs", j, WIDEST)
    snapshot(sc, model, first)
    sc.apbr(REG_STATUS, 0, 0x7F07)


NERR_SCENARIOS = {
    "widest_nand_error": sc_widest_nand_error,
}
