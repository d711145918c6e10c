"""Top-level probe trace against the read model"""

from collections import defaultdict
from pathlib import Path

import numpy as np

import jh_frontend
import jh_model
import jh_read
import jh_viterbi

SYNC_ORIGIN_BITS = 16
EQ_BITS = 8
LS_BITS = 6
LD_BITS = 8
ENTRY_GROUP_BITS = 256
INFO_GROUPS = 132
ENTRY_GROUPS = 143
ROWS = {8: 256, 4: 128}


def signed_lanes(value, lanes, width):
    """Split a packed vector into signed lanes, lane 0 in the low bits."""
    out = []
    for k in range(lanes):
        v = (value >> (width * k)) & ((1 << width) - 1)
        out.append(v - (1 << width) if v >> (width - 1) else v)
    return out


def bit_lanes(value, lanes):
    return [(value >> k) & 1 for k in range(lanes)]


def parse(path):
    """Trace lines grouped by their letter, fields as integers (hex where the tb wrote hex)."""
    hex_fields = {"Q": [1], "S": [1], "E": [2], "H": [2], "V": [1], "X": [2, 3], "L": [2],
                  "N": [3], "T": [1], "M": [1], "K": [2, 3]}
    lines = defaultdict(list)
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        values = []
        for index, text in enumerate(fields[1:]):
            if "x" in text.lower() and index in hex_fields.get(kind, []):
                values.append(None)
            else:
                values.append(int(text, 16 if index in hex_fields.get(kind, []) else 10))
        lines[kind].append(values)
    return lines


def hard_by_read(trace, reads, lanes):
    """Hard pulses by the read that the testbench gave them, the one whose window they follow."""
    hard = defaultdict(list)
    for clock, read, bits in trace["H"]:
        hard[min(read, len(reads))].append((clock, bits))
    return hard


class Findings:
    """First divergence of every read, and the checks that passed."""

    def __init__(self):
        self.items = []
        self.passed = []

    def add(self, read, stage, text):
        self.items.append((read, stage, text))

    def ok(self, text):
        self.passed.append(text)

    def first_per_read(self):
        first = {}
        for read, stage, text in self.items:
            first.setdefault(read, (stage, text))
        return first

    def report(self):
        lines = [f"[trace] {text}" for text in self.passed]
        for read, (stage, text) in sorted(self.first_per_read().items(), key=lambda i: str(i[0])):
            lines.append(f"[trace] read {read}: first divergence at {stage}: {text}")
        return "\n".join(lines)


