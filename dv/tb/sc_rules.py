"""Top-level scenarios of the register, reset, abort, time-out and bank-flip rules where requests
meet."""

from gen_top import (ABORTED, NAND_TIMEOUT_RESET, REG_ABORT, REG_ABORT_IGNORED, REG_CQ_BASE_HI,
                     REG_CQ_BASE_LO, REG_CQ_HEAD, REG_CQ_SIZE, REG_CQ_TAIL, REG_CT_ADDR,
                     REG_CT_COUNT, REG_CT_CTRL, REG_CT_DATA, REG_CTRL, REG_INT_ENABLE,
                     REG_INT_STATUS, REG_NAND_FAULT, REG_NAND_TIMEOUT, REG_SQ_BASE_HI,
                     REG_SQ_BASE_LO, REG_SQ_HEAD, REG_SQ_SIZE, REG_SQ_TAIL, REG_STATUS, CQ_BASE,
                     SQ_BASE, image, llr_addr, llr_words, load_code, standard_codes, variant)
from sc_encode import encode_job, write_encodes
from sc_mix import hold, mixed_job
from sc_soft import require, start_soft, submit_chunks
from sc_tmo import DIE_NO_ANSWER, DIE_STOP, LIMIT, die, refused, reuse, tmo_setup

TAGS = 64
# time-out limit of the masked-stall test, in cycles
MASKED_LIMIT = 150
# abort delays after a job's last page beat
SWEEP = list(range(0, 120, 10)) + list(range(120, 280)) + list(range(280, 420, 20))

# every register with a reset value, and the bits compared
RESET_VALUES = [
    (REG_CTRL, 0, 0xFFFF_FFFF),
    (REG_STATUS, 0, 0xFFFF_FFFF),
    (REG_INT_STATUS, 0, 0xFFFF_FFFF),
    (REG_INT_ENABLE, 0, 0xFFFF_FFFF),
    (REG_SQ_BASE_LO, 0, 0xFFFF_FFFF),
    (REG_SQ_BASE_HI, 0, 0xFFFF_FFFF),
    (REG_SQ_SIZE, 0, 0xF),
    (REG_SQ_TAIL, 0, 0xFFF),
    (REG_SQ_HEAD, 0, 0xFFF),
    (REG_CQ_BASE_LO, 0, 0xFFFF_FFFF),
    (REG_CQ_BASE_HI, 0, 0xFFFF_FFFF),
    (REG_CQ_SIZE, 0, 0xF),
    (REG_CQ_HEAD, 0, 0xFFF),
    (REG_CQ_TAIL, 0, 0xFFFF_FFFF),
    (REG_ABORT_IGNORED, 0, 0xFFFF_FFFF),
    (REG_CT_CTRL, 0, 0x3),
    (REG_CT_COUNT, 0, 0xFFFF_FFFF),
    (REG_CT_ADDR, 0, 0xFFFF_FFFF),
    (REG_NAND_TIMEOUT, NAND_TIMEOUT_RESET, 0xFF_FFFF),
    (REG_NAND_FAULT, 0, 0xFFFF_FFFF),
]


def expect_reset_values(sc, skip=()):
    for reg, value, mask in RESET_VALUES:
        if reg not in skip:
            sc.apbr(reg, value, mask)


def kept_codes(sc, bank):
    """The code records and the first edges of each list of a bank read back as written."""
    words = image.bank_words(sc.banks[bank])
    for base, count in ((0x0000, 24), (0x1000, 16), (0x1800, 16)):
        sc.apbw(REG_CT_ADDR, (bank << 16) | base)
        for index in range(base, base + count):
            sc.apbr(REG_CT_DATA, words[index])


def kept_tables(sc):
    """Every retry, soft and LLR table word reads back as written."""
    for p in range(4):
        for k in range(9):
            sc.apbr(0x100 + 0x40 * p + 4 * k, sc.offsets[p][k], 0xFF)
        sc.apbr(0x124 + 0x40 * p, sc.soft_step[p] | (sc.wide[p] << 16), 0x1FFF_00FF)
    for key in sorted(sc.llr):
        for w, word in enumerate(llr_words(sc.llr[key])):
            sc.apbr(llr_addr(*key, w), word)


