#!/usr/bin/env python3
"""Recovery rate of re-read combining in the read model"""

import argparse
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

# A failed read moves the SNR up by the step and a good one down by a ninth of it, so the
# staircase settles where one read in ten fails. The step shrinks after each failure.
STEP_FIRST = 0.8
STEP_LAST = 0.3
STEP_SHRINK = 0.75
START_SNR = 18.0


class Sector:
    """One written sector and the reads of it."""

    def __init__(self, number, seed, pset):
        rng = np.random.default_rng(seed * 100003 + number)
        self.number = number
        self.seed = seed
        self.pset = pset
        self.lba = 0x10000 + number
        self.data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
        self.nrz = jh_write.encode_sector(self.data, self.lba, pset)["nrz"]

    def detect(self, code, snr_db, read):
        """Front end, timing loop and Viterbi of one read of the sector with fresh noise."""
        rise = jh_model.READ_FIRST_GATE
        gate = -(-self.nrz.size // LANES) + jh_model.GATE_EXTRA_CLOCKS
        entry = {"tag": 0, "lba": self.lba, "pset": self.pset, "pset_id": 2, "rise": rise,
                 "gate": gate, "written": self.data, "snr_db": snr_db}
        total = (rise + gate + 300) * LANES
        noise_seed = self.seed * 1000003 + self.number * 8 + read
        wave = jh_model.read_waveform([entry], [(rise * LANES, self.nrz)], total, LANES, noise_seed)
        _, fronts = jh_read.run_front(wave, [entry], LANES)
        return jh_read.Detection(fronts[0], code)


def decode(code, sector, detection, held):
    """Loop and RS of one read, merged into the held slot contents when there are any.

    Returns (status fields, slot contents to hold or None). A read alone has the budget of the
    set, as the older sector of the pair.
    """
    pset = sector.pset
    if detection.kind == "missed":
        return {"code": jh_read.SC_SYNC_MISSED, "cause": 0}, held
    if detection.clean:
        return jh_read.rs_finish(detection.info, sector.lba, pset), None
    loop = jh_read.SectorLoop(detection, code, LANES)
    if held is not None:
        loop.frame_from(*jh_read.merge_frame(held, loop.own))
    result = iterate(code, sector, loop)

    # The RS result alone decides whether the slot is held
    keep = loop.frame() if result["cause"] == jh_read.CAUSE_RS else None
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
    return result


def good(sector, result):
    return result["code"] == jh_read.SC_OK and result.get("data") == sector.data


def first_read(code, sector, snr_db):
    result, held = decode(code, sector, sector.detect(code, snr_db, 0), None)
    return good(sector, result), result, held


def combine(code, sector, snr_db, result, held):
    """Retries with combine set after a failed first read; returns the reads used, or None."""
    for read in range(1, READS):
        merged = held is not None
        result, held = decode(code, sector, sector.detect(code, snr_db, read), held)
        recovered = good(sector, result)
        print(f"[recovery]   read {read + 1}: {'merged' if merged else 'alone'}, code "
              f"{result['code']} cause {result['cause']}, rs_erasures "
              f"{result.get('rs_erasures', 0)}, slot {'held' if held is not None else 'free'}",
              flush=True)
        if recovered:
            return read + 1
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--search", type=int, default=20, help="sectors of the SNR staircase")
    parser.add_argument("--failures", type=int, default=10, help="failed first reads to combine")
    parser.add_argument("--sectors", type=int, default=120, help="most sectors read at the SNR")
    parser.add_argument("--snr", type=float, default=None, help="skip the staircase")
    args = parser.parse_args()
    start = time.time()
    code = jh_ldpc_code.tables()
    pset = jh_model.tuned_pset()
    print(f"[recovery] seed {args.seed}, large build, reset parameter set with the channel's FIR "
          f"start (max_iterations {pset['max_iterations']}, rs_parity {pset['rs_parity']}, "
          f"erase_policy {pset['erase_policy']}, erase_cap {pset['erase_cap']})", flush=True)

    # Find the SNR at which one first read in ten fails
    number = 0
    snr_db = args.snr
    if snr_db is None:
        level = START_SNR
        step = STEP_FIRST
        levels = []
        for _ in range(args.search):
            sector = Sector(number, args.seed, pset)
            number += 1
            ok, result, _ = first_read(code, sector, level)
            levels.append(level)
            print(f"[recovery] staircase sector {sector.number} at {level:.2f} dB: "
                  f"{'good' if ok else 'failed'} ({time.time() - start:.0f} s)", flush=True)
            if ok:
                level -= step / 9
            else:
                level += step
                step = max(step * STEP_SHRINK, STEP_LAST)
        settled = levels[len(levels) // 2:]
        snr_db = round(float(np.mean(settled)), 2)
        print(f"[recovery] staircase settles at {snr_db:.2f} dB", flush=True)

    # Read fresh sectors at that SNR until enough first reads fail, and combine each failure
    sectors = 0
    failed = 0
    recovered = []
    freed = 0
    while failed < args.failures and sectors < args.sectors:
        sector = Sector(number, args.seed, pset)
        number += 1
        sectors += 1
        ok, result, held = first_read(code, sector, snr_db)
        print(f"[recovery] sector {sector.number}: first read {'good' if ok else 'failed'}, code "
              f"{result['code']} cause {result['cause']} ({time.time() - start:.0f} s)", flush=True)
        if ok:
            continue
        failed += 1
        if held is None:
            freed += 1
        reads = combine(code, sector, snr_db, result, held)
        recovered.append(reads)
        print(f"[recovery] sector {sector.number}: "
              + (f"recovered with {reads} reads" if reads else "not recovered"), flush=True)

    count = sum(1 for reads in recovered if reads)
    rate = count / failed if failed else 0.0
    print(f"[recovery] seed {args.seed}: at {snr_db:.2f} dB, {failed} of {sectors} first reads "
          f"failed ({failed / sectors:.1%}, target {TARGET_FAILURE:.0%})", flush=True)
    print(f"[recovery] {freed} of the failed first reads passed RS and failed the CRC, so their "
          f"slot was not held", flush=True)
    for reads in range(2, READS + 1):
        print(f"[recovery] recovered with {reads} reads: "
              f"{sum(1 for r in recovered if r == reads)}", flush=True)
    print(f"[recovery] seed {args.seed}: {count} of {failed} failed sectors recovered by "
          f"combining up to {READS} reads ({rate:.1%}, target at least {TARGET_RECOVERED:.0%}), "
          f"{time.time() - start:.0f} s", flush=True)
    return 0 if failed and rate >= TARGET_RECOVERED else 1


if __name__ == "__main__":
    sys.exit(main())
