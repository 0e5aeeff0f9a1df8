from dataclasses import dataclass, field

import numpy as np

from . import mapper, sdec
from .checker import check
from .code import to_columns
from .hdec import decode

ST_OK = 0x00
ST_UNCORRECTABLE = 0x01
ST_CHECK_MISMATCH = 0x02
ST_ABORTED = 0x03
ST_NAND_ERROR = 0x04
ST_HOST_READ_ERROR = 0x05
ST_HOST_WRITE_ERROR = 0x06
ST_INVALID_DESC = 0x07
ST_BAD_CODE = 0x08
ST_TAG_IN_USE = 0x09

STEP_DEFAULT = 0
STEP_SOFT = 9
STEP_NONE = 15

RETRY_MAX = 8
SOFT_NEED_NARROW = 3
SOFT_NEED_WIDE = 7
SOFT_NEED_WIDEST = 15
WIDEST_THRESHOLD_RESET = 8191


@dataclass
class JobDesc:
    retries: int
    budget: int
    page_type: int = 0
    stop_default: bool = False
    start_soft: bool = False
    soft_wide: bool = False
    soft_center: int = 0
    soft_widest: bool = False


@dataclass
class PageConfig:
    offsets: list
    wide_threshold: int = 0
    soft_step: int = 1
    # LLR tables of the job's page type and wordline group, by sense count (3, 7 and 15)
    llr_tables: dict = None
    widest_threshold: int = WIDEST_THRESHOLD_RESET
    widest_step: int = 0
    # 16-entry table of 15-sense reads, used ahead of llr_tables[15]
    llr_widest: list = None


@dataclass
class JobResult:
    status: int
    step: int
    iterations: int = 0
    senses: int = 0
    corrected: int = 0
    initial_weight: int = 0
    final_weight: int = 0
    best_offset: int = 0
    payload: np.ndarray = None
    offsets_sensed: list = field(default_factory=list)
    soft: "SoftRead" = None


@dataclass
class SoftRead:
    center: int
    senses: int
    offsets: list
    ones: list
    histogram: list
    llr: np.ndarray
    decode: object
    check: object


def _field(obj, name, default=None):
    if isinstance(obj, dict):
        return obj.get(name, default)
    return getattr(obj, name, default)


def _flags(desc):
    flags = _field(desc, "flags", None)
    names = ("stop_default", "start_soft", "soft_wide", "soft_widest")
    if flags is None:
        return {n: bool(_field(desc, n, False)) for n in names}
    if isinstance(flags, dict):
        return {n: bool(flags.get(n, False)) for n in names}
    if isinstance(flags, int):
        # descriptor word 0 bits 28 to 31
        return {n: bool((flags >> (28 + i)) & 1) for i, n in enumerate(names)}
    return {n: n in flags for n in names}


def soft_need(enterprise, best_weight, wide_threshold, widest_threshold=WIDEST_THRESHOLD_RESET,
              left=0):
    """Senses the soft read needs before a retry, with `left` senses of budget before it."""
    if enterprise and best_weight is not None:
        if best_weight > widest_threshold and left >= SOFT_NEED_WIDEST:
            return SOFT_NEED_WIDEST
        if best_weight > wide_threshold:
            return SOFT_NEED_WIDE
    return SOFT_NEED_NARROW


def signed8(value):
    value = int(value) & 0xFF
    return value - 256 if value & 0x80 else value


def soft_senses(enterprise, wide, left, widest=False):
    """Group size of a soft read with `left` senses of budget. Each width is tried alone, so
    `widest` without the budget for 15 falls to 7 only when `wide` holds too."""
    if left < SOFT_NEED_NARROW:
        return 0
    if enterprise and widest and left >= SOFT_NEED_WIDEST:
        return SOFT_NEED_WIDEST
    if enterprise and wide and left >= SOFT_NEED_WIDE:
        return SOFT_NEED_WIDE
    return SOFT_NEED_NARROW


