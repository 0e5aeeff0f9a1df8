#!/usr/bin/env python3
"""Width-choice grid of the sequencer unit test against the reference model's seqmodel.

usage: grid_check.py plan FOLDER      writes FOLDER/plan.txt for +seq_grid
       grid_check.py check FOLDER     replays FOLDER/jobs.<build>.txt with seqmodel
"""

import argparse
import os
import sys
from collections import Counter
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "model"))

from grl_model import seqmodel  # noqa: E402
from grl_model.checker import check  # noqa: E402
from grl_model.code import Code  # noqa: E402

CODE = HERE.parent.parent / "tests" / "cases" / "codes" / "z256.json"
BUILDS = {"client": False, "enterprise": True}
READS = seqmodel.RETRY_MAX + 1

# thresholds the testbench programs (wide, widest) and the weights drawn around them
THRESHOLDS = {0: (150, 600), 1: (400, 300), 2: (0, 8191), 3: (8191, 0)}
WEIGHTS = {
    0: (0, 150, 151, 400, 600, 601, 8191),
    1: (0, 300, 301, 350, 400, 401, 8191),
    2: (0, 1, 2, 600, 4000, 8190, 8191),
    3: (0, 1, 2, 600, 4000, 8190, 8191),
}
GRID_BUDGETS = range(7, 25)
START_BUDGETS = range(1, 32)
# senses asked and the soft wide flag: 3, 7, 15 alone and 15 with soft wide
START_ASKS = ((3, 0), (7, 0), (15, 0), (15, 1))

# testbench enums
PLAN_GRID, PLAN_START = 1, 2
PLAN_KINDS = {PLAN_GRID: "grid", PLAN_START: "start", 3: "saturate"}
NOT_CONVERGED, MISCORRECT = 0, 2
REPORT_LIMIT = 20


def plan_lines():
    lines = []
    for page in sorted(WEIGHTS):
        for budget in GRID_BUDGETS:
            for retries in range(READS):
                for weight in WEIGHTS[page]:
                    lines.append((page, budget, retries, weight, 0, 0))
    for page in sorted(WEIGHTS):
        for budget in START_BUDGETS:
            for asked, asked_wide in START_ASKS:
                lines.append((page, budget, 0, 0, asked, asked_wide))
    return lines


class Decoded:
    def __init__(self, weight, converged, x):
        self.weights = [weight]
        self.converged = converged
        self.final_weight = 0
        self.iterations = 1
        self.corrected = 0
        self.x = x


class Job:
    def __init__(self, line):
        fields = line.split(";")
        if len(fields) != 5:
            raise ValueError("expected five fields")
        plan = [int(v) for v in fields[0].split()[1:]]
        desc = [int(v) for v in fields[1].split()]
        reads = [int(v) for v in fields[2].split()]
        cpl = [int(v) for v in fields[3].split()]
        seen = [int(v) for v in fields[4].split()]
        if len(plan) != 7 or len(desc) != 8 or len(reads) != 2 * READS or len(cpl) != 5 or len(seen) % 4:
            raise ValueError("field lengths")
        self.kind = plan[0]
        self.plan = tuple(plan[1:])
        (self.page, self.budget, self.retries, self.stop_default, self.start_soft, self.soft_wide,
         self.soft_widest, self.center) = desc
        self.weights = reads[0::2]
        self.outcomes = reads[1::2]
        self.cpl = tuple(cpl)
        self.seen = [tuple(seen[i:i + 4]) for i in range(0, len(seen), 4)]

    def describe(self):
        text = (f"{PLAN_KINDS.get(self.kind, self.kind)} page {self.page} budget {self.budget} "
                f"retries {self.retries} start {self.start_soft} wide {self.soft_wide} widest {self.soft_widest} "
                f"center {self.center}")
        if not self.start_soft:
            text += f" weights {self.weights[:self.retries + 1]}"
        return text


def read_dump(path):
    """Page configurations and jobs of one build's dump, refusing any line it cannot read."""
    configs = {}
    jobs = []
    end = None
    if not path.is_file():
        raise SystemExit(f"FAIL grid-check: no dump {path}")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "cfg" and len(words) == 2 + READS + 4:
                values = [int(v) for v in words[1:]]
                page, offsets = values[0], values[1:1 + READS]
                soft_step, wide, widest_step, widest = values[1 + READS:]
                configs[page] = seqmodel.PageConfig(offsets=offsets, wide_threshold=wide, soft_step=soft_step,
                                                    widest_threshold=widest, widest_step=widest_step)
            elif words[0] == "job":
                jobs.append(Job(line))
            elif words[0] == "end" and len(words) == 2 and end is None:
                end = int(words[1])
            else:
                raise ValueError("unknown line")
        except ValueError as error:
            raise SystemExit(f"FAIL grid-check: {path}:{number}: {error}: {line[:120]}")
    if end is None:
        raise SystemExit(f"FAIL grid-check: {path} has no end line, the run did not finish")
    if end != len(jobs):
        raise SystemExit(f"FAIL grid-check: {path} ends with a count of {end} but holds {len(jobs)} jobs")
    if sorted(configs) != sorted(THRESHOLDS):
        raise SystemExit(f"FAIL grid-check: {path} configures page types {sorted(configs)}")
    for page, (wide, widest) in THRESHOLDS.items():
        got = (configs[page].wide_threshold, configs[page].widest_threshold)
        if got != (wide, widest):
            raise SystemExit(f"FAIL grid-check: page type {page} thresholds {got}, the plan's weights "
                             f"were drawn for {(wide, widest)}")
    return configs, jobs


