"""Top-level scenarios of the host side: descriptor fields and the order of admission checks,
the tags of refused descriptors and of jobs at their completion response, the fields of
completions that end early, and the rules that stop descriptor fetches and completion writes.
Expected values come from the interface specification and the reference model."""

from gen_top import (ABORTED, ALL_FIELDS, BAD_CODE, BUF_BASE, CQ_BASE, HOST_WRITE_ERROR,
                     INVALID_DESC, NAND_ERROR, OK, REG_CQ_TAIL, REG_CTRL, REG_SQ_HEAD, REG_STATUS,
                     SQ_BASE, TAG_IN_USE, checker, hdec, load_code, standard_codes)
from sc_encode import encode_job, write_encodes
from sc_soft import require, start_soft

TAGS = 64
CODE_NAMES = ["z256", "shortened", "default"]

# every reserved descriptor bit: word 0 bits 15:14, 19, 23:21 and 31, word 2 bits 15:9 and
# 31:24, words 6 and 7
RESERVED = [0x00E8_C000, 0, 0xFF00_FE00, 0, 0, 0, 0xFFFF_FFFF, 0xFFFF_FFFF]

# opcodes other than read and encode, some sharing their low bits
BAD_OPCODES = [0x00, 0x03, 0x04, 0x05, 0x09, 0x0A, 0x11, 0x12, 0x21, 0x41, 0x42, 0x80, 0x81,
               0x82, 0xFE, 0xFF]

AXI_ID_FETCH = 0
AXI_ID_COMPLETION = 4

# completion of a job stopped before any decode: no iterations, weights or corrected count
STOPPED_FIELDS = [0x00FF_3F00, 0xFFFF_00FF, 0xFFFF_FFFF, 0, 0xFFFF_FFFF, 0xFFFF_FFFF,
                  0xFFFF_FFFF, 0xFFFF_FFFF]
# the same with the best offset, once a decode has been reported
DECODED_FIELDS = [0x00FF_3F00, 0xFFFF_00FF, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF,
                  0xFFFF_FFFF, 0xFFFF_FFFF]


def hold(sc, on):
    for s in range(sc.streams):
        sc.cmd("hold_nand", s, on)


def start(sc, **fields):
    sc.setup(standard_codes(), **fields)
    sc.cmd("strict_cpl", 1)
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)


def any_read(sc, n, plan, **fields):
    index = n % 3
    return sc.read_job(CODE_NAMES[index], plan, code_index=index, **fields)


def hard_steps(code, pages):
    """The fields the hard decodes of the given pages leave in a completion: iterations, initial
    and final weight, best offset, as the model decodes them one after the other."""
    iterations = initial = final = 0
    best = best_weight = None
    for n, (offset, bits) in enumerate(pages):
        result = hdec.decode(code, bits)
        weight = result.initial_weight
        if n == 0:
            initial = weight
        if best_weight is None or weight < best_weight:
            best, best_weight = offset, weight
        iterations = result.iterations
        if result.converged:
            verdict = checker.check(code, result.x)
            require(not verdict.passed, "a hard step before the stop fails its check")
            final = verdict.weight
        else:
            final = result.final_weight
    return iterations, initial, final, best


