"""Top-level soft read corner cases on hand-made sense pages."""

import numpy as np

from gen_top import CHECK_MISMATCH, OK, REG_STATUS, UNCORRECTABLE, group_offsets, load_code, s8
from grl_model import mapper
from sc_soft import CODE_INDEX, require, submit_chunks

PAGE_TYPE = 0
CENTER = -3

# weak regions erased, strong regions saturated
ERASE_TABLES = {0: [0, 12, 12, 12, 0, -12, -12, -12], 1: [0, 6, 10, 15, 0, -6, -10, -15]}
SATURATED_TABLES = {0: [2, 15, 15, 15, -2, -15, -15, -15], 1: [2, 6, 10, 15, -2, -6, -10, -15]}


def set_tables(sc, tables):
    groups = 4 if sc.enterprise else 1
    for t in range(2):
        for g in range(groups):
            sc.llr[(PAGE_TYPE, t, g)] = list(tables[t])


def group_pages(sc, senses, hard, erased):
    """Sense images of a group: every sense gives the hard bits, and each pair of outer senses
    disagrees on the erased bits, which puts them in the weakest region."""
    offsets = group_offsets(CENTER, sc.soft_step[PAGE_TYPE], senses)
    erased = erased.astype(np.uint8)
    pages = {offsets[0]: hard.copy()}
    for k in range(1, len(offsets)):
        pages[offsets[k]] = hard ^ erased if k % 2 == 0 else hard.copy()
    return pages


def soft_job(sc, name, senses, hard, erased, word, stream=None):
    j = sc.read_job(name, [], code_index=CODE_INDEX[name], page_type=PAGE_TYPE, wl_group=0,
                    start_soft=1, soft_wide=int(senses == 7), soft_center=s8(CENTER),
                    pages=group_pages(sc, senses, hard, erased), word=word, stream=stream)
    require(sc.jobs[j]["outcome"]["soft"] is not None
            and sc.jobs[j]["outcome"]["soft"].senses == senses, f"a {senses}-sense read")
    return j


def channel(sc, j):
    """Channel values of a job's soft read, by the mapper of the model."""
    job = sc.jobs[j]
    code = job["code_obj"]
    soft = job["outcome"]["soft"]
    return np.asarray(soft.llr, dtype=np.int64), code


def word_bits(code, word):
    return np.asarray(word, dtype=np.uint8).reshape(-1)


def sense_counts(sc):
    return (3, 7) if sc.enterprise else (3,)


def shared_columns(code):
    """Columns read by two consecutive layers of the layer order."""
    layers = {}
    order = []
    for row, column, _ in code.edges_layer:
        layers.setdefault(row, set()).add(column)
        if row not in order:
            order.append(row)
    return sum(len(layers[order[i]] & layers[order[(i + 1) % len(order)]])
               for i in range(len(order)))