def run_jobs(sc, count, tags=None, stream=None):
    first = sc.next_job
    for n in range(count):
        fields = {} if stream is None else dict(stream=stream)
        if tags is not None:
            fields["tag"] = tags[n]
        sc.read_job("z256", [("ok",)], **fields)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    return first


def sc_refusals(sc):
    """Writes refused for partial strobes, for a read-only register or by a rule change nothing,
    their side effects included: no doorbell, abort, flip, code-table index step, pointer clear,
    interrupt clear or fault clear. Reserved bits read as zero, irq follows INT_STATUS and
    INT_ENABLE, and INT_STATUS.NAND_FAULT is cleared by its W1C while the fault stays."""
    # reserved bits, while the block is idle and disabled
    sc.apbw(REG_SQ_BASE_LO, 0xDEAD_BEEF)
    sc.apbr(REG_SQ_BASE_LO, 0xDEAD_BEE0)
    sc.apbw(REG_CQ_BASE_LO, 0x1234_567F)
    sc.apbr(REG_CQ_BASE_LO, 0x1234_5660)
    sc.apbw(REG_CT_ADDR, 0xFFFF_FFFF)
    sc.apbr(REG_CT_ADDR, 0x0001_1FFF)
    word = llr_words([3, -3, 7, -7, 15, -15, 1, 0])[0]
    sc.apbw(llr_addr(1, 0, 0, 0), word | 0xE0E0_E0E0)
    sc.apbr(llr_addr(1, 0, 0, 0), word)

    # a flip needs bit 0 and all four strobes
    sc.apbw(REG_CT_CTRL, 0xFFFF_FFFE)
    sc.apbr(REG_CT_CTRL, 0, 0x3)
    sc.cmd("apbw_strb", REG_CT_CTRL, 1, 0x1, 1)
    sc.apbr(REG_CT_CTRL, 0, 0x3)

    # polled completions, every interrupt masked
    sc.setup(standard_codes(), sq_n=4, cq_n=4, irq=0)
    sc.cmd("wait_cycles", 8)
    sc.cmd("irq_watch", 1)
    words = image.bank_words(sc.banks[1])

    # code-table window: a refused access leaves INDEX where it was
    sc.apbw(REG_CT_ADDR, 0x0000_0010)
    sc.apbw(REG_CT_DATA, 0x0000_1234)
    sc.apbr(REG_CT_ADDR, 0x0000_0011)
    sc.apbw(REG_CT_ADDR, 0x0000_0010)
    sc.cmd("apbw_strb", REG_CT_DATA, 0xFFFF_FFFF, 0x7, 1)
    sc.apbr(REG_CT_ADDR, 0x0000_0010)
    sc.apbr(REG_CT_DATA, 0x0000_1234)
    sc.apbr(REG_CT_ADDR, 0x0000_0011)
    sc.apbw(REG_CT_ADDR, 0x0000_0040)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbr(REG_CT_ADDR, 0x0000_0040)
    sc.apbr(REG_CT_DATA, 0, 0, 1)
    sc.apbr(REG_CT_ADDR, 0x0000_0040)
    # the active bank refuses writes and allows reads
    sc.apbw(REG_CT_ADDR, 0x0001_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbr(REG_CT_ADDR, 0x0001_0000)
    sc.apbr(REG_CT_DATA, words[0])
    sc.apbr(REG_CT_ADDR, 0x0001_0001)
    # INDEX steps from its last value to 0 and keeps BANK
    sc.apbw(REG_CT_ADDR, 0x0001_1FFF)
    sc.apbr(REG_CT_DATA, 0, 0)
    sc.apbr(REG_CT_ADDR, 0x0001_0000)
    sc.apbw(REG_CT_ADDR, 0x0000_1FFF)
    sc.apbw(REG_CT_DATA, 0x000A_5A5A)
    sc.apbr(REG_CT_ADDR, 0x0000_0000)
    sc.apbw(REG_CT_ADDR, 0x0000_1FFF)
    sc.apbr(REG_CT_DATA, 0x000A_5A5A)

    # pointers away from zero
    run_jobs(sc, 5, stream=0)
    # the consumer writes CQ_HEAD after it has taken the entries
    sc.cmd("wait_cycles", 100)
    sc.apbr(REG_SQ_HEAD, 5, 0xFFF)
    sc.apbr(REG_SQ_TAIL, 5, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0x1_0005, 0x1_0FFF)
    sc.apbr(REG_CQ_HEAD, 5, 0xFFF)
    sc.apbr(REG_INT_STATUS, 1, 0x7)

    # ring writes refused while enabled keep the bases and do not clear the pointers
    sc.apbw(REG_SQ_SIZE, 4, 1)
    sc.apbw(REG_CQ_SIZE, 4, 1)
    sc.apbw(REG_SQ_BASE_LO, 0x4000, 1)
    sc.apbw(REG_SQ_BASE_HI, 0x7, 1)
    sc.apbw(REG_CQ_BASE_LO, 0x4000, 1)
    sc.apbw(REG_CQ_BASE_HI, 0x7, 1)
    sc.apbr(REG_SQ_BASE_LO, SQ_BASE & 0xFFFF_FFFF)
    sc.apbr(REG_SQ_BASE_HI, SQ_BASE >> 32)
    sc.apbr(REG_CQ_BASE_LO, CQ_BASE & 0xFFFF_FFFF)
    sc.apbr(REG_CQ_BASE_HI, CQ_BASE >> 32)
    sc.apbr(REG_SQ_SIZE, 4, 0xF)
    sc.apbr(REG_CQ_SIZE, 4, 0xF)
    sc.apbr(REG_SQ_HEAD, 5, 0xFFF)
    sc.apbr(REG_SQ_TAIL, 5, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0x1_0005, 0x1_0FFF)
    sc.apbr(REG_CQ_HEAD, 5, 0xFFF)
    # doorbells at the ring size refused and kept
    sc.apbw(REG_SQ_TAIL, 16, 1)
    sc.apbr(REG_SQ_TAIL, 5, 0xFFF)
    sc.apbw(REG_CQ_HEAD, 16, 1)
    sc.apbr(REG_CQ_HEAD, 5, 0xFFF)

    # a doorbell with partial strobes rings nothing
    j = sc.read_job("z256", [("ok",)], stream=0)
    sc.submit(j, doorbell=False)
    sc.cmd("doorbell_strb", 0x1)
    sc.cmd("doorbell_strb", 0xE)
    sc.cmd("wait_cycles", 600)
    sc.apbr(REG_SQ_TAIL, 5, 0xFFF)
    sc.apbr(REG_SQ_HEAD, 5, 0xFFF)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.cmd("doorbell")
    sc.wait_all()
    sc.cmd("wait_cycles", 100)
    sc.apbr(REG_SQ_HEAD, 6, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0x1_0006, 0x1_0FFF)
    sc.cmd("apbw_strb", REG_CQ_HEAD, 2, 0x1, 1)
    sc.apbr(REG_CQ_HEAD, 6, 0xFFF)

    # read-only registers keep their values
    sc.apbw(REG_ABORT, 50)
    sc.apbw(REG_ABORT, 51)
    sc.apbr(REG_ABORT_IGNORED, 2)
    sc.apbw(REG_ABORT_IGNORED, 0, 1)
    sc.apbr(REG_ABORT_IGNORED, 2)
    sc.apbw(REG_SQ_HEAD, 0, 1)
    sc.apbr(REG_SQ_HEAD, 6, 0xFFF)
    sc.apbw(REG_CQ_TAIL, 0, 1)
    sc.apbr(REG_CQ_TAIL, 0x1_0006, 0x1_0FFF)

    # a held job: STATUS, CT_COUNT and a partial-strobe abort
    sc.cmd("hold_nand", 0, 1)
    held = sc.read_job("z256", [("fail",), ("ok",)], stream=0, tag=9)
    sc.submit(held)
    sc.cmd("wait_cycles", 400)
    sc.apbr(REG_STATUS, 1 << 8, 0x7F07)
    sc.apbw(REG_STATUS, 0, 1)
    sc.apbr(REG_STATUS, 1 << 8, 0x7F07)
    sc.apbr(REG_CT_COUNT, 1 << 16)
    sc.apbw(REG_CT_COUNT, 0, 1)
    sc.apbr(REG_CT_COUNT, 1 << 16)
    sc.cmd("apbw_strb", REG_ABORT, 9, 0x1, 1)
    sc.cmd("apbw_strb", REG_ABORT, 9, 0xE, 1)
    sc.cmd("wait_cycles", 100)
    sc.apbr(REG_ABORT_IGNORED, 2)
    sc.apbr(REG_STATUS, 1 << 8, 0x7F07)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_all()
    sc.apbr(REG_ABORT_IGNORED, 2)

    # ring writes with partial strobes or sizes out of range are refused while disabled with
    # nothing in flight, and none of them clears a pointer or the phase
    sc.apbw(REG_CTRL, 0)
    sc.cmd("wait_cycles", 50)
    sc.cmd("apbw_strb", REG_SQ_SIZE, 4, 0x1, 1)
    sc.cmd("apbw_strb", REG_CQ_SIZE, 4, 0x1, 1)
    sc.cmd("apbw_strb", REG_SQ_BASE_LO, 0x4000, 0x3, 1)
    for size in (0, 13, 14, 15):
        sc.apbw(REG_SQ_SIZE, size, 1)
    sc.apbr(REG_SQ_SIZE, 4, 0xF)
    sc.apbr(REG_CQ_SIZE, 4, 0xF)
    sc.apbr(REG_SQ_BASE_LO, SQ_BASE & 0xFFFF_FFFF)
    sc.apbr(REG_SQ_HEAD, 7, 0xFFF)
    sc.apbr(REG_SQ_TAIL, 7, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0x1_0007, 0x1_0FFF)
    sc.apbr(REG_CQ_HEAD, 7, 0xFFF)
    sc.apbw(REG_CTRL, 1)

    # interrupts: CPL is set by the completions above and held through refused and zero writes
    sc.apbr(REG_INT_STATUS, 1, 0x7)
    sc.cmd("apbw_strb", REG_INT_STATUS, 0x7, 0x1, 1)
    sc.apbr(REG_INT_STATUS, 1, 0x7)
    sc.apbw(REG_INT_STATUS, 0x6)
    sc.apbr(REG_INT_STATUS, 1, 0x7)
    sc.apbw(REG_INT_ENABLE, 0x2)
    sc.cmd("wait_cycles", 40)
    sc.cmd("apbw_strb", REG_INT_ENABLE, 0x1, 0x1, 1)
    sc.cmd("wait_cycles", 40)
    sc.cmd("irq_watch", 0)
    sc.apbw(REG_INT_ENABLE, 0x1)
    sc.cmd("expect_irq", 1, 8)
    sc.cmd("wait_cycles", 40)
    sc.cmd("expect_irq", 1, 0)
    sc.apbw(REG_INT_STATUS, 0x1)
    sc.cmd("expect_irq", 0, 8)
    sc.apbr(REG_INT_STATUS, 0, 0x7)
    sc.apbw(REG_INT_ENABLE, 0)
    sc.cmd("wait_cycles", 8)
    sc.cmd("irq_watch", 1)

    # the rings wrap with the pointers as kept
    run_jobs(sc, 14)
    sc.apbr(REG_SQ_HEAD, 5, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0x0_0005, 0x1_0FFF)
    sc.apbr(REG_INT_STATUS, 1, 0x7)

    # accepted size writes clear the pointers and start the CQ phase at 1 again
    sc.apbw(REG_CTRL, 0)
    sc.cmd("wait_cycles", 50)
    sc.rings(4, 4)
    sc.apbr(REG_SQ_HEAD, 0, 0xFFF)
    sc.apbr(REG_SQ_TAIL, 0, 0xFFF)
    sc.apbr(REG_CQ_HEAD, 0, 0xFFF)
    sc.apbr(REG_CQ_TAIL, 0x1_0000, 0x1_0FFF)
    sc.apbw(REG_CTRL, 1)
    run_jobs(sc, 3)
    sc.apbr(REG_CQ_TAIL, 0x1_0003, 0x1_0FFF)

    # INT_STATUS.NAND_FAULT marks the entry into fault, so a W1C clears it while the stream stays
    # in fault. A NAND_FAULT clear with partial strobes is refused, and the stream still refuses
    # jobs.
    sc.apbw(REG_NAND_TIMEOUT, LIMIT)
    sc.limit = LIMIT
    die(sc, 0, DIE_NO_ANSWER)
    j = sc.read_job("z256", [("ok",)], stream=0)
    sc.time_out(j, 0)
    sc.submit(j)
    sc.cmd("wait_fault", 0, 4 * LIMIT + 20000)
    sc.wait_job(j, "done", 1, 20000)
    sc.apbr(REG_NAND_FAULT, 1, 0x0303)
    sc.apbr(REG_INT_STATUS, 0x4, 0x4)
    sc.apbw(REG_INT_STATUS, 0x4)
    sc.apbr(REG_INT_STATUS, 0, 0x4)
    sc.apbr(REG_NAND_FAULT, 1, 0x0303)
    sc.cmd("die_reset", 0)
    sc.cmd("apbw_strb", REG_NAND_FAULT, 1, 0x1, 1)
    sc.apbr(REG_NAND_FAULT, 1, 0x0303)
    refused(sc, 0)
    sc.cmd("fault_clear", 1, 20000)
    sc.apbr(REG_NAND_FAULT, 0, 0x0303)
    reuse(sc, j, 0)
    sc.cmd("irq_watch", 0)


def dirty(sc, streams_held, fresh):
    """Every register away from its reset value, aborts counted, and with streams_held jobs held
    in flight and descriptors queued behind a pending flip."""
    if fresh:
        sc.setup(standard_codes(), sq_n=5, cq_n=4)
    run_jobs(sc, 6)
    sc.load_bank(0, standard_codes())
    sc.apbw(REG_INT_ENABLE, 0x7)
    sc.apbw(REG_NAND_TIMEOUT, 0x1234)
    sc.apbw(REG_ABORT, 60)
    sc.apbw(REG_ABORT, 61)
    if streams_held:
        hold(sc, 1)
        first = sc.next_job
        for n in range(4):
            sc.read_job("z256", [("ok",)], tag=n)
        sc.submit(first, sc.next_job - 1)
        sc.cmd("wait_cycles", 400)
        sc.apbw(REG_CTRL, 0)
        first = sc.next_job
        for n in range(2):
            sc.read_job("z256", [("ok",)], tag=4 + n)
        sc.submit(first, sc.next_job - 1)
        sc.apbw(REG_CT_CTRL, 1)
        sc.apbr(REG_CT_CTRL, 0x3, 0x3)
        sc.apbr(REG_STATUS, 4 << 8, 0x7F07)
    sc.apbw(REG_CT_ADDR, 0x0000_0123)


def traffic(sc, count):
    first = sc.next_job
    for n in range(count):
        mixed_job(sc, n, encode=False, tag=n)
    submit_chunks(sc, first, sc.next_job - 1)
    return first


def sc_reset_edge(sc):
    """Reset with every register written, aborts counted, jobs held and a flip pending; reset
    asserted again in each cycle of the quiet window after a release; writes with side effects in
    the first cycle after a release; a reset of one cycle in mid-traffic and a pulse shorter than
    a clock period. After each, every register reads its reset value, the access in the first
    cycle completes, no flip survives, the code table is kept, and every tag runs again."""
    sc.cmd("cfg_axi", 70, 12, 10)
    dirty(sc, True, True)
    sc.cmd("reset", 4, 1)
    expect_reset_values(sc)
    sc.cmd("expect_irq", 0, 0)
    hold(sc, 0)
    # reset keeps the code table, so bank 0, active again, runs default reads without a reload
    kept_codes(sc, 0)
    sc.active = 0
    sc.rings(5, 4)
    sc.cmd("irq_mode", 1)
    sc.apbw(REG_CTRL, 1)
    run_jobs(sc, 8, tags=list(range(8)))
    sc.apbr(REG_CT_COUNT, 0)
    sc.apbw(REG_CTRL, 0)
    sc.cmd("wait_cycles", 50)
    # no flip is pending, so the inactive bank 1 takes writes and the flip is at once
    sc.setup(standard_codes(), sq_n=5, cq_n=4)
    run_jobs(sc, 8, tags=list(range(8)))

    # reset again 1, 2 or 3 cycles after a release, with a read offered from the release
    for gap in (1, 2, 3):
        sc.note(f"reset again {gap} cycles after the release")
        dirty(sc, gap == 2, False)
        if gap != 2:
            first = traffic(sc, 12)
            sc.wait_job(first + 4, "nlast", 1)
        access = 2 if gap == 3 else 1
        sc.cmd("reset_twice", gap, access)
        expect_reset_values(sc, skip=(REG_INT_ENABLE,) if access == 2 else ())
        if access == 2:
            sc.apbr(REG_INT_ENABLE, 0x3, 0xFFFF_FFFF)
        hold(sc, 0)
        sc.setup(standard_codes(), sq_n=5, cq_n=4)
        run_jobs(sc, 8, tags=list(range(8)))

    # a write with a side effect in the first cycle after a release mid-traffic
    for reg, data, value, mask in ((REG_ABORT, 5, 1, 0xFFFF_FFFF),
                                   (REG_NAND_TIMEOUT, 0x345, 0x345, 0xFF_FFFF),
                                   (REG_CT_CTRL, 1, 0x2, 0x3)):
        sc.note(f"write {data:#x} to {reg:#x} in the first cycle after reset")
        first = traffic(sc, 12)
        sc.wait_job(first + 4, "nlast", 1)
        sc.cmd("reset_write", 4, reg, data)
        shown = REG_ABORT_IGNORED if reg == REG_ABORT else reg
        sc.apbr(shown, value, mask)
        expect_reset_values(sc, skip=(shown,))
        if reg == REG_CT_CTRL:
            # the flip was at once, so bank 0 is the inactive one to load before flipping back
            sc.load_bank(0, standard_codes())
            sc.apbw(REG_CT_CTRL, 1)
            sc.apbr(REG_CT_CTRL, 0, 0x3)
        sc.setup(standard_codes(), sq_n=5, cq_n=4)

    # a reset of one cycle with jobs in every phase
    sc.note("reset of one cycle")
    sc.apbw(REG_INT_ENABLE, 0x7)
    sc.apbw(REG_NAND_TIMEOUT, 0x1234)
    first = traffic(sc, 40)
    sc.wait_job(first + 6, "nlast", 1)
    sc.cmd("reset", 1, 1)
    expect_reset_values(sc)

    # a pulse shorter than a clock period clears the registers too. It is given with the block
    # idle, because the handshake assertions sample their reset only at clock edges and would take
    # a valid cleared between two edges for a dropped one.
    sc.note("reset pulse shorter than a clock period")
    sc.setup(standard_codes(), sq_n=5, cq_n=4)
    dirty(sc, False, False)
    sc.apbw(REG_CTRL, 0)
    sc.cmd("wait_cycles", 200)
    sc.cmd("reset_short", 1)
    expect_reset_values(sc)
    sc.setup(standard_codes(), sq_n=7, cq_n=4)
    first = sc.next_job
    for n in range(TAGS):
        mixed_job(sc, n + 1, encode=False, tag=n)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)


