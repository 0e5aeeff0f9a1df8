"""Top-level scenarios of values the other scenarios leave at one setting: code record fields,
a bank rewritten under the same code index, soft settings at the edges of their range, write
errors on every kind of payload, and fatal errors with jobs in flight. Expected values come from
the interface specification and the reference model."""

import numpy as np

from gen_top import (ALL_FIELDS, CHECK_MISMATCH, CQ_BASE, HOST_WRITE_ERROR, OK, REG_CQ_TAIL,
                     REG_CT_COUNT, REG_CT_CTRL, REG_SQ_HEAD, REG_STATUS, SQ_BASE, UNCORRECTABLE,
                     group_offsets, hdec, load_code, s8, standard_codes, variant)
from grl_model import mapper
from grl_model.code import Code
from grl_model.stats import Stats
from sc_encode import encode_job, write_encodes
from sc_soft import group_llr, pick_page, require, soft_status, start_soft, statuses
from sc_stats import SNAPSHOT, compare_all, control, feed
from sc_tmo import DIE_STOP, die, finish, recover, tmo_setup
import plant

SOFT_CFG = 0x124
AXI_ID_DESC_FETCH, AXI_ID_COMPLETION = 0, 4
SLVERR, DECERR = 2, 3
STATS_SENSES = 0x408


def soft_cfg(sc, page_type):
    sc.apbw(SOFT_CFG + 0x40 * page_type, sc.soft_step[page_type] | (sc.wide[page_type] << 16))


def hard_read(sc, name, plan, **fields):
    """A read job that keeps its hard decodes for the statistics model."""
    cache = {}
    idx = sc.read_job(name, plan, hard_cache=cache, **fields)
    sc.jobs[idx]["hard_cache"] = cache
    return idx


def soft_read(sc, name, code_index, word, cell, center, senses, **fields):
    return hard_read(sc, name, [], code_index=code_index, start_soft=1,
                     soft_wide=int(senses == 7), soft_center=s8(center), word=word, cell=cell,
                     wl_group=0, **fields)


def feed_all(model, sc, first, last):
    for idx in range(first, last + 1):
        feed(model, sc, idx)


def with_fields(code, name, **fields):
    data = code.to_dict()
    data["name"] = name
    data.update(fields)
    result = Code.from_dict(data)
    result.validate()
    return result


# record fields away from the values of the family's codes, each copy changing one group
def field_codes():
    z256, shortened, default = load_code("z256"), load_code("shortened"), load_code("default")
    copies = {
        0: (with_fields(z256, "z256_hard3", hard_iter=3), z256),
        1: (with_fields(z256, "z256_hard20", hard_iter=20, chan_weight=1), z256),
        2: (with_fields(z256, "z256_bands", bounds=[45, 120, 260],
                        thresholds=[[2, 3, 4], [1, 3, 4], [1, 2, 4], [1, 2, 3]]), z256),
        3: (with_fields(shortened, "shortened_w2", chan_weight=2,
                        thresholds=[[2, 3, 5], [2, 3, 4], [2, 2, 3], [1, 2, 3]]), shortened),
        4: (with_fields(z256, "z256_soft0", soft_iter=0), z256),
        5: (with_fields(z256, "z256_offsets", soft_iter=23,
                        offsets=[0, 3, 1, 2, 0, 1, 3, 2, 1, 0, 2, 1, 3, 0, 1, 4]), z256),
        6: (with_fields(default, "default_w3", chan_weight=3, hard_iter=255, soft_iter=1,
                        bounds=[0, 300, 4096]), default),
        7: (with_fields(z256, "z256_b3", bounds=[20, 600, 4096 + 40], hard_iter=12), z256),
    }
    return copies


def hard_differs(code, base, bits):
    a, b = hdec.decode(code, bits), hdec.decode(base, bits)
    return (a.converged, a.iterations, a.final_weight) != (b.converged, b.iterations,
                                                           b.final_weight)


