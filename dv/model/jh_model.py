"""Top-level scenarios: sectors, expected NRZ, read waveform and expected read results"""

from pathlib import Path

import numpy as np

import jh_adc
import jh_channel
import jh_pset
import jh_read
import jh_scenarios
import jh_write

READ_FIRST_GATE = 100
# Written transitions lie this many bit periods after a sample of PI code 0, so a code of
# 128 (CHANNEL_PHASE + 0.5) samples the middle of every bit cell
CHANNEL_PHASE = 0.5
WRITE_EXTRA_CLOCKS = 3
SHORT_GATE_CLOCKS = 100
GATE_EXTRA_CLOCKS = 16
SPAN_LEAD_BITS = 64
# The gate falls this early so that a stream ends before the next rd_start
GATE_GAP_CLOCKS = 12
WRITE_TAGS = 5

# Write modes understood by the testbench
MODE_NORMAL = 0
MODE_UNDERRUN = 1
MODE_BAD_TAG = 2

SC_OK = 0
SC_SYNC_MISSED = 3
SC_WRITTEN = 8
SC_UNDERRUN = 9
SC_WRITE_ERROR = 10

# FIR start that suits the testbench channel at the default ADC scaling
CHANNEL_FIR = [0, 1, -6, 1, 15, -27, -47, 198, 15, -26, -4, 8, -3, -1, 1, 0]

# A read that names this LBA difference from the written one fails its CRC check
WRONG_LBA_BITS = 0x0005

# LBA of the base scenario's read that iterates
BASE_LOOP_LBA = 0x0000_0000_0280

LBAS = [0x0000_1234_5678, 0x0ABC_0000_0042, 0x7FFF_FFFF_0001, 0x0000_0000_0100,
        0x0000_0000_0200]


def tuned_pset():
    """Reset values with an FIR start fitted to the channel."""
    pset = jh_pset.defaults()
    pset["fir_init"] = list(CHANNEL_FIR)
    return pset


def scenario_psets():
    """Set 0 keeps its reset values, because a write descriptor holds it from the first cycle."""
    return {0: jh_pset.defaults(), 1: second_pset(), 2: tuned_pset()}


# Set of the scenarios' reads with the reset framing
READ_SET = 2


def second_pset():
    """A parameter set that differs from the reset values in its framing and RS parity."""
    pset = tuned_pset()
    pset.update(preamble_bits=160, postamble_bits=40, mark_len=20, mark_primary=0x0F0F3,
                mark_secondary=0x0E8B5, secondary_offset=20000, rs_parity=16)
    return pset


def gate_period(lanes):
    """Relaxed read gate spacing, above the shortest allowed gate-to-gate time."""
    return 4600 if lanes == 8 else 9200


def continue_pattern(bits, total, phase):
    """Pad a fragment with the 2T pattern in phase up to total bits."""
    extra = total - bits.size
    return np.concatenate([bits, jh_write.two_t_pattern(extra, phase)]).astype(np.uint8)


def beats(data):
    """512 little-endian 64-bit beats."""
    return np.frombuffer(bytes(data), dtype="<u8")


def write_beats(path, data):
    path.write_text("".join(f"{int(b):016x}\n" for b in beats(data)))


def write_bits(path, bits):
    path.write_text("".join("1\n" if b else "0\n" for b in bits))


def write_blocks(path, bits, lanes):
    """One hex word of L bits per line, bit k of a word is lane k."""
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, lanes)
    words = (bits << np.arange(lanes)).sum(axis=1)
    width = (lanes + 3) // 4
    path.write_text("".join(f"{int(w):0{width}x}\n" for w in words))