def sc_reset_keep(sc):
    """Reset in mid-traffic keeps the code table and the retry, soft and LLR tables: they read
    back as written, and retries and soft reads then run as the model says without a reload."""
    sc.setup(standard_codes(), sq_n=5, cq_n=4)
    sc.cmd("cfg_axi", 70, 12, 10)
    sc.load_bank(0, standard_codes())
    first = traffic(sc, 16)
    sc.wait_job(first + 5, "nlast", 1)
    sc.cmd("reset", 4, 1)
    expect_reset_values(sc)
    kept_codes(sc, 0)
    kept_tables(sc)
    sc.active = 0
    sc.rings(5, 4)
    sc.cmd("irq_mode", 1)
    sc.apbw(REG_CTRL, 1)
    first = sc.next_job
    senses = 7 if sc.enterprise else 3
    for n in range(12):
        if n % 3 == 0:
            sc.read_job("z256", [("fail",), ("fail",), ("ok",)], tag=n)
        elif n % 3 == 1:
            sc.read_job("shortened", [("fail",), ("ok",)], code_index=1, tag=n)
        else:
            start_soft(sc, "z256", senses=senses, tag=n)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()


def abort_sweep(sc, delays, twice):
    """Clean pages and an idle bus give every job the same timing, so one-cycle steps of the
    abort cross the cycle in which the completion is queued."""
    for n, delay in enumerate(delays):
        j = sc.read_job("z256", [("clean",)], stream=0, tag=20 + n % 2)
        sc.allow(j, ABORTED)
        sc.submit(j)
        sc.wait_job(j, "nlast", 1)
        if delay:
            sc.cmd("wait_cycles", delay)
        sc.cmd("abort_job", j)
        if twice:
            sc.cmd("abort_job", j)
        sc.wait_job(j, "done", 1)


