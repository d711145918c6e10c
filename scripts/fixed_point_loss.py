#!/usr/bin/env python3
"""Fixed-point loss of the iterative loop against its floating-point twin, in the read model"""

import argparse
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
from recovery_rate import Sector, good, iterate  # noqa: E402

TARGET_FAILURE = 0.01
TARGET_LOSS_DB = 0.3
SNR_POINTS = (17.7, 17.8, 17.9, 18.0, 18.1)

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


def read_sector(job):
    """One sector at one SNR: a shared front end, then both loops on the same slot contents."""
    number, seed, snr_db = job
    sector = Sector(number, seed, pset)
    detection = sector.detect(code, snr_db, 0)
    if detection.kind == "missed":
        return snr_db, number, False, False, 0, 0
    if detection.clean:
        ok = good(sector, jh_read.rs_finish(detection.info, sector.lba, pset))
        return snr_db, number, ok, ok, 0, 0
    fixed_ok, fixed_count = run_loop(jh_read.SectorLoop(detection, code, 8), sector)
    float_ok, float_count = run_loop(FloatLoop(detection, code, 8), sector)
    return snr_db, number, fixed_ok, float_ok, fixed_count, float_count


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
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sectors", type=int, default=3000, help="sectors at each SNR")
    parser.add_argument("--snr", type=float, nargs="+", default=SNR_POINTS)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    start = time.time()
    points = sorted(args.snr)
    print(f"[fixed-point] seed {args.seed}, large build, {args.sectors} sectors at each of "
          f"{', '.join(f'{p:.2f}' for p in points)} dB, {args.jobs} jobs", flush=True)

    # Read every sector once per SNR, the same noise for both loops
    jobs = [(number, args.seed, snr) for snr in points for number in range(args.sectors)]
    failures = {snr: [0, 0] for snr in points}
    only = {snr: [0, 0] for snr in points}
    done = 0
    with Pool(args.jobs, initializer=setup) as pool:
        for snr, number, fixed_ok, float_ok, fixed_count, float_count in \
                pool.imap_unordered(read_sector, jobs):
            done += 1
            failures[snr][0] += not fixed_ok
            failures[snr][1] += not float_ok
            only[snr][0] += float_ok and not fixed_ok
            only[snr][1] += fixed_ok and not float_ok
            if not (fixed_ok and float_ok) or done % 50 == 0:
                print(f"[fixed-point] {done} of {len(jobs)}: sector {number} at {snr:.2f} dB, fixed "
                      f"{'good' if fixed_ok else 'failed'} ({fixed_count} iterations), float "
                      f"{'good' if float_ok else 'failed'} ({float_count}), "
                      f"{time.time() - start:.0f} s", flush=True)

    # Compare the SNR of one failure in a hundred
    fixed_rates = [failures[snr][0] / args.sectors for snr in points]
    float_rates = [failures[snr][1] / args.sectors for snr in points]
    for snr, fixed_rate, float_rate in zip(points, fixed_rates, float_rates):
        print(f"[fixed-point] {snr:.2f} dB: fixed fails {fixed_rate:.2%}, float {float_rate:.2%}, "
              f"fixed alone fails {only[snr][0]}, float alone {only[snr][1]}", flush=True)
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
