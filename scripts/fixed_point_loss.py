#!/usr/bin/env python3
"""Fixed-point loss of the iterative loop against its floating-point twin, in the read model"""

import argparse
import json
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "scripts"))

import jh_decoder  # noqa: E402
import jh_ldpc_code  # noqa: E402
import jh_model  # noqa: E402
import jh_read  # noqa: E402
import jh_siso  # noqa: E402
import jh_write  # noqa: E402
from recovery_rate import Sector, detect_batch, good, head, iterate, seed_ranges  # noqa: E402

TARGET_FAILURE = 0.01
TARGET_LOSS_DB = 0.3
SNR_POINTS = (17.3, 17.4, 17.5, 17.6, 17.7)

# A batch of 20 sectors holds about 100 MB of waveforms in each job
BATCH = 20

code = None
pset = None


class FloatLoop(jh_read.SectorLoop):
    """The same loop with the SISO and decoder in floating point, without saturation."""

    def __init__(self, detection, code, lanes):
        super().__init__(detection, code, lanes)
        self.ls = np.zeros(jh_write.CW_BITS)
        self.ld = np.zeros(jh_write.CW_BITS)
        self.context = jh_decoder.Context(code, np.float64)

    def outer(self):
        iteration = len(self.checkpoints)
        prior = np.zeros(self.sample.size)
        prior[self.codeword_frame] = self.ld[self.index[self.codeword_frame]]
        frame = {"sample": self.sample, "count": self.count, "asperity": self.asperity,
                 "hard": self.hard, "prior": prior}
        hard, extrinsic = jh_siso.siso_pass_float(frame, self.pset, iteration)
        self.hard = np.asarray(hard, dtype=np.int64)
        self.ls = np.zeros(jh_write.CW_BITS)
        self.ls[self.index[self.codeword_frame]] = np.asarray(extrinsic)[self.codeword_frame]
        result = jh_decoder.decode_pass(self.code, self.context, self.ls, self.ld, iteration == 0,
                                        float(self.pset["min_sum_offset"]), exact=False,
                                        parity=int(self.pset["rs_parity"]))
        self.ld = np.asarray(result["message_sum"], dtype=np.float64)
        syndrome = self.code.syndrome_blocks(result["hard"]).reshape(-1)
        checkpoint = {"iteration": iteration + 1, "hard": np.asarray(result["hard"], dtype=np.uint8),
                      "converged": bool(result["converged"]), "syndrome": syndrome}
        self.checkpoints.append(checkpoint)
        return checkpoint


def run_loop(loop, sector):
    """The loop, then RS: whether the sector is good, and its iterations."""
    result = iterate(code, sector, loop)
    return good(sector, result), result["iterations"]


def setup():
    global code, pset
    code = jh_ldpc_code.tables()
    pset = jh_model.tuned_pset()


def read_sector(number, seed, snr_db, detected=None):
    """One sector at one SNR: a shared front end, then both loops on the same slot contents.

    detected is the sector and its detection when a batch has read it already.
    """
    sector, detection = detected if detected is not None else (Sector(number, seed, pset), None)
    if detection is None:
        detection = sector.detect(code, snr_db, 0)
    if detection.kind == "missed":
        return False, False, 0, 0
    if detection.clean:
        ok = good(sector, jh_read.rs_finish(detection.info, sector.lba, pset))
        return ok, ok, 0, 0
    fixed_ok, fixed_count = run_loop(jh_read.SectorLoop(detection, code, 8), sector)
    float_ok, float_count = run_loop(FloatLoop(detection, code, 8), sector)
    return fixed_ok, float_ok, fixed_count, float_count


def read_chunk(job):
    """Sectors 0 to count-1 of one seed at one SNR, their front ends batch by batch."""
    snr_db, seed, count, batch = job
    start = time.time()
    processor = time.process_time()
    records = []
    detected = []
    for number in range(count):
        if not detected:
            sectors = [Sector(n, seed, pset) for n in range(number, min(number + batch, count))]
            detected = list(zip(sectors, detect_batch(code, sectors, snr_db, 0)))
        fixed_ok, float_ok, fixed_count, float_count = read_sector(number, seed, snr_db,
                                                                   detected.pop(0))
        records.append([bool(fixed_ok), bool(float_ok), int(fixed_count), int(float_count)])
        if not (fixed_ok and float_ok):
            print(f"[fixed-point] {snr_db:.2f} dB seed {seed} sector {number}: fixed "
                  f"{'good' if fixed_ok else 'failed'} ({fixed_count} iterations), float "
                  f"{'good' if float_ok else 'failed'} ({float_count})", flush=True)
    return snr_db, seed, records, time.time() - start, time.process_time() - processor


def load_record(path, run_head, chunk_sectors):
    """Chunks of this head and chunk size already in the record file, by SNR and seed."""
    chunks = {}
    if path is None or not path.exists():
        return chunks
    for line in path.read_text().splitlines():
        entry = json.loads(line)
        if (entry["head"], entry["chunk_sectors"]) == (run_head, chunk_sectors):
            chunks[(entry["snr_db"], entry["seed"])] = entry["records"]
    return chunks