def sc_abort_count(sc):
    """Aborts swept across the end of a read job a cycle apart, then written twice, then a storm
    over all 64 tags with jobs in every phase, finished or idle. Each abort ends its job ABORTED or
    is counted once in ABORT_IGNORED, which is exact where every abort is written once; an aborted
    job's buffer is untouched or whole."""
    sc.setup(standard_codes())
    sc.cmd("cfg_axi", 100, 0, 0)
    sc.cmd("cfg_nand", 0, 20, 0, 100)
    sc.note("aborts swept across the completion of a read job")
    sc.cmd("ignored_mark")
    abort_sweep(sc, SWEEP, False)
    sc.cmd("abort_idle", 22)
    sc.wait_all()
    sc.cmd("expect_ignored_all")

    # a second abort of a job that ends ABORTED may come after that completion is queued, so the
    # count is known only to a range here
    sc.note("aborts written twice")
    sc.cmd("ignored_mark")
    abort_sweep(sc, SWEEP[::4], True)
    sc.wait_all()
    sc.cmd("expect_ignored_all")

    sc.note("abort storm over every tag")
    sc.cmd("cfg_axi", 60, 30, 20)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 20, 80)
    sc.cmd("ignored_mark")
    busy = 48
    first = sc.next_job
    for n in range(busy):
        mixed_job(sc, n, tag=n)
    sc.submit(first, sc.next_job - 1)
    sc.wait_job(first + busy // 2, "nreq", 1)
    sc.cmd("wait_cycles", 1200)
    for tag in sc.rng.permutation(TAGS):
        tag = int(tag)
        if tag < busy:
            sc.allow(first + tag, ABORTED)
            sc.cmd("abort_job", first + tag)
        else:
            sc.cmd("abort_idle", tag)
    sc.wait_all()
    sc.cmd("expect_ignored_all")
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)

    first = sc.next_job
    for n in range(TAGS):
        mixed_job(sc, n + 1, tag=n)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    write_encodes(sc)