def compare(folder, case):
    """Compare the DUT trace of a run with the model results of its case."""
    folder = Path(folder)
    lanes = case["lanes"]
    findings = Findings()
    trace = parse(folder / "dut_trace.txt")
    reads = case["reads"]
    fronts = [r["result"]["sector"]["front"] for r in reads]

    # PI code every clock
    seen_codes = jh_model.logged_codes(folder)
    model_codes = case["codes"]
    count = min(len(seen_codes), len(model_codes))
    bad = [n for n in range(count) if seen_codes[n] != model_codes[n]]
    if bad:
        n = bad[0]
        owner = next((f.index for f in reversed(fronts) if f.start <= n), "before the first gate")
        findings.add(owner, "PI code", f"clock {n}: DUT {seen_codes[n]}, model {model_codes[n]} "
                     f"({len(bad)} of {count} clocks differ)")
    else:
        findings.ok(f"PI code matches the model in all {count} clocks")

    # Read starts
    starts = [v[0] for v in trace["R"]]
    for front in fronts:
        if front.start not in starts:
            near = min(starts, key=lambda s: abs(s - front.start)) if starts else None
            findings.add(front.index, "rd_start", f"model clock {front.start}, DUT {near}")

    # Equalized samples by clock
    eq_seen = {v[0]: signed_lanes(v[1], lanes, EQ_BITS) for v in trace["Q"]}
    for front in fronts:
        for block, clock in enumerate(front.eq_clocks):
            want = front.eq[block * lanes:(block + 1) * lanes]
            got = eq_seen.get(clock)
            if got != want:
                findings.add(front.index, "equalized samples",
                             f"block {block} in clock {clock}: DUT {got}, model {want}")
                break

    # Window starts, sync results
    windows = [v[0] for v in trace["W"]]
    for front in fronts:
        if front.window_clock is not None and front.window_clock not in windows:
            findings.add(front.index, "window start", f"model clock {front.window_clock}, "
                         f"DUT {[w for w in windows if abs(w - front.window_clock) < 200]}")
    syncs = {v[0]: v[1] for v in trace["S"]}
    for front in fronts:
        # A gate that falls before its window opens has no sync result in the model
        if front.sync is None:
            continue
        kind, origin = front.sync
        got = syncs.get(front.sync_clock)
        if got is None:
            near = [(c, decode_sync(v)) for c, v in syncs.items() if abs(c - front.sync_clock) < 3000]
            findings.add(front.index, "sync", f"model {kind} origin {origin} in clock "
                         f"{front.sync_clock}, DUT {near}")
        elif decode_sync(got) != (kind, origin):
            findings.add(front.index, "sync", f"clock {front.sync_clock}: DUT {decode_sync(got)}, "
                         f"model {(kind, origin)}")

    # Rise of the lock flag, where the model flags a read
    rises = [v[0] for v in trace["J"]]
    flagged = [front for front in fronts if front.lost_clock is not None]
    for front in flagged:
        if front.lost_clock not in rises:
            near = [r for r in rises if abs(r - front.lost_clock) < 5000]
            findings.add(front.index, "lock flag", f"model rise in clock {front.lost_clock}, "
                         f"DUT {near}")
    expected = {front.lost_clock for front in flagged}
    stray = [rise for rise in rises if rise not in expected]
    for rise in stray:
        owner = next((f.index for f in reversed(fronts) if f.start <= rise), "before the first gate")
        findings.add(owner, "lock flag", f"DUT rise in clock {rise}, the model flags no read here")
    if not stray and expected <= set(rises):
        findings.ok(f"lock flag rises in {len(rises)} clocks as the model's")

    # Early and final decisions of each window
    early = defaultdict(list)
    for clock, window, bits in trace["E"]:
        early[window].append((clock, bits))
    hard = hard_by_read(trace, reads, lanes)
    if hard.get(len(reads)):
        findings.add("after the last read", "Viterbi decisions",
                     f"{len(hard[len(reads)])} pulses beyond the model's windows")
    for index, read in enumerate(reads):
        front = fronts[index]
        detection = read["result"]["sector"]["detection"]
        for pulse, (clock, bits) in enumerate(early[index]):
            want = front.early[pulse * lanes:(pulse + 1) * lanes]
            if pulse >= len(front.early_clocks) or bits is None or bit_lanes(bits, lanes) != want \
                    or clock != front.early_clocks[pulse]:
                model_clock = front.early_clocks[pulse] if pulse < len(front.early_clocks) else None
                findings.add(index, "early decisions", f"pulse {pulse}: DUT {bits} in clock {clock}, "
                             f"model {want} in clock {model_clock}")
                break
        pulses = hard[index]
        final = detection.final.reshape(-1, lanes)
        for pulse, (clock, bits) in enumerate(pulses):
            if pulse >= final.shape[0] or bits is None or bit_lanes(bits, lanes) != final[pulse].tolist():
                want = final[pulse].tolist() if pulse < final.shape[0] else None
                findings.add(index, "Viterbi decisions", f"pulse {pulse} (stream positions "
                             f"{pulse * lanes}..) in clock {clock}: DUT {bits}, model {want}")
                break
            bound = front.block_clocks[pulse] + jh_read.FINAL_LATENCY[lanes]
            if clock > bound:
                findings.add(index, "Viterbi decision time", f"pulse {pulse} in clock {clock}, "
                             f"after the bound {bound}")
                break
        if len(pulses) != final.shape[0]:
            findings.add(index, "Viterbi decisions", f"{len(pulses)} pulses, model {final.shape[0]}")

    # Syndrome pulse and arrival
    syndromes = trace["Y"]
    for index, read in enumerate(reads):
        detection = read["result"]["sector"]["detection"]
        if not detection.final.size:
            continue

        # Take only pulses after the read's own window start, because the previous read's pulse
        # can fall inside the margin
        opened = fronts[index].window_clock
        match = [v for v in syndromes
                 if abs(v[0] - detection.arrival_clock) < 200 and v[0] >= opened]
        if not match:
            findings.add(index, "syndrome", f"no pulse near clock {detection.arrival_clock}")
        elif bool(match[0][1]) != detection.clean:
            findings.add(index, "syndrome", f"zero {match[0][1]} in clock {match[0][0]}, model clean "
                         f"{detection.clean} ({detection.unsatisfied} unsatisfied)")
        elif match[0][0] > detection.arrival_clock:
            findings.add(index, "syndrome time", f"pulse in clock {match[0][0]}, bound "
                         f"{detection.arrival_clock}")

    compare_passes(trace, case, findings)
    compare_release(trace, case, findings)
    return findings


