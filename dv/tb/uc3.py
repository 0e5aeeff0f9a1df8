#!/usr/bin/env python3
"""Recovery of retention-aged pages through the whole read flow."""

import argparse
import json
import re
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "plant"))

from grl_model import encoder, hdec, mapper, seqmodel  # noqa: E402
from grl_model.code import Code  # noqa: E402
import plant  # noqa: E402

CODE = ROOT / "dv" / "tests" / "cases" / "codes" / "default.json"
PAGES = 1000
SLICE = 100
SET_SEED = 3
TARGET = 0.99

# every page is read at 1.0% raw bit error rate by its default read
DEFAULT_RBER = 0.01
FRESH_RBER = 1e-3
# one retry, at the offset that suits the aged page type best, keeps the simulated set short
RETRIES = 1
BUDGET = 31
OFFSETS = [[0, -5 if p < 2 else -4, -8, -12, 4, 8, -16, 12, 16] for p in range(4)]
SOFT_STEP = mapper.DEFAULT_SOFT_STEP
# every aged page is far above a threshold of zero, so the enterprise build reads 7 senses
WIDE = 0
SENSES = {"client": 3, "enterprise": 7}
# the 15-sense flow: SOFT_WIDEST at a threshold of zero and each page type's default step,
# LLR_WIDEST from the generator's default table of the page type
WIDEST = 0
WIDEST_STEPS = mapper.DEFAULT_WIDEST_STEPS
WIDEST_TABLES = mapper.DEFAULT_WIDEST_TABLES