def sc_flip_live(sc):
    """Bank flips against the descriptor fetch: a flip while a fetch waits on the bus, with
    repeated flip requests refused and more descriptors behind the flip point; a flip among
    doorbells while fetches run with bus latency; a flip with an empty ring while jobs still hold
    the old bank. Jobs before the flip point decode with the old bank's code, later ones with the
    new bank's, whose code differs."""
    z256 = load_code("z256")
    other = variant(z256, "z256")
    sc.setup({0: z256})
    sc.load_bank(0, {0: other})

    # the bus takes nothing, so no descriptor is fetched before the flip point is recorded
    sc.cmd("cfg_axi", 0, 0, 0)
    sc.cmd("wait_cycles", 20)
    old = [sc.read_job("z256", [("ok",)], stream=0) for _ in range(4)]
    for j in old:
        sc.submit(j)
    sc.cmd("wait_cycles", 40)
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x3, 0x3)
    sc.apbr(REG_SQ_HEAD, 0, 0xFFF)
    new = [sc.read_job("z256", [("ok",)], stream=0, bank=0) for _ in range(4)]
    sc.submit(new[0])
    # a refused request does not move the flip point
    sc.apbw(REG_CT_CTRL, 1, 1)
    for j in new[1:]:
        sc.submit(j)
    sc.apbw(REG_CT_CTRL, 1, 1)
    sc.apbw(REG_CT_ADDR, 0x0000_0000)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbr(REG_CT_ADDR, 0x0000_0000)
    # reads of either bank are allowed while the flip is pending
    sc.apbr(REG_CT_DATA, image.bank_words(sc.banks[0])[0])
    sc.apbr(REG_CT_ADDR, 0x0000_0001)
    sc.apbr(REG_CT_CTRL, 0x3, 0x3)
    sc.cmd("cfg_axi", 60, 20, 10)
    sc.wait_all()
    sc.apbr(REG_CT_CTRL, 0x0, 0x3)
    sc.apbr(REG_CT_COUNT, 0)
    sc.active = 0

    # fetches under way with bus latency, a doorbell per descriptor around the flip
    sc.load_bank(1, {0: z256})
    sc.cmd("cfg_axi", 50, 40, 20)
    sc.cmd("cfg_nand", 0, 30, 10, 90)
    for _ in range(3):
        bank_old = sc.active
        bank_new = 1 - bank_old
        old = [sc.read_job("z256", [("ok",)], stream=0, bank=bank_old) for _ in range(6)]
        new = [sc.read_job("z256", [("ok",)], stream=0, bank=bank_new) for _ in range(6)]
        for j in old:
            sc.submit(j)
        sc.apbw(REG_CT_CTRL, 1)
        for j in new:
            sc.submit(j)
        sc.wait_all()
        sc.apbr(REG_CT_CTRL, bank_new << 1, 0x3)
        sc.apbr(REG_CT_COUNT, 0)
        sc.active = bank_new

    # an empty ring flips at once, while held jobs still count on the old bank
    hold(sc, 1)
    bank_old = sc.active
    bank_new = 1 - bank_old
    held = [sc.read_job("z256", [("ok",)], stream=0, bank=bank_old) for _ in range(3)]
    sc.submit(held[0], held[-1])
    sc.cmd("wait_cycles", 600)
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, bank_new << 1, 0x3)
    sc.apbr(REG_CT_COUNT, 3 << (16 * bank_old))
    sc.apbw(REG_CT_ADDR, bank_old << 16)
    sc.apbw(REG_CT_DATA, 0, 1)
    sc.apbr(REG_CT_ADDR, bank_old << 16)
    sc.apbr(REG_CT_DATA, image.bank_words(sc.banks[bank_old])[0])
    after = [sc.read_job("z256", [("ok",)], stream=0, bank=bank_new) for _ in range(3)]
    sc.submit(after[0], after[-1])
    hold(sc, 0)
    sc.wait_all()
    sc.apbr(REG_CT_COUNT, 0)
    require(len(sc.jobs) > 30, "jobs on both banks")


