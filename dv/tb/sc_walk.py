"""Top-level scenario of the read-recovery walk at the edges of the job flow."""

import numpy as np

from gen_top import (ABORTED, ALL_FIELDS, CHECK_MISMATCH, OK, REG_STATUS, STEP_NONE, STEP_SOFT,
                     UNCORRECTABLE, checker, group_offsets, hdec, load_code, s8, signed8,
                     standard_codes)
from sc_soft import CODE_INDEX, require, submit_chunks

# modes of the testbench's walk_abort
OFFERED, ACCEPTED = 0, 1

# wide thresholds by page type
WIDE = [200, 150, 260, 4000]
GRID, SWEEP_WIDE, SWEEP_NARROW = 0, 1, 3
RETRY_MAX = 8


def spec_walk(weights, retries, budget, enterprise, threshold, stop_default=False,
              start_soft=False, soft_wide=False, passed=None):
    """Reads, the index of the best read (the soft center's) and the group size of a job whose
    hard reads have the given initial weights and pass the check where passed says so, read
    from the job flow of the specification."""
    if start_soft:
        if budget < 3:
            return 0, None, 0
        return 0, None, 7 if enterprise and soft_wide and budget >= 7 else 3
    passed = passed or [False] * len(weights)
    reads, best = 1, 0
    if passed[0]:
        return reads, best, 0
    if not stop_default:
        for k in range(1, retries + 1):
            need = 7 if enterprise and weights[best] > threshold else 3
            if budget - (reads + 1) < need:
                break
            reads += 1
            if weights[k] < weights[best]:
                best = k
            if passed[k]:
                return reads, best, 0
    left = budget - reads
    if stop_default or left < 3:
        return reads, best, 0
    return reads, best, 7 if enterprise and weights[best] > threshold and left >= 7 else 3


class Syndrome:
    """Initial syndrome weight of a page under bit flips, kept up to date flip by flip."""

    def __init__(self, code, bits):
        self.code = code
        self.y = np.asarray(bits, dtype=np.uint8).reshape(code.nb, code.z).copy()
        self.rows = [[] for _ in range(code.nb)]
        for row, col, shift in code.edges_col:
            self.rows[col].append((row, shift))
        lanes = np.arange(code.z)
        self.s = np.zeros((code.m, code.z), dtype=np.uint8)
        for row, col, shift in code.edges_col:
            self.s[row] ^= self.y[col][(lanes + shift) % code.z]
        self.weight = int(self.s.sum())

    def delta(self, n):
        col, lane = divmod(n, self.code.z)
        change = 0
        for row, shift in self.rows[col]:
            change += 1 - 2 * int(self.s[row, (lane - shift) % self.code.z])
        return change

    def flip(self, n):
        col, lane = divmod(n, self.code.z)
        self.y[col, lane] ^= 1
        for row, shift in self.rows[col]:
            self.s[row, (lane - shift) % self.code.z] ^= 1
        self.weight = int(self.s.sum())


def weighted_page(sc, code, word, target, tries=6):
    """A sensed page of the codeword whose initial syndrome weight is exactly target and whose
    hard decode does not converge."""
    free = np.arange(code.shorten, code.n)
    for _ in range(tries):
        state = Syndrome(code, word)
        flipped = set()
        for _ in range(60000):
            if state.weight == target:
                break
            gap = abs(state.weight - target)
            if state.weight < target or not flipped:
                n = int(sc.rng.choice(free))
                if n in flipped:
                    continue
            else:
                n = int(sc.rng.choice(sorted(flipped)))
            if abs(state.weight + state.delta(n) - target) > gap and sc.rng.random() > 0.02:
                continue
            state.flip(n)
            flipped ^= {n}
        if state.weight != target:
            continue
        bits = state.y.reshape(-1)[code.shorten:].copy()
        result = hdec.decode(code, bits)
        if result.initial_weight == target and not result.converged:
            return bits
    raise RuntimeError(f"no failing page of initial weight {target}")


def page_weight(code, bits):
    result = hdec.decode(code, bits)
    return result.initial_weight, result


