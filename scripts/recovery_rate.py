#!/usr/bin/env python3
"""Recovery rate of re-read combining in the read model"""

import argparse
import json
import multiprocessing
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import jh_decoder  # noqa: E402
import jh_ldpc_code  # noqa: E402
import jh_model  # noqa: E402
import jh_read  # noqa: E402
import jh_write  # noqa: E402

LANES = 8
READS = 4
TARGET_FAILURE = 0.1
TARGET_RECOVERED = 0.9

SCAN_POINTS = (17.2, 17.3, 17.4, 17.5)

# First reads whose front ends run at once, about 100 MB of waveforms in the large build
BATCH = 20


class Sector:
    """One written sector and the reads of it."""

    def __init__(self, number, seed, pset, lanes=LANES):
        rng = np.random.default_rng(seed * 100003 + number)
        self.number = number
        self.seed = seed
        self.pset = pset
        self.lanes = lanes
        self.lba = 0x10000 + number
        self.data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
        self.nrz = jh_write.encode_sector(self.data, self.lba, pset)["nrz"]

    def waveform(self, snr_db, read):
        """The read entry and the waveform of one read of the sector with fresh noise."""
        rise = jh_model.READ_FIRST_GATE
        gate = -(-self.nrz.size // self.lanes) + jh_model.GATE_EXTRA_CLOCKS
        entry = {"tag": 0, "lba": self.lba, "pset": self.pset, "pset_id": 2, "rise": rise,
                 "gate": gate, "written": self.data, "snr_db": snr_db}
        total = (rise + gate + 300) * self.lanes
        noise_seed = self.seed * 1000003 + self.number * 8 + read
        wave = jh_model.read_waveform([entry], [(rise * self.lanes, self.nrz)], total, self.lanes,
                                      noise_seed)
        return entry, wave

    def detect(self, code, snr_db, read):
        """Front end, timing loop and Viterbi of one read of the sector."""
        entry, wave = self.waveform(snr_db, read)
        _, fronts = jh_read.run_front(wave, [entry], self.lanes)
        return jh_read.Detection(fronts[0], code)


def detect_batch(code, sectors, snr_db, read):
    """Sector.detect of every sector, with the front end and timing loop run on them at once."""
    entries, waves = zip(*(sector.waveform(snr_db, read) for sector in sectors))
    _, fronts = jh_read.run_front_batch(np.stack(waves), list(entries), sectors[0].lanes)
    return [jh_read.Detection(front, code) for front in fronts]


def decode(code, sector, detection, held):
    """Loop and RS of one read, merged into the held slot contents when there are any.

    Returns (status fields, slot contents to hold or None). A read alone has the budget of the
    set, as the older sector of the pair. A read that lost lock releases the held slot, so it is
    decoded alone, and it is never held itself.
    """
    pset = sector.pset
    if detection.kind == "missed":
        return {"code": jh_read.SC_SYNC_MISSED, "cause": 0}, held
    lost = bool(getattr(detection.front, "timing_lost", False))
    if lost:
        held = None
    if detection.clean:
        result = jh_read.rs_finish(detection.info, sector.lba, pset)
        result["timing_lost"] = int(lost)
        if held is None or result["cause"] != jh_read.CAUSE_RS:
            return result, None

        # Keep a merged clean read's samples, because its RS failure keeps the held slot
        source = detection.frame_sources(np.arange(held[0].size))
        return result, jh_read.merge_frame(held, source)
    loop = jh_read.SectorLoop(detection, code, sector.lanes)
    if held is not None:
        loop.frame_from(*jh_read.merge_frame(held, loop.own))
    result = iterate(code, sector, loop)
    result["timing_lost"] = int(lost)

    # Hold the slot after an RS failure of a read that kept its lock
    keep = loop.frame() if result["cause"] == jh_read.CAUSE_RS and not lost else None
    return result, keep


def iterate(code, sector, loop):
    """Run the loop to convergence, a stall or the budget, then RS with the erasure map."""
    pset = sector.pset
    budget = max(int(pset["max_iterations"]), 1)
    for count in range(1, budget + 1):
        checkpoint = loop.upto(count)
        if checkpoint["converged"]:
            exit_reason = jh_read.EXIT_CONVERGED
            break
        if jh_read.stalled(loop.checkpoints, count, int(pset["stall_iterations"])):
            exit_reason = jh_read.EXIT_STALLED
            break
        exit_reason = jh_read.EXIT_STOPPED
    flags = jh_decoder.erasure_map(code, checkpoint["syndrome"], pset, loop.bit_asperity)
    result = jh_read.rs_finish(checkpoint["hard"][:jh_write.INFO_BITS], sector.lba, pset, flags,
                               exit_reason)
    result["iterations"] = count
    result["unsatisfied"] = min(int(checkpoint["unsatisfied"]), jh_read.UNSATISFIED_MAX)
    return result


def good(sector, result):
    return result["code"] == jh_read.SC_OK and result.get("data") == sector.data


def first_read(code, sector, snr_db, detection=None):
    if detection is None:
        detection = sector.detect(code, snr_db, 0)
    result, held = decode(code, sector, detection, None)
    return good(sector, result), result, held


def release(result, held, release_above):
    """Held slot after the host's step before a retry, and whether it wrote CTRL.RELEASE_HELD.

    With release_above set, the host writes RELEASE_HELD when the failed read's status gives
    more than release_above unsatisfied checks. The block then frees the held slot, so the retry
    is decoded alone and is held if it fails. None keeps the plain procedure, which never
    releases.
    """
    if release_above is None or result.get("unsatisfied", 0) <= release_above:
        return held, False
    return None, held is not None


def combine(code, sector, snr_db, result, held, release_above=None):
    """Retries with combine set after a failed first read.

    Returns the reads used (None if every read failed) and the reads before which the host's
    RELEASE_HELD freed a held slot.
    """
    released = []
    for read in range(1, READS):

        # Release the slot before the retry when the host's limit asks for it
        held, freed = release(result, held, release_above)
        if freed:
            released.append(read + 1)
            print(f"[recovery] seed {sector.seed} sector {sector.number}: "
                  f"{result['unsatisfied']} unsatisfied checks, RELEASE_HELD before read "
                  f"{read + 1}", flush=True)
        merged = held is not None
        result, held = decode(code, sector, sector.detect(code, snr_db, read), held)
        recovered = good(sector, result)
        print(f"[recovery] seed {sector.seed} sector {sector.number} read {read + 1}: "
              f"{'merged' if merged else 'alone'}, code "
              f"{result['code']} cause {result['cause']}, iterations {result.get('iterations', 0)}, "
              f"unsatisfied {result.get('unsatisfied', 0)}, erasures offered {result.get('erasures_offered', 0)} and used "
              f"{result.get('rs_erasures', 0)}, "
              f"{'lost lock, ' if result.get('timing_lost') else ''}"
              f"slot {'held' if held is not None else 'free'}",
              flush=True)
        if recovered:
            return read + 1, released
    return None, released


def head():
    """Commit of the tree the run reads, marked when the model or the two run scripts have edits."""
    try:
        commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short=12", "HEAD"],
                                capture_output=True, text=True, check=True).stdout.strip()
        dirty = subprocess.run(["git", "-C", str(ROOT), "status", "--porcelain", "--",
                                "dv/model", "scripts/recovery_rate.py",
                                "scripts/fixed_point_loss.py"],
                               capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown"
    return commit + ("+edits" if dirty else "")


code = None
pset = None
lanes = LANES
release_limit = None


def setup(build_lanes=LANES, limit=None):
    global code, pset, lanes, release_limit
    lanes = build_lanes
    release_limit = limit
    code = jh_ldpc_code.tables()
    pset = jh_model.tuned_pset()


def first_detections(seed, snr_db, count):
    """Sectors 0 to count-1 of one seed with their first reads, detected BATCH at a time."""
    for first in range(0, count, BATCH):
        sectors = [Sector(number, seed, pset, lanes)
                   for number in range(first, min(first + BATCH, count))]
        yield from zip(sectors, detect_batch(code, sectors, snr_db, 0))


def read_chunk(job):
    """Sectors 0 to count-1 of one seed at one SNR: the first read, then combining if it fails."""
    seed, snr_db, count = job
    start = time.time()
    records = []
    for number, (sector, detection) in enumerate(first_detections(seed, snr_db, count)):
        ok, result, held = first_read(code, sector, snr_db, detection)
        print(f"[recovery] seed {seed} sector {number}: first read {'good' if ok else 'failed'}, "
              f"code {result['code']} cause {result['cause']}"
              + (", lost lock" if result.get("timing_lost") else ""), flush=True)
        record = {"seed": seed, "number": number, "failed": not ok, "held": held is not None,
                  "unsatisfied": result.get("unsatisfied", 0), "reads": None, "released": [],
                  "timing_lost": result.get("timing_lost", 0)}
        if not ok:
            record["reads"], record["released"] = combine(code, sector, snr_db, result, held,
                                                          release_limit)
            print(f"[recovery] seed {seed} sector {number}: "
                  + (f"recovered with {record['reads']} reads" if record["reads"]
                     else "not recovered"), flush=True)
        records.append(record)
    return seed, records, time.time() - start


def first_reads(job):
    """First reads alone of sectors 0 to count-1 of one seed at one SNR; returns the failures."""
    seed, snr_db, count = job
    failed = sum(not first_read(code, sector, snr_db, detection)[0]
                 for sector, detection in first_detections(seed, snr_db, count))
    print(f"[recovery] scan {snr_db:.2f} dB seed {seed}: {failed} of {count} first reads failed",
          flush=True)
    return snr_db, failed, count


def scan(points, seed, chunks, chunk_sectors, jobs, start):
    """SNR at which one first read in ten fails, interpolated on the log of the failure rate."""
    work = [(seed + chunk, snr, chunk_sectors) for chunk in range(chunks) for snr in points]
    failed = {snr: 0 for snr in points}
    read = {snr: 0 for snr in points}
    with multiprocessing.Pool(jobs, initializer=setup, initargs=(lanes, release_limit)) as pool:
        for snr, count, sectors in pool.imap_unordered(first_reads, work):
            failed[snr] += count
            read[snr] += sectors
    rates = [failed[snr] / read[snr] for snr in points]
    for snr, rate in zip(points, rates):
        print(f"[recovery] scan {snr:.2f} dB: {failed[snr]} of {read[snr]} first reads failed "
              f"({rate:.1%}), {time.time() - start:.0f} s", flush=True)
    for k in range(len(points) - 1):
        high, low = rates[k], rates[k + 1]
        if high >= TARGET_FAILURE > low:
            if low == 0:
                return points[k + 1]
            fraction = (np.log(high) - np.log(TARGET_FAILURE)) / (np.log(high) - np.log(low))
            return round(points[k] + fraction * (points[k + 1] - points[k]), 2)
    return None


def load_record(path, run_head, snr_db, chunk_sectors):
    """Chunks of this head, SNR, chunk size and retry procedure already in the record file."""
    chunks = {}
    if path is None or not path.exists():
        return chunks
    for line in path.read_text().splitlines():
        entry = json.loads(line)
        # Records without a limit were read with the plain rule
        if (entry["head"], entry.get("lanes", LANES), entry["snr_db"], entry["chunk_sectors"],
                entry.get("release_above")) == \
                (run_head, lanes, snr_db, chunk_sectors, release_limit):
            chunks[entry["seed"]] = entry["records"]
    return chunks


def summarize(chunks, snr_db, seeds_text, elapsed):
    records = [record for seed in sorted(chunks) for record in chunks[seed]]
    sectors = len(records)
    failed = [record for record in records if record["failed"]]
    recovered = [record["reads"] for record in failed if record["reads"]]
    freed = sum(1 for record in failed if not record["held"])
    rate = len(recovered) / len(failed) if failed else 0.0
    print(f"[recovery] seeds {seeds_text}: at {snr_db:.2f} dB, {len(failed)} of {sectors} first "
          f"reads failed ({len(failed) / max(sectors, 1):.1%}, target {TARGET_FAILURE:.0%})",
          flush=True)
    lost = sum(1 for record in failed if record.get("timing_lost"))
    print(f"[recovery] {freed} of the failed first reads were not held, {lost} of them because "
          f"they lost lock and the others because they passed RS and failed the CRC", flush=True)
    for reads in range(2, READS + 1):
        print(f"[recovery] recovered with {reads} reads: "
              f"{sum(1 for r in recovered if r == reads)}", flush=True)
    released = [record for record in failed if record.get("released")]
    print(f"[recovery] RELEASE_HELD written for {len(released)} failed sectors "
          f"({sum(len(record['released']) for record in released)} times), "
          f"{sum(1 for record in released if record['reads'])} of them recovered", flush=True)
    unsatisfied = [record["unsatisfied"] for record in failed if "unsatisfied" in record]
    if unsatisfied:
        above = ("" if release_limit is None else
                 f", {sum(1 for u in unsatisfied if u > release_limit)} above {release_limit}")
        print(f"[recovery] unsatisfied checks of the failed first reads: {min(unsatisfied)} to "
              f"{max(unsatisfied)}{above}", flush=True)
    print(f"[recovery] seeds {seeds_text}: {len(recovered)} of {len(failed)} failed sectors "
          f"recovered by combining up to {READS} reads ({rate:.1%}, target at least "
          f"{TARGET_RECOVERED:.0%}), {elapsed:.0f} s", flush=True)
    return len(failed), rate


def seed_ranges(seeds):
    """Text of a set of seeds as ranges, for example 1-12, 14."""
    parts = []
    for seed in sorted(seeds):
        if parts and parts[-1][1] == seed - 1:
            parts[-1][1] = seed
        else:
            parts.append([seed, seed])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in parts) or "none"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1, help="first seed, one seed a chunk")
    parser.add_argument("--scan", type=float, nargs="+", default=SCAN_POINTS,
                        help="SNR points searched for one failed first read in ten")
    parser.add_argument("--scan-chunks", type=int, default=4, help="chunks at each scan point")
    parser.add_argument("--failures", type=int, default=100, help="failed first reads to combine")
    parser.add_argument("--chunks", type=int, default=200, help="most chunks read at the SNR")
    parser.add_argument("--chunk-sectors", type=int, default=10, help="sectors of each chunk")
    parser.add_argument("--snr", type=float, default=None, help="skip the scan")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--lanes", type=int, choices=(8, 4), default=LANES,
                        help="lanes a clock, 8 for the large build and 4 for the small")
    parser.add_argument("--release-above", type=int, default=None,
                        help="unsatisfied checks of a failed read above which the host writes "
                             "CTRL.RELEASE_HELD before the retry (never by default)")
    parser.add_argument("--plain", action="store_true",
                        help="the plain procedure, which never releases (the default, and it "
                             "overrides --release-above)")
    parser.add_argument("--record", type=Path, default=None,
                        help="file of finished chunks, read back to resume on the same head")
    parser.add_argument("--summary", action="store_true",
                        help="print the figures of the record file and read nothing")
    args = parser.parse_args()
    start = time.time()
    run_head = head()
    setup(args.lanes, None if args.plain else args.release_above)
    points = sorted(args.scan)
    build = "large" if lanes == 8 else "small"
    print(f"[recovery] head {run_head}, {build} build, reset parameter set with the channel's FIR "
          f"start (max_iterations {pset['max_iterations']}, rs_parity {pset['rs_parity']}, "
          f"erase_policy {pset['erase_policy']}, erase_cap {pset['erase_cap']})", flush=True)
    print("[recovery] retries merge into the held slot, "
          + ("never released by the host (plain procedure)" if release_limit is None else
             f"released after a failed read with more than {release_limit} unsatisfied checks")
          + ", and a read that lost lock is kept out of it", flush=True)

    # Find the SNR at which one first read in ten fails
    snr_db = args.snr
    if snr_db is None and args.summary:
        print("[recovery] --summary needs the --snr of the run", flush=True)
        return 2
    if snr_db is None:
        scan_seed = args.seed + args.chunks
        print(f"[recovery] scan of {', '.join(f'{p:.2f}' for p in points)} dB, seeds "
              f"{seed_ranges(range(scan_seed, scan_seed + args.scan_chunks))}", flush=True)
        snr_db = scan(points, scan_seed, args.scan_chunks, args.chunk_sectors, args.jobs, start)
        if snr_db is None:
            print(f"[recovery] the scan points do not bracket a {TARGET_FAILURE:.0%} failure rate",
                  flush=True)
            return 2
        print(f"[recovery] one first read in ten fails at {snr_db:.2f} dB", flush=True)

    # Take the chunks this head already read at this SNR
    chunks = load_record(args.record, run_head, snr_db, args.chunk_sectors)
    if args.summary:
        if not chunks:
            print(f"[recovery] no chunks of head {run_head} at {snr_db:.2f} dB in {args.record}",
                  flush=True)
            return 2
        failed, rate = summarize(chunks, snr_db, seed_ranges(chunks), time.time() - start)
        return 0 if failed >= args.failures and rate >= TARGET_RECOVERED else 1
    if chunks:
        print(f"[recovery] {len(chunks)} chunks of this head at {snr_db:.2f} dB from "
              f"{args.record}, seeds {seed_ranges(chunks)}", flush=True)
    seeds = range(args.seed, args.seed + args.chunks)
    todo = [(seed, snr_db, args.chunk_sectors) for seed in seeds if seed not in chunks]
    print(f"[recovery] at {snr_db:.2f} dB, chunks of {args.chunk_sectors} sectors from seed "
          f"{args.seed}, {args.jobs} jobs, until {args.failures} first reads fail", flush=True)

    # Read whole chunks in parallel until enough first reads have failed
    def failures():
        return sum(record["failed"] for records in chunks.values() for record in records)

    if failures() < args.failures and todo:
        with multiprocessing.Pool(args.jobs, initializer=setup, initargs=(lanes, release_limit)) as pool:
            for seed, records, seconds in pool.imap_unordered(read_chunk, todo):
                chunks[seed] = records
                if args.record is not None:
                    with args.record.open("a") as out:
                        out.write(json.dumps({"head": run_head, "snr_db": snr_db,
                                              "lanes": lanes, "chunk_sectors": args.chunk_sectors,
                                              "release_above": release_limit,
                                              "seed": seed,
                                              "records": records}) + "\n")
                sectors = sum(len(r) for r in chunks.values())
                print(f"[recovery] chunk seed {seed} done in {seconds:.0f} s: {len(chunks)} "
                      f"chunks, {failures()} of {sectors} first reads failed "
                      f"({time.time() - start:.0f} s)", flush=True)
                if failures() >= args.failures:
                    pool.terminate()
                    break

    failed, rate = summarize(chunks, snr_db, seed_ranges(chunks), time.time() - start)
    return 0 if failed >= args.failures and rate >= TARGET_RECOVERED else 1


if __name__ == "__main__":
    sys.exit(main())