def sc_ct_fields(sc):
    """Code records whose iteration limits, channel weight, band bounds, flip thresholds and
    min-sum offsets take values the family's codes never use: a soft limit of 0, hard limits of
    3, 20 and 255, a third bound above 4095. Every job is model-exact, each copy changes the
    outcome of at least one job against the code it was made from, and the statistics end equal
    to the model's."""
    copies = field_codes()
    codes = {index: code for index, (code, _) in copies.items()}
    sc.setup(codes)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)
    sc.cmd("cfg_axi", 80, 8, 10)
    model = Stats(sc.streams)
    first = sc.next_job
    differs = {}
    for index, (code, base) in sorted(copies.items()):
        if index in (4, 5):
            continue
        for errors in (12, 25, 40, 60, 90, 140, 400):
            word = sc.codeword(code)
            bits = sc.corrupt(code, word, errors)[code.shorten:]
            differs[index] = differs.get(index, False) or hard_differs(code, base, bits)
            hard_read(sc, code.name, [], code_index=index, stop_default=1, word=word,
                      pages={sc.offsets[0][0]: bits}, page_type=0)
        # a failed default read, retries and a soft read under the copy's limits
        hard_read(sc, code.name, [("fail",), ("errors", 80)], code_index=index, page_type=1)
    # soft decodes of several iterations, where the soft limit and the offsets tell
    for index in (4, 5, 6):
        code, base = copies[index]
        found = 0
        for _ in range(60):
            word = sc.codeword(code)
            cell = plant.make_page(code, word, 2, float(sc.rng.choice([3e-3, 5e-3, 7e-3])), 1.0,
                                   int(sc.rng.integers(0, 1 << 30)))
            llr = group_llr(sc, code, cell, 2, 0, -3, 3)
            (mine, result), = statuses(code, [llr])
            (other, before), = statuses(base, [llr])
            if (mine, result.iterations) == (other, before.iterations):
                continue
            differs[index] = True
            soft_read(sc, code.name, index, word, cell, -3, 3, page_type=2)
            found += 1
            if found == 3:
                break
        require(found > 0, f"a soft decode that {code.name} changes")
    for index, (code, _) in sorted(copies.items()):
        require(differs.get(index, False), f"a job that {code.name} decodes otherwise")
    last = sc.next_job - 1
    sc.submit(first, last)
    sc.wait_all()
    feed_all(model, sc, first, last)
    require(model.live["hard_iter"][15] > 0, "a hard decode of 15 or more iterations")
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)


def rewrite_wave(sc, bank, encode=True):
    """Hard and soft jobs on each of codes 0 to 2 of a bank, on every stream, and an encode job
    of each."""
    first = sc.next_job
    for index in range(3):
        code = sc.banks[bank][index]
        for n in range(sc.streams):
            stream = n % sc.streams
            sc.read_job(code.name, [("ok",)], bank=bank, code_index=index, stream=stream)
            center = -3
            word, cell = pick_page(sc, code, 1, 0, center, 3, want=OK)
            soft_read(sc, code.name, index, word, cell, center, 3, bank=bank, stream=stream,
                      page_type=1)
        if encode:
            encode_job(sc, code.name, bank=bank, code_index=index)
    return first, sc.next_job - 1


def stale_check(sc, first, last, stale):
    """Each soft read of the wave decodes otherwise under the code it replaced."""
    for idx in range(first, last + 1):
        job = sc.jobs[idx]
        soft = job.get("outcome", {}).get("soft") if "outcome" in job else None
        if soft is None:
            continue
        old = stale[job["code"]]
        if old.n != soft.llr.size:
            continue
        status, result = soft_status(old, soft.llr)
        require(status != OK or not np.array_equal(result.x, soft.decode.x),
                f"a soft read that {old.name} decodes otherwise")