def walk_job(sc, kinds, page_type, retries, budget, code_name="z256", expect=None, **fields):
    """A read job whose read k returns a page of kinds[k]: an initial weight to meet exactly with
    a failing decode, or a page kind of the scenario class. The model's senses must match the
    specification's walk, and expect, when given, the reads, center read and group size."""
    code = sc.banks[sc.active][CODE_INDEX[code_name]]
    word = sc.codeword(code)
    offsets = sc.offsets[page_type]
    pages, weights, passed = {}, [], []
    for k, kind in enumerate(kinds):
        if isinstance(kind, tuple):
            bits = sc.page_of(code, word, kind)
        else:
            bits = weighted_page(sc, code, word, kind)
        weight, result = page_weight(code, bits)
        pages[offsets[k]] = bits
        weights.append(weight)
        passed.append(bool(result.converged and checker.check(code, result.x).passed))
    j = sc.read_job(code_name, [], code_index=CODE_INDEX[code_name], page_type=page_type,
                    retries=retries, budget=budget, word=word, pages=pages, **fields)
    job = sc.jobs[j]
    job["weights"] = weights
    reads, best, group = spec_walk(weights, retries, budget, sc.enterprise, sc.wide[page_type],
                                   bool(fields.get("stop_default")), bool(fields.get("start_soft")),
                                   bool(fields.get("soft_wide")), passed)
    require(reads <= len(kinds), "a page for every read of the walk")
    center = signed8(s8(fields.get("soft_center", 0))) if best is None else signed8(offsets[best])
    wanted = [s8(o) for o in offsets[:reads]]
    if group:
        wanted += [s8(o) for o in group_offsets(center, sc.soft_step[page_type], group)]
    outcome = job["outcome"]
    if outcome["offsets"] != wanted:
        raise RuntimeError(f"job {j}: the model senses {outcome['offsets']}, the specification's "
                           f"walk {wanted}")
    if outcome["best"] != center:
        raise RuntimeError(f"job {j}: the model's best offset {outcome['best']}, the "
                           f"specification's {center}")
    if expect is not None and (reads, best, group) != expect:
        raise RuntimeError(f"job {j}: walk {(reads, best, group)}, the case wants {expect}")
    job["walk"] = (reads, best, group)
    return j


def budget_for(weights, left, enterprise, threshold, retries_first=(8, 2, 1, 0), min_reads=1):
    """Retries and budget whose walk leaves exactly left senses at the soft read."""
    for retries in retries_first:
        for budget in range(1, 32):
            reads, _, _ = spec_walk(weights, retries, budget, enterprise, threshold)
            if reads >= min_reads and budget - reads == left:
                return retries, budget
    return None


def finish_jobs(sc, first):
    last = sc.next_job - 1
    submit_chunks(sc, first, last)
    sc.wait_all(2_000_000)
    for j in range(first, last + 1):
        sc.cmd("expect_reqs", j, len(sc.jobs[j]["senses"]))


# sections
def wide_grid(sc):
    """Best initial weight one below, at and one above the wide threshold, with 7, 6 and 3
    senses of budget left for the soft read, the best read first or reached after a default
    read above the threshold."""
    threshold = WIDE[GRID]
    first = sc.next_job
    seen = set()
    for delta in (-1, 0, 1):
        best = threshold + delta
        for left in (7, 6, 3):
            for pattern in ("default", "retry"):
                if pattern == "default":
                    weights = [best] + [best + 17 + 9 * k for k in range(RETRY_MAX)]
                else:
                    weights = [threshold + 35, best] + [best + 21 + 7 * k
                                                        for k in range(RETRY_MAX - 1)]
                found = budget_for(weights, left, sc.enterprise, threshold,
                                   min_reads=1 if pattern == "default" else 2)
                if found is None:
                    continue
                retries, budget = found
                j = walk_job(sc, weights[:retries + 1], GRID, retries, budget)
                reads, center, group = sc.jobs[j]["walk"]
                require(budget - reads == left, "the budget left at the soft read")
                seen.add((delta, left, group))
    # a default read above the threshold asks 7 of budget for the first retry, and a retry at
    # the threshold lowers the need to 3 for the next ones
    for budget in (8, 9):
        weights = [threshold + 35, threshold - 1] + [threshold + 40 + 3 * k
                                                     for k in range(RETRY_MAX - 1)]
        if sc.enterprise:
            expect = (1, 0, 7) if budget == 8 else (6, 1, 3)
        else:
            expect = (budget - 3, 1, 3)
        walk_job(sc, weights, GRID, RETRY_MAX, budget, expect=expect)
    sc.note("wide threshold grid")
    finish_jobs(sc, first)
    for delta in (-1, 0, 1):
        for left in (7, 6, 3):
            wide = sc.enterprise and delta > 0 and left == 7
            require((delta, left, 7 if wide else 3) in seen,
                    f"best weight at threshold {delta:+d} with {left} left")