def crossing(points, rates):
    """SNR at which the failure rate falls through the target, by log-linear interpolation."""
    for k in range(len(points) - 1):
        high, low = rates[k], rates[k + 1]
        if high >= TARGET_FAILURE > low:
            if low == 0:
                return None
            fraction = (np.log(high) - np.log(TARGET_FAILURE)) / (np.log(high) - np.log(low))
            return points[k] + fraction * (points[k + 1] - points[k])
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1, help="first seed, one seed a chunk")
    parser.add_argument("--sectors", type=int, default=3000, help="sectors at each SNR")
    parser.add_argument("--chunk-sectors", type=int, default=100, help="sectors of each chunk")
    parser.add_argument("--snr", type=float, nargs="+", default=SNR_POINTS)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--batch", type=int, default=BATCH,
                        help="sectors whose front ends run at once, which does not change results")
    parser.add_argument("--record", type=Path, default=None,
                        help="file of finished chunks, read back to resume on the same head")
    args = parser.parse_args()
    start = time.time()
    run_head = head()
    points = sorted(args.snr)
    per_snr = -(-args.sectors // args.chunk_sectors)
    seeds = range(args.seed, args.seed + per_snr)
    print(f"[fixed-point] head {run_head}, large build, {per_snr * args.chunk_sectors} sectors at "
          f"each of {', '.join(f'{p:.2f}' for p in points)} dB, seeds {seed_ranges(seeds)} of "
          f"{args.chunk_sectors} sectors, {args.jobs} jobs, batches of {args.batch}", flush=True)

    # Take the chunks this head already read, then read the rest in parallel
    chunks = load_record(args.record, run_head, args.chunk_sectors)
    todo = [(snr, seed, args.chunk_sectors, args.batch) for seed in seeds for snr in points
            if (snr, seed) not in chunks]
    if len(todo) < len(points) * per_snr:
        print(f"[fixed-point] {len(points) * per_snr - len(todo)} chunks of this head from "
              f"{args.record}", flush=True)
    if todo:
        with Pool(args.jobs, initializer=setup) as pool:
            for snr, seed, records, seconds, processor in pool.imap_unordered(read_chunk, todo):
                chunks[(snr, seed)] = records
                if args.record is not None:
                    with args.record.open("a") as out:
                        out.write(json.dumps({"head": run_head, "snr_db": snr,
                                              "chunk_sectors": args.chunk_sectors, "seed": seed,
                                              "records": records}) + "\n")
                done = sum(1 for key in chunks if key[0] in points and key[1] in seeds)
                print(f"[fixed-point] chunk {snr:.2f} dB seed {seed} done in {seconds:.0f} s, "
                      f"{processor / len(records):.2f} s of processor time a sector: {done} of "
                      f"{len(points) * per_snr} chunks ({time.time() - start:.0f} s)", flush=True)

    # Count the failures of each loop at each SNR
    failures = {snr: [0, 0] for snr in points}
    only = {snr: [0, 0] for snr in points}
    sectors = {snr: 0 for snr in points}
    for snr in points:
        for seed in seeds:
            for fixed_ok, float_ok, _, _ in chunks[(snr, seed)]:
                sectors[snr] += 1
                failures[snr][0] += not fixed_ok
                failures[snr][1] += not float_ok
                only[snr][0] += float_ok and not fixed_ok
                only[snr][1] += fixed_ok and not float_ok

    # Compare the SNR of one failure in a hundred
    fixed_rates = [failures[snr][0] / sectors[snr] for snr in points]
    float_rates = [failures[snr][1] / sectors[snr] for snr in points]
    for snr, fixed_rate, float_rate in zip(points, fixed_rates, float_rates):
        print(f"[fixed-point] {snr:.2f} dB, {sectors[snr]} sectors: fixed fails {fixed_rate:.2%}, "
              f"float {float_rate:.2%}, fixed alone fails {only[snr][0]}, float alone "
              f"{only[snr][1]}", flush=True)
    fixed_snr = crossing(points, fixed_rates)
    float_snr = crossing(points, float_rates)
    if fixed_snr is None or float_snr is None:
        print(f"[fixed-point] the points do not bracket a {TARGET_FAILURE:.0%} failure rate for both "
              f"loops, so no loss is measured ({time.time() - start:.0f} s)", flush=True)
        return 2
    loss = fixed_snr - float_snr
    print(f"[fixed-point] 1 % failure at {float_snr:.2f} dB in floating point and {fixed_snr:.2f} dB "
          f"in fixed point: loss {loss:.2f} dB (target at most {TARGET_LOSS_DB} dB), "
          f"{time.time() - start:.0f} s", flush=True)
    return 0 if loss <= TARGET_LOSS_DB else 1


if __name__ == "__main__":
    sys.exit(main())
