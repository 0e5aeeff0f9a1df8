"""Top-level reads and encodes of codes whose rows hold more than 64 circulants."""

from gen_top import (BUF_BASE, BUF_STRIDE, OK, REG_CT_COUNT, REG_CT_CTRL, REG_STATUS,
                     UNCORRECTABLE, s8, standard_codes)
import gen_codes
from sc_encode import encode_job, write_encodes
from sc_soft import pick_page, require, soft_jobs

# the longest wave takes about 4,000 cycles
WAIT = 20000
SOFT_SENSES = 3
BUFFER_BEATS = BUF_STRIDE // 32
CLEAN = ((2e-5, 1.0), (5e-5, 1.0), (1e-4, 1.0))
NOISY = ((3e-4, 1.0), (6e-4, 1.0), (1e-3, 1.0))


def long_row_code(name, seed, z, m, nb, heavy, mid, a, shorten, soft_iter):
    """Every information column in the heavy row and in one other row, the others in turn."""
    info = nb - m
    others = [row for row in range(m) if row != heavy]
    forced = [tuple(sorted((heavy, others[column % len(others)]))) for column in range(info)]
    return gen_codes.build(name, seed, z, m, [2] * info, a=a, mid=mid, spread=False,
                           shorten=shorten, forced=forced, soft_iter=soft_iter,
                           offsets=gen_codes.SOFT_OFFSETS, **gen_codes.HARD_SMALL)


def long_row_codes():
    # index: code, heavy row, its weight, edges
    plan = {
        0: (long_row_code("long65", 2001, 256, 4, 67, 0, 1, 13, 0, 1), 0, 65, 135),
        # the middle row holds every information column and three parity edges, N_b - M + 3
        1: (long_row_code("long79", 2002, 256, 4, 80, 1, 1, 41, 0, 3), 1, 79, 161),
        2: (long_row_code("long74", 2003, 512, 8, 80, 7, 3, 301, 3 * 256, 4), 7, 74, 161),
    }
    for code, heavy, weight, edges in plan.values():
        rows = (code.base() >= 0).sum(axis=1)
        require(int(rows[heavy]) == weight and int(rows.max()) == weight
                and code.edges == edges, f"{code.name}: row {heavy} of {weight} edges")
    return {index: code for index, (code, _, _, _) in plan.items()}


def fit_buffer(sc, idx):
    """Keep a long payload inside its own stride of host memory."""
    job = sc.jobs[idx]
    job["buf"] = BUF_BASE + idx * BUF_STRIDE + 32 * int(
        sc.rng.integers(0, BUFFER_BEATS - job["beats"] + 1))


def hard_read(sc, index, plan, stream):
    code = sc.banks[sc.active][index]
    idx = sc.read_job(code.name, plan, code_index=index, stream=stream)
    fit_buffer(sc, idx)
    require(sc.jobs[idx]["outcome"]["status"] == OK
            and sc.jobs[idx]["outcome"]["soft"] is None, f"a hard decode of {code.name}")
    return idx


def soft_read(sc, index, want, stream, budget, iterations=None):
    """A start-at-soft read of 3 senses, soft wide and soft widest clear."""
    code = sc.banks[sc.active][index]
    page_type = int(sc.rng.integers(0, 4))
    wl_group = int(sc.rng.integers(0, 4))
    center = int(sc.rng.integers(-6, -1))
    word, cell = pick_page(sc, code, page_type, wl_group, center, SOFT_SENSES, want, iterations,
                           aged_choices=CLEAN if want == OK else NOISY)
    idx = sc.read_job(code.name, [], code_index=index, stream=stream, page_type=page_type,
                      wl_group=wl_group, start_soft=1, soft_wide=0, soft_widest=0,
                      soft_center=s8(center), budget=budget, word=word, cell=cell)
    fit_buffer(sc, idx)
    soft = sc.jobs[idx]["outcome"]["soft"]
    require(soft is not None and soft.senses == SOFT_SENSES
            and sc.jobs[idx]["outcome"]["status"] == want, f"a soft read of {code.name}")
    return idx


def sc_long_rows(sc):
    """Codes with a row of 65, 79 and 74 edges, the last at Z = 512, loaded into the idle bank
    and flipped in: hard reads and encodes of them, a one-iteration soft read with a budget of
    3 and a second soft read queued behind it on the same stream, then soft reads of every code
    on every stream at once, each model-exact with its channel LLRs compared."""
    codes = long_row_codes()
    sc.setup(standard_codes())
    sc.cmd("strict_cpl", 1)
    sc.cmd("report_cpl", 1)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 0, 0, 100)

    # the idle bank takes the codes and is flipped in with the ring empty
    sc.load_bank(0, codes)
    sc.apbw(REG_CT_CTRL, 1)
    sc.apbr(REG_CT_CTRL, 0x0, 0x3)
    sc.active = 0

    # hard decodes and encodes
    first = sc.next_job
    hard_read(sc, 0, [("ok",)], 0)
    hard_read(sc, 1, [("fail",), ("ok",)], sc.streams - 1)
    hard_read(sc, 2, [("ok",)], 0)
    for index in (1, 2):
        encode_job(sc, codes[index].name, code_index=index)
    sc.submit(first, sc.next_job - 1)
    sc.wait_all(WAIT)
    sc.apbr(REG_STATUS, 0, 0x7F07)

    # a 65-edge row at one iteration, and a second soft read behind it
    sc.note("soft read of a 65-edge row, soft limit 1, budget 3")
    soft_first = sc.next_job
    report = soft_read(sc, 0, OK, 0, 3, iterations=1)
    behind = soft_read(sc, 1, UNCORRECTABLE, 0, 3)
    sc.submit(report, behind)
    sc.wait_all(WAIT)
    sc.apbr(REG_STATUS, 0, 0x7F07)

    # every code on every stream, enough to fill every soft core's banks
    sc.note("soft reads of every long-row code on every stream")
    wave = sc.next_job
    for index in codes:
        for stream in range(sc.streams):
            for want in (OK, UNCORRECTABLE):
                soft_read(sc, index, want, stream, int(sc.rng.integers(3, 32)))
    sc.submit(wave, sc.next_job - 1)
    sc.wait_all(WAIT)
    sc.apbr(REG_STATUS, 0, 0x7F07)
    sc.apbr(REG_CT_COUNT, 0)

    seen = soft_jobs(sc, soft_first)
    for index, code in codes.items():
        require(any(st == OK and sc.jobs[i]["code"] == index for st, _, i in seen),
                f"a soft read of {code.name} that passes")
        if code.soft_iter > 1:
            require(any(sc.jobs[i]["code"] == index and sc.jobs[i]["outcome"]["iterations"] > 1
                        for _, _, i in seen), f"a soft decode of {code.name} past one iteration")
    sc.check_llrs(soft_first)
    write_encodes(sc)


LONG_ROW_SCENARIOS = {
    "long_rows": sc_long_rows,
}