def retry_sweep(sc):
    """Eight retries cut by the budget after every number of retries, with the soft read's need
    at 3 and, in the enterprise build, at 7, and budgets with little or no room for a soft
    read."""
    first = sc.next_job
    cuts = set()
    wide_budgets = range(7, 18) if sc.enterprise else (7, 12, 16, 17)
    for page_type, low, high, budgets in (
            (SWEEP_NARROW, 150, 300, range(1, 14)),
            (SWEEP_WIDE, WIDE[SWEEP_WIDE] + 5, WIDE[SWEEP_WIDE] + 150, wide_budgets)):
        for budget in budgets:
            weights = [int(w) for w in sc.rng.choice(np.arange(low, high), RETRY_MAX + 1,
                                                      replace=False)]
            j = walk_job(sc, weights, page_type, RETRY_MAX, budget)
            reads, _, group = sc.jobs[j]["walk"]
            cuts.add((page_type, reads - 1, group))
    sc.note("retry sweep")
    finish_jobs(sc, first)
    for page_type in (SWEEP_NARROW, SWEEP_WIDE) if sc.enterprise else (SWEEP_NARROW,):
        done = {r for p, r, _ in cuts if p == page_type}
        require(done == set(range(RETRY_MAX + 1)), f"every retry count on page type {page_type}")
    require((SWEEP_NARROW, 0, 0) in cuts, "a budget with no room for a soft read")
    if sc.enterprise:
        require((SWEEP_WIDE, 0, 3) in cuts and (SWEEP_WIDE, RETRY_MAX, 7) in cuts,
                "the wide need with 6 and 7 left")


def soft_wide_rule(sc):
    """The soft wide flag chooses for start-at-soft jobs only, the wide threshold for jobs that
    reach the soft read through retries, and stop after default ends a job after its default
    read whatever its flags, unless it starts at the soft read."""
    threshold = WIDE[GRID]
    first = sc.next_job
    low = [threshold - 5, threshold - 12, threshold - 30]
    high = [threshold + 40, threshold + 25, threshold + 60]

    # through retries the threshold chooses, not the flag
    walk_job(sc, low, GRID, 2, 31, soft_wide=1, expect=(3, 2, 3))
    walk_job(sc, high, GRID, 2, 31, soft_wide=0, expect=(3, 1, 7 if sc.enterprise else 3))
    walk_job(sc, high, GRID, 2, 31, soft_wide=1, soft_center=s8(-77),
             expect=(3, 1, 7 if sc.enterprise else 3))

    # start at soft, chosen by the flag, the build and the budget
    for wide, budget in ((0, 31), (0, 7), (1, 31), (1, 7), (1, 6), (1, 3), (1, 2), (0, 1)):
        group = 0 if budget < 3 else 7 if sc.enterprise and wide and budget >= 7 else 3
        walk_job(sc, [], GRID, RETRY_MAX, budget, start_soft=1, soft_wide=wide,
                 soft_center=s8(37 - 11 * budget), expect=(0, None, group))
    walk_job(sc, [], GRID, 0, 7, start_soft=1, soft_wide=1, stop_default=1,
             soft_center=s8(-20), expect=(0, None, 7 if sc.enterprise else 3))

    # stop after default, one read whatever the budget, retries and soft flags
    walk_job(sc, [threshold + 50], GRID, RETRY_MAX, 31, stop_default=1, soft_wide=1,
             expect=(1, 0, 0))
    walk_job(sc, [threshold - 50], GRID, RETRY_MAX, 1, stop_default=1, expect=(1, 0, 0))
    walk_job(sc, [("wrong", 3)], GRID, RETRY_MAX, 16, stop_default=1, expect=(1, 0, 0))
    j = walk_job(sc, [("ok",)], GRID, RETRY_MAX, 16, stop_default=1, soft_wide=1)
    require(sc.jobs[j]["outcome"]["status"] == OK, "a stop-after-default job that passes")
    sc.note("soft wide flag and stop after default")
    finish_jobs(sc, first)
    statuses = {sc.jobs[j]["outcome"]["status"] for j in range(first, sc.next_job)
                if sc.jobs[j]["stop_default"] and not sc.jobs[j]["start_soft"]}
    require({OK, UNCORRECTABLE, CHECK_MISMATCH} <= statuses,
            "stop after default ending in each status")


