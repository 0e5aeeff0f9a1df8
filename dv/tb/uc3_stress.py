#!/usr/bin/env python3
"""Recovery of harder aged pages: a set that needs the retries, the 7-sense soft read and the
wide threshold, with LLR tables and soft steps of their own per page type and wordline group,
and that keeps pages the default read recovers, pages no read recovers and pages a decode
miscorrects."""

import argparse
import json
import re
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import uc3  # noqa: E402
from uc3 import encoder, hdec, mapper, plant, seqmodel  # noqa: E402
from grl_model.checker import check  # noqa: E402
from grl_model.code import Code  # noqa: E402

NAME = "uc3-stress"
PAGES = 1000
SET_SEED = 17

# every page has its own wear (fresh raw bit error rate) and a retention that sets its default
# read between 1.5 and 2.5%. Worn pages keep a high rate at every offset, and little-worn pages
# drift far and are recovered by a retry near their best offset.
DEFAULT_RBER = (0.015, 0.025)
WEAR = (1e-5, 2e-2)
WEAR_MARGIN = 0.9

# a page's class comes from a draw of its own, so the aged pages keep their conditions: light
# pages have a default read near the hard decoder's reach, and foreign pages hold another
# codeword of the code, half of them light
LIGHT_RBER = (0.0005, 0.003)
LIGHT_SHARE = 0.08
FOREIGN_SHARE = 0.02

# the budget lets a page that needs 7 senses run 2 retries and one that needs 3 run all 5
RETRIES = 5
BUDGET = 10
OFFSETS = [[0, -s, -2 * s, -3 * s, -4 * s, s, -5 * s, -6 * s, -7 * s]
           for s in (3, 4, 3, 4)]
WIDE = [700, 900, 800, 1000]
SOFT_STEPS = [6, 5, 4, 7]

# raw bit error rate that the LLR table of each page type (row) and wordline group (column) is
# made for, of which the client build reads group 0 only. The rates are picked so that no two
# tables of one sense count share a page type or a group, which the quantizer scale of 2 does not
# give from evenly spaced rates.
TABLE_RBER = [[0.0061, 0.0088, 0.013, 0.018],
              [0.0084, 0.012, 0.017, 0.025],
              [0.011, 0.017, 0.024, 0.035],
              [0.0068, 0.0094, 0.013, 0.018]]

# the 15-sense flow: the enterprise build with SOFT_WIDEST at the wide threshold, so every page
# that read 7 senses reads 15 at the same center after the same 2 retries, which takes 8 senses
# more of budget
WIDEST = WIDE
WIDEST_BUDGET = BUDGET + 8
WIDEST_STEPS = [mapper.widest_step(p) for p in range(4)]
# design rates of the LLR_WIDEST tables, those of TABLE_RBER but for page type 1, group 3, which
# would share its table with page type 0
TABLE_RBER_WIDEST = [row[:] for row in TABLE_RBER]
TABLE_RBER_WIDEST[1][3] = 0.0238

KINDS = ("default", "retry", "soft3", "soft7", "soft7_only", "miss", "miscorrect")
FLOWS = ("enterprise", "client", "widest")

# the CI slice, by the enterprise model's kind of each page (make uc3-stress-model checks it)
CI_PAGES = {
    "default": [11, 35, 86, 93],
    "retry": [6, 13, 34, 79, 126, 164],
    "soft3": [0, 1, 2, 3, 5],
    "soft7": [4, 8, 14, 15, 73],
    "soft7_only": [10, 20, 28, 32, 37, 54, 69, 81, 95, 125],
    "miss": [50, 66, 101, 131, 137],
    "miscorrect": [25, 52, 59],
}


def expected_rber(page_type, wear, retention, offset=0):
    """The plant's rate at an offset, from a one-cell page of the same conditions."""
    tiny = SimpleNamespace(n=1, shorten=0)
    cell = plant.make_page(tiny, np.zeros(1, dtype=np.uint8), page_type, wear, retention, 0)
    return cell.expected_rber(offset)