def soft_table(page_cfg, senses):
    """The job's LLR table of a group size."""
    tables = _field(page_cfg, "llr_tables", None)
    if senses == SOFT_NEED_WIDEST:
        table = _field(page_cfg, "llr_widest", None)
        if table is None and tables is not None:
            table = tables.get(SOFT_NEED_WIDEST)
        if table is None:
            table = mapper.DEFAULT_WIDEST_TABLES[0]
        return table
    if tables is None:
        tables = mapper.DEFAULT_TABLES
    return tables[senses]


def soft_read(code, center, senses, page_cfg, sense) -> SoftRead:
    """One soft read: the group's senses, regions, LLRs, soft decode and check."""
    if senses == SOFT_NEED_WIDEST:
        step = int(_field(page_cfg, "widest_step", 0)) & 0xFF
    else:
        step = int(_field(page_cfg, "soft_step", 1))
    offsets = [signed8(o) for o in mapper.sense_offsets(center, step, senses)]
    bits = [np.asarray(sense(o), dtype=np.uint8).reshape(-1) for o in offsets]
    regions = mapper.regions(bits)
    llr = mapper.map_llr(code, regions, soft_table(page_cfg, senses))
    decoded = sdec.decode(code, llr)
    verdict = check(code, decoded.x)
    return SoftRead(center=signed8(center), senses=senses, offsets=offsets,
                    ones=[int(b.sum()) for b in bits],
                    histogram=[int(v) for v in mapper.histogram(regions, mapper.region_count(senses))],
                    llr=llr, decode=decoded, check=verdict)


def _finish_soft(result, code, soft):
    result.soft = soft
    result.senses += soft.senses
    result.offsets_sensed += soft.offsets
    result.step = STEP_SOFT
    result.iterations = soft.decode.iterations
    result.final_weight = soft.check.weight
    # a soft read always writes its decisions
    decisions = np.asarray(soft.decode.x, dtype=np.uint8).reshape(-1)
    result.payload = decisions[code.shorten:code.k].copy()
    if soft.check.passed:
        result.status = ST_OK
        result.corrected = int(soft.decode.corrected)
    elif soft.decode.converged:
        result.status = ST_CHECK_MISMATCH
    else:
        result.status = ST_UNCORRECTABLE
    return result


def predict_read_job(code, desc, page_cfg, enterprise, sense, hard_decode=None) -> JobResult:
    """Outcome of a read job whose page answers sense(offset) with N - S bits. A caller may
    pass hard_decode(offset, received) to reuse hard decodes across builds."""
    retries = int(_field(desc, "retries"))
    budget = int(_field(desc, "budget"))
    flags = _flags(desc)
    offsets = [signed8(o) for o in _field(page_cfg, "offsets")]
    wide_threshold = int(_field(page_cfg, "wide_threshold", 0))
    widest_threshold = int(_field(page_cfg, "widest_threshold", WIDEST_THRESHOLD_RESET))

    result = JobResult(status=ST_UNCORRECTABLE, step=STEP_NONE)
    if flags["start_soft"]:
        center = signed8(_field(desc, "soft_center", 0))
        result.best_offset = center
        # soft widest asks for 15 whatever soft wide holds, and a 15 that does not fit falls to 7
        asked_wide = flags["soft_wide"] or flags["soft_widest"]
        senses = soft_senses(enterprise, asked_wide, budget, flags["soft_widest"])
        if senses == 0:
            return result
        return _finish_soft(result, code, soft_read(code, center, senses, page_cfg, sense))

    best_weight = None
    first = True
    last_converged = False
    for step in range(0, min(retries, RETRY_MAX) + 1):
        if step > 0:
            if flags["stop_default"]:
                break
            left = budget - result.senses
            need = soft_need(enterprise, best_weight, wide_threshold, widest_threshold, left)
            if left - 1 < need:
                break
        offset = offsets[step]
        received = np.asarray(sense(offset), dtype=np.uint8)
        result.senses += 1
        result.offsets_sensed.append(offset)
        if hard_decode is not None:
            decoded = hard_decode(offset, received)
        else:
            decoded = decode(code, to_columns(code, received).reshape(-1))
        weight0 = decoded.weights[0]
        if first:
            result.initial_weight = weight0
            first = False
        if best_weight is None or weight0 < best_weight:
            best_weight = weight0
            result.best_offset = offset
        result.step = step
        result.iterations = decoded.iterations
        last_converged = decoded.converged
        if not decoded.converged:
            result.final_weight = decoded.final_weight
            continue
        verdict = check(code, decoded.x)
        result.final_weight = verdict.weight
        if verdict.passed:
            result.status = ST_OK
            result.corrected = decoded.corrected
            result.payload = decoded.x[code.shorten:code.k].copy()
            return result

    result.status = ST_CHECK_MISMATCH if last_converged else ST_UNCORRECTABLE
    if flags["stop_default"]:
        return result
    left = budget - result.senses
    wide = best_weight is not None and best_weight > wide_threshold
    widest = best_weight is not None and best_weight > widest_threshold
    senses = soft_senses(enterprise, wide, left, widest)
    if senses == 0:
        return result
    return _finish_soft(result, code, soft_read(code, result.best_offset, senses, page_cfg, sense))