def soft_center(sc):
    """The soft read is centred on the read of the lowest initial weight, whether that read's
    decode converged to a refused codeword, stopped at a zero initial weight or never converged,
    with ties to the earlier read; a start-at-soft job is centred on its descriptor's field."""
    threshold = WIDE[GRID]
    first = sc.next_job
    walk_job(sc, [240, 231, 190, 231, 205], GRID, 4, 31, expect=(5, 2, 3))
    walk_job(sc, [240, 190, 222, 190, 205], GRID, 4, 31, expect=(5, 1, 3))
    walk_job(sc, [190, 240, 190, 222], GRID, 3, 31, expect=(4, 0, 3))
    # a decode that converged and was refused, against failing decodes of higher weight
    j = walk_job(sc, [threshold + 70, ("wrong", 3), threshold + 40], GRID, 2, 31)
    require(sc.jobs[j]["walk"][1] == 1, "a refused codeword's read as the center")
    # zero initial weights, where the decode stops at once and the checker refuses
    j = walk_job(sc, [threshold + 70, ("wrong", 0), ("wrong", 0), threshold + 3], GRID, 3, 31)
    require(sc.jobs[j]["walk"][1] == 1 and sc.jobs[j]["weights"][1] == 0,
            "the first read of zero initial weight as the center")
    # start at soft, centred on the descriptor's field away from every retry offset
    for center in (37, -101, 127):
        walk_job(sc, [], GRID, RETRY_MAX, 31, start_soft=1, soft_center=s8(center),
                 soft_wide=1, expect=(0, None, 7 if sc.enterprise else 3))
    sc.note("soft read center")
    finish_jobs(sc, first)
    require(any(sc.jobs[j]["outcome"]["status"] == CHECK_MISMATCH or
                sc.jobs[j]["outcome"]["step"] == STEP_SOFT for j in range(first, sc.next_job)),
            "a soft read after refused codewords")


def aborted(sc, j, senses, step, best=0, weights=None):
    """An aborted job's completion: what it did before it ended, with its offered or accepted
    sense counted and its step as the last read."""
    job = sc.jobs[j]
    iterations, initial, final = weights or (0, 0, 0)
    sc.expect(j, ABORTED, step=step, iterations=iterations, senses=senses,
              initial=initial, final=final, best=best)
    job["mask"] = 1 << ABORTED
    job["pay_start"] = -1
    job["fields"] = list(ALL_FIELDS)


