#!/usr/bin/env python3
"""Loss of timing lock and its judgement at two sets of tracking gains"""

import argparse
import json
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

import recovery_rate

sys.path.insert(0, str(recovery_rate.ROOT / "dv" / "model"))

import jh_adc  # noqa: E402
import jh_channel  # noqa: E402
import jh_frontend  # noqa: E402
import jh_model  # noqa: E402
import jh_read  # noqa: E402
import jh_write  # noqa: E402

# Locked reads end with at most 800 written bits wrong and the frequency register near 200 at
# most, reads that lost lock with over 16,000 wrong and the register at its limit
WRONG_LIMIT = 4000
LOCK_LIMIT = 400


class WatchedRecovery(jh_frontend.TimingRecovery):
    """The timing loop model, keeping its last instance and the largest F and lock mean."""

    last = None

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.peak = 0
        self.mean_peak = 0
        WatchedRecovery.last = self

    def clock(self, *args, **kwargs):
        result = super().clock(*args, **kwargs)
        self.peak = max(self.peak, abs(self.freq))
        shift = self.pset["timing_lock_window"] + jh_frontend.LOCK_UNIT_SHIFT
        self.mean_peak = max(self.mean_peak, self.lock_sum >> shift)
        return result


# run_front builds its own loop model, so the judgement is read from the instance it built
jh_frontend.TimingRecovery = WatchedRecovery

def gains_pset(kp, ki):
    pset = dict(recovery_rate.pset)
    pset["timing_kp_track"] = kp
    pset["timing_ki_track"] = ki
    return pset


