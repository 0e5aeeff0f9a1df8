"""Top-level scenarios of the 15-sense soft read of the enterprise build, and of the client build
keeping its release 1.0 behaviour."""

import numpy as np

from gen_top import (ABORT_FIELDS, ABORTED, NAND_ERROR, OK, REG_STATUS, STEP_SOFT,
                     WIDEST, WIDEST_THRESHOLD_RESET, group_offsets, hdec, llr_addr, llr_widest_addr,
                     mapper, s8, sense_beats, seqmodel, signed8, soft_widest_addr, standard_codes)
from grl_model.stats import Stats
import plant
from sc_soft import CODE_INDEX, require, submit_chunks
from sc_stats import compare_all, control, feed_range, read as stats_read
from sc_tmo import DIE_STOP, die, finish, recover, tmo_setup

REG_ID = 0x000
ID_MAGIC = 0x4C44
STATS_REGION = 0x600
STATS_REGION_WIDEST = 0x700
SNAPSHOT, CLEAR = 1, 2

# widest thresholds by page type, below the initial weights of the heavy pages
THRESHOLDS = [300, 300, 300, 300]
# aged pages of z256 whose hard reads and 3- and 7-sense reads fail, while most 15-sense reads pass
HEAVY = (1e-2, 1.0)
LIGHT = (3e-3, 1.0)
# pages of page type 1 where the 7-sense read often fails and the 15-sense read passes
HARDER = (1.2e-2, 1.0)
RETRY_MAX = 8
BEATS = 40
# senses of a 15-sense group that count as its start
EARLY = 4


def id_value(enterprise):
    version = 0x02 if enterprise else 0x01
    cores = 2 if enterprise else 1
    streams = 2 if enterprise else 1
    return (ID_MAGIC << 16) | (version << 8) | (streams << 4) | (cores << 1) | int(enterprise)


def widest_setup(sc, thresholds=THRESHOLDS, steps=None, tables=True):
    sc.setup(standard_codes())
    sc.cmd("strict_cpl", 1)
    if steps is None:
        steps = [mapper.widest_step(p) for p in range(4)]
    if tables:
        sc.widest_tables(thresholds, steps)


def new_cell(sc, code, page_type, aged):
    word = sc.codeword(code)
    return word, plant.make_page(code, word, page_type, aged[0], aged[1],
                                 int(sc.rng.integers(0, 1 << 30)))


def soft_job(sc, stream, asked=WIDEST, page_type=0, wl_group=0, center=-3, budget=31,
             code_name="z256", aged=HEAVY, cell=None, soft_wide=None, **fields):
    """A start-at-soft job asking 3, 7 or 15 senses, its page from the plant."""
    code = sc.banks[sc.active][CODE_INDEX[code_name]]
    if cell is None:
        cell = new_cell(sc, code, page_type, aged)
    word, page = cell
    if soft_wide is None:
        soft_wide = int(asked == 7)
    j = sc.read_job(code_name, [], code_index=CODE_INDEX[code_name], stream=stream,
                    page_type=page_type, wl_group=wl_group, start_soft=1, soft_wide=soft_wide,
                    soft_widest=int(asked == WIDEST), soft_center=s8(center), budget=budget,
                    word=word, cell=page, **fields)
    sc.jobs[j]["cell"] = page
    return j


def heavy_cell(sc, code, page_type, above, retries, tries=40):
    """A plant page whose hard reads at the retry offsets of the page type fail with an initial
    weight above the given one."""
    for _ in range(tries):
        word, cell = new_cell(sc, code, page_type, HEAVY)
        results = [hdec.decode(code, cell.sense(signed8(o)))
                   for o in sc.offsets[page_type][:retries + 1]]
        if all(not r.converged and r.initial_weight > above for r in results):
            return word, cell
    raise RuntimeError(f"no heavy page above weight {above}")


def heavy_read(sc, stream, page_type, retries, budget, code_name="z256", above=None, **fields):
    """A read job whose hard reads all fail with weights above the page type's widest and wide
    thresholds."""
    code = sc.banks[sc.active][CODE_INDEX[code_name]]
    if above is None:
        above = sc.widest[page_type]
        if above >= WIDEST_THRESHOLD_RESET:
            above = sc.wide[page_type]
    word, cell = heavy_cell(sc, code, page_type, above, retries)
    j = sc.read_job(code_name, [], code_index=CODE_INDEX[code_name], stream=stream,
                    page_type=page_type, retries=retries, budget=budget, word=word, cell=cell,
                    **fields)
    sc.jobs[j]["cell"] = cell
    return j


def shape(sc, j):
    """Hard reads and group size of a job as the model walks it."""
    outcome = sc.jobs[j]["outcome"]
    group = outcome["soft"].senses if outcome["soft"] is not None else 0
    return outcome["sensed"] - group, group


def in_group(sc, j, senses=None):
    """Fail unless the job's group (or its first senses) has not yet delivered its last beat
    where the script reaches this."""
    hard, group = shape(sc, j)
    senses = group if senses is None else senses
    sc.below(j, "nbeat", (hard + senses) * sense_beats(sc.jobs[j]["code_obj"]))