def sc_tmo_masked(sc):
    """A time-out limit far below the runs of cycles in which the block holds nand_data_ready low
    while its banks decode, with requests outstanding or offered. Those cycles never count, so no
    stream enters fault and every job completes as the model says."""
    tmo_setup(sc, limit=MASKED_LIMIT)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 4, 0, 50)
    first = sc.next_job
    for n in range(16 * sc.streams):
        plan = [("ok", 3)] if n % 3 else [("fail",), ("ok",)]
        sc.read_job("default", plan, code_index=2, stream=n % sc.streams)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all()
    for s in range(sc.streams):
        sc.cmd("expect_masked", s, 3 * MASKED_LIMIT)
        sc.cmd("expect_faults", s, 0)
    sc.apbr(REG_NAND_FAULT, 0)
    sc.apbr(REG_INT_STATUS, 0, 0x4)
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_tmo_meet(sc):
    """A NAND error flag and a time-out on the same sense, at the default read and at a retry:
    both give NAND_ERROR with the same step and senses. Encode jobs naming the faulted stream, and
    reads of the other stream, complete while the stream is in fault."""
    tmo_setup(sc)
    stream = sc.streams - 1
    for cut, plan in ((0, [("ok",)]), (1, [("fail",), ("ok",)])):
        sc.note(f"error flag and time-out at sense {cut}")
        die(sc, stream, DIE_STOP, cut, 10)
        j = sc.read_job("z256", plan, stream=stream, err=(cut, 4))
        got = sc.time_out(j, cut)
        require(got.senses_min == got.senses_max == cut + 1, "a hard sense caught")
        sc.submit(j)
        sc.cmd("wait_fault", stream, 4 * LIMIT + 20000)
        sc.wait_job(j, "done", 1, 20000)
        sc.cmd("expect_reqs", j, cut + 1)
        if cut == 1:
            first = sc.next_job
            for _ in range(4):
                encode_job(sc, "z256", stream=stream)
            if sc.enterprise:
                for _ in range(4):
                    sc.read_job("z256", [("fail",), ("ok",)], stream=0)
            sc.submit(first, sc.next_job - 1)
            sc.wait_all()
            sc.apbr(REG_NAND_FAULT, 1 << stream, 0x0303)
        sc.cmd("die_reset", stream)
        sc.cmd("fault_clear", 1 << stream, 20000)
        reuse(sc, j, stream)
    sc.cmd("expect_faults", stream, 2)
    write_encodes(sc)


RULES_SCENARIOS = {
    "refusals": sc_refusals,
    "reset_edge": sc_reset_edge,
    "reset_keep": sc_reset_keep,
    "abort_count": sc_abort_count,
    "flip_live": sc_flip_live,
    "tmo_masked": sc_tmo_masked,
    "tmo_meet": sc_tmo_meet,
}