def sc_ct_rewrite(sc):
    """A bank rewritten under the same code indices, with other geometries and shifts, after the
    hard decoder, the soft cores, the encoder and the checker have used its old codes; then a
    flip back to it while jobs of the other bank are held in flight. Every job must use the code
    of its own bank as it stood at admission."""
    z256, shortened, default = load_code("z256"), load_code("shortened"), load_code("default")
    sc.setup({0: z256, 1: shortened, 2: default})
    sc.load_bank(0, {0: default, 1: z256, 2: shortened})
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)

    # the old codes of bank 1 in every unit
    first, last = rewrite_wave(sc, 1)
    sc.submit(first, last)
    sc.wait_all()

    # bank 0 holds the same indices with other codes
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x0, 0x3)
    sc.active = 0
    first, last = rewrite_wave(sc, 0)
    sc.submit(first, last)
    sc.wait_all()

    # bank 1 rewritten: index 0 keeps its geometry with other shifts, 1 and 2 change geometry
    old = dict(sc.banks[1])
    other = variant(z256, "z256_other")
    sc.load_bank(1, {0: other, 1: variant(default, "default_other"),
                     2: variant(other, "z256_third")})

    # jobs of bank 0 held before their first sense, then the flip back to bank 1
    for s in range(sc.streams):
        sc.cmd("hold_nand", s, 1)
    held_first, held_last = rewrite_wave(sc, 0, encode=False)
    sc.submit(held_first, held_last)
    sc.cmd("wait_cycles", 1500)
    sc.apbw(REG_CT_CTRL, 1)
    sc.active = 1
    new_first, new_last = rewrite_wave(sc, 1, encode=False)
    sc.submit(new_first, new_last)
    sc.cmd("wait_cycles", 1500)
    sc.apbr(REG_CT_CTRL, 0x2, 0x3)
    held = held_last - held_first + 1
    new = new_last - new_first + 1
    sc.apbr(REG_CT_COUNT, held | (new << 16))
    for s in range(sc.streams):
        sc.cmd("hold_nand", s, 0)
    sc.wait_all()
    sc.apbr(REG_CT_COUNT, 0)
    # the rewritten codes in the encoder and in every decoder once more
    first, last = rewrite_wave(sc, 1)
    sc.submit(first, last)
    sc.wait_all()
    stale_check(sc, new_first, new_last, old)
    write_encodes(sc)


def sc_flip_mixed(sc):
    """Hard and start-at-soft reads of both banks in flight together on every stream, across three
    flips, where each code index holds codes of other sizes in the two banks. Every job must
    decode with the code of the bank that was active at its admission."""
    z256, shortened, default = load_code("z256"), load_code("shortened"), load_code("default")
    sc.setup({0: z256, 1: shortened, 2: default})
    sc.load_bank(0, {0: default, 1: z256, 2: shortened})
    for _ in range(3):
        first = sc.next_job
        for bank in (sc.active, 1 - sc.active):
            if bank != sc.active:
                sc.submit(first, sc.next_job - 1)
                sc.apbw(REG_CT_CTRL, 1)
                second = sc.next_job
            for index in range(3):
                code = sc.banks[bank][index]
                for stream in range(sc.streams):
                    sc.read_job(code.name, [("ok",)], bank=bank, code_index=index, stream=stream)
                    word, cell = pick_page(sc, code, 1, 0, -3, 3, want=OK)
                    soft_read(sc, code.name, index, word, cell, -3, 3, bank=bank, stream=stream,
                              page_type=1)
        sc.active = 1 - sc.active
        sc.submit(second, sc.next_job - 1)
        sc.wait_all()
    sc.apbr(REG_CT_COUNT, 0)


# soft steps whose group offsets wrap: 3 x 0x55 is one below the center, 2 x 0x80 is the center
SOFT_STEPS = [0x55, 0x00, 0xC8, 0x80]
# default offsets near the ends of the range, so the suggestion wraps too
DEFAULT_OFFSETS = [s8(-0x60), 0, s8(0x70), s8(0x7E)]


def sc_soft_cfg(sc):
    """Wide thresholds equal to the best initial weight and one below it, which decide both the
    last retry and the soft read's size, a threshold with bit 12 set, and soft steps of 0 and of
    0x55, 0x80 and 0xC8, whose group offsets and suggested offsets wrap. The senses, completions
    and the statistics records must match the model."""
    sc.soft_step = list(SOFT_STEPS)
    for p in range(4):
        sc.offsets[p][0] = DEFAULT_OFFSETS[p]
    sc.setup(standard_codes())
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)
    model = Stats(sc.streams)
    code = sc.banks[sc.active][0]
    for below, budget in ((1, 8), (0, 8), (1, 9), (0, 9)):
        first = sc.next_job
        for p in range(4):
            word = sc.codeword(code)
            default_page = sc.page_of(code, word, ("fail",))
            weight = hdec.decode(code, default_page).initial_weight
            retry_page = sc.corrupt(code, word, 400)[code.shorten:]
            require(hdec.decode(code, retry_page).initial_weight > weight, "a worse retry")
            sc.wide[p] = weight - below
            if p == 3:
                # a threshold above every weight unless its top bit is lost
                sc.wide[p] = 0x1000 | (weight - 1)
            soft_cfg(sc, p)
            idx = hard_read(sc, "z256", [], retries=1, budget=budget, page_type=p, word=word,
                            pages={sc.offsets[p][0]: default_page,
                                   sc.offsets[p][1]: retry_page})
            senses = sc.jobs[idx]["outcome"]["senses"]
            wide = sc.enterprise and p != 3 and below == 1
            want = {(True, 8): 8, (True, 9): 9, (False, 8): 5, (False, 9): 5}[(wide, budget)]
            require(senses == want, f"{want} senses, the model gives {senses}")
        sc.submit(first, sc.next_job - 1)
        sc.wait_all()
        feed_all(model, sc, first, sc.next_job - 1)
    # suggestions that wrap, one up and one down
    records = [r for row in model.live["records"] for r in row if r is not None]
    require(len(records) >= 4, "a record of every page type")
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)