def retention_for(code, page_type):
    """Retention at which the plant's default read has DEFAULT_RBER, by bisection."""
    word = np.zeros(code.n, dtype=np.uint8)
    low, high = 0.0, 8.0
    for _ in range(50):
        mid = 0.5 * (low + high)
        rate = plant.make_page(code, word, page_type, FRESH_RBER, mid, 0).expected_rber(0)
        if rate < DEFAULT_RBER:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def page_specs(count=PAGES, first=0):
    code = Code.load(CODE)
    retention = [retention_for(code, p) for p in range(4)]
    specs = []
    for index in range(first, first + count):
        page_type = index % 4
        specs.append(dict(index=index, seed=SET_SEED * 1_000_003 + index, page_type=page_type,
                          wl_group=(index // 4) % 4, retention=retention[page_type]))
    return code, specs


def make_cell(code, spec):
    word = encoder.random_codeword(code, np.random.default_rng([spec["seed"], 0xC0DE]))
    cell = plant.make_page(code, word, spec["page_type"], FRESH_RBER, spec["retention"],
                           spec["seed"])
    return word, cell


def hard_reads(code, cells):
    """Hard decodes of every retry offset of every page, batched; keyed by page and offset."""
    cache = [dict() for _ in cells]
    for k in range(RETRIES + 1):
        received = [cell.sense(OFFSETS[spec["page_type"]][k]) for spec, cell in cells]
        for (spec, _), cached, result in zip(cells, cache, hdec.decode_batch(code, received)):
            cached[OFFSETS[spec["page_type"]][k] & 0xFF] = result
    return cache


def run_page(code, spec, cell, cache, enterprise, widest=False):
    page_type = spec["page_type"]
    desc = seqmodel.JobDesc(retries=RETRIES, budget=BUDGET, page_type=page_type)
    settings = {}
    if widest:
        settings = dict(widest_threshold=WIDEST, widest_step=WIDEST_STEPS[page_type],
                        llr_widest=WIDEST_TABLES[page_type])
    config = seqmodel.PageConfig(offsets=OFFSETS[page_type], wide_threshold=WIDE,
                                 soft_step=SOFT_STEP, llr_tables=mapper.DEFAULT_TABLES, **settings)
    sensed = {}

    def sense(offset):
        key = offset & 0xFF
        if key not in sensed:
            sensed[key] = cell.sense(seqmodel.signed8(key))
        return sensed[key]

    def hard_decode(offset, received):
        key = offset & 0xFF
        if key not in cache:
            cache[key] = hdec.decode(code, received)
        return cache[key]

    return seqmodel.predict_read_job(code, desc, config, enterprise, sense, hard_decode)


def outcome_line(spec, status, senses, final, offsets=None):
    text = f"page {spec['index']} seed {spec['seed']} status {status} senses {senses}"
    if offsets is not None:
        text += " offsets " + ",".join(str(o) for o in offsets)
    return text + f" final weight {final}"


def figure(build, source, recovered, total, name="uc3"):
    rate = 100.0 * recovered / total if total else 0.0
    return f"{name} {build}: {recovered}/{total} recovered ({rate:.1f}%) [{source}]"


def model(args):
    code, specs = page_specs(args.pages)
    cells = [(spec, make_cell(code, spec)[1]) for spec in specs]
    cache = hard_reads(code, cells)
    failed = False
    counts = {}
    for build in ("enterprise", "client", "widest"):
        recovered = 0
        groups = dict.fromkeys((3, 7, 15), 0)
        for (spec, cell), cached in zip(cells, cache):
            result = run_page(code, spec, cell, cached, build != "client", build == "widest")
            if result.soft is not None:
                groups[result.soft.senses] += 1
            if result.status == seqmodel.ST_OK:
                recovered += 1
            else:
                print("miss " + build + " " + outcome_line(spec, result.status, result.senses,
                                                          result.final_weight,
                                                          result.offsets_sensed))
        counts[build] = recovered
        print(figure(build, "model", recovered, len(specs)))
        print(f"uc3 {build}: soft reads of 3, 7 and 15 senses {groups[3]}, {groups[7]}, "
              f"{groups[15]}")
        if build != "client" and recovered < TARGET * len(specs):
            print(f"uc3 {build}: below the target of {100 * TARGET:.0f}%")
            failed = True
    if counts["widest"] < counts["enterprise"]:
        print("uc3 widest: fewer pages recovered than the 7-sense flow")
        failed = True
    return 1 if failed else 0


def rtl(directory):
    """Figures of one simulated slice from its completion lines; the testbench has already
    compared every completion with the model."""
    directory = Path(directory)
    manifest = json.loads((directory / "uc3.json").read_text())
    pattern = re.compile(r"^CPL job (\d+) tag \d+ status (\d+) step \d+ iterations \d+ "
                         r"senses (\d+) final (\d+)")
    seen = {}
    for line in (directory / "sim.log").read_text().splitlines():
        match = pattern.match(line)
        if match:
            seen[int(match.group(1))] = tuple(int(v) for v in match.groups()[1:])
    recovered = 0
    for page in manifest["pages"]:
        if page["job"] not in seen:
            print(f"uc3: job {page['job']} of page {page['index']} has no completion")
            return 1
        status, senses, final = seen[page["job"]]
        if status == seqmodel.ST_OK:
            recovered += 1
        else:
            print("miss " + manifest["build"] + " " +
                  outcome_line(page, status, senses, final, page["offsets"]))
    source = manifest.get("source", f"rtl, pages {manifest['first']} to "
                          f"{manifest['first'] + len(manifest['pages']) - 1}")
    name = manifest.get("set", "uc3")
    print(figure(manifest["build"], source, recovered, len(manifest["pages"]), name))
    if "seven_recovered" in manifest:
        seven = manifest["seven_recovered"]
        print(f"{name} {manifest['build']} against the 7-sense flow: {recovered} against {seven} "
              f"recovered (7-sense flow by the model)")
        if recovered < seven:
            print(f"{name} {manifest['build']}: fewer pages recovered than the 7-sense flow")
            return 1
    return 0


def collect(build, directories):
    recovered = total = seven = 0
    unequal = []
    for directory in directories:
        manifest = json.loads((Path(directory) / "uc3.json").read_text())
        text = (Path(directory) / "sim.log").read_text()
        if "TB PASS" not in text:
            print(f"uc3 {build}: slice {directory} did not pass")
            return 1
        statuses = {int(m.group(1)): int(m.group(2)) for m in
                    re.finditer(r"^CPL job (\d+) tag \d+ status (\d+)", text, re.M)}
        if build == "widest" and "seven_recovered" not in manifest:
            print(f"uc3 widest: {directory} has no 7-sense count")
            return 1
        seven += manifest.get("seven_recovered", 0)
        for page in manifest["pages"]:
            total += 1
            status = statuses.get(page["job"], -1)
            recovered += status == seqmodel.ST_OK
            if status != page["status"]:
                unequal.append(f"page {page['index']} seed {page['seed']}: model status "
                               f"{page['status']}, RTL {status}")
    print(figure(build, f"rtl, {len(directories)} slices", recovered, total))
    for line in unequal:
        print(f"uc3 {build}: {line}")
    if unequal:
        return 1
    if total < PAGES:
        print(f"uc3 {build}: {total} of {PAGES} pages ran")
        return 1
    print(f"uc3 {build}: RTL equal to the model on every page")
    if build in ("enterprise", "widest") and recovered < TARGET * total:
        print(f"uc3 {build}: below the target of {100 * TARGET:.0f}%")
        return 1
    if build == "widest":
        print(f"uc3 widest against the 7-sense flow: {recovered} against {seven} recovered "
              f"(7-sense flow by the model)")
        if recovered < seven:
            print("uc3 widest: fewer pages recovered than the 7-sense flow")
            return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="what", required=True)
    run = sub.add_parser("model")
    run.add_argument("--pages", type=int, default=PAGES)
    one = sub.add_parser("rtl")
    one.add_argument("dir")
    many = sub.add_parser("collect")
    many.add_argument("build")
    many.add_argument("dirs", nargs="+")
    args = parser.parse_args()
    if args.what == "model":
        return model(args)
    if args.what == "rtl":
        return rtl(args.dir)
    return collect(args.build, args.dirs)


if __name__ == "__main__":
    sys.exit(main())