def write_scenario(lanes, rng, psets):
    """The write sectors of the base scenario: normal, second set, split, underrun, bad tag."""
    writes = []
    for lba, pset_id, split, mode in [
            (LBAS[0], 0, 0, MODE_NORMAL),
            (LBAS[1], 1, 0, MODE_NORMAL),
            (LBAS[2], 0, 10000, MODE_NORMAL),
            (LBAS[3], 0, 0, MODE_UNDERRUN),
            (LBAS[4], 0, 0, MODE_BAD_TAG)]:
        data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
        pset = psets[pset_id]
        encoded = jh_write.encode_sector(data, lba, pset)
        if mode != MODE_NORMAL:
            gates = [SHORT_GATE_CLOCKS]
            frags = [jh_write.two_t_pattern(SHORT_GATE_CLOCKS * lanes)]
            code = SC_UNDERRUN if mode == MODE_UNDERRUN else SC_WRITE_ERROR
        elif split:
            first, second = jh_write.frame_split(encoded["written"], pset, split)
            assert first.size % lanes == 0 and second.size % lanes == 0
            gates = [first.size // lanes, second.size // lanes]
            frags = [first, second]
            code = SC_WRITTEN
        else:
            nrz = encoded["nrz"]
            gates = [-(-nrz.size // lanes) + WRITE_EXTRA_CLOCKS]
            frags = [continue_pattern(nrz, gates[0] * lanes, int(pset["postamble_bits"]))]
            code = SC_WRITTEN
        writes.append({"lba": lba, "pset": pset_id, "split": split, "mode": mode, "gates": gates,
                       "code": code, "data": data, "encoded": encoded, "frags": frags})
    return writes


def scenario(name, lanes):
    """Settings of a named scenario.

    Each read is (source, pset id, rise, lba, snr_db) and optionally a dict of
    options (see jh_scenarios): source "write k" reads back a write sector,
    "random" reads a fresh sector, None an empty gate. snr_db None gives a
    noise-free sector.
    """
    period = gate_period(lanes)
    full = jh_read.GATE_CLOCKS[lanes]
    first = READ_FIRST_GATE
    if name in jh_scenarios.NAMES:
        return jh_scenarios.scenario(name, lanes, period, first, READ_SET)
    if name == "base":
        reads = [("write 0", READ_SET, first, None, None),
                 ("write 1", 1, first + period, None, None)]

        # The small build reads both written sectors clean, so a sector with flipped written
        # bits gives its SECDED runs a read that iterates
        if lanes in jh_scenarios.BASE_LOOP_LANES:
            reads.append(("random", READ_SET, first + len(reads) * period, BASE_LOOP_LBA, None,
                          jh_scenarios.flips(jh_scenarios.BASE_LOOP_FLIPS)))
        reads.append((None, READ_SET, first + len(reads) * period, 0x0000_0000_0300, None))
        return {"writes": True, "soft_reset_read": True, "ready": (70, 70), "reads": reads}
    if name == "noisy":
        snrs = [24.0, 20.0, None, 18.0, 24.0, 22.0]
        return {"writes": False, "soft_reset_read": False, "ready": (70, 70),
                "reads": [("random", READ_SET, first + k * period, 0x100 + k, snr)
                          for k, snr in enumerate(snrs)]}
    if name == "fullrate":
        snrs = [None, 22.0, 24.0, 20.0, None, 18.0, 24.0, None]
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", READ_SET, first + k * full, 0x200 + k, snr)
                          for k, snr in enumerate(snrs)]}
    if name == "backpressure":
        snrs = [24.0, 20.0, None, 22.0, 24.0, None]
        return {"writes": False, "soft_reset_read": False, "ready": (25, 40),
                "reads": [("random", READ_SET, first + k * period, 0x300 + k, snr)
                          for k, snr in enumerate(snrs)]}
    if name == "recovery":
        # Set 1's long pad stalls, low SNR runs to the budget, and one read names the wrong LBA
        return {"writes": False, "soft_reset_read": False, "ready": (70, 70),
                "reads": [("random", 1, first, 0x500, 22.0),
                          ("random", READ_SET, first + period, 0x501, 16.0),
                          ("wrong lba", READ_SET, first + 2 * period, 0x502, None),
                          ("random", READ_SET, first + 3 * period, 0x503, 15.0)]}
    if name == "overload":
        # Sectors that never converge fill the slots, so the older sector is stopped early
        flips = [900, 900, 20, 900, 900, 900, 0, 900, 60, 900]
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [(f"corrupt {count}", READ_SET, first + k * period, 0x600 + k, None)
                          for k, count in enumerate(flips)]}
    if name == "latency":
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", READ_SET, first + k * period, 0x400 + k, None)
                          for k in range(3)]}
    raise ValueError(f"unknown scenario {name}")


