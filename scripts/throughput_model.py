#!/usr/bin/env python3
"""Scheduler timeline at the edge of the load condition"""

import argparse
import json
import multiprocessing
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[1]
sys.path[:0] = [str(ROOT / "dv" / "model"), str(ROOT / "dv" / "tests")]

import jh_scenarios  # noqa: E402
import test_isched as isched  # noqa: E402

BUILDS = ["large", "small"]
MAX_ITERATIONS = 12

# Stream families as (name, repeated needs, heavy), heavy being whether sectors of 12 are placed
# and "exact" when their neighbour pairs must sum to exactly 7. The edge families hold every
# window of three at 10, a None pattern being a random triple drawn per chunk. The review
# families are the patterns of the design review.
EDGE_FAMILIES = [("4,3,3", (4, 3, 3), True), ("5,5,0", (5, 5, 0), True),
                 ("10,0,0", (10, 0, 0), True), ("2,4,4", (2, 4, 4), True),
                 ("random", None, True)]
REVIEW_FAMILIES = [("4,1", (4, 1), False), ("6,3,1", (6, 3, 1), False),
                   ("12 among 3.5", (4, 3, 3), "exact"), ("1,1,12,1", (1,), True)]
GROUPS = {"edge": EDGE_FAMILIES, "review": REVIEW_FAMILIES}

# The first chunk of each family also runs its first sectors clock by clock, to check the jump
# over idle clocks
CHECK_SECTORS = 40


def head():
    def git(*args):
        return subprocess.run(["git", *args], capture_output=True, text=True, check=True,
                              cwd=str(ROOT)).stdout.strip()
    dirty = git("status", "--porcelain", "--untracked-files=no", "--", "dv", "scripts")
    return git("rev-parse", "HEAD") + ("-dirty" if dirty else "")


def chunk_needs(seed, build, group, chunk, sectors):
    """Family, pattern and needs of one chunk, from its own seed."""
    families = GROUPS[group]
    name, pattern, heavy = families[chunk % len(families)]
    rng = np.random.default_rng([seed, BUILDS.index(build), list(GROUPS).index(group), chunk])
    if pattern is None:
        pattern = jh_scenarios.edge_triple(rng)
    if heavy:
        needs, _ = jh_scenarios.edge_needs(pattern, sectors, rng, exact=heavy == "exact")
    else:
        phase = int(rng.integers(0, len(pattern)))
        needs = [pattern[(k + phase) % len(pattern)] for k in range(sectors)]
    return name, list(pattern), needs


def run_timeline(build, needs, skip_idle):
    """Events of the timeline on a full-rate stream with the given needs."""
    sectors = isched.stream(build, needs)
    for sector in sectors:
        sector.place_reports()
    c = isched.BUILDS[build]
    cycles = sectors[-1].arrive + 40 * c["siso"] * 2
    model = isched.Timeline(build, [MAX_ITERATIONS] * 4, c["drain"])
    model.skip_idle = skip_idle
    return model.run(sectors, cycles)


def judge(needs, events):
    """Overruns, forced stops, budget stops and sectors that left short of their need."""
    releases = [event for event in events if event[0] == "release"]
    short = []
    for index, event in enumerate(releases):
        _, _, tag, stored, code, exit_reason, iterations, budget_hit = event[:8]
        need = needs[index] if index < len(needs) else None
        expected_exit = isched.EXIT_CLEAN if need == 0 else isched.EXIT_CONVERGED
        if (tag != index & 0xFF or not stored or code != isched.SC_OK or iterations != need
                or exit_reason != expected_exit or budget_hit):
            short.append(index)
    return {"releases": len(releases),
            "overruns": sum(1 for event in events if event[0] == "overrun"),
            "forced": sum(1 for event in events if event[0] == "forced"),
            "budget": sum(event[7] for event in releases),
            "short": short[:10], "short_count": len(short)}


def run_chunk(task):
    seed, build, group, chunk, sectors, commit = task
    start = time.monotonic()
    family, pattern, needs = chunk_needs(seed, build, group, chunk, sectors)
    mean, largest, beside = jh_scenarios.window_loads(needs)
    row = {"head": commit, "seed": seed, "build": build, "group": group, "chunk": chunk,
           "family": family,
           "pattern": pattern, "sectors": sectors, "rule": jh_scenarios.load_condition(needs),
           "heavy": needs.count(jh_scenarios.STREAM_HEAVY_NEED), "mean_load": round(mean, 3),
           "largest_load": round(largest, 3), "beside_heavy": round(beside, 3)}
    row.update(judge(needs, run_timeline(build, needs, True)))

    # Check that the jump over idle clocks leaves every event where the clock-by-clock run has it
    row["skip_checked"] = None
    if chunk < len(GROUPS[group]):
        prefix = needs[:CHECK_SECTORS]
        row["skip_checked"] = run_timeline(build, prefix, True) == run_timeline(build, prefix, False)
    row["seconds"] = round(time.monotonic() - start, 2)
    return row