def write_error(sc, idx, beat, resp):
    job = sc.jobs[idx]
    lo = job["buf"] + 32 * (beat % job["beats"])
    sc.cmd("axi_err", lo, lo + 32, resp, 1)
    sc.override(idx, HOST_WRITE_ERROR, ALL_FIELDS)
    # the corrected count is zero unless the status is OK
    job["cpl"][1] &= 0xFFFF


def soft_miscorrection(sc, code, code_index, page_type):
    """A start-at-soft job whose every sense holds a page near another codeword."""
    center = -3
    for _ in range(100):
        wrong = sc.codeword(code) ^ sc.codeword(code)
        seen = sc.corrupt(code, wrong, int(sc.rng.integers(2, 8)))[code.shorten:]
        pages = {o: seen for o in group_offsets(center, sc.soft_step[page_type], 3)}
        llr = mapper.map_llr(code, mapper.regions([seen] * 3), sc.llr_tables(page_type, 0)[3])
        status, result = soft_status(code, llr)
        if status == CHECK_MISMATCH and np.array_equal(result.x, wrong):
            return hard_read(sc, code.name, [], code_index=code_index, page_type=page_type,
                             wl_group=0, start_soft=1, soft_center=s8(center), pages=pages)
    raise RuntimeError("no soft miscorrection found")


