"""Top-level scenarios of the host side at its limits: a host memory slow enough to keep the
most AXI reads and writes outstanding, a small submission ring wrapped many times under jobs
that complete out of order, and a completion ring that firmware leaves full with read and encode
jobs in flight or with refused descriptors to complete. Expected values come from the interface
specification and the reference model."""

from gen_top import (BAD_CODE, INVALID_DESC, REG_CQ_TAIL, REG_SQ_HEAD, REG_STATUS, TAG_IN_USE,
                     standard_codes)
from sc_encode import encode_job, write_encodes
from sc_mix import mixed_job
from sc_soft import submit_chunks

TAGS = 64
AXI_LIMIT = 8


def start(sc, sq_n, cq_n):
    sc.setup(standard_codes(), sq_n=sq_n, cq_n=cq_n)
    sc.cmd("strict_cpl", 1)
    sc.cmd("ring_watch", 1)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 10, 90)


def default_read(sc, **fields):
    return sc.read_job("default", [("ok",)], code_index=2, **fields)


def status_word(in_flight):
    return in_flight << 8


def tail_word(written, entries):
    phase = 1 ^ (written // entries) & 1
    return (phase << 16) | (written % entries)


def resume(sc, head=True):
    """Firmware consumes again, and every job completes once with the ring's indices exact."""
    sc.cmd("consumer", 1)
    sc.wait_all(1_000_000)
    total = sc.next_job
    sc.apbr(REG_STATUS, 0, 0x7F07)
    if head:
        sc.apbr(REG_SQ_HEAD, total, 0xFFF)
    sc.apbr(REG_CQ_TAIL, tail_word(total, 4), 0x1_0FFF)
    sc.cmd("expect_cq_checked", total)


def sc_axi_limits(sc):
    """A host memory that answers every read and write 1,500 cycles late, so the block issues
    bursts until it reaches 8 reads or 8 writes outstanding: encode jobs of the default code,
    whose payload takes 8 or more read bursts each, then default-code reads, whose payload takes
    8 or more write bursts each, then both at once; then the same jobs under random latency and
    backpressure. Every job's data and completion match the model."""
    start(sc, 7, 7)

    # reads: encode payloads and descriptor fetches
    sc.cmd("axi_slow", 1500)
    sc.cmd("ring_mark")
    first = sc.next_job
    for _ in range(4):
        encode_job(sc, "default", code_index=2)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all(600000)
    sc.cmd("expect_reads_peak", AXI_LIMIT)

    # writes: decoded payloads and completion entries
    sc.cmd("ring_mark")
    first = sc.next_job
    for n in range(6):
        default_read(sc, stream=n % sc.streams)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all(600000)
    sc.cmd("expect_writes_peak", AXI_LIMIT)

    # both at once, encode codewords among the writes
    sc.cmd("ring_mark")
    first = sc.next_job
    for n in range(8):
        if n % 2:
            encode_job(sc, "default", code_index=2)
        else:
            default_read(sc, stream=n // 2 % sc.streams)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all(600000)
    sc.cmd("expect_reads_peak", AXI_LIMIT)
    sc.cmd("expect_writes_peak", AXI_LIMIT)

    # random latency and backpressure with every kind of job
    sc.cmd("axi_slow", 0)
    sc.cmd("cfg_axi", 60, 400, 20)
    sc.cmd("ring_mark")
    first = sc.next_job
    for n in range(40):
        if n % 5 == 4:
            encode_job(sc, "default", code_index=2)
        else:
            mixed_job(sc, n)
    submit_chunks(sc, first, sc.next_job - 1, chunk=8, limit=400000)
    sc.wait_all(1_000_000)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.cmd("enc_order")
    sc.cmd("enc_sets", 2)
    sc.cmd("expect_cq_checked", sc.next_job)
    write_encodes(sc)


def sc_sq_wrap(sc):
    """Submission and completion rings of four entries, wrapped 30 times by jobs that complete
    out of order: retries, soft reads, encode jobs and refused descriptors among plain reads,
    submitted one to three at a time. Every completion entry is checked for its slot and phase
    as it is written, and no entry is written into a slot firmware has not released."""
    start(sc, 2, 2)
    sc.cmd("cfg_axi", 70, 30, 15)
    sc.cmd("ring_mark")
    total = 120
    first = sc.next_job
    for n in range(total):
        if n % 6 == 5:
            if n % 12 == 5:
                sc.bad_job(INVALID_DESC, budget=0)
            else:
                sc.bad_job(BAD_CODE, code=5)
        else:
            mixed_job(sc, n)
    sizes = [1, 3, 2, 1, 1, 3, 2, 3]
    j = first
    n = 0
    while j < sc.next_job:
        stop = min(j + sizes[n % len(sizes)], sc.next_job) - 1
        for k in range(max(j, first + TAGS), stop + 1):
            sc.wait_job(k - TAGS, "done", 1, 400000)
        sc.submit(j, stop)
        j = stop + 1
        n += 1
    sc.wait_all(1_000_000)
    sc.apbr(REG_SQ_HEAD, total % 4, 0xFFF)
    sc.apbr(REG_CQ_TAIL, tail_word(total, 4), 0x1_0FFF)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.cmd("expect_cq_checked", total)
    sc.cmd("expect_out_of_order", 10)
    sc.cmd("enc_order")
    write_encodes(sc)


def fill_ring(sc):
    """Firmware stops consuming and three quick reads fill the ring of four entries."""
    sc.cmd("consumer", 0)
    sc.cmd("ring_mark")
    fill = [sc.read_job("z256", [("ok",)], stream=0) for _ in range(3)]
    sc.submit(fill[0], fill[-1])
    for j in fill:
        sc.wait_job(j, "cpl", 1, 60000)
    # CQ_TAIL moves with the entry's write response, which follows its beat
    sc.cmd("wait_cycles", 500)
    sc.cmd("expect_cq_fills", 1)
    sc.apbr(REG_CQ_TAIL, tail_word(3, 4), 0x1_0FFF)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    return fill


def sc_cq_full(sc):
    """Firmware leaves the completion ring full. Read and encode jobs behind it keep their slots
    while fetches go on until all 64 slots are taken; then no further descriptor is admitted. Once firmware consumes again, every
    completion is written once, in ring order with the right phase, the encode jobs in
    admission order."""
    start(sc, 7, 2)
    sc.cmd("cfg_axi", 80, 20, 10)
    fill_ring(sc)

    # 36 jobs behind the full ring, all admitted
    first = sc.next_job
    for n in range(36):
        if n % 6 == 2:
            encode_job(sc, "z256")
        elif n % 6 == 4:
            sc.read_job("z256", [("fail",), ("ok",)])
        else:
            sc.read_job("z256", [("ok",)])
    sc.submit(first, sc.next_job - 1)
    sc.cmd("wait_cycles", 30000)
    sc.apbr(REG_SQ_HEAD, sc.next_job, 0xFFF)
    sc.apbr(REG_STATUS, status_word(36), 0x7F07)
    sc.apbr(REG_CQ_TAIL, tail_word(3, 4), 0x1_0FFF)

    # 28 more take the last slots, and the three after them wait in the ring
    more = sc.next_job
    for n in range(TAGS - 36):
        sc.read_job("z256", [("ok",)])
    extra = [sc.read_job("z256", [("ok",)]) for _ in range(3)]
    for j in extra:
        # every tag is in flight, so an extra job meets its tag in use unless that tag's job
        # has completed by the time a slot frees
        sc.allow(j, TAG_IN_USE)
    sc.submit(more, sc.next_job - 1)
    sc.cmd("wait_cycles", 30000)
    sc.apbr(REG_STATUS, status_word(TAGS), 0x7F07)
    sc.apbr(REG_SQ_HEAD, 3 + TAGS, 0xFFF)
    sc.apbr(REG_CQ_TAIL, tail_word(3, 4), 0x1_0FFF)
    for j in extra:
        sc.cmd("expect_reqs", j, 0)

    # firmware consumes again
    resume(sc)
    sc.cmd("enc_order")
    sc.cmd("enc_sets", 2)
    write_encodes(sc)


def sc_cq_full_encode(sc):
    """Firmware leaves the completion ring full while 24 encode jobs are submitted, then 16
    reads behind them. With slots free the block goes on fetching, so every descriptor is
    admitted. The encode jobs complete in admission order once firmware consumes again."""
    start(sc, 7, 2)
    sc.cmd("cfg_axi", 80, 20, 10)
    fill_ring(sc)

    first = sc.next_job
    encodes = [encode_job(sc, "z256") for _ in range(24)]
    reads = [sc.read_job("z256", [("ok",)]) for _ in range(16)]
    sc.submit(first, sc.next_job - 1)
    sc.cmd("wait_cycles", 40000)
    sc.apbr(REG_SQ_HEAD, sc.next_job, 0xFFF)
    sc.apbr(REG_STATUS, status_word(len(encodes) + len(reads)), 0x7F07)
    sc.apbr(REG_CQ_TAIL, tail_word(3, 4), 0x1_0FFF)

    resume(sc, head=False)
    sc.cmd("enc_order")
    sc.cmd("enc_sets", 2)
    write_encodes(sc)


def sc_stall_refused(sc):
    """Firmware leaves the completion ring full and submits six invalid descriptors with reads
    behind them. The block queues four completions ahead of the ring, so four descriptors are
    refused and the fifth waits at admission with the reads behind it, which stay unadmitted
    with every job slot free. Once firmware consumes again, every completion is written once,
    in ring order."""
    start(sc, 7, 2)
    sc.cmd("cfg_axi", 80, 20, 10)
    fill_ring(sc)

    first = sc.next_job
    for _ in range(6):
        sc.bad_job(INVALID_DESC, budget=0)
    reads = [default_read(sc) for _ in range(4)]
    sc.submit(first, sc.next_job - 1)
    sc.cmd("wait_cycles", 20000)
    sc.apbr(REG_SQ_HEAD, first + 4, 0xFFF)
    sc.apbr(REG_STATUS, status_word(0), 0x7F07)
    sc.apbr(REG_CQ_TAIL, tail_word(first, 4), 0x1_0FFF)
    for j in reads:
        sc.cmd("expect_reqs", j, 0)

    resume(sc)


# the scenario seeds follow the sorted names, so a new scenario takes a name that sorts last
RING_SCENARIOS = {
    "axi_limits": sc_axi_limits,
    "sq_wrap": sc_sq_wrap,
    "cq_full": sc_cq_full,
    "cq_full_encode": sc_cq_full_encode,
    "stall_refused": sc_stall_refused,
}