def failures(row):
    problems = []
    if not row["rule"]:
        problems.append("stream breaks the load condition")
    if row["group"] == "edge" and row["mean_load"] < jh_scenarios.STREAM_MEAN_LOAD:
        problems.append(f"mean window load {row['mean_load']} under the edge")
    if row["releases"] != row["sectors"]:
        problems.append(f"{row['releases']} releases")
    if row["overruns"] or row["forced"] or row["budget"] or row["short_count"]:
        problems.append(f"{row['overruns']} overruns, {row['forced']} forced stops, "
                        f"{row['budget']} budget stops, {row['short_count']} sectors short "
                        f"(first {row['short']})")
    if row["skip_checked"] is False:
        problems.append("the timeline differs from its clock-by-clock run")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sectors", type=int, default=100000,
                        help="sectors of the edge streams a build")
    parser.add_argument("--review-sectors", type=int, default=20000,
                        help="sectors of the design review's patterns a build")
    parser.add_argument("--chunk-sectors", type=int, default=500)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--builds", nargs="+", default=BUILDS, choices=BUILDS)
    parser.add_argument("--record", type=Path, default=ROOT / "build" / "throughput_model.jsonl")
    args = parser.parse_args()

    commit = head()
    tasks = []
    for build in args.builds:
        for group, total in (("edge", args.sectors), ("review", args.review_sectors)):
            tasks += [(args.seed, build, group, chunk, args.chunk_sectors, commit)
                      for chunk in range(-(-total // args.chunk_sectors))]
    print(f"[throughput-model] {len(tasks)} chunks of {args.chunk_sectors} sectors on "
          f"{args.jobs} jobs, seed {args.seed}, head {commit}", flush=True)
    args.record.parent.mkdir(parents=True, exist_ok=True)

    # Run the chunks and keep each row as it comes
    rows = []
    start = time.monotonic()
    with multiprocessing.Pool(args.jobs) as pool, args.record.open("a") as record:
        for row in pool.imap_unordered(run_chunk, tasks):
            rows.append(row)
            record.write(json.dumps(row) + "\n")
            record.flush()
            problems = failures(row)
            print(f"[throughput-model] {row['build']} {row['group']} chunk {row['chunk']} "
                  f"({row['family']}, "
                  f"{row['heavy']} sectors of 12): mean load {row['mean_load']:.2f}, largest "
                  f"{row['largest_load']:.2f}, {row['overruns']} overruns, {row['forced']} "
                  f"forced stops, {row['budget']} budget stops, {row['seconds']} s"
                  + (f", FAILED: {'; '.join(problems)}" if problems else ""), flush=True)

    # Total each build and family
    status = 0
    for build in args.builds:
        own = [row for row in rows if row["build"] == build]
        print(f"[throughput-model] {build} build:")
        print(f"  {'family':14} {'sectors':>8} {'of 12':>6} {'mean':>5} {'largest':>7} "
              f"{'overruns':>8} {'forced':>6} {'budget':>6} {'short':>6}")
        for name, _, _ in EDGE_FAMILIES + REVIEW_FAMILIES:
            family = [row for row in own if row["family"] == name]
            if not family:
                continue
            print(f"  {name:14} {sum(r['sectors'] for r in family):8d} "
                  f"{sum(r['heavy'] for r in family):6d} "
                  f"{min(r['mean_load'] for r in family):5.2f} "
                  f"{max(r['largest_load'] for r in family):7.2f} "
                  f"{sum(r['overruns'] for r in family):8d} {sum(r['forced'] for r in family):6d} "
                  f"{sum(r['budget'] for r in family):6d} "
                  f"{sum(r['short_count'] for r in family):6d}")
        edge = sum(row["sectors"] for row in own if row["group"] == "edge")
        failed = [f"{row['group']} {row['chunk']}" for row in own if failures(row)]
        print(f"[throughput-model] {build}: {sum(r['sectors'] for r in own)} sectors, {edge} in "
              f"edge streams, chunks failed: {failed or 'none'}", flush=True)
        if failed or edge < args.sectors:
            status = 1
    print(f"[throughput-model] {'FAILED' if status else 'passed'} in "
          f"{time.monotonic() - start:.0f} s", flush=True)
    return status


if __name__ == "__main__":
    sys.exit(main())