@dataclass
class TimeoutOutcome:
    """Completion fields a NAND channel time-out fixes. The senses field is known to a range,
    because the senses of a soft group reach the combiner one at a time."""
    status: int
    step: int
    senses_min: int
    senses_max: int


def sense_steps(result):
    """Step of every sense of a job's flow, in order: one sense per hard step, then the group."""
    group = result.soft.senses if result.soft is not None else 0
    hard = len(result.offsets_sensed) - group
    return list(range(hard)) + [STEP_SOFT] * group


def caught_at(result, cut, aborted=False):
    """A job caught by a fault of its stream at sense `cut` (queued in the combiner, offered,
    outstanding or its page cut). It ends NAND_ERROR, or ABORTED when an abort was taken before
    its completion was queued. Its senses count every sense handed to the combiner: a hard sense
    is handed alone, while a soft group may have been handed up to its last sense."""
    steps = sense_steps(result)
    if not 0 <= cut < len(steps):
        raise ValueError(f"the job has no sense {cut}")
    status = ST_ABORTED if aborted else ST_NAND_ERROR
    if steps[cut] != STEP_SOFT:
        return TimeoutOutcome(status, steps[cut], cut + 1, cut + 1)
    return TimeoutOutcome(status, STEP_SOFT, cut + 1, len(steps))


def refused_at(result, cut):
    """A job that needs a stream in fault for sense `cut` ends NAND_ERROR without issuing it, and
    reports the step of its last read (none before its first sense). A group once started is
    caught rather than refused, so a refusal comes at a hard sense or at a group's first sense."""
    steps = sense_steps(result)
    if not 0 <= cut <= len(steps):
        raise ValueError(f"the job has no sense {cut}")
    if 0 < cut < len(steps) and steps[cut] == STEP_SOFT and steps[cut - 1] == STEP_SOFT:
        raise ValueError("a refusal inside a soft group")
    step = steps[cut - 1] if cut > 0 else STEP_NONE
    return TimeoutOutcome(ST_NAND_ERROR, step, cut, cut)


def timeout_range(result, first, last):
    """Every completion a fault can give a job whose state at the fault lies between sense
    `first` and sense `last`: refused before one of them, or caught at one."""
    outcomes = []
    steps = sense_steps(result)
    for cut in range(first, last + 1):
        if cut == 0 or cut == len(steps) or steps[cut] != STEP_SOFT or steps[cut - 1] != STEP_SOFT:
            outcomes.append(refused_at(result, cut))
        if cut < len(steps):
            outcomes.append(caught_at(result, cut))
    return outcomes