def finish_jobs(sc, first, limit=2_000_000):
    last = sc.next_job - 1
    submit_chunks(sc, first, last)
    sc.wait_all(limit)
    for j in range(first, last + 1):
        sc.cmd("expect_reqs", j, len(sc.jobs[j]["senses"]))


def page_config(sc, j, **config):
    job = sc.jobs[j]
    page_type, wl_group = job["page_type"], job["wl_group"]
    tables = sc.llr_tables(page_type, wl_group)
    settings = dict(offsets=[signed8(o) for o in sc.offsets[page_type]],
                    wide_threshold=sc.wide[page_type], soft_step=sc.soft_step[page_type],
                    llr_tables=tables, widest_threshold=sc.widest[page_type],
                    widest_step=sc.widest_step[page_type], llr_widest=tables.get(WIDEST))
    settings.update(config)
    return seqmodel.PageConfig(**settings)


def other_outcome(sc, j, senses, **config):
    """The model's soft read of a job's page with another group size or other settings."""
    job = sc.jobs[j]
    cell = job["cell"]
    return seqmodel.soft_read(job["code_obj"], job["outcome"]["best"], senses,
                              page_config(sc, j, **config), lambda o: cell.sense(o))


def other_walk(sc, j, **config):
    """The model's walk of a job's page under other settings."""
    job = sc.jobs[j]
    cell = job["cell"]
    desc = seqmodel.JobDesc(retries=job["retries"], budget=job["budget"],
                            page_type=job["page_type"], stop_default=bool(job["stop_default"]),
                            start_soft=bool(job["start_soft"]), soft_wide=bool(job["soft_wide"]),
                            soft_center=signed8(job["soft_center"]),
                            soft_widest=bool(job["soft_widest"]))
    return seqmodel.predict_read_job(job["code_obj"], desc, page_config(sc, j, **config), True,
                                     lambda o: cell.sense(o))


def scaled_table(table, scale, floor=1):
    """A table of the same signs with magnitudes scaled and clipped."""
    out = []
    for value in table:
        magnitude = min(15, max(floor, int(round(abs(value) * scale))))
        out.append(magnitude if value >= 0 else -magnitude)
    return out


def only_widest_cell(sc, page_type, wl_group, center, tries=60):
    """A plant page whose 15-sense read at the center passes and whose 7-sense read fails."""
    code = sc.banks[sc.active][0]
    tables = sc.llr_tables(page_type, wl_group)
    cfg = seqmodel.PageConfig(offsets=[0] * 9, soft_step=sc.soft_step[page_type],
                              llr_tables=tables, widest_step=sc.widest_step[page_type],
                              llr_widest=tables[WIDEST])
    for _ in range(tries):
        word, cell = new_cell(sc, code, page_type, HARDER)
        if (seqmodel.soft_read(code, center, WIDEST, cfg, cell.sense).check.passed
                and not seqmodel.soft_read(code, center, 7, cfg, cell.sense).check.passed):
            return word, cell
    raise RuntimeError("no page that only the 15-sense read recovers")


def sc_widest_read(sc):
    """15-sense soft reads end to end, model-exact in status, iterations, senses, weights,
    corrected count and decisions: start-at-soft asking 15 on both streams and on the default
    code, and read jobs whose hard steps fail above the widest threshold."""
    widest_setup(sc)
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    first = sc.next_job
    for stream in range(2):
        for page_type in range(4):
            code = sc.banks[sc.active][0]
            cell = new_cell(sc, code, page_type, HEAVY)
            j = soft_job(sc, stream, page_type=page_type, wl_group=int(sc.rng.integers(0, 4)),
                         center=int(sc.rng.integers(-5, 0)), cell=cell)
        for _ in range(2):
            cell = only_widest_cell(sc, 1, 3, -4)
            soft_job(sc, stream, page_type=1, wl_group=3, center=-4, cell=cell)
        for page_type in (stream, 2 + stream):
            heavy_read(sc, stream, page_type, retries=2, budget=31,
                       wl_group=int(sc.rng.integers(0, 4)))
        # soft wide and soft widest both set ask 15
        j = soft_job(sc, stream, page_type=1, wl_group=2, soft_wide=1)
        require(sc.jobs[j]["soft_wide"] == 1 and sc.jobs[j]["soft_widest"] == 1, "both bits")
        require(shape(sc, j) == (0, WIDEST), "both soft bits ask 15")
    code = sc.banks[sc.active][CODE_INDEX["default"]]
    for stream in range(2):
        cell = new_cell(sc, code, 0, (7e-3, 1.0))
        j = soft_job(sc, stream, code_name="default", cell=cell)
    # the shortened code's first column is half filled
    code = sc.banks[sc.active][CODE_INDEX["shortened"]]
    for stream in range(2):
        cell = new_cell(sc, code, 2 + stream, (7e-3, 1.0))
        soft_job(sc, stream, page_type=2 + stream, wl_group=1 + stream, code_name="shortened",
                 cell=cell)
    finish_jobs(sc, first)
    sc.check_llrs(first)

    fifteen = [j for j in range(first, sc.next_job) if shape(sc, j)[1] == WIDEST]
    passed = [j for j in fifteen if sc.jobs[j]["status"] == OK]
    require(len(fifteen) == sc.next_job - first, "every job reads 15 senses")
    require(len(passed) >= 10, "most 15-sense reads pass")
    require(any(shape(sc, j)[0] == 3 and sc.jobs[j]["status"] == OK for j in fifteen),
            "a 15-sense read after three failing hard reads passes")
    require(any(sc.jobs[j]["code_obj"].name == "default" and sc.jobs[j]["status"] == OK
                for j in fifteen), "a 15-sense read of the default code passes")
    # the same pages fail at 7 senses, so a 15-sense group read as a narrower one would fail
    narrower = [j for j in passed if not other_outcome(sc, j, 7).check.passed]
    require(len(narrower) >= 4, "pages that only the 15-sense read recovers")
    sc.apbr(REG_STATUS, 0, 0x7F07)