def abort_case(sc, name, stream, mode, make, sense=0, bystander=True, hold_cycles=120,
               latency=800, before=None):
    """A job aborted with a sense offered and ready held low, or accepted and unanswered; a job
    of another tag queued behind it on the stream, and the tag reused by the next descriptor,
    fetched once the aborted job's completion response has returned."""
    sc.note(f"abort with {name}")
    sc.cmd("ignored_mark")
    a = make()
    tag = sc.jobs[a]["tag"]
    reuse = sc.read_job("z256", [("fail",), ("ok",)], stream=stream, tag=tag, page_type=1)
    behind = None
    if bystander:
        behind = sc.read_job("z256", [("ok",)], stream=stream, tag=(tag + 1) % 64)
    if mode == OFFERED and before is None:
        sc.cmd("hold_nand", stream, 1)
    if mode == ACCEPTED:
        sc.cmd("cfg_nand", stream, latency, 0, 100)
    sc.cmd("fetch_after", reuse, a, 0)
    sc.submit(a)
    if before is not None:
        before(a)
    sc.cmd("wait_cycles", 300)
    if behind is not None:
        sc.submit(behind)
    sc.submit(reuse)
    page_beats = (sc.jobs[a]["code_obj"].n - sc.jobs[a]["code_obj"].shorten) // 256
    sc.cmd("walk_abort", a, stream, mode, hold_cycles if mode == OFFERED else 0, sense,
           page_beats)
    sc.cmd("cfg_nand", stream, 20, 0, 100)
    sc.wait_job(reuse, "done", 1, 200000)
    if behind is not None:
        sc.wait_job(behind, "done", 1, 200000)
    sc.wait_all()
    sc.cmd("expect_ignored", a)
    sc.cmd("expect_reqs", a, len(sc.jobs[a]["senses"]))
    sc.cmd("expect_reqs", reuse, len(sc.jobs[reuse]["senses"]))
    return a


def abort_walk(sc):
    """Aborts of a job whose sense is offered with ready low, and of one whose sense is accepted
    with no data yet: the job ends ABORTED once its senses are answered, a soft group once
    started is sensed whole, the completion counts every sense requested and gives the step of
    the last read and a best offset of 0 when no hard decode was reported, and the stream and the
    tag serve the next jobs at once."""
    code = load_code("z256")
    streams = list(range(sc.streams))
    senses = 7 if sc.enterprise else 3

    def default_read(stream, tag):
        def make():
            j = sc.read_job("z256", [("ok",)], stream=stream, tag=tag, page_type=2)
            aborted(sc, j, 1, 0)
            return j
        return make

    def soft_start(stream, tag, center):
        def make():
            j = sc.read_job("z256", [], stream=stream, tag=tag, start_soft=1, soft_wide=1,
                            soft_center=s8(center), budget=31, page_type=2)
            aborted(sc, j, senses, STEP_SOFT, best=s8(center))
            return j
        return make

    for stream in streams:
        abort_case(sc, f"the default read's sense offered on stream {stream}", stream, OFFERED,
                   default_read(stream, 40 + stream))
    abort_case(sc, "a soft group's center sense offered", 0, OFFERED, soft_start(0, 44, -9))

    # the first retry's sense offered, with the default read's decode reported
    word = sc.codeword(code)
    offsets = sc.offsets[1]
    pages = {offsets[0]: sc.page_of(code, word, ("fail",)),
             offsets[1]: sc.page_of(code, word, ("ok",))}
    first_decode = hdec.decode(code, pages[offsets[0]])

    def retry_offered():
        j = sc.read_job("z256", [], retries=1, page_type=1, word=word, pages=pages, stream=0,
                        tag=46)
        aborted(sc, j, 2, 1, best=offsets[0],
                weights=(first_decode.iterations, first_decode.initial_weight,
                         first_decode.final_weight))
        return j

    def hold_after_default(j):
        sc.wait_job(j, "nlast", 1)
        sc.cmd("hold_nand", 0, 1)

    abort_case(sc, "the first retry's sense offered", 0, OFFERED, retry_offered, sense=1,
               bystander=False, before=hold_after_default)

    # accepted with no beat yet, so the sense is issued and counted
    for stream in streams:
        abort_case(sc, f"the default read's sense accepted and unanswered on stream {stream}",
                   stream, ACCEPTED, default_read(stream, 50 + stream))
    abort_case(sc, "a soft group's center sense accepted and unanswered", 0, ACCEPTED,
               soft_start(0, 54, 11))
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_walk(sc):
    sc.wide = list(WIDE)
    sc.setup(standard_codes())
    sc.cmd("strict_cpl", 1)
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 0, 100)
    abort_walk(sc)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 30, 10, 90)
    soft_center(sc)
    soft_wide_rule(sc)
    wide_grid(sc)
    retry_sweep(sc)
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_walk_waiting(sc):
    """Aborts of jobs waiting to sense behind another job's request, which is offered with ready
    held low on the same stream: a default read and a soft read next in line, and a default
    read behind them. None of them issues a sense after its abort, and the job on the port
    completes normally once the hold is released."""
    sc.setup(standard_codes())
    sc.cmd("strict_cpl", 1)
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 0, 100)
    for name, soft in (("a default read", False), ("a soft read", True)):
        sc.note(f"abort of {name} waiting behind an offered request")
        base = 20 if soft else 10
        on_port = sc.read_job("z256", [("ok",)], stream=0, tag=base, page_type=2)
        if soft:
            nxt = sc.read_job("z256", [], stream=0, tag=base + 1, start_soft=1, soft_wide=1,
                              soft_center=s8(-13), budget=31, page_type=2)
            aborted(sc, nxt, 0, STEP_NONE, best=s8(-13))
        else:
            nxt = sc.read_job("z256", [("ok",)], stream=0, tag=base + 1, page_type=2)
            aborted(sc, nxt, 0, STEP_NONE)
        behind = sc.read_job("z256", [("ok",)], stream=0, tag=base + 2, page_type=2)
        aborted(sc, behind, 0, STEP_NONE)
        sc.cmd("hold_nand", 0, 1)
        sc.submit(on_port)
        sc.cmd("wait_cycles", 300)
        sc.submit(nxt)
        sc.cmd("wait_cycles", 300)
        sc.submit(behind)
        sc.cmd("wait_cycles", 300)
        sc.cmd("abort", base + 1)
        sc.cmd("abort", base + 2)
        sc.cmd("wait_cycles", 100)
        sc.cmd("hold_nand", 0, 0)
        sc.wait_all()
        sc.cmd("expect_reqs", on_port, 1)
        sc.cmd("expect_reqs", nxt, 0)
        sc.cmd("expect_reqs", behind, 0)
    sc.apbr(REG_STATUS, 0, 0x7F07)