def read_waveform(reads, segments, total_bits, lanes, seed):
    """Each read's span rendered at its own SNR, the spans pasted into one waveform."""
    wave = np.zeros(total_bits * jh_adc.OS, dtype=np.int16)
    starts = [max(read["rise"] * lanes - SPAN_LEAD_BITS, 0) for read in reads] + [total_bits]
    for index, read in enumerate(reads):
        first, stop = starts[index], starts[index + 1]
        own = [(start - first, bits) for start, bits in segments if first <= start < stop]
        # Asperity starts count bits from the read's gate rise
        asperities = [(read["rise"] * lanes + start - first, length, amplitude)
                      for start, length, amplitude in read.get("asperities", ())]
        part = jh_channel.waveform(own, stop - first, snr_db=read["snr_db"],
                                   phase=CHANNEL_PHASE, ppm=read.get("ppm", 0.0),
                                   asperities=asperities, seed=seed * 1000 + index)
        wave[first * jh_adc.OS:stop * jh_adc.OS] = part
    return wave


def build_case(folder, lanes, name="base", seed=1):
    """Write every file the top-level testbench reads; returns a summary dict."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    settings = scenario(name, lanes)
    rng = np.random.default_rng(seed)
    psets = scenario_psets()
    psets.update(settings.get("psets", {}))
    writes = write_scenario(lanes, rng, psets) if settings["writes"] else []

    # A scenario with a data seed of its own draws its read data apart from the case seed
    data_rng = np.random.default_rng(settings["data_seed"]) if "data_seed" in settings else rng
    jh_scenarios.shape_writes(settings, writes, lanes)
    for index, w in enumerate(writes):
        write_beats(folder / f"w{index}_beats.hex", w["data"])
        for number, bits in enumerate(w["frags"]):
            write_bits(folder / f"w{index}_f{number}.bin", bits)

    # Read sectors and the waveform under them
    first_tag = WRITE_TAGS if settings["writes"] else 0
    reads = []
    segments = []
    for index, entry in enumerate(settings["reads"]):
        source, pset_id, rise, lba, snr_db = entry[:5]
        options = entry[5] if len(entry) > 5 else {}
        pset = options["pset"] if "pset" in options else psets[pset_id]
        if source is None:
            data = None
            length = jh_write.CW_BITS + 192
        else:
            if source.startswith("write"):
                write = writes[int(source.split()[1])]
                lba, data, nrz = write["lba"], write["data"], write["encoded"]["nrz"]
            else:
                # A read with a data seed of its own draws its data apart from the others, as
                # the draw of that number from the seed
                own = options.get("data_seed")
                source_rng = data_rng if own is None else np.random.default_rng(own)
                for _ in range(options.get("data_draw", 0) + 1):
                    data = source_rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8)
                data = data.tobytes()
                written_lba = lba ^ WRONG_LBA_BITS if source == "wrong lba" else lba
                encoded = jh_write.encode_sector(data, written_lba, pset)
                nrz = encoded["nrz"]

                # Flip written codeword bits, so the sector is hard to decode on a clean channel
                if source.startswith("corrupt"):
                    written = encoded["written"].copy()
                    flips = rng.choice(jh_write.CW_BITS, int(source.split()[1]), replace=False)
                    written[flips] ^= 1
                    nrz = jh_write.frame(written, pset)
                nrz = jh_scenarios.shape_nrz(options, encoded, nrz, pset, seed)
            segments.append((rise * lanes, nrz))
            length = nrz.size
        gate = -(-length // lanes) + GATE_EXTRA_CLOCKS
        if index + 1 < len(settings["reads"]):
            gate = min(gate, settings["reads"][index + 1][2] - rise - GATE_GAP_CLOCKS)
        gate = options.get("gate", gate)
        reads.append({"tag": (first_tag + index) & 0xFF, "lba": lba, "pset": pset,
                      "pset_id": pset_id, "rise": rise, "gate": gate, "written": data,
                      "snr_db": snr_db, "asperities": options.get("asperities", ()),
                      "ppm": options.get("ppm", 0.0)})
        jh_scenarios.shape_read(reads, options, segments, lanes)
    last = max(r["rise"] + r["gate"] for r in reads)
    total_bits = (last + 300) * lanes
    wave = read_waveform(reads, segments, total_bits, lanes, settings.get("noise_seed", seed))
    wave.astype(">i2").tofile(folder / "wave.bin")

    # Expected read results from the closed-loop model
    print(f"[model] {name}: {len(reads)} reads through the read model", flush=True)
    codes, results, scheduler = jh_read.model_reads(wave, reads, lanes)
    for index, (read, result) in enumerate(zip(reads, results)):
        detection = result["sector"]["detection"]
        write_beats(folder / f"r{index}_beats.hex", result["data"])
        write_blocks(folder / f"r{index}_hard.hex", detection.final, lanes)
        write_blocks(folder / f"r{index}_early.hex", result["sector"]["front"].early, lanes)
        read["result"] = result
    (folder / "model_pi.txt").write_text("".join(f"{c}\n" for c in codes))

    # Statistics over the main read phase
    statuses = [r["result"]["status"] for r in reads]
    stat_reads = len(statuses)
    stat_failed = sum(1 for s in statuses if s["code"] not in (jh_read.SC_OK, jh_read.SC_FLUSHED))
    stat_iterations = sum(s["iterations"] for s in statuses)
    stat_timing_lost = sum(s["timing_lost"] for s in statuses)

    # Header read by the testbench
    lines = [f"{lanes}", f"{1 if settings['writes'] else 0} {1 if settings['soft_reset_read'] else 0} "
             f"{settings['ready'][0]} {settings['ready'][1]}",
             " ".join(f"{w:08x}" for w in jh_pset.words(jh_pset.defaults()))]
    programmed = [index for index in sorted(psets) if index != 0]
    lines.append(f"{len(programmed)}")
    for index in programmed:
        lines.append(f"{index} " + " ".join(f"{w:08x}" for w in jh_pset.words(psets[index])))
    lines.append(f"{len(writes)}")
    for w in writes:
        gates = w["gates"] + [0]
        lines.append(f"{w['lba']:012x} {w['pset']} {1 if w['split'] else 0} {w['split']} "
                     f"{w['mode']} {len(w['gates'])} {gates[0]} {gates[1]} {w['code']}")
    lines.append(f"{len(reads)}")
    for r in reads:
        result = r["result"]
        status = result["status"]
        detection = result["sector"]["detection"]
        latency = 1 if detection.clean else 0
        lines.append(f"{r['lba']:012x} {r['pset_id']} {r['rise']} {r['gate']} {r['tag']} "
                     f"{status['code']} {jh_read.pack_status(status):0{jh_read.STATUS_DIGITS}x} "
                     f"{detection.final.size // lanes} {latency} "
                     f"{detection.last_sample_clock} {1 if r.get('split') else 0} "
                     f"{r.get('split', 0)} {r.get('rise2', 0)} {r.get('gate2', 0)}")
    lines.append(f"{stat_reads} {stat_failed} {stat_iterations} {stat_timing_lost}")
    lines.append(f"{wave.size}")

    # Recovery bits per read, then whether a slot is still held after the reads
    for r in reads:
        combine = r.get("combine_bit", r.get("combine", 0))
        lines.append(f"{combine} {r.get('extended', 0)} {r['result']['held']}")
    lines.append(f"{1 if scheduler.held is not None else 0}")
    (folder / "case.txt").write_text("\n".join(lines) + "\n")
    jh_scenarios.write_zones(folder, settings)
    jh_scenarios.write_read_hold(folder, settings)
    return {"writes": writes, "reads": reads, "wave": wave, "lanes": lanes, "codes": codes,
            "scheduler": scheduler, "settings": settings, "name": name}


def check_adc_log(folder, wave, lanes, gain=1, shift=8):
    """Recompute the testbench ADC samples from its logged PI codes.

    The log holds one line per clock from clock 0: the clock, the PI code,
    1 where the phase restarted at a gate rise, and L samples. The waveform starts at the clock in adc_base.txt, so
    earlier points are zero. Returns (clocks checked, mismatches).
    """
    base = int(Path(folder, "adc_base.txt").read_text().split()[0])
    lines = Path(folder, "adc.log").read_text().split("\n")
    rows = np.array([[int(v) for v in line.split()] for line in lines if line.strip()],
                    dtype=np.int64)
    codes = rows[:, 1]
    offset = base * lanes * jh_adc.OS
    padded = np.concatenate([np.zeros(offset, dtype=np.int64), np.asarray(wave, dtype=np.int64)])
    expected = jh_adc.samples(padded, codes, lanes, gain, shift, restarts=rows[:, 2])
    seen = rows[:, 3:3 + lanes]
    assert np.array_equal(rows[:, 0], np.arange(rows.shape[0]))
    return rows.shape[0], int((expected != seen).any(axis=1).sum())


def logged_codes(folder):
    """PI codes per clock from the ADC log, counted from the waveform base."""
    base = int(Path(folder, "adc_base.txt").read_text().split()[0])
    codes = []
    for line in Path(folder, "adc.log").read_text().splitlines():
        fields = line.split()
        if fields and int(fields[0]) >= base:
            codes.append(int(fields[1]))
    return codes