def decode_sync(value):
    origin = value & ((1 << SYNC_ORIGIN_BITS) - 1)
    missed = (value >> SYNC_ORIGIN_BITS) & 1
    secondary = (value >> (SYNC_ORIGIN_BITS + 1)) & 1
    primary = (value >> (SYNC_ORIGIN_BITS + 2)) & 1
    if primary:
        return ("primary", origin)
    if secondary:
        return ("secondary", origin)
    return ("missed", origin) if missed else ("none", origin)


def retimed(case, arrivals):
    """The model's scheduler run again with the arrival clocks the DUT showed."""
    sectors = []
    for read, arrival in zip(case["reads"], arrivals):
        sector = read["result"]["sector"]
        copy = {key: sector[key] for key in ("tag", "start", "pset", "extended", "sync_missed",
                                              "clean", "loop", "secondary", "lba", "pset_id",
                                              "aborted", "combine", "detection", "timing_lost",
                                              "lost_clock", "unmarked_fragment")}
        copy["arrival"] = arrival
        copy["roots"] = sector.get("finish", {}).get("roots", 0)
        copy["cause"] = sector.get("finish", {}).get("cause", 0)
        sectors.append(copy)
    holds = [tuple(read["read_hold"]) for read in case["reads"] if read.get("read_hold")]
    scheduler = jh_read.Scheduler(sectors, case["lanes"], holds)
    scheduler.run(lambda s: {"roots": s["roots"], "cause": s["cause"]})
    return sorted(sectors, key=lambda s: s["tag"])


def model_passes(case, sectors=None):
    """Every pass of the model timeline: (start clock, kind, read index, iteration)."""
    passes = []
    if sectors is None:
        sectors = [read["result"]["sector"] for read in case["reads"]]
    for index, sector in enumerate(sectors):
        siso = dec = 0
        for kind, start, _ in sector.get("phases", []):
            if kind == "siso":
                passes.append((start, kind, index, siso))
                siso += 1
            else:
                passes.append((start, kind, index, dec))
                dec += 1
    return sorted(passes)


def siso_frame(pset):
    """F, the frame positions of a SISO pass."""
    return 2 * int(pset["mark_len"]) + jh_read.jh_write.CW_BITS + jh_read.TAIL_BITS