def widest_tables_by_group(sc):
    """LLR_WIDEST tables that differ by page type and wordline group."""
    for page_type in range(4):
        for group in range(4):
            table = scaled_table(mapper.DEFAULT_WIDEST_TABLES[page_type], 0.7 + 0.2 * group)
            sc.llr_widest_write(page_type, group, table)


def sc_widest_mixed(sc):
    """3-, 7- and 15-sense jobs mixed on both streams, start-at-soft and after hard steps, with a
    different 15-sense table for every page type and wordline group."""
    widest_setup(sc)
    widest_tables_by_group(sc)
    sc.cmd("cfg_axi", 70, 12, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    first = sc.next_job
    for n in range(30):
        stream = int(sc.rng.integers(0, 2))
        page_type = int(sc.rng.integers(0, 4))
        wl_group = int(sc.rng.integers(0, 4))
        kind = n % 5
        if kind < 3:
            asked = (3, 7, WIDEST)[kind]
            soft_job(sc, stream, asked, page_type, wl_group, center=int(sc.rng.integers(-6, 0)),
                     aged=HEAVY if asked == WIDEST else LIGHT)
        elif kind == 3:
            heavy_read(sc, stream, page_type, retries=1, budget=31, wl_group=wl_group)
        else:
            # a budget too small for 15 after the hard reads gives 7 or 3
            heavy_read(sc, stream, page_type, retries=1, budget=12, wl_group=wl_group)
    finish_jobs(sc, first)
    sc.check_llrs(first)
    seen = {(sc.jobs[j]["stream"], shape(sc, j)[1]) for j in range(first, sc.next_job)}
    for stream in range(2):
        for group in (3, 7, WIDEST):
            require((stream, group) in seen, f"a {group}-sense read on stream {stream}")
    sc.apbr(REG_STATUS, 0, 0x7F07)


def aborted_in_group(sc, j):
    """An abort taken once the group has started: the group is requested and counted whole, and
    the job reports its soft step and what its hard reads did."""
    job = sc.jobs[j]
    outcome = job["outcome"]
    sc.expect(j, ABORTED, step=STEP_SOFT, senses=outcome["sensed"], best=outcome["best"])
    job["mask"] = 1 << ABORTED
    job["pay_start"] = -1
    # iterations and weights of the hard reads are left to the hard-step tests
    job["fields"] = [0x0FFF_3F00, 0x0000_FF00, 0, 0xFF] + list(ABORT_FIELDS[4:])


def sc_widest_abort(sc):
    """Aborts during a 15-sense group: with its center sense offered and ready held low, with
    senses outstanding, while merging and with the last senses on the port, and in the group of
    a job with hard reads. Each group is requested whole, the job ends ABORTED, and the tag is
    reused at once by a 15-sense job that completes model-exact. A 15-sense job on the other
    stream runs through every abort."""
    widest_setup(sc)
    sc.cmd("cfg_nand", 0, 20, 0, 100)
    sc.cmd("cfg_nand", 1, 20, 0, 100)
    tag = 50
    first = sc.next_job

    def reuse():
        j = soft_job(sc, 0, tag=tag, page_type=1, wl_group=3)
        sc.submit(j)
        sc.wait_job(j, "done", 1, 200000)
        sc.cmd("expect_reqs", j, WIDEST)

    def bystander():
        j = soft_job(sc, 1, tag=tag + 1, page_type=2, wl_group=1)
        sc.submit(j)
        return j

    sc.note("abort with the center sense offered")
    sc.cmd("ignored_mark")
    j = soft_job(sc, 0, tag=tag)
    aborted_in_group(sc, j)
    sc.cmd("hold_nand", 0, 1)
    sc.submit(j)
    side = bystander()
    sc.cmd("wait_cycles", 300)
    sc.cmd("abort", tag)
    sc.below(j, "nreq", 1)
    sc.cmd("wait_cycles", 100)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_job(j, "done", 1, 200000)
    sc.cmd("expect_ignored", j)
    sc.cmd("expect_reqs", j, WIDEST)
    sc.wait_job(side, "done", 1, 200000)
    reuse()

    # requests trickle, so the abort meets a group partly on the port
    for stage, what, count, ready in (("senses outstanding", "nreq", 3, 8),
                                      ("merging", "nbeat", 3 * BEATS + 10, 30),
                                      ("last senses on the port", "nbeat", 13 * BEATS + 5, 100)):
        sc.note(f"abort with {stage}")
        sc.cmd("cfg_nand", 0, 60, 0, ready)
        sc.cmd("ignored_mark")
        j = soft_job(sc, 0, tag=tag, page_type=3, wl_group=1)
        aborted_in_group(sc, j)
        sc.submit(j)
        side = bystander()
        sc.wait_job(j, what, count, 200000)
        sc.cmd("abort", tag)
        if stage == "senses outstanding":
            sc.below(j, "nreq", WIDEST)
        in_group(sc, j, EARLY if stage == "merging" else None)
        sc.wait_job(j, "done", 1, 200000)
        sc.cmd("expect_ignored", j)
        sc.cmd("expect_reqs", j, WIDEST)
        sc.wait_job(side, "done", 1, 200000)
        sc.cmd("cfg_nand", 0, 20, 0, 100)
        reuse()

    sc.note("abort in the 15-sense group of a job with three hard reads")
    sc.cmd("cfg_nand", 0, 60, 0, 10)
    sc.cmd("ignored_mark")
    j = heavy_read(sc, 0, 0, retries=2, budget=31, tag=tag)
    require(shape(sc, j) == (3, WIDEST), "three hard reads, then 15 senses")
    aborted_in_group(sc, j)
    sc.submit(j)
    sc.wait_job(j, "nreq", 6, 200000)
    sc.cmd("abort", tag)
    in_group(sc, j)
    sc.wait_job(j, "done", 1, 200000)
    sc.cmd("expect_ignored", j)
    sc.cmd("expect_reqs", j, 3 + WIDEST)
    sc.cmd("cfg_nand", 0, 20, 0, 100)
    reuse()
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    require(sc.next_job - first == 14, "five aborts, their reuses and four bystanders")


def sc_widest_tmo(sc):
    """A time-out in the middle of a 15-sense group: the job ends NAND_ERROR with its senses
    counted to the range the group allows, the stream is reset and cleared, and a 15-sense job
    then completes model-exact on the same stream and tag. The other stream reads 15 senses
    throughout."""
    tmo_setup(sc)
    sc.widest_tables(THRESHOLDS, [mapper.widest_step(p) for p in range(4)])
    stream = 1
    cases = []
    for skip, beat in ((6, 10), (13, 30)):
        sc.note(f"15-sense group stops at sense {skip} beat {beat}")
        die(sc, stream, DIE_STOP, skip, beat)
        j = soft_job(sc, stream, page_type=2, wl_group=1, tag=20 + skip)
        got = sc.time_out(j, skip)
        require(got.status == NAND_ERROR and got.step == STEP_SOFT and got.senses_max == WIDEST,
                "a 15-sense group caught")
        side = soft_job(sc, 0, page_type=0, wl_group=2)
        sc.submit(j)
        sc.submit(side)
        recover(sc, stream)
        sc.wait_job(side, "done", 1, 200000)
        cases.append(j)

    sc.note("15-sense group after three hard reads stops at its ninth sense")
    die(sc, stream, DIE_STOP, 3 + 8, 20)
    j = heavy_read(sc, stream, 0, retries=2, budget=31, tag=30)
    require(shape(sc, j) == (3, WIDEST), "three hard reads, then 15 senses")
    got = sc.time_out(j, 3 + 8)
    require(got.step == STEP_SOFT and got.senses_min == 12 and got.senses_max == 18,
            "the group of a job with hard reads caught")
    sc.submit(j)
    recover(sc, stream)
    cases.append(j)

    for j in cases:
        again = soft_job(sc, stream, page_type=3, wl_group=0, tag=sc.jobs[j]["tag"])
        sc.submit(again)
        sc.wait_job(again, "done", 1, 200000)
        sc.cmd("expect_reqs", again, WIDEST)
    sc.wait_all()
    finish(sc, {stream: 3, 0: 0})


def table_sensitive_cell(sc, page_type, wl_group, center, old_step, new_step, new_table,
                         tries=20):
    """A heavy page whose 15-sense read at the center decodes otherwise with the new table, at the
    old step and at the new one."""
    code = sc.banks[sc.active][0]
    tables = sc.llr_tables(page_type, wl_group)

    def read(cell, step, table):
        cfg = seqmodel.PageConfig(offsets=[0] * 9, soft_step=sc.soft_step[page_type],
                                  llr_tables=tables, widest_step=step, llr_widest=table)
        got = seqmodel.soft_read(code, center, WIDEST, cfg, cell[1].sense)
        return (got.check.passed, got.decode.iterations, got.decode.corrected,
                got.decode.x.tobytes())

    for _ in range(tries):
        cell = new_cell(sc, code, page_type, HEAVY)
        kept = read(cell, old_step, tables[WIDEST])
        if kept != read(cell, new_step, new_table) and kept != read(cell, old_step, new_table):
            return cell
    raise RuntimeError("no page whose decode the new table changes")


def sc_widest_written(sc):
    """A SOFT_WIDEST step and an LLR_WIDEST table written while a 15-sense group is on the port,
    after its center's first data beat: the group keeps its step and table, and the next group
    of the same page type and wordline group uses the new ones. Then a widest threshold raised
    during another group sends the next failing read to 7 senses."""
    widest_setup(sc)
    sc.cmd("cfg_axi", 80, 8, 10)
    page_type, wl_group = 1, 2
    old_step = sc.widest_step[page_type]
    new_step = old_step + 4
    new_table = scaled_table(sc.llr_widest[(page_type, wl_group)], 0.5)
    # requests trickle, so most of the group is requested after the writes
    sc.cmd("cfg_nand", 0, 30, 0, 6)

    sc.note("step and table written after the center's first data beat")
    cell = table_sensitive_cell(sc, page_type, wl_group, -2, old_step, new_step, new_table)
    during = soft_job(sc, 0, page_type=page_type, wl_group=wl_group, center=-2, cell=cell)
    sc.submit(during)
    sc.wait_job(during, "nbeat", 1, 20000)
    sc.soft_widest_write(page_type, step=new_step)
    sc.llr_widest_write(page_type, wl_group, new_table)
    sc.below(during, "nreq", WIDEST)
    in_group(sc, during)
    sc.wait_job(during, "done", 1, 200000)
    changed = other_outcome(sc, during, WIDEST, widest_step=new_step, llr_widest=new_table)
    kept = sc.jobs[during]["outcome"]["soft"]
    require((changed.check.passed, changed.decode.iterations, changed.decode.corrected)
            != (kept.check.passed, kept.decode.iterations, kept.decode.corrected)
            or not np.array_equal(changed.decode.x, kept.decode.x),
            "the new step and table change the group's decode")

    after = soft_job(sc, 0, page_type=page_type, wl_group=wl_group, center=-2, cell=cell)
    sc.submit(after)
    sc.wait_job(after, "done", 1, 200000)
    require(sc.jobs[during]["outcome"]["offsets"][1] == s8(-2 + old_step)
            and sc.jobs[after]["outcome"]["offsets"][1] == s8(-2 + new_step),
            "the group before the writes at the old step and the one after at the new step")
    # the same page, so the table alone can tell the two groups apart at the same step
    sc.soft_widest_write(page_type, step=old_step)
    same_step = soft_job(sc, 0, page_type=page_type, wl_group=wl_group, center=-2, cell=cell)
    sc.submit(same_step)
    sc.wait_job(same_step, "done", 1, 200000)
    require(sc.jobs[same_step]["outcome"]["offsets"] == sc.jobs[during]["outcome"]["offsets"],
            "the same senses as the group before the writes")
    one, two = (sc.jobs[j]["outcome"]["soft"] for j in (during, same_step))
    require((one.decode.iterations, one.decode.corrected, one.check.passed)
            != (two.decode.iterations, two.decode.corrected, two.check.passed)
            or not np.array_equal(one.decode.x, two.decode.x),
            "the two tables give different decodes of the same senses")

    sc.note("widest threshold raised during a 15-sense group")
    during = soft_job(sc, 0, page_type=0, wl_group=0)
    sc.submit(during)
    sc.wait_job(during, "nbeat", 1, 20000)
    sc.soft_widest_write(0, threshold=WIDEST_THRESHOLD_RESET)
    in_group(sc, during)
    nxt = heavy_read(sc, 1, 0, retries=1, budget=31)
    require(shape(sc, during) == (0, WIDEST) and shape(sc, nxt) == (2, 7),
            "15 senses before the threshold write and 7 after it")
    sc.submit(nxt)
    sc.wait_all(2_000_000)
    for j in range(sc.next_job):
        sc.cmd("expect_reqs", j, len(sc.jobs[j]["senses"]))
    sc.apbr(soft_widest_addr(0), (WIDEST_THRESHOLD_RESET << 16) | sc.widest_step[0])
    sc.apbr(soft_widest_addr(page_type), (sc.widest[page_type] << 16) | old_step)
    for w, word in enumerate(mapper.table_words(new_table)):
        sc.apbr(llr_widest_addr(page_type, wl_group, w), word)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    # the group during the writes is checked against its latched step and table
    sc.check_llrs(0)


def sc_widest_written_held(sc):
    """A widest threshold written while a read job's deciding read is held on the port applies
    to that job's width choice: raised with the retry offered, the job reads 7 senses where the
    old threshold gives 15, and lowered with the default read offered, the next job reads 15
    where the old one gives 7."""
    widest_setup(sc)
    sc.cmd("cfg_axi", 80, 8, 10)
    sc.cmd("cfg_nand", 0, 20, 0, 100)
    page_type = 0
    low, high = sc.widest[page_type], WIDEST_THRESHOLD_RESET
    first = sc.next_job

    # each job is modelled with the threshold written while it runs
    sc.note("widest threshold raised with the retry offered")
    sc.widest[page_type] = high
    raised = heavy_read(sc, 0, page_type, retries=1, budget=31, above=low)
    require(shape(sc, raised) == (2, 7), "7 senses at the written threshold")
    require(other_walk(sc, raised, widest_threshold=low).soft.senses == WIDEST,
            "15 senses at the old threshold")
    sc.submit(raised)
    sc.wait_job(raised, "nlast", 1)
    sc.cmd("hold_nand", 0, 1)
    sc.cmd("wait_offered", raised, 0, 20000)
    sc.soft_widest_write(page_type)
    sc.below(raised, "nreq", 2)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_job(raised, "done", 1, 200000)

    sc.note("widest threshold lowered with the default read offered")
    sc.widest[page_type] = low
    lowered = heavy_read(sc, 0, page_type, retries=0, budget=31, above=low)
    require(shape(sc, lowered) == (1, WIDEST), "15 senses at the written threshold")
    require(other_walk(sc, lowered, widest_threshold=high).soft.senses == 7,
            "7 senses at the old threshold")
    sc.cmd("hold_nand", 0, 1)
    sc.submit(lowered)
    sc.cmd("wait_offered", lowered, 0, 20000)
    sc.soft_widest_write(page_type)
    sc.below(lowered, "nreq", 1)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_job(lowered, "done", 1, 200000)

    sc.wait_all()
    for j in range(first, sc.next_job):
        sc.cmd("expect_reqs", j, len(sc.jobs[j]["senses"]))
    sc.apbr(soft_widest_addr(page_type), (low << 16) | sc.widest_step[page_type])
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.check_llrs(first)


def sc_widest_stats(sc):
    """The statistics record of a 15-sense read followed by a 7-sense read on the same stream
    and page type, and of a 15-sense read with a saturated first pair followed by a 3-sense read,
    read back over the whole statistics window after each against the statistics model."""
    widest_setup(sc, steps=[3, 3, 20, 2])
    model = Stats(sc.streams, enterprise=True)
    control(sc, model, CLEAR)
    cases = ((0, 1, 7, -3), (1, 2, 3, 120))
    first = sc.next_job
    for stream, page_type, then, center in cases:
        sc.note(f"stream {stream} page type {page_type}: 15 senses, then {then}")
        j = stats_read(sc, "z256", [], stream=stream, page_type=page_type, start_soft=1,
                       soft_widest=1, soft_center=s8(center), wl_group=1, aged=HEAVY)
        sc.submit(j)
        sc.wait_all()
        feed_range(sc=sc, model=model, first=j, last=j)
        control(sc, model, SNAPSHOT)
        compare_all(sc, model)
        base = STATS_REGION + 0x80 * stream + 0x20 * page_type
        sc.apbr(base + 16, (WIDEST << 12) | 0x100, 0xF100)
        k = stats_read(sc, "z256", [], stream=stream, page_type=page_type, start_soft=1,
                       soft_wide=int(then == 7), soft_center=s8(center), wl_group=1,
                       aged=LIGHT)
        require(shape(sc, k) == (0, then), f"a {then}-sense read after the 15")
        sc.submit(k)
        sc.wait_all()
        feed_range(sc=sc, model=model, first=k, last=k)
        control(sc, model, SNAPSHOT)
        compare_all(sc, model)
        sc.apbr(base + 16, (then << 12) | 0x100, 0xF100)
        for w in range(4):
            sc.apbr(STATS_REGION_WIDEST + 0x40 * stream + 0x10 * page_type + 4 * w, 0)
    # the saturated case: position 1 at 127, so the suggestion moves by 7 rather than 20
    sat = sc.jobs[first + 2]["outcome"]["offsets"]
    require(signed8(sat[1]) == 127 and signed8(sat[2]) == 100, "a saturated first pair")
    hist = sc.jobs[first]["outcome"]["soft"].histogram
    require(len(hist) == 16 and any(hist[4:8]) and any(hist[12:16]),
            "a 15-sense record with counts of a = 4 to 7")


def budget_case(sc, stream, page_type, budget, expect):
    j = heavy_read(sc, stream, page_type, retries=RETRY_MAX, budget=budget)
    require(shape(sc, j) == expect,
            f"budget {budget} page type {page_type}: reads and group {expect}, model "
            f"{shape(sc, j)}")
    return j


def sc_widest_budgets(sc):
    """The recovery walk with R = 8 and every read above the widest threshold at budgets 17, 16,
    15 and 14: a 15-sense need holds back the retries only while the budget left can pay for 15,
    and the group falls to 7, or to 3 where the weight is under the wide threshold."""
    widest_setup(sc)
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)
    first = sc.next_job
    # page type 0 has a wide threshold below the weights, page type 3 one above them
    walks = {(0, 17): (2, 15), (0, 16): (1, 15), (0, 15): (8, 7), (0, 14): (7, 7),
             (3, 17): (2, 15), (3, 16): (1, 15), (3, 15): (9, 3), (3, 14): (9, 3)}
    for stream in range(2):
        for (page_type, budget), expect in walks.items():
            budget_case(sc, stream, page_type, budget, expect)
    finish_jobs(sc, first)
    sc.apbr(REG_STATUS, 0, 0x7F07)