def sc_desc_fields(sc):
    """Descriptors with every reserved bit set and soft fields without start at soft, opcodes
    that share bits with read and encode, the order of the admission checks, and refused
    descriptors that hold neither their tag nor a job slot."""
    start(sc)

    # reserved bits and unused soft fields change nothing the model gives
    kinds = [[("ok",)], [("fail",), ("ok",)], [("wrong", 3), ("ok",)], [("fail",)], [("clean",)],
             [("fail",), ("fail",)]]
    first = sc.next_job
    for n in range(12):
        j = any_read(sc, n, kinds[n % len(kinds)], soft_wide=n % 2,
                     soft_center=int(sc.rng.integers(-128, 128)))
        sc.jobs[j]["reserved"] = RESERVED
    for senses in (3, 7):
        j = start_soft(sc, "z256", want=OK, senses=senses if sc.enterprise else 3)
        sc.jobs[j]["reserved"] = RESERVED
    for _ in range(3):
        j = encode_job(sc, "z256")
        sc.jobs[j]["reserved"] = RESERVED
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()

    # opcodes other than 0x01 and 0x02 are invalid, whatever their low bits
    first = sc.next_job
    for op in BAD_OPCODES:
        sc.bad_job(INVALID_DESC, opcode=op)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()

    # tag in use comes before invalid, invalid before bad code; a refused descriptor leaves its
    # tag free for the next one, fetched in the same burst
    hold(sc, 1)
    held = sc.read_job("z256", [("ok",)], stream=0, tag=30)
    sc.submit(held)
    sc.cmd("wait_cycles", 500)
    first = sc.next_job
    sc.bad_job(TAG_IN_USE, tag=30, code=7)
    sc.bad_job(TAG_IN_USE, tag=30, code=6, budget=0, retries=9)
    sc.bad_job(TAG_IN_USE, tag=30, opcode=0x81, code=5)
    sc.bad_job(INVALID_DESC, tag=31, code=7, budget=0)
    sc.bad_job(INVALID_DESC, tag=31, code=6, retries=9)
    sc.bad_job(INVALID_DESC, tag=31, code=5, buf=BUF_BASE + 0x40_0004)
    sc.bad_job(INVALID_DESC, tag=31, opcode=0x82, code=7)
    if not sc.enterprise:
        sc.bad_job(INVALID_DESC, tag=31, code=7, stream=1)
    sc.read_job("z256", [("ok",)], stream=0, tag=31)
    sc.bad_job(BAD_CODE, tag=32, code=7)
    sc.read_job("z256", [("ok",)], stream=0, tag=32)
    sc.bad_job(INVALID_DESC, tag=33, opcode=0x02, buf=BUF_BASE + 0x40_0008)
    encode_job(sc, "z256", tag=33)
    sc.bad_job(BAD_CODE, tag=34, opcode=0x02, code=6)
    encode_job(sc, "z256", tag=34)
    sc.submit(first, sc.next_job - 1)
    sc.cmd("wait_cycles", 3000)
    sc.apbr(REG_STATUS, 3 << 8, 0x7F00)
    hold(sc, 0)
    sc.wait_all()

    # 63 slots taken: refused descriptors among them hold no slot, so the 64th job is admitted
    hold(sc, 1)
    first = sc.next_job
    for tag in range(TAGS - 1):
        sc.read_job("z256", [("ok",)], tag=tag)
    sc.submit(first, sc.next_job - 1)
    sc.cmd("wait_cycles", 4000)
    sc.apbr(REG_STATUS, (TAGS - 1) << 8, 0x7F00)
    burst = sc.next_job
    for tag in (0, 17, 62):
        sc.bad_job(TAG_IN_USE, tag=tag, code=7)
    for _ in range(3):
        sc.bad_job(INVALID_DESC, tag=TAGS - 1, budget=0)
        sc.bad_job(BAD_CODE, tag=TAGS - 1, code=5)
        sc.bad_job(INVALID_DESC, tag=TAGS - 1, opcode=0x41)
    sc.read_job("z256", [("ok",)], tag=TAGS - 1)
    sc.submit(burst, sc.next_job - 1)
    sc.cmd("wait_cycles", 3000)
    sc.apbr(REG_STATUS, TAGS << 8, 0x7F00)
    sc.apbr(REG_SQ_HEAD, sc.next_job % 128, 0xFFF)
    hold(sc, 0)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    write_encodes(sc)


def reuse_pair(sc, make_first, delay, stream=0):
    """A job, then the next job of its tag with its descriptor held until the first job's
    completion response and delay cycles more: the tag is free from that response."""
    a = make_first()
    tag = sc.jobs[a]["tag"]
    d = sc.read_job("z256", [("ok",)], stream=stream, tag=tag)
    sc.cmd("fetch_after", d, a, delay)
    sc.submit(a, d)
    sc.wait_job(d, "done", 1, 200000)
    sc.cmd("expect_fetched", a)
    return a, d