def compare_passes(trace, case, findings):
    """SISO and decoder passes: start clocks, written soft values and results."""
    lanes = case["lanes"]
    rows = ROWS[lanes]
    siso_lanes = jh_read.SISO_LANES[lanes]
    # Pass clocks follow from the arrival clocks, which the specification only bounds
    arrivals = [v[0] for v in trace["A"]]
    sectors = None
    if len(arrivals) == len(case["reads"]):
        sectors = retimed(case, arrivals)
        for index, sector in enumerate(sectors):
            original = case["reads"][index]["result"]["sector"]
            if sector["iterations"] != original["iterations"]:
                findings.add(index, "timeline", f"the DUT's arrival clocks give {sector['iterations']} "
                             f"iterations in the model, not {original['iterations']}")
    passes = model_passes(case, sectors)
    siso_model = [p for p in passes if p[1] == "siso"]
    dec_model = [p for p in passes if p[1] == "dec"]
    siso_seen = [v[0] for v in trace["C"]]
    dec_seen = [v[0] for v in trace["D"]]
    writes_siso = trace["X"]
    writes_ld = trace["L"]
    entry_writes = trace["N"]
    results = trace["F"]

    for number, (start, _, index, iteration) in enumerate(siso_model):
        loop = case["reads"][index]["result"]["sector"]["loop"]
        checkpoint = loop.checkpoints[iteration]
        if number >= len(siso_seen):
            findings.add(index, "SISO pass", f"iteration {iteration} starts in clock {start} in the "
                         f"model, the DUT ran only {len(siso_seen)} SISO passes")
            return
        if siso_seen[number] != start:
            findings.add(index, "SISO pass start", f"iteration {iteration}: DUT clock "
                         f"{siso_seen[number]}, model {start}")
        stop = siso_seen[number + 1] if number + 1 < len(siso_seen) else None
        own = [w for w in writes_siso if w[0] > siso_seen[number] and (stop is None or w[0] < stop)]

        # Past the frame the slot holds what the front end stored before the arrival, which no
        # document fixes, and those bits never reach an LLR, so they are not compared
        frame_size = siso_frame(case["reads"][index]["pset"])
        for clock, position, hard_bits, extrinsic in own:
            frame = slice(position, position + siso_lanes)
            want_hard = checkpoint["siso_hard"][frame].tolist()
            want_ls = checkpoint["siso_extrinsic"][frame].tolist()
            got_hard = bit_lanes(hard_bits, siso_lanes) if hard_bits is not None else [None] * siso_lanes
            got_ls = (signed_lanes(extrinsic, siso_lanes, LS_BITS) if extrinsic is not None
                      else [None] * siso_lanes)
            bad = [lane for lane in range(siso_lanes) if got_ls[lane] != want_ls[lane] or
                   (got_hard[lane] != want_hard[lane] and position + lane < frame_size)]
            if bad:
                lane = bad[0]
                findings.add(index, "SISO output", f"iteration {iteration}, frame position "
                             f"{position + lane}: hard DUT {got_hard[lane]} model {want_hard[lane]}, "
                             f"L_s DUT {got_ls[lane]} model {want_ls[lane]}")
                break

    for number, (start, _, index, iteration) in enumerate(dec_model):
        loop = case["reads"][index]["result"]["sector"]["loop"]
        checkpoint = loop.checkpoints[iteration]
        if number >= len(dec_seen):
            findings.add(index, "decoder pass", f"pass {iteration + 1} starts in clock {start} in the "
                         f"model, the DUT ran only {len(dec_seen)} decoder passes")
            return
        if dec_seen[number] != start:
            findings.add(index, "decoder pass start", f"pass {iteration + 1}: DUT clock "
                         f"{dec_seen[number]}, model {start}")
        stop = dec_seen[number + 1] if number + 1 < len(dec_seen) else None

        def window(items):
            return [w for w in items if w[0] > dec_seen[number] and (stop is None or w[0] < stop)]

        ld = checkpoint["ld"]
        for clock, column, value in window(writes_ld):
            block, half = (column, 0) if lanes == 8 else divmod(column, 2)
            first = block * 256 + half * rows
            want = ld[first:first + rows].tolist()
            got = signed_lanes(value, rows, LD_BITS) if value is not None else None
            if got != want:
                diff = [z for z in range(rows) if got is None or got[z] != want[z]]
                findings.add(index, "decoder L_d", f"pass {iteration + 1}, column {column}: "
                             f"{len(diff)} rows differ, first row {diff[0]} DUT "
                             f"{None if got is None else got[diff[0]]} model {want[diff[0]]}")
                break
        info = checkpoint["hard"]
        flags = np.zeros(ENTRY_GROUP_BITS * (ENTRY_GROUPS - INFO_GROUPS), dtype=np.int64)
        flags[:checkpoint["erasures"].size] = checkpoint["erasures"]
        for clock, entry, group, word in window(entry_writes):
            if group < INFO_GROUPS:
                want = info[group * ENTRY_GROUP_BITS:(group + 1) * ENTRY_GROUP_BITS].tolist()
                what = "info bits"
            else:
                first = (group - INFO_GROUPS) * ENTRY_GROUP_BITS
                want = flags[first:first + ENTRY_GROUP_BITS].tolist()
                what = "erasure flags"
            got = bit_lanes(word, ENTRY_GROUP_BITS) if word is not None else None
            if got != want:
                differ = [k for k in range(ENTRY_GROUP_BITS) if got is None or got[k] != want[k]]
                findings.add(index, "decision entry", f"pass {iteration + 1}, group {group} "
                             f"({what}): {len(differ)} bits differ, first bit {differ[0]}")
                break
        done = window(results)
        if done:
            _, converged, stalled, unsatisfied = done[0]
            sector = case["reads"][index]["result"]["sector"]
            want_stalled = jh_read.stalled(loop.checkpoints, iteration + 1,
                                           int(sector["pset"]["stall_iterations"]))
            want = (int(checkpoint["converged"]), int(want_stalled),
                    min(checkpoint["unsatisfied"], jh_read.UNSATISFIED_MAX))
            if (converged, stalled, unsatisfied) != want:
                findings.add(index, "decoder result", f"pass {iteration + 1}: DUT converged "
                             f"{converged} stalled {stalled} unsatisfied {unsatisfied}, model {want}")
    if len(siso_seen) > len(siso_model) or len(dec_seen) > len(dec_model):
        findings.add("all", "passes", f"DUT ran {len(siso_seen)} SISO and {len(dec_seen)} decoder "
                     f"passes, model {len(siso_model)} and {len(dec_model)}")
    elif siso_model or dec_model:
        findings.ok(f"{len(siso_seen)} SISO and {len(dec_seen)} decoder passes compared")