def detect_offset(sector, snr_db, ppm, read):
    """One read of the sector through a channel whose bit rate is off by ppm."""
    lanes = sector.lanes
    rise = jh_model.READ_FIRST_GATE
    gate = -(-sector.nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS
    entry = {"tag": 0, "lba": sector.lba, "pset": sector.pset, "pset_id": 2, "rise": rise,
             "gate": gate, "written": sector.data, "snr_db": snr_db}
    total = (rise + gate + 300) * lanes
    first = max(rise * lanes - jh_model.SPAN_LEAD_BITS, 0)
    seed = sector.seed * 1000003 + sector.number * 8 + read
    wave = np.zeros(total * jh_adc.OS, dtype=np.int16)
    wave[first * jh_adc.OS:] = jh_channel.waveform([(rise * lanes - first, sector.nrz)],
                                                   total - first, snr_db=snr_db, ppm=ppm,
                                                   phase=0.5, seed=seed * 1000)
    _, fronts = jh_read.run_front(wave, [entry], lanes)
    return jh_read.Detection(fronts[0], recovery_rate.code)


def read_chunk(job):
    """First reads of sectors 0 to count-1 of one seed; returns one row a read."""
    kp, ki, seed, snr_db, ppm, count = job
    pset = gains_pset(kp, ki)
    rows = []
    for number in range(count):
        sector = recovery_rate.Sector(number, seed, pset, recovery_rate.lanes)
        if ppm:
            detection = detect_offset(sector, snr_db, ppm, 0)
        else:
            detection = sector.detect(recovery_rate.code, snr_db, 0)
        loop = WatchedRecovery.last
        result, _ = recovery_rate.decode(recovery_rate.code, sector, detection, None)
        ends = detection.front.loops_end or {}
        freq = int(ends.get("freq", 0))

        # Lost lock by the written bits, or by F where the mark was missed
        wrong = None
        if detection.kind != "missed" and detection.complete:
            written = jh_write.encode_sector(sector.data, sector.lba, pset)["written"]
            wrong = int((detection.final[detection.positions] != written).sum())
        lost = (wrong is not None and wrong > WRONG_LIMIT) or abs(freq) > LOCK_LIMIT
        row = {"kp": kp, "ki": ki, "seed": seed, "number": number, "ppm": ppm,
               "snr_db": snr_db, "kind": detection.kind, "freq": freq, "peak": loop.peak,
               "mean_peak": loop.mean_peak,
               "wrong": wrong, "lost": lost, "flagged": bool(loop.timing_lost),
               "good": recovery_rate.good(sector, result),
               "unsatisfied": result.get("unsatisfied", 0)}
        print(f"[lock] kp {kp} ki {ki} {ppm:+.0f} ppm seed {seed} sector {number}: "
              f"{detection.kind}, {wrong} bits wrong, freq {freq} (peak {loop.peak}), "
              f"lock mean up to {loop.mean_peak}"
              f"{' (lost lock)' if lost else ''}{' (flagged)' if row['flagged'] else ''}, "
              f"{'good' if row['good'] else 'failed'}, unsatisfied {row['unsatisfied']}",
              flush=True)
        rows.append(row)
    return rows


def summarize(rows):
    """Print one line a group; returns the reads whose judgement disagrees with the bits."""
    groups = sorted({(r["kp"], r["ki"], r["ppm"], r["snr_db"]) for r in rows})
    for key in groups:
        kp, ki, ppm, snr_db = key
        group = [r for r in rows if (r["kp"], r["ki"], r["ppm"], r["snr_db"]) == key]
        freqs = [r["freq"] for r in group]
        locked = [r for r in group if not r["lost"]]
        seeds = recovery_rate.seed_ranges({r["seed"] for r in group})
        print(f"[lock] kp {kp} ki {ki} at {snr_db:.2f} dB {ppm:+.0f} ppm, seeds {seeds}: "
              f"{sum(r['lost'] for r in group)} of {len(group)} reads lost lock, "
              f"{sum(r['flagged'] for r in group)} flagged, "
              f"{sum(r['lost'] and not r['flagged'] for r in group)} lost and not flagged, "
              f"{sum(r['flagged'] and not r['lost'] for r in group)} locked and flagged, "
              f"{sum(not r['good'] for r in group)} failed, freq {min(freqs)} to {max(freqs)} "
              f"(mean {np.mean(freqs):.0f}), largest F of a locked read "
              f"{max((r['peak'] for r in locked), default=0)} and largest lock mean "
              f"{max((r['mean_peak'] for r in locked), default=0)} (threshold "
              f"{recovery_rate.pset['timing_lock_threshold']})", flush=True)
    return [r for r in rows if r["lost"] != r["flagged"]]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, choices=(8, 4), default=4)
    parser.add_argument("--snr", type=float, default=17.6)
    parser.add_argument("--gains", nargs="+", default=["4,9", "5,11"],
                        help="timing_kp_track,timing_ki_track pairs")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--chunks", type=int, default=20, help="seeds at each pair of gains")
    parser.add_argument("--chunk-sectors", type=int, default=10)
    parser.add_argument("--ppm", type=float, nargs="*", default=[],
                        help="bit-rate offsets read after the chunks without one")
    parser.add_argument("--ppm-snr", type=float, default=22.0)
    parser.add_argument("--ppm-sectors", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--record", type=Path, default=None)
    args = parser.parse_args()
    start = time.time()
    run_head = recovery_rate.head()
    recovery_rate.setup(args.lanes)
    gains = [tuple(int(v) for v in pair.split(",")) for pair in args.gains]
    print(f"[lock] head {run_head}, lanes {args.lanes}, gains {gains}, {args.snr:.2f} dB, "
          f"seeds {args.seed} to {args.seed + args.chunks - 1}, offsets {args.ppm} ppm at "
          f"{args.ppm_snr:.2f} dB", flush=True)

    # Interleave the gains, so that a stopped run still compares them on the same seeds
    jobs = [(kp, ki, seed, args.snr, 0.0, args.chunk_sectors)
            for seed in range(args.seed, args.seed + args.chunks) for kp, ki in gains]
    jobs = [(kp, ki, args.seed, args.ppm_snr, ppm, args.ppm_sectors)
            for ppm in args.ppm for kp, ki in gains] + jobs
    rows = []
    with multiprocessing.Pool(args.jobs, initializer=recovery_rate.setup,
                              initargs=(args.lanes,)) as pool:
        for chunk in pool.imap(read_chunk, jobs):
            rows += chunk
            if args.record is not None:
                with args.record.open("a") as out:
                    out.write(json.dumps({"head": run_head, "lanes": args.lanes,
                                          "rows": chunk}) + "\n")
            print(f"[lock] {len(rows)} reads done ({time.time() - start:.0f} s)", flush=True)
            summarize(rows)
    wrong = summarize(rows)
    for row in wrong:
        print(f"[lock] judgement differs: kp {row['kp']} ki {row['ki']} {row['ppm']:+.0f} ppm "
              f"seed {row['seed']} sector {row['number']}, lost {row['lost']}, "
              f"flagged {row['flagged']}", flush=True)
    if not rows:
        print("[lock] no read was made", flush=True)
        return 1
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