def saturated(center, step):
    offsets = [center]
    for k in range(1, 8):
        offsets += [min(127, center + k * step), max(-128, center - k * step)]
    return offsets


def sc_widest_saturate(sc):
    """15-sense groups whose offsets reach both ends of the range and saturate there, with the
    offset of every request checked, against 7-sense groups at the same centers that wrap."""
    steps = [20, 255, 20, 0]
    # every sense far above the states reads 1, which gives page type 2 weights near 256
    widest_setup(sc, thresholds=[300, 300, 200, 300], steps=steps)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 0, 100)
    cases = [(0, 120), (1, -128), (2, 30), (0, -120), (1, 127), (3, 5), (2, -30)]
    first = sc.next_job
    for n, (page_type, center) in enumerate(cases):
        j = soft_job(sc, n % 2, page_type=page_type, center=center, aged=LIGHT)
        offsets = [signed8(o) for o in sc.jobs[j]["outcome"]["offsets"]]
        require(offsets == saturated(center, steps[page_type]),
                f"center {center} step {steps[page_type]} saturates")
        require(offsets == group_offsets(center, steps[page_type], WIDEST),
                "the testbench's own offsets")
    require(saturated(120, 20)[:5] == [120, 127, 100, 127, 80]
            and saturated(-128, 255)[:3] == [-128, 127, -128]
            and saturated(30, 20)[-2:] == [127, -110], "hand-checked ends")
    for n, (page_type, center) in enumerate(cases[:3]):
        j = soft_job(sc, n % 2, asked=7, page_type=page_type, center=center, aged=LIGHT)
        step = sc.soft_step[page_type]
        wrapped = [signed8(s8(center + sign * k * step)) for k in range(1, 4) for sign in (1, -1)]
        require([signed8(o) for o in sc.jobs[j]["outcome"]["offsets"]] == [center] + wrapped,
                "7-sense offsets wrap")
    # a failing read whose best hard offset sits near the top
    sc.offsets[2] = [s8(v) for v in (60, 50, 40, 70, 45, 55, 35, 65, 30)]
    for k in range(9):
        sc.apbw(0x100 + 0x80 + 4 * k, sc.offsets[2][k])
    j = heavy_read(sc, 1, 2, retries=8, budget=31)
    require(shape(sc, j)[1] == WIDEST, "a 15-sense read after hard reads")
    finish_jobs(sc, first)
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_widest_release10(sc):
    """Release 1.0 firmware on the enterprise build: ID version 0x02, SOFT_WIDEST at its reset
    value, and with only release 1.0 registers and descriptors written, recovery jobs take the
    release 1.0 walk and widths. SOFT_WIDEST returns to its reset value after a reset."""
    sc.apbr(REG_ID, id_value(True))
    for p in range(4):
        sc.apbr(soft_widest_addr(p), 0x1FFF_0000)
    widest_setup(sc, tables=False)
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)

    def release_jobs():
        first = sc.next_job
        for stream in range(2):
            for page_type in range(4):
                heavy_read(sc, stream, page_type, retries=RETRY_MAX, budget=31, above=300)
            heavy_read(sc, stream, 0, retries=RETRY_MAX, budget=16, above=300)
            soft_job(sc, stream, asked=7, page_type=1, aged=LIGHT)
        # the same pages with a widest threshold of 300 would walk otherwise
        differ = 0
        for j in range(first, sc.next_job):
            require(shape(sc, j)[1] in (3, 7), "release 1.0 widths")
            if sc.jobs[j]["start_soft"]:
                continue
            other = other_walk(sc, j, widest_threshold=300, widest_step=3,
                               llr_widest=mapper.DEFAULT_WIDEST_TABLES[0])
            differ += int(len(other.offsets_sensed) != sc.jobs[j]["outcome"]["sensed"]
                          or other.soft.senses == WIDEST)
        require(differ >= 8, "jobs a widest threshold would change")
        finish_jobs(sc, first)

    release_jobs()
    sc.apbw(soft_widest_addr(2), 0x0000_0007 | (300 << 16))
    sc.apbr(soft_widest_addr(2), 0x0000_0007 | (300 << 16))
    sc.cmd("reset", 10, 1)
    sc.widest = [WIDEST_THRESHOLD_RESET] * 4
    sc.widest_step = [0] * 4
    sc.apbr(REG_ID, id_value(True))
    for p in range(4):
        sc.apbr(soft_widest_addr(p), 0x1FFF_0000)
    widest_setup(sc, tables=False)
    release_jobs()
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_widest_client_start(sc):
    """The client build runs 3 senses for a start-at-soft job asking 15, and for a failing read
    job whose weights lie above every threshold."""
    sc.setup(standard_codes())
    sc.cmd("strict_cpl", 1)
    sc.cmd("cfg_nand", 0, 20, 10, 90)
    first = sc.next_job
    for budget in (31, 15, 7, 3):
        for wide in (0, 1):
            soft_job(sc, 0, page_type=int(sc.rng.integers(0, 4)), budget=budget, aged=LIGHT,
                     soft_wide=wide)
    soft_job(sc, 0, budget=2, aged=LIGHT)
    heavy_read(sc, 0, 0, retries=RETRY_MAX, budget=31)
    heavy_read(sc, 0, 1, retries=2, budget=16)
    for j in range(first, sc.next_job):
        group = shape(sc, j)[1]
        require(group == (0 if sc.jobs[j]["budget"] < 3 else 3), "3 senses in the client build")
    require(any(sc.jobs[j]["status"] == OK for j in range(first, sc.next_job)), "a 3-sense pass")
    finish_jobs(sc, first)
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_widest_client_regs(sc):
    """The enterprise-only addresses answer PSLVERR in the client build and change nothing; ID
    version 0x01; the sense count field of a statistics record reads zero."""
    sc.apbr(REG_ID, id_value(False))
    sc.setup(standard_codes())
    sc.cmd("cfg_nand", 0, 20, 0, 100)
    model = Stats(1, enterprise=False)
    widest = [soft_widest_addr(p) for p in range(4)]
    llr_widest = [llr_widest_addr(p, g, w) for p in range(4) for g in range(4) for w in range(4)]
    region_widest = [STATS_REGION_WIDEST + 0x40 * s + 0x10 * p + 4 * w
                     for s in range(2) for p in range(4) for w in range(4)]
    for addr in widest + llr_widest + region_widest:
        sc.apbw(addr, 0x0101_0101 if addr in llr_widest else 0x0005_0003, 1)
        sc.apbr(addr, 0, 0xFFFF_FFFF, 1)
    # the release 1.0 registers next to them keep their values
    for p in range(4):
        sc.apbr(0x124 + 0x40 * p, sc.soft_step[p] | (sc.wide[p] << 16))
        for k in range(9):
            sc.apbr(0x100 + 0x40 * p + 4 * k, sc.offsets[p][k], 0xFF)
        for t in range(2):
            table = sc.llr[(p, t, 0)]
            for w, word in enumerate(mapper.table_words(table)):
                sc.apbr(llr_addr(p, t, 0, w), word)
    control(sc, model, CLEAR)
    first = sc.next_job
    for page_type in range(4):
        stats_read(sc, "z256", [], stream=0, page_type=page_type, start_soft=1, soft_widest=1,
                   soft_center=s8(-3), aged=LIGHT)
    finish_jobs(sc, first)
    feed_range(sc=sc, model=model, first=first, last=sc.next_job - 1)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)
    for p in range(4):
        sc.apbr(STATS_REGION + 0x20 * p + 16, 0x100, 0xF100)
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_widest_client_layout(sc):
    """The client request port keeps the release 1.0 layout: requests of retries at release 1.0
    offsets, negative ones included, and of a 3-sense group are decoded at the release 1.0 bit
    positions and match the model."""
    sc.setup(standard_codes())
    sc.cmd("strict_cpl", 1)
    sc.cmd("cfg_nand", 0, 20, 10, 90)
    sc.offsets[0] = [s8(v) for v in (0, -20, 20, -128, 127, -1, 1, -64, 64)]
    for k in range(9):
        sc.apbw(0x100 + 4 * k, sc.offsets[0][k])
    first = sc.next_job
    for _ in range(2):
        sc.read_job("z256", [("fail",)] * 8 + [("ok",)], code_index=0, stream=0, page_type=0,
                    retries=8, budget=31)
    sc.read_job("z256", [("fail",), ("ok",)], code_index=0, stream=0, page_type=0, retries=8)
    heavy_read(sc, 0, 0, retries=2, budget=31)
    soft_job(sc, 0, page_type=0, center=-20, aged=LIGHT)
    finish_jobs(sc, first)
    sensed = [o for j in range(first, sc.next_job) for o in sc.jobs[j]["outcome"]["offsets"]]
    require(s8(-20) in sensed and s8(-128) in sensed and s8(-64) in sensed,
            "negative retry offsets on the port")
    sc.apbr(REG_STATUS, 0, 0x7F07)


# the scenario seeds follow the sorted names, so a new scenario takes a name that sorts last
WIDEST_SCENARIOS = {
    "widest_abort": sc_widest_abort,
    "widest_budgets": sc_widest_budgets,
    "widest_client_layout": sc_widest_client_layout,
    "widest_client_regs": sc_widest_client_regs,
    "widest_client_start": sc_widest_client_start,
    "widest_mixed": sc_widest_mixed,
    "widest_read": sc_widest_read,
    "widest_release10": sc_widest_release10,
    "widest_saturate": sc_widest_saturate,
    "widest_stats": sc_widest_stats,
    "widest_tmo": sc_widest_tmo,
    "widest_written": sc_widest_written,
    "widest_written_held": sc_widest_written_held,
}