RELEASE_FIELDS = [
    ("tag", 8), ("lba", 48), ("pset", 2), ("entry", 3), ("stored", 1), ("code", 4),
    ("exit_reason", 2), ("budget_hit", 1), ("iterations", 4), ("unsatisfied", 11),
    ("secondary_sync", 1), ("asperity", 1), ("reads", 2),
]


def compare_release(trace, case, findings):
    """Scheduler releases against the model's exit fields."""
    releases = []
    for clock, value in trace["V"]:
        fields = {}
        for name, width in reversed(RELEASE_FIELDS):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        releases.append((clock, fields))
    for index, read in enumerate(case["reads"]):
        sector = read["result"]["sector"]
        if index >= len(releases):
            findings.add(index, "release", "never released")
            continue
        _, got = releases[index]
        want = {"tag": sector["tag"], "stored": int(sector["stored"]),
                "exit_reason": sector["exit_reason"], "budget_hit": sector["budget_hit"],
                "iterations": sector["iterations"],
                "unsatisfied": min(sector["unsatisfied"], jh_read.UNSATISFIED_MAX),
                "secondary_sync": int(sector["secondary"] and sector["stored"])}
        differ = {k: (got[k], v) for k, v in want.items() if got[k] != v}
        if differ:
            findings.add(index, "release", ", ".join(f"{k} DUT {a} model {b}"
                                                     for k, (a, b) in differ.items()))


def adc_samples(folder, lanes):
    """ADC samples per clock from the testbench log, counted from the waveform base.

    A log line holds the clock, the PI code, the phase restart flag and the samples.
    """
    base = int((Path(folder) / "adc_base.txt").read_text().split()[0])
    samples = {}
    for line in (Path(folder) / "adc.log").read_text().splitlines():
        fields = line.split()
        if fields:
            samples[int(fields[0]) - base] = [int(v) for v in fields[3:3 + lanes]]
    return samples