def sc_tag_reuse(sc):
    """A tag reused by a descriptor that arrives in the cycles just after the completion
    response of its previous job, for jobs ending in every way; and a descriptor that arrives
    while that response is held back, which must find the tag in use."""
    start(sc)
    stream = sc.streams - 1

    for delay in (0, 1, 2, 3, 5, 8):
        reuse_pair(sc, lambda: sc.read_job("z256", [("ok",)], stream=0, tag=5), delay)
    for delay in (0, 2):
        reuse_pair(sc, lambda: sc.read_job("z256", [("fail",)], stream=0, stop_default=1,
                                           tag=6), delay)
        reuse_pair(sc, lambda: sc.read_job("z256", [("ok",)], stream=0, err=(0, 3), tag=7),
                   delay)
        reuse_pair(sc, lambda: encode_job(sc, "z256", tag=8), delay, stream=stream)
        reuse_pair(sc, lambda: sc.bad_job(INVALID_DESC, tag=9, budget=0), delay)
        reuse_pair(sc, lambda: start_soft(sc, "z256", want=OK, stream=0, tag=10), delay)

    # an aborted job: its sense is held, so the abort finds it waiting
    for delay in (0, 1):
        hold(sc, 1)
        a = sc.read_job("z256", [("ok",)], stream=0, tag=11)
        sc.override(a, ABORTED, STOPPED_FIELDS)
        sc.jobs[a]["cpl"][1] = 0
        sc.jobs[a]["cpl"][2] = 0
        sc.bound(a, 0, 1)
        d = sc.read_job("z256", [("ok",)], stream=0, tag=11)
        sc.cmd("fetch_after", d, a, delay)
        sc.submit(a, d)
        sc.cmd("wait_cycles", 300)
        sc.cmd("abort", 11)
        sc.cmd("wait_cycles", 50)
        hold(sc, 0)
        sc.wait_job(d, "done", 1, 200000)

    # an encode job reusing the tag of a read
    a = sc.read_job("z256", [("ok",)], stream=0, tag=12)
    d = encode_job(sc, "z256", tag=12)
    sc.cmd("fetch_after", d, a, 0)
    sc.submit(a, d)
    sc.wait_job(d, "done", 1, 200000)

    # the response held until the next descriptor of the tag has been taken: tag in use. That
    # descriptor completes at once, long before the job, so CQ_TAIL counts it and stops at the
    # held entry, as it moves only with an entry's write response.
    for kind in range(2):
        if kind == 0:
            a = sc.read_job("z256", [("ok",)], stream=0, tag=13)
        else:
            a = encode_job(sc, "z256", tag=13)
        d = sc.bad_job(TAG_IN_USE, tag=13)
        sc.cmd("release_after", a, d, 3000)
        sc.submit(a, d)
        sc.wait_job(d, "done", 1, 3000)
        sc.wait_job(a, "cpl", 1, 3000)
        sc.apbr(REG_CQ_TAIL, ((1 ^ (d // 128) & 1) << 16) | (d % 128), 0x1_0FFF)
        sc.wait_job(d, "done", 1, 200000)
        sc.wait_job(a, "done", 1, 200000)
        again = sc.read_job("z256", [("ok",)], stream=0, tag=13)
        sc.submit(again)
        sc.wait_job(again, "done", 1, 200000)
    sc.wait_all()
    write_encodes(sc)


def nand_error_at(sc, kinds, cut, beat, page_type=0, **fields):
    """A read job whose sense of index cut carries the error flag, with the fields of the hard
    decodes before it expected exactly."""
    code = load_code("z256")
    word = sc.codeword(code)
    offsets = sc.offsets[page_type]
    pages = {offsets[k]: sc.page_of(code, word, kind) for k, kind in enumerate(kinds)}
    j = sc.read_job("z256", [], retries=len(kinds) - 1, page_type=page_type, word=word,
                    pages=pages, err=(cut, beat), **fields)
    job = sc.jobs[j]
    sensed = job["outcome"]["offsets"]
    hard = min(cut, sum(1 for g in job["outcome"]["groups"] if g == 1))
    decoded = [(offsets[k], pages[offsets[k]]) for k in range(hard)]
    iterations, initial, final, best = hard_steps(code, decoded)
    step = job["cpl"][0] >> 24 & 0xF
    sc.expect(j, NAND_ERROR, step=step, iterations=iterations,
              senses=len(job["senses"]), initial=initial, final=final, best=best or 0)
    job["mask"] = 1 << NAND_ERROR
    job["fields"] = DECODED_FIELDS if decoded else STOPPED_FIELDS
    job["fields"] = [f | (0x0F00_0000 if w == 0 else 0) | (0x0000_FF00 if w == 1 else 0)
                     for w, f in enumerate(job["fields"])]
    require(len(sensed) > cut, "the flagged sense is issued")
    return j


def sc_early_fields(sc):
    """Completions of jobs that end early report what the job did: a NAND error at each step
    with the iterations, weights and best offset of the decodes before it, a host write error
    with every field of the step that passed and no corrected count, and aborts before any
    decode or after one."""
    start(sc)

    # a flagged sense at the default read, each retry and inside the soft group
    first = sc.next_job
    beats = (load_code("z256").k - load_code("z256").shorten) // 256
    for cut in range(3):
        nand_error_at(sc, [("fail",), ("fail",), ("ok",)], cut, (5 * cut + 3) % beats,
                      page_type=cut, stream=0)
    j = nand_error_at(sc, [("fail",)], 2, beats - 1, page_type=3, stream=0)
    require(sc.jobs[j]["cpl"][0] >> 24 & 0xF == 9, "the flagged sense lies in the soft group")
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()

    # host write errors on the payload of hard and soft successes
    first = sc.next_job
    for n in range(4):
        if n < 3:
            j = any_read(sc, n, [("fail",), ("ok",)])
        else:
            j = start_soft(sc, "z256", want=OK)
        job = sc.jobs[j]
        require(job["status"] == OK, "a success")
        require(n == 3 or job["cpl"][1] >> 16 != 0, "a hard success with corrections")
        lo = job["buf"] + 32 * (1 + n)
        sc.cmd("axi_err", lo, lo + 32, 2 + n % 2, 1)
        sc.override(j, HOST_WRITE_ERROR, ALL_FIELDS)
        job["cpl"][1] &= 0xFFFF
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    sc.cmd("axi_err_clear")

    # an abort while the first sense waits: nothing decoded, nothing corrected
    hold(sc, 1)
    j = sc.read_job("z256", [("ok",)], stream=0)
    sc.override(j, ABORTED, STOPPED_FIELDS)
    sc.jobs[j]["cpl"][1] = 0
    sc.jobs[j]["cpl"][2] = 0
    sc.bound(j, 0, 1)
    sc.submit(j)
    sc.cmd("wait_cycles", 500)
    sc.cmd("abort", sc.jobs[j]["tag"])
    sc.cmd("wait_cycles", 50)
    hold(sc, 0)
    sc.wait_job(j, "done", 1)

    # an abort while the first retry waits: the default read's decode is reported
    code = load_code("z256")
    word = sc.codeword(code)
    offsets = sc.offsets[1]
    pages = {offsets[0]: sc.page_of(code, word, ("fail",)),
             offsets[1]: sc.page_of(code, word, ("ok",))}
    j = sc.read_job("z256", [], retries=1, page_type=1, word=word, pages=pages, stream=0)
    iterations, initial, final, best = hard_steps(code, [(offsets[0], pages[offsets[0]])])
    sc.expect(j, ABORTED, iterations=iterations, initial=initial, final=final, best=best)
    sc.jobs[j]["mask"] = 1 << ABORTED
    sc.jobs[j]["fields"] = DECODED_FIELDS
    sc.jobs[j]["pay_start"] = -1
    sc.bound(j, 1, 2)
    sc.submit(j)
    sc.wait_job(j, "nlast", 1)
    hold(sc, 1)
    sc.cmd("wait_cycles", 40000)
    sc.cmd("abort", sc.jobs[j]["tag"])
    sc.cmd("wait_cycles", 50)
    hold(sc, 0)
    sc.wait_job(j, "done", 1)
    sc.wait_all()


def sc_fetch_stop(sc):
    """No descriptor is fetched while CTRL.ENABLE is clear, with or without jobs in flight, and
    after a fatal error neither a fetch nor a completion write is issued while the jobs in
    flight still write their payloads."""
    start(sc, sq_n=5, cq_n=5)

    # disabled with nothing in flight
    sc.apbw(REG_CTRL, 0)
    sc.cmd("wait_cycles", 50)
    sc.cmd("axi_mark")
    first = sc.next_job
    for n in range(6):
        any_read(sc, n, [("ok",)])
    sc.submit(first, sc.next_job - 1)
    sc.cmd("wait_cycles", 3000)
    sc.cmd("expect_axi", AXI_ID_FETCH, 0, 0)
    sc.apbr(REG_SQ_HEAD, 0, 0xFFF)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    for j in range(first, sc.next_job):
        sc.cmd("expect_reqs", j, 0)
    sc.apbw(REG_CTRL, 1)
    sc.wait_all()
    sc.apbr(REG_SQ_HEAD, 6, 0xFFF)

    # disabled with jobs in flight: they finish, nothing more is fetched
    hold(sc, 1)
    running = sc.next_job
    for n in range(4):
        any_read(sc, n, [("ok",)])
    sc.submit(running, sc.next_job - 1)
    sc.cmd("wait_cycles", 1000)
    sc.apbw(REG_CTRL, 0)
    sc.cmd("wait_cycles", 200)
    sc.cmd("axi_mark")
    waiting = sc.next_job
    for n in range(4):
        any_read(sc, n, [("ok",)])
    sc.submit(waiting, sc.next_job - 1)
    hold(sc, 0)
    for j in range(running, waiting):
        sc.wait_job(j, "done", 1)
    sc.cmd("wait_cycles", 2000)
    sc.cmd("expect_axi", AXI_ID_FETCH, 0, 0)
    sc.apbr(REG_SQ_HEAD, 10, 0xFFF)
    sc.apbw(REG_CTRL, 1)
    sc.wait_all()

    # a fetch error: the beats from the erroring one on are dropped, nothing more is fetched and
    # no completion is written, while the job in flight writes its payload
    hold(sc, 1)
    flying = sc.read_job("z256", [("ok",)], stream=0)
    sc.never(flying)
    sc.submit(flying)
    sc.cmd("wait_cycles", 1000)
    bad = sc.read_job("z256", [("ok",)], stream=0)
    after = sc.read_job("z256", [("ok",)], stream=0)
    slot = SQ_BASE + 32 * (bad % 32)
    sc.cmd("axi_err", slot, slot + 32, 2, 0)
    sc.never(bad)
    sc.never(after)
    sc.submit(bad, after)
    sc.cmd("wait_cycles", 3000)
    sc.apbr(REG_STATUS, 0x3 | (1 << 8), 0x7F07)
    sc.cmd("expect_fatal", 1)
    sc.cmd("axi_mark")
    late = sc.read_job("z256", [("ok",)], stream=0)
    sc.never(late)
    sc.submit(late)
    hold(sc, 0)
    sc.wait_job(flying, "w", sc.jobs[flying]["beats"], 100000)
    sc.cmd("wait_cycles", 3000)
    sc.cmd("expect_axi", AXI_ID_FETCH, 0, 0)
    sc.cmd("expect_axi", AXI_ID_COMPLETION, 1, 0)
    for j in (bad, after, late):
        sc.cmd("expect_reqs", j, 0)
    sc.cmd("axi_err_clear")
    sc.cmd("reset", 10, 1)

    # a completion write error: one completion write in all, the other jobs write their payloads
    start(sc, sq_n=5, cq_n=5)
    sc.cmd("axi_err", CQ_BASE, CQ_BASE + 32 * 32, 3, 1)
    first = sc.next_job
    for n in range(3):
        sc.never(sc.read_job("z256", [("ok",)], stream=0))
    sc.cmd("axi_mark")
    sc.submit(first, sc.next_job - 1)
    for j in range(first, sc.next_job):
        sc.wait_job(j, "w", sc.jobs[j]["beats"], 100000)
    sc.cmd("wait_cycles", 3000)
    sc.apbr(REG_STATUS, 0x5, 0x7)
    sc.cmd("expect_axi", AXI_ID_COMPLETION, 1, 1)
    sc.cmd("axi_mark")
    late = sc.read_job("z256", [("ok",)], stream=0)
    sc.never(late)
    sc.submit(late)
    sc.cmd("wait_cycles", 2000)
    sc.cmd("expect_axi", AXI_ID_FETCH, 0, 0)
    sc.cmd("expect_axi", AXI_ID_COMPLETION, 1, 0)
    sc.cmd("expect_reqs", late, 0)
    sc.cmd("axi_err_clear")
    sc.cmd("reset", 10, 1)
    start(sc)
    first = sc.next_job
    for n in range(3):
        any_read(sc, n, [("ok",)])
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()


HOST_SCENARIOS = {
    "desc_fields": sc_desc_fields,
    "tag_reuse": sc_tag_reuse,
    "early_fields": sc_early_fields,
    "fetch_stop": sc_fetch_stop,
}