def sc_write_errors(sc):
    """Slave and decode errors on the payload writes of hard reads that pass, at the default read
    and at a retry, and on the decisions of soft reads that pass, fail to converge and converge
    to another codeword. Each job completes as HOST_WRITE_ERROR with every other field from the
    model and a corrected count of zero, after its last write response; clean jobs between them
    are unharmed, and the statistics count every status."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 70, 12, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)
    model = Stats(sc.streams)
    first = sc.next_job
    codes = sc.banks[sc.active]

    def soft(index, want, page_type):
        code = codes[index]
        aged = ((4e-3, 1.0),) if want == OK else ((2e-2, 1.0), (3e-2, 1.0))
        word, cell = pick_page(sc, code, page_type, 0, -3, 3, want=want, aged_choices=aged)
        return soft_read(sc, code.name, index, word, cell, -3, 3, page_type=page_type)

    cases = [
        (hard_read(sc, "default", [("ok",)], code_index=2), 0, SLVERR),
        (hard_read(sc, "z256", [("fail",), ("fail",), ("ok",)]), -1, DECERR),
        (hard_read(sc, "shortened", [("ok",)], code_index=1), 17, SLVERR),
        (soft(0, OK, 1), 0, DECERR),
        (soft(2, OK, 2), -1, SLVERR),
        (soft(0, UNCORRECTABLE, 3), 20, SLVERR),
        (soft(1, UNCORRECTABLE, 0), 0, DECERR),
        (soft_miscorrection(sc, codes[0], 0, 0), 5, SLVERR),
        (hard_read(sc, "z256", [("fail",)], page_type=1), 12, DECERR),
    ]
    for idx, beat, resp in cases:
        require(sc.jobs[idx]["outcome"]["payload"] is not None, "a job that writes its payload")
        write_error(sc, idx, beat, resp)
        hard_read(sc, "z256", [("ok",)])
    require({OK, UNCORRECTABLE, CHECK_MISMATCH} <= {sc.jobs[i]["outcome"]["status"]
                                                    for i, _, _ in cases},
            "write errors after every soft outcome")
    last = sc.next_job - 1
    sc.submit(first, last)
    sc.wait_all()
    sc.cmd("axi_err_clear")
    feed_all(model, sc, first, last)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model)
    sc.apbr(REG_STATUS, 0, 0x7)


def sc_fatal_edge(sc):
    """A fetch error on the third beat of a burst: the two descriptors before it run to the end
    of their payload, the beats from it on are discarded, SQ_HEAD stops after the last admitted
    one, and nothing is fetched or completed afterwards. Then, after reset, a completion write
    error while three jobs are still sensing: they write their payloads, no completion write
    follows and CQ_TAIL stays on the failed entry."""
    sc.setup(standard_codes(), sq_n=4, cq_n=4)
    done = sc.read_job("z256", [("ok",)], stream=0)
    sc.submit(done)
    sc.wait_all()

    batch = [sc.read_job("z256", [("clean",)], stream=0) for _ in range(4)]
    slot = SQ_BASE + 32 * 3
    sc.cmd("axi_err", slot, slot + 32, SLVERR, 0, 1)
    for idx in batch:
        sc.never(idx)
    sc.submit(batch[0], batch[-1])
    for idx in batch[:2]:
        sc.wait_job(idx, "w", sc.jobs[idx]["beats"])
    sc.cmd("wait_cycles", 2000)
    for idx in batch[:2]:
        sc.cmd("expect_payload", idx)
    for idx in batch[2:]:
        sc.cmd("expect_reqs", idx, 0)
        sc.cmd("expect_untouched", idx)
    sc.apbr(REG_SQ_HEAD, 3, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0x1_0001, 0x1_0FFF)
    sc.apbr(REG_STATUS, 0x3, 0x7)
    sc.cmd("expect_fatal", 1)
    sc.cmd("axi_mark")
    late = sc.read_job("z256", [("ok",)], stream=0)
    sc.never(late)
    sc.submit(late)
    sc.cmd("wait_cycles", 3000)
    sc.cmd("expect_axi", AXI_ID_DESC_FETCH, 0, 0)
    sc.cmd("expect_axi", AXI_ID_COMPLETION, 1, 0)
    sc.cmd("expect_reqs", late, 0)
    sc.cmd("axi_err_clear")
    sc.cmd("reset", 10, 1)

    sc.setup(standard_codes(), sq_n=4, cq_n=4)
    sc.cmd("axi_err", CQ_BASE, CQ_BASE + 32, DECERR, 1)
    victim = sc.read_job("z256", [("clean",)], stream=0)
    behind = [sc.read_job("default", [("ok",)], code_index=2, stream=0) for _ in range(3)]
    for idx in [victim] + behind:
        sc.never(idx)
    sc.cmd("axi_mark")
    sc.submit(victim, behind[-1])
    # the pages behind the victim's trickle in, so their jobs are still sensing at the error
    sc.wait_job(victim, "nlast", 1)
    sc.cmd("cfg_nand", 0, 40, 97, 100)
    sc.wait_job(victim, "w", sc.jobs[victim]["beats"])
    sc.cmd("wait_cycles", 1500)
    sc.apbr(REG_STATUS, 0x5, 0x7)
    sc.cmd("expect_axi", AXI_ID_COMPLETION, 1, 1)
    sc.cmd("cfg_nand", 0, 40, 0, 100)
    for idx in behind:
        sc.wait_job(idx, "w", sc.jobs[idx]["beats"], 200000)
    sc.cmd("wait_cycles", 2000)
    for idx in [victim] + behind:
        sc.cmd("expect_payload", idx)
    sc.cmd("expect_axi", AXI_ID_COMPLETION, 1, 1)
    sc.apbr(REG_CQ_TAIL, 0x1_0000, 0x1_0FFF)
    sc.apbr(REG_STATUS, 0x5, 0x7)
    sc.cmd("axi_mark")
    late = sc.read_job("z256", [("ok",)], stream=0)
    sc.never(late)
    sc.submit(late)
    sc.cmd("wait_cycles", 3000)
    sc.cmd("expect_axi", AXI_ID_DESC_FETCH, 0, 0)
    sc.cmd("expect_reqs", late, 0)
    sc.cmd("axi_err_clear")
    sc.cmd("reset", 10, 2)
    sc.setup(standard_codes(), sq_n=4, cq_n=4)
    sc.read_job("z256", [("ok",)])
    sc.submit(sc.next_job - 1)
    sc.wait_all()


# a bound that no syndrome weight reaches, so the band tells only whether the other was reached
BOUND_NEVER = 8191
BAND_TABLES = ([[2, 3, 4], [2, 2, 3]], [[2, 2, 3], [2, 3, 4]], [[2, 3, 3], [1, 2, 3]],
               [[1, 2, 3], [2, 3, 4]])


def sc_hdec_bands(sc):
    """Band bounds equal to a page's initial syndrome weight, one bound of B1, B2 and B3 at a time
    with the other two out of reach, and flip thresholds that differ between the two bands: the
    first iteration must take the upper band, because the band counts the bounds the weight
    reaches or passes. Each page decodes otherwise when the bound is one higher."""
    z256 = load_code("z256")
    codes, pages = {}, {}
    for index in range(8):
        for _ in range(40):
            word = sc.codeword(z256)
            bits = sc.corrupt(z256, word, int(sc.rng.integers(20, 70)))[z256.shorten:]
            weight = hdec.decode(z256, bits).initial_weight
            lower, upper = BAND_TABLES[int(sc.rng.integers(0, len(BAND_TABLES)))]
            bounds = [BOUND_NEVER] * 3
            bounds[index % 3] = weight
            code = with_fields(z256, f"z256_band{index}", bounds=bounds,
                               thresholds=[lower, upper, upper, upper])
            above = list(bounds)
            above[index % 3] = weight + 1
            late = with_fields(code, code.name, bounds=above)
            if hard_differs(code, late, bits):
                codes[index], pages[index] = code, (word, bits)
                break
        else:
            raise RuntimeError(f"no page whose band decides its decode for code {index}")
    sc.setup(codes)
    first = sc.next_job
    for index, (word, bits) in sorted(pages.items()):
        for stream in range(sc.streams):
            sc.read_job(codes[index].name, [], code_index=index, stop_default=1, word=word,
                        pages={sc.offsets[0][0]: bits}, page_type=0, stream=stream)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()


def sc_stats_tmo(sc):
    """Statistics around NAND time-outs: a hard page cut in its middle frees its bank undecoded,
    and soft groups cut at their center sense and at their last sense end in error, so none of
    them adds a decode or a record, and the record of the page type keeps the soft read before.
    Every counter but STATS_SENSES, whose caught jobs are known only to a range, must equal the
    model's, and so must every record."""
    tmo_setup(sc)
    model = Stats(sc.streams)
    stream = sc.streams - 1
    senses = 7 if sc.enterprise else 3
    first = sc.next_job
    for p in range(4):
        start_soft(sc, "z256", want=OK, senses=senses, stream=stream, page_type=p)
    hard_read(sc, "z256", [("fail",), ("ok",)], stream=stream)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    feed_all(model, sc, first, sc.next_job - 1)

    ranged = False
    for page_type, plan, skip, beat in ((0, [("ok",)], 0, 10), (1, None, 0, 10),
                                        (2, None, senses - 1, 30), (3, [("fail",)], 1, 5)):
        die(sc, stream, DIE_STOP, skip, beat)
        if plan is None:
            idx = start_soft(sc, "z256", want=OK, senses=senses, stream=stream,
                             page_type=page_type)
        else:
            idx = hard_read(sc, "z256", plan, stream=stream, page_type=page_type)
        got = sc.time_out(idx, skip)
        ranged |= got.senses_min != got.senses_max
        sc.submit(idx)
        recover(sc, stream)
        sc.wait_job(idx, "done", 1)
        feed(model, sc, idx)
    require(ranged, "a caught soft group")
    # a soft read after the faults is recorded again
    idx = start_soft(sc, "z256", want=OK, senses=senses, stream=stream, page_type=3)
    sc.submit(idx)
    sc.wait_all()
    feed(model, sc, idx)
    control(sc, model, SNAPSHOT)
    compare_all(sc, model, {STATS_SENSES: 0})
    finish(sc, {stream: 4})


EDGE_SCENARIOS = {
    "ct_fields": sc_ct_fields,
    "ct_rewrite": sc_ct_rewrite,
    "flip_mixed": sc_flip_mixed,
    "soft_cfg": sc_soft_cfg,
    "write_errors": sc_write_errors,
    "fatal_edge": sc_fatal_edge,
    "stats_tmo": sc_stats_tmo,
    "hdec_bands": sc_hdec_bands,
}