def predict(code, job, config, enterprise):
    """The model's flow of a job whose hard reads fail as scripted, and its sense requests."""
    failing = np.zeros(code.n, dtype=np.uint8)
    step = iter(range(READS))

    def hard_decode(offset, received):
        k = next(step)
        if job.outcomes[k] not in (NOT_CONVERGED, MISCORRECT):
            raise ValueError(f"read {k} scripted with outcome {job.outcomes[k]}, which the grid does not use")
        return Decoded(job.weights[k], job.outcomes[k] == MISCORRECT, failing)

    def sense(offset):
        return failing[code.shorten:]

    desc = {"retries": job.retries, "budget": job.budget, "page_type": job.page,
            "stop_default": job.stop_default, "start_soft": job.start_soft, "soft_wide": job.soft_wide,
            "soft_widest": job.soft_widest, "soft_center": job.center}
    result = seqmodel.predict_read_job(code, desc, config, enterprise, sense, hard_decode=hard_decode)
    group = result.soft.senses if result.soft is not None else 0
    hard = len(result.offsets_sensed) - group
    requests = [(offset, 0, 1, 0) for offset in result.offsets_sensed[:hard]]
    requests += [(offset, position, group, 1) for position, offset in enumerate(result.offsets_sensed[hard:])]
    cpl = (result.senses, result.step, result.best_offset, result.initial_weight)
    return result, hard, group, requests, cpl


def check_build(code, folder, build, enterprise, plan):
    configs, jobs = read_dump(folder / f"jobs.{build}.txt")
    failures = []
    groups = Counter()
    with open(folder / f"expect.{build}.txt", "w") as expect:
        for job in jobs:
            try:
                result, hard, group, requests, cpl = predict(code, job, configs[job.page], enterprise)
            except (ValueError, StopIteration) as error:
                failures.append(f"{job.describe()}: the model cannot replay it: {error}")
                continue
            expect.write(f"{job.describe()} ; hard {hard} group {group} ; "
                         + " ".join(f"{o}/{p}/{g}/{s}" for o, p, g, s in requests) + "\n")
            groups[(job.kind, group)] += 1
            seen_hard = sum(1 for request in job.seen if not request[3])
            seen_group = len(job.seen) - seen_hard
            differences = []
            if (seen_hard, seen_group) != (hard, group):
                differences.append(f"{seen_hard} hard reads and a group of {seen_group}, "
                                   f"model {hard} and {group}")
            if job.seen != requests:
                differences.append(f"senses {job.seen}, model {requests}")
            if job.cpl[:4] != cpl:
                differences.append(f"completion senses, step, best offset, initial weight {job.cpl[:4]}, model {cpl}")
            if group == 0 and job.cpl[4] != result.status:
                differences.append(f"status {job.cpl[4]}, model {result.status}")
            if differences:
                failures.append(f"{job.describe()}: " + "; ".join(differences))

    # every plan line exactly once
    missing = Counter(plan)
    missing.subtract(Counter(job.plan for job in jobs if job.kind in (PLAN_GRID, PLAN_START)))
    for line, count in sorted(missing.items()):
        if count > 0:
            failures.append(f"plan line {line} missing from the dump {count} time(s)")
        elif count < 0:
            failures.append(f"plan line {line} dumped {-count} time(s) more than planned")
    extra = [job for job in jobs if job.kind not in (PLAN_GRID, PLAN_START)]
    if extra:
        failures.append(f"{len(extra)} jobs of kinds outside the plan")

    summary = ", ".join(f"{PLAN_KINDS.get(kind, kind)} {group}: {count}"
                        for (kind, group), count in sorted(groups.items()))
    print(f"grid-check {build}: {len(jobs)} jobs against seqmodel, {len(failures)} differences "
          f"(the model's group sizes by kind: {summary})")
    for failure in failures[:REPORT_LIMIT]:
        print(f"  {failure}")
    return not failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("plan", "check"))
    parser.add_argument("folder", type=Path)
    args = parser.parse_args()
    if args.mode == "plan":
        os.makedirs(args.folder, exist_ok=True)
        lines = plan_lines()
        (args.folder / "plan.txt").write_text("".join(" ".join(str(v) for v in line) + "\n" for line in lines))
        print(f"grid-check: {len(lines)} plan lines")
        return 0

    code = Code.load(CODE)
    if check(code, np.zeros(code.n, dtype=np.uint8)).passed:
        raise SystemExit("FAIL grid-check: the all-zero word passes the check, so it cannot stand for a failing read")
    plan = plan_lines()
    passed = True
    for build, enterprise in BUILDS.items():
        passed = check_build(code, args.folder, build, enterprise, plan) and passed
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