def sc_walk_written_step(sc):
    """A soft step written while a soft group's center sense is offered with ready held low:
    the group already requested keeps one step, so every pair of it lies at the old step, and
    a start-at-soft job submitted after the write senses at the new step."""
    sc.setup(standard_codes())
    sc.cmd("strict_cpl", 1)
    sc.cmd("cfg_axi", 80, 8, 10)
    for s in range(sc.streams):
        sc.cmd("cfg_nand", s, 20, 0, 100)
    page_type = 2
    soft_cfg = 0x124 + 0x40 * page_type
    old, new = sc.soft_step[page_type], 2 * sc.soft_step[page_type] + 1

    sc.note("soft step written while a group's center sense is offered")
    during = sc.read_job("z256", [], stream=0, tag=30, start_soft=1, soft_wide=1,
                         soft_center=s8(-21), budget=31, page_type=page_type)
    sc.cmd("hold_nand", 0, 1)
    sc.submit(during)
    sc.cmd("wait_cycles", 300)
    sc.soft_step[page_type] = new
    sc.apbw(soft_cfg, new | (sc.wide[page_type] << 16))
    sc.cmd("wait_cycles", 100)
    sc.cmd("hold_nand", 0, 0)
    sc.wait_all()

    after = sc.read_job("z256", [], stream=0, tag=31, start_soft=1, soft_wide=1,
                        soft_center=s8(-21), budget=31, page_type=page_type)
    sc.submit(after)
    sc.wait_all()
    require(sc.jobs[during]["outcome"]["offsets"][1] == s8(-21 + old)
            and sc.jobs[after]["outcome"]["offsets"][1] == s8(-21 + new),
            "the group before the write at the old step and the one after at the new step")
    sc.apbr(REG_STATUS, 0, 0x7F07)


# the scenario seeds follow the sorted names, so a new scenario takes a name that sorts last
WALK_SCENARIOS = {
    "walk": sc_walk,
    "walk_waiting": sc_walk_waiting,
    "walk_written_step": sc_walk_written_step,
}