def replay(folder, case):
    """Each read-path unit's model fed with the DUT's own inputs at its ports."""
    folder = Path(folder)
    lanes = case["lanes"]
    findings = Findings()
    trace = parse(folder / "dut_trace.txt")
    reads = case["reads"]
    samples = adc_samples(folder, lanes)
    codes = jh_model.logged_codes(folder)
    eq_seen = {v[0]: signed_lanes(v[1], lanes, EQ_BITS) for v in trace["Q"]}
    early_seen = {v[0]: bit_lanes(v[2], lanes) for v in trace["E"] if v[2] is not None}
    windows = [v[0] for v in trace["W"]]
    hard = {read: [bits for _, bits in pulses]
            for read, pulses in hard_by_read(trace, reads, lanes).items()}
    early_by_window = defaultdict(list)
    for clock, window, bits in trace["E"]:
        early_by_window[window].append(bits)
    starts = {read["rise"] + jh_read.GATE_DELAY: read for read in reads}
    last = max(read["rise"] + read["gate"] for read in reads) + 200
    fe = jh_frontend.FrontEnd(reads[0]["pset"], lanes)
    tr = jh_frontend.TimingRecovery(reads[0]["pset"], lanes)
    current = None
    fe_bad = {}
    tr_bad = {}
    for n in range(last):
        start = n in starts
        if start:
            current = starts[n]
            for unit in (fe, tr):
                unit.pset = current["pset"]
                unit.target = jh_read.target_of(current["pset"])
        gate = current is not None and current["rise"] <= n < current["rise"] + current["gate"]
        early = early_seen.get(n)
        y = fe.clock(rd_start=start, gate=gate, adc=samples.get(n, [0] * lanes),
                     early_valid=early is not None, early_bits=early)
        index = reads.index(current) if current is not None else None
        if y != eq_seen.get(n) and index not in fe_bad:
            fe_bad[index] = f"clock {n}: model {y}, DUT {eq_seen.get(n)}"
        eq = eq_seen.get(n)
        code, _, _, _ = tr.clock(rd_start=start, eq_valid=eq is not None, eq=eq,
                                 early_valid=early is not None, early_bits=early)
        if n < len(codes) and code != codes[n] and index not in tr_bad:
            tr_bad[index] = f"clock {n}: model {code}, DUT {codes[n]}"
    for index, text in fe_bad.items():
        findings.add(index, "front end on the DUT's ADC samples and early decisions", text)
    for index, text in tr_bad.items():
        findings.add(index, "timing loop on the DUT's samples and early decisions", text)

    # Viterbi on the DUT's own window stream
    for index, read in enumerate(reads):
        if index >= len(windows):
            break
        stream_clocks = sorted(c for c in eq_seen if c >= windows[index])
        stream = []
        for clock in stream_clocks:
            if stream and clock != previous + 1:
                break
            stream.extend(eq_seen[clock])
            previous = clock
        pulses = len(hard.get(index, []))
        stream = stream[:pulses * lanes]
        target = jh_read.target_of(read["pset"])
        a, b = jh_read.whitening_of(read["pset"])
        final = jh_viterbi.final_decisions(np.array(stream, dtype=np.int64), target, a, b)
        got = [bit for bits in hard.get(index, [])
               for bit in (bit_lanes(bits, lanes) if bits is not None else [None] * lanes)]
        differ = [k for k in range(min(len(got), final.size)) if got[k] != final[k]]
        if differ:
            findings.add(index, "Viterbi on the DUT's window stream",
                         f"{len(differ)} of {final.size} decisions differ, first at stream position "
                         f"{differ[0]}")
        else:
            findings.ok(f"read {index}: Viterbi final decisions match on the DUT's own stream")
        detector = jh_read.EarlyDetector(read["pset"], lanes)
        detector.push(stream)
        detector.end()
        early = [bit for w in range(len(stream) // lanes) for bit in detector.bits(w)]
        seen = [bit for bits in early_by_window[index]
                for bit in (bit_lanes(bits, lanes) if bits is not None else [None] * lanes)]
        differ = [k for k in range(min(len(seen), len(early))) if seen[k] != early[k]]
        if differ:
            findings.add(index, "early detector on the DUT's window stream",
                         f"{len(differ)} of {len(seen)} decisions differ, first at stream position "
                         f"{differ[0]}")
    return findings