def sc_soft_erasure(sc):
    """Soft reads whose weak regions map to zero: a share of the bits erased with random hard
    values, alone, beside errors in strong regions, and every bit erased, which decodes to the
    all-zero codeword that only the CRC rejects."""
    set_tables(sc, ERASE_TABLES)
    sc.setup({0: load_code("z256"), 1: load_code("shortened"), 2: load_code("default")})
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    cases = []
    for name in ("z256", "shortened", "default"):
        for share, errors in ((0.03, 0), (0.06, 0), (0.09, 0), (0.2, 0), (0.05, 8), (1.0, 0)):
            for senses in sense_counts(sc):
                cases.append((name, share, errors, senses))
    seen = []
    for name, share, errors, senses in cases:
        code = sc.banks[sc.active][CODE_INDEX[name]]
        word = word_bits(code, sc.codeword(code))
        stored = word[code.shorten:]
        size = stored.size
        erased = np.zeros(size, dtype=bool)
        erased[sc.rng.choice(size, int(round(share * size)), replace=False)] = True
        hard = stored.copy()
        hard[erased] = sc.rng.integers(0, 2, int(erased.sum()), dtype=np.uint8)
        if errors:
            clean = np.flatnonzero(~erased)
            hard[sc.rng.choice(clean, errors, replace=False)] ^= 1
        j = soft_job(sc, name, senses, hard, erased, word)
        llr, _ = channel(sc, j)
        zeros = int((llr[code.shorten:] == 0).sum())
        require(zeros == int(erased.sum()), "every erased bit mapped to zero")
        seen.append((sc.jobs[j]["outcome"]["status"], share, senses))
    submit_chunks(sc, 0, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    require(any(st == OK and share >= 0.06 for st, share, _ in seen), "erasures corrected")
    require(any(st == UNCORRECTABLE for st, _, _ in seen), "erasures beyond the code's reach")
    require(any(st == CHECK_MISMATCH and share == 1.0 for st, share, _ in seen),
            "a page of erasures only, rejected by the CRC")
    if sc.enterprise:
        require(any(st == OK and g == 7 for st, _, g in seen), "erasures of a 7-sense read")


def sc_soft_saturated(sc):
    """Soft reads in which every sense agrees, so every bit is at the channel's largest value,
    with some bits of the wrong sign: corrected, beyond reach, and beside weak bits."""
    set_tables(sc, SATURATED_TABLES)
    sc.setup({0: load_code("z256"), 1: load_code("shortened"), 2: load_code("default")})
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    limit = mapper.LLR_MAX
    seen = []
    for name in ("z256", "shortened", "default"):
        for wrong, weak in ((1, 0), (6, 0), (20, 0), (60, 0), (200, 0), (10, 0.05)):
            for senses in sense_counts(sc):
                code = sc.banks[sc.active][CODE_INDEX[name]]
                word = word_bits(code, sc.codeword(code))
                stored = word[code.shorten:]
                hard = stored.copy()
                flipped = sc.rng.choice(stored.size, wrong, replace=False)
                hard[flipped] ^= 1
                erased = np.zeros(stored.size, dtype=bool)
                if weak:
                    others = np.setdiff1d(np.arange(stored.size), flipped)
                    erased[sc.rng.choice(others, int(weak * stored.size), replace=False)] = True
                j = soft_job(sc, name, senses, hard, erased, word)
                llr, _ = channel(sc, j)
                values = llr[code.shorten:][flipped]
                signs = np.where(stored[flipped] == 0, 1, -1)
                require(bool(np.all(values == -signs * limit)),
                        "every flipped bit at the largest value of the wrong sign")
                seen.append((sc.jobs[j]["outcome"]["status"], wrong))
    submit_chunks(sc, 0, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    require(any(st == OK and wrong >= 20 for st, wrong in seen),
            "saturated wrong signs corrected")
    require(any(st != OK for st, _ in seen), "saturated wrong signs beyond the code's reach")


def sc_soft_conflict(sc):
    """Soft reads of a code whose columns sit in two and three consecutive layers, beside the
    default code, on plant pages: every decode exact with the column hazard on most layers."""
    conflict = load_code("sdec_conflict")
    default = load_code("default")
    require(shared_columns(conflict) > shared_columns(default) > 0,
            "a code with more columns shared by consecutive layers than the default code")
    sc.setup({0: load_code("z256"), 1: conflict, 2: default})
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 0, 100)
    seen = []
    for i in range(10):
        senses = 7 if sc.enterprise and i % 2 else 3
        aged = (float(sc.rng.choice([3e-3, 5e-3, 8e-3])), 1.0)
        index = 1 if i % 5 else 2
        j = sc.read_job(("z256", "sdec_conflict", "default")[index], [], code_index=index,
                        page_type=int(sc.rng.integers(0, 4)), start_soft=1,
                        soft_wide=int(senses == 7), soft_center=s8(int(sc.rng.integers(-6, -1))),
                        aged=aged)
        seen.append((sc.jobs[j]["outcome"]["status"], index, sc.jobs[j]["outcome"]["iterations"]))
    # the same pages after a failing hard read, so the hard decoder also meets the code
    for _ in range(2):
        sc.read_job("sdec_conflict", [("fail",)], code_index=1)
    sc.read_job("sdec_conflict", [("ok",)], code_index=1)
    submit_chunks(sc, 0, sc.next_job - 1)
    sc.wait_all()
    sc.apbr(REG_STATUS, 0, 0x7F07)
    require(any(st == OK and index == 1 and it > 1 for st, index, it in seen),
            "a conflict-code soft decode over more than one iteration")


CORNER_SCENARIOS = {
    "soft_erasure": sc_soft_erasure,
    "soft_saturated": sc_soft_saturated,
    "soft_conflict": sc_soft_conflict,
}