def retention_for(page_type, wear, rate):
    low, high = 0.0, 8.0
    for _ in range(40):
        mid = 0.5 * (low + high)
        if expected_rber(page_type, wear, mid) < rate:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def page_spec(index):
    rng = np.random.default_rng([SET_SEED, index])
    draw = np.random.default_rng([SET_SEED, index, 1])
    pick = float(draw.uniform())
    light = pick < LIGHT_SHARE + FOREIGN_SHARE / 2
    foreign = LIGHT_SHARE <= pick < LIGHT_SHARE + FOREIGN_SHARE
    page_type = index % 4
    rate = float(rng.uniform(*DEFAULT_RBER))
    if light:
        rate = float(draw.uniform(*LIGHT_RBER))
    wear = float(np.exp(rng.uniform(np.log(WEAR[0]), np.log(min(WEAR[1], WEAR_MARGIN * rate)))))
    return dict(index=index, seed=SET_SEED * 1_000_003 + index, page_type=page_type,
                wl_group=(index // 4) % 4, rber=rate, wear=wear, foreign=foreign,
                retention=retention_for(page_type, wear, rate))


def page_specs(indices):
    return Code.load(uc3.CODE), [page_spec(i) for i in indices]


def make_cell(code, spec):
    word = encoder.random_codeword(code, np.random.default_rng([spec["seed"], 0xC0DE]))
    stored = word
    if spec["foreign"]:
        # the sum of two codewords is a codeword whose CRC field does not match its payload
        other = encoder.random_codeword(code, np.random.default_rng([spec["seed"], 0xF0E1]))
        stored = word ^ other
        verdict = check(code, stored)
        if not verdict.syn_zero or verdict.crc_ok:
            raise RuntimeError(f"page {spec['index']}: foreign codeword passes the CRC")
    cell = plant.make_page(code, stored, spec["page_type"], spec["wear"], spec["retention"],
                           spec["seed"])
    return word, cell


def hard_reads(code, cells, chunk=100):
    """Hard decodes of every retry offset of every page, batched; keyed by page and offset."""
    cache = [dict() for _ in cells]
    for start in range(0, len(cells), chunk):
        part = cells[start:start + chunk]
        for k in range(RETRIES + 1):
            received = [cell.sense(OFFSETS[spec["page_type"]][k]) for spec, cell in part]
            for (spec, _), cached, result in zip(part, cache[start:start + chunk],
                                                 hdec.decode_batch(code, received)):
                cached[OFFSETS[spec["page_type"]][k] & 0xFF] = result
    return cache


def llr_tables(page_type, group):
    """The 3- and 7-sense tables of a page type and wordline group, from the plant's Gaussian
    model at the group's design rate with the page type's gap and soft step."""
    return {g: mapper.channel_table(g, SOFT_STEPS[page_type], rber=TABLE_RBER[page_type][group],
                                    half_gap=plant.HALF_GAP[page_type])
            for g in mapper.GROUP_SIZES}


def widest_table(page_type, group):
    """The LLR_WIDEST table of a page type and wordline group, from the generator at the group's
    design rate and the page type's default 15-sense step."""
    return mapper.widest_table(page_type, rber=TABLE_RBER_WIDEST[page_type][group],
                               step=WIDEST_STEPS[page_type])


def table_clashes():
    clashes = []
    for g in mapper.GROUP_SIZES + (mapper.WIDEST,):
        def tables_of(page_type, group):
            if g == mapper.WIDEST:
                return widest_table(page_type, group)
            return llr_tables(page_type, group)[g]

        for page_type in range(4):
            tables = {tuple(tables_of(page_type, group)) for group in range(4)}
            if len(tables) < 4:
                clashes.append(f"page type {page_type}, {g} senses: groups share a table")
        for group in range(4):
            tables = {tuple(tables_of(page_type, group)) for page_type in range(4)}
            if len(tables) < 4:
                clashes.append(f"group {group}, {g} senses: page types share a table")
    return clashes


def config(spec, enterprise, widest=False):
    page_type = spec["page_type"]
    group = spec["wl_group"] if enterprise else 0
    settings = {}
    if widest:
        settings = dict(widest_threshold=WIDEST[page_type], widest_step=WIDEST_STEPS[page_type],
                        llr_widest=widest_table(page_type, group))
    return seqmodel.PageConfig(offsets=OFFSETS[page_type], wide_threshold=WIDE[page_type],
                               soft_step=SOFT_STEPS[page_type],
                               llr_tables=llr_tables(page_type, group), **settings)


def sensing(cell):
    sensed = {}

    def sense(offset):
        key = offset & 0xFF
        if key not in sensed:
            sensed[key] = cell.sense(seqmodel.signed8(key))
        return sensed[key]

    return sense


def run_page(code, spec, cell, cache, enterprise, widest=False):
    desc = seqmodel.JobDesc(retries=RETRIES, budget=WIDEST_BUDGET if widest else BUDGET,
                            page_type=spec["page_type"])

    def hard_decode(offset, received):
        key = offset & 0xFF
        if key not in cache:
            cache[key] = hdec.decode(code, received)
        return cache[key]

    return seqmodel.predict_read_job(code, desc, config(spec, enterprise, widest), enterprise,
                                     sensing(cell), hard_decode)


def miscorrected(code, hard, soft):
    """Whether a hard decode of the job (hard: their results) or its soft read converged to a
    codeword that fails the CRC."""
    if any(result.converged and not check(code, result.x).passed for result in hard):
        return True
    return soft is not None and soft.decode.converged and not soft.check.passed


def kind_of(code, spec, cell, result, hard, enterprise):
    """Kind of a page by its outcome; a 7-sense recovery is read again with 3 senses at the
    same center to tell whether it needed the 7."""
    if miscorrected(code, hard, result.soft):
        return "miscorrect"
    if result.status != seqmodel.ST_OK:
        return "miss"
    if result.step == seqmodel.STEP_DEFAULT:
        return "default"
    if result.step != seqmodel.STEP_SOFT:
        return "retry"
    if result.soft.senses == 3:
        return "soft3"
    narrow = seqmodel.soft_read(code, result.soft.center, 3, config(spec, enterprise),
                                sensing(cell))
    return "soft7" if narrow.check.passed else "soft7_only"


def shares(counts, total):
    return ", ".join(f"{kind} {counts[kind]} ({100.0 * counts[kind] / total:.1f}%)"
                     for kind in KINDS)


def widest_flow(code, cells, cache, detail):
    """The 15-sense flow on the same pages; True when it recovers fewer than the 7-sense flow."""
    groups = {3: 0, 7: 0, 15: 0}
    recovered = miscorrect = 0
    gained, lost = [], []
    for (spec, cell), cached in zip(cells, cache):
        result = run_page(code, spec, cell, cached, True, widest=True)
        hard = len(result.offsets_sensed) - (result.soft.senses if result.soft else 0)
        hard_results = [cached[o & 0xFF] for o in result.offsets_sensed[:hard]]
        if result.soft is not None:
            groups[result.soft.senses] += 1
        passed = result.status == seqmodel.ST_OK
        recovered += passed
        wrong = miscorrected(code, hard_results, result.soft)
        miscorrect += wrong and not passed
        before = detail["enterprise"][spec["index"]]["status"] == seqmodel.ST_OK
        if passed and not before:
            gained.append(spec["index"])
        if before and not passed:
            lost.append(spec["index"])
        detail["widest"][spec["index"]] = dict(hard=hard, status=result.status,
                                               senses=result.senses)
        if not passed:
            print(("miscorrect" if wrong else "miss") + " widest " + uc3.outcome_line(
                spec, result.status, result.senses, result.final_weight, result.offsets_sensed)
                + (" foreign" if spec["foreign"] else ""))
    total = len(cells)
    print(uc3.figure("widest", "model", recovered, total, NAME))
    print(f"{NAME} widest: budget {WIDEST_BUDGET}, 15-sense threshold {WIDEST}, steps "
          f"{WIDEST_STEPS}; soft reads {sum(groups.values())}, 3 senses {groups[3]}, 7 senses "
          f"{groups[7]}, 15 senses {groups[15]}; not recovered {total - recovered}, of which "
          f"{miscorrect} miscorrected")
    before = sum(d["status"] == seqmodel.ST_OK for d in detail["enterprise"].values())
    print(f"{NAME} widest against enterprise: {recovered} against {before} recovered, gained "
          f"{len(gained)} {gained}, lost {len(lost)} {lost}")
    if recovered < before:
        print(f"{NAME} widest: fewer pages recovered than the 7-sense flow")
        return True
    if groups[15] == 0:
        print(f"{NAME} widest: no 15-sense read ran")
        return True
    return False


def model(args):
    indices = list(range(args.first, args.first + args.pages))
    code, specs = page_specs(indices)
    cells = [(spec, make_cell(code, spec)[1]) for spec in specs]
    cache = hard_reads(code, cells)
    kinds = {}
    detail = {flow: {} for flow in FLOWS}
    failed = False
    for clash in table_clashes():
        print(f"{NAME}: {clash}")
        failed = True
    for build in ("enterprise", "client"):
        counts = dict.fromkeys(KINDS, 0)
        groups = {3: 0, 7: 0}
        cut = 0
        recovered = 0
        for (spec, cell), cached in zip(cells, cache):
            result = run_page(code, spec, cell, cached, build == "enterprise")
            hard = len(result.offsets_sensed) - (result.soft.senses if result.soft else 0)
            hard_results = [cached[o & 0xFF] for o in result.offsets_sensed[:hard]]
            kind = kind_of(code, spec, cell, result, hard_results, build == "enterprise")
            counts[kind] += 1
            recovered += result.status == seqmodel.ST_OK
            cut += result.soft is not None and hard < RETRIES + 1
            detail[build][spec["index"]] = dict(kind=kind, hard=hard, status=result.status,
                                                senses=result.senses)
            if result.soft is not None:
                groups[result.soft.senses] += 1
            if build == "enterprise":
                kinds[spec["index"]] = kind
            if kind in ("miss", "miscorrect"):
                print(f"{kind} {build} " + uc3.outcome_line(
                    spec, result.status, result.senses, result.final_weight,
                    result.offsets_sensed) + (" foreign" if spec["foreign"] else ""))
        total = len(specs)
        print(uc3.figure(build, "model", recovered, total, NAME))
        print(f"{NAME} {build}: {shares(counts, total)}")
        print(f"{NAME} {build}: soft reads {groups[3] + groups[7]} "
              f"({100.0 * (groups[3] + groups[7]) / total:.1f}%), 3 senses {groups[3]}, "
              f"7 senses {groups[7]}, retries cut short by the budget {cut}")
        if build == "enterprise":
            for kind in ("default", "retry", "soft3", "soft7_only", "miss", "miscorrect"):
                if counts[kind] == 0:
                    print(f"{NAME} enterprise: no page of kind {kind}")
                    failed = True
            if groups[3] == 0 or groups[7] == 0:
                print(f"{NAME} enterprise: the wide threshold does not split the soft reads")
                failed = True
    failed |= widest_flow(code, cells, cache, detail)
    for kind, listed in CI_PAGES.items():
        for index in listed:
            if index in kinds and kinds[index] != kind:
                print(f"{NAME}: CI page {index} is {kinds[index]}, listed as {kind}")
                failed = True
    if args.kinds:
        Path(args.kinds).write_text(json.dumps(detail, indent=1) + "\n")
    return 1 if failed else 0


def ci_pages():
    return sorted(i for listed in CI_PAGES.values() for i in listed)


def kind_listed(index):
    return next((kind for kind, listed in CI_PAGES.items() if index in listed), None)


def outcome_differences(outcome, result):
    """Fields in which the generator's outcome of a page and a job result of the model differ."""
    model_fields = dict(status=result.status, senses=result.senses, final=result.final_weight,
                        offsets=[o & 0xFF for o in result.offsets_sensed])
    return [f"{key} {outcome[key]}, model {value}" for key, value in model_fields.items()
            if outcome[key] != value]


def scenario(sc, indices, source, widest=False):
    from gen_top import OK, s8, signed8, standard_codes
    from sc_soft import submit_chunks

    if widest and not sc.enterprise:
        raise RuntimeError("the 15-sense flow runs in the enterprise build only")
    sc.offsets = [[s8(v) for v in row] for row in OFFSETS]
    sc.wide = list(WIDE)
    sc.soft_step = list(SOFT_STEPS)
    for page_type, sense_set, group in sc.llr:
        sc.llr[(page_type, sense_set, group)] = llr_tables(page_type, group)[(3, 7)[sense_set]]
    sc.setup(standard_codes())
    if widest:
        for page_type, group in sc.llr_widest:
            sc.llr_widest[(page_type, group)] = widest_table(page_type, group)
        sc.widest_tables(WIDEST, WIDEST_STEPS)
    sc.cmd("report_cpl", 1)
    for stream in range(sc.streams):
        sc.cmd("cfg_nand", stream, 20, 0, 100)
    code, specs = page_specs(indices)
    cells = [(spec, make_cell(code, spec)) for spec in specs]
    caches = hard_reads(code, [(spec, cell) for spec, (_, cell) in cells])
    pages = []
    seven_recovered = 0
    for (spec, (word, cell)), cache in zip(cells, caches):
        j = sc.read_job("default", [], code_index=2, retries=RETRIES,
                        budget=WIDEST_BUDGET if widest else BUDGET,
                        page_type=spec["page_type"], wl_group=spec["wl_group"],
                        stream=spec["index"] % sc.streams, word=word, cell=cell,
                        hard_cache=cache)
        outcome = sc.jobs[j]["outcome"]
        listed = kind_listed(spec["index"])
        if widest:
            # the registers written above must give the flow of make uc3-stress-model
            model_result = run_page(code, spec, cell, cache, True, widest=True)
            differ = outcome_differences(outcome, model_result)
            if differ:
                raise RuntimeError(f"page {spec['index']}: generator and 15-sense model differ: "
                                   + "; ".join(differ))
            seven = run_page(code, spec, cell, cache, True)
            seven_recovered += seven.status == OK
        elif sc.enterprise and listed is not None:
            hard = [cache[o] for o, g in zip(outcome["offsets"], outcome["groups"]) if g == 1]
            seen = kind_of(code, spec, cell, SimpleNamespace(**outcome), hard, True)
            if seen != listed:
                raise RuntimeError(f"page {spec['index']} is {seen}, listed as {listed}")
        pages.append(dict(spec, job=j, offsets=[signed8(o) for o in outcome["offsets"]],
                          status=outcome["status"], final=outcome["final"],
                          kind=listed))
    submit_chunks(sc, 0, sc.next_job - 1, limit=1_500_000)
    sc.wait_all(1_500_000)
    build = "widest" if widest else "enterprise" if sc.enterprise else "client"
    manifest = dict(set=NAME, build=build, first=indices[0], source=source, pages=pages)
    if widest:
        manifest["seven_recovered"] = seven_recovered
    with open(sc.out / "uc3.json", "w") as handle:
        json.dump(manifest, handle, indent=1)
    recovered = sum(page["status"] == OK for page in pages)
    print(f"{NAME} {build}: {recovered}/{len(pages)} recovered by the model")
    if widest:
        groups = sum(o["soft"] is not None and o["soft"].senses == 15
                     for o in (sc.jobs[page["job"]]["outcome"] for page in pages))
        print(f"{NAME} widest: 15-sense reads {groups}, 7-sense flow {seven_recovered}/"
              f"{len(pages)} recovered by the model")


def sc_uc3_stress(sc):
    """The CI slice of the harder aged pages, pages of every kind."""
    pages = ci_pages()
    scenario(sc, pages, f"rtl, CI slice of {len(pages)} pages")


def sc_uc3_stress_set(sc):
    """A slice of the harder aged pages by first page and count."""
    first, count = sc.args.uc3_first, sc.args.uc3_pages
    scenario(sc, list(range(first, first + count)), f"rtl, pages {first} to {first + count - 1}")


def sc_uc3_stress_widest(sc):
    """The CI slice in the 15-sense flow."""
    pages = ci_pages()
    scenario(sc, pages, f"rtl, CI slice of {len(pages)} pages", widest=True)


def sc_uc3_stress_widest_set(sc):
    """A slice of the harder aged pages in the 15-sense flow, by first page and count."""
    first, count = sc.args.uc3_first, sc.args.uc3_pages
    scenario(sc, list(range(first, first + count)), f"rtl, pages {first} to {first + count - 1}",
             widest=True)


STRESS_SCENARIOS = {
    "uc3_stress": sc_uc3_stress,
    "uc3_stress_set": sc_uc3_stress_set,
    "uc3_stress_widest": sc_uc3_stress_widest,
    "uc3_stress_widest_set": sc_uc3_stress_widest_set,
}


def collect(build, directories):
    recovered = total = seven = 0
    seen = dict.fromkeys((seqmodel.ST_CHECK_MISMATCH, seqmodel.ST_UNCORRECTABLE), 0)
    missed, unequal = [], []
    for directory in directories:
        manifest = json.loads((Path(directory) / "uc3.json").read_text())
        text = (Path(directory) / "sim.log").read_text()
        if "TB PASS" not in text:
            print(f"{NAME} {build}: slice {directory} did not pass")
            return 1
        statuses = {int(m.group(1)): int(m.group(2)) for m in
                    re.finditer(r"^CPL job (\d+) tag \d+ status (\d+)", text, re.M)}
        seven += manifest.get("seven_recovered", 0)
        for page in manifest["pages"]:
            total += 1
            status = statuses.get(page["job"], -1)
            recovered += status == seqmodel.ST_OK
            if status in seen:
                seen[status] += 1
            if status != seqmodel.ST_OK:
                missed.append(page["index"])
            if status != page["status"]:
                unequal.append(f"page {page['index']} seed {page['seed']}: model status "
                               f"{page['status']}, RTL {status}")
    print(uc3.figure(build, f"rtl, {len(directories)} slices", recovered, total, NAME))
    print(f"{NAME} {build}: check mismatch {seen[seqmodel.ST_CHECK_MISMATCH]}, "
          f"uncorrectable {seen[seqmodel.ST_UNCORRECTABLE]}, not recovered {missed}")
    for line in unequal:
        print(f"{NAME} {build}: {line}")
    if unequal:
        return 1
    if total < PAGES:
        print(f"{NAME} {build}: {total} of {PAGES} pages ran")
        return 1
    print(f"{NAME} {build}: RTL equal to the model on every page")
    if build == "widest":
        print(f"{NAME} widest against the 7-sense flow: {recovered} against {seven} recovered "
              f"(7-sense flow by the model)")
        if recovered < seven:
            print(f"{NAME} widest: fewer pages recovered than the 7-sense flow")
            return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="what", required=True)
    run = sub.add_parser("model")
    run.add_argument("--first", type=int, default=0)
    run.add_argument("--pages", type=int, default=PAGES)
    run.add_argument("--kinds", help="write each page's kind in both builds to this JSON file")
    many = sub.add_parser("collect")
    many.add_argument("build")
    many.add_argument("dirs", nargs="+")
    args = parser.parse_args()
    if args.what == "model":
        return model(args)
    return collect(args.build, args.dirs)


if __name__ == "__main__":
    sys.exit(main())
