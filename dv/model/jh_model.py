"""Top-level scenario model: sectors, expected NRZ, read waveform and expected results."""

from pathlib import Path

import numpy as np

import jh_adc
import jh_channel
import jh_pset
import jh_write

READ_FIRST_GATE = 100
READ_LEAD_CLOCKS = 0
WRITE_EXTRA_CLOCKS = 3
SHORT_GATE_CLOCKS = 100
SERVO_CLOCKS = 40

# Write modes understood by the testbench
MODE_NORMAL = 0
MODE_UNDERRUN = 1
MODE_BAD_TAG = 2

SC_OK = 0
SC_SYNC_MISSED = 3
SC_WRITTEN = 8
SC_UNDERRUN = 9
SC_WRITE_ERROR = 10


def second_pset():
    """A parameter set that differs from the reset values in its framing and RS parity."""
    pset = jh_pset.defaults()
    pset.update(preamble_bits=160, postamble_bits=40, mark_len=20, mark_primary=0x0F0F3,
                mark_secondary=0x0E8B5, secondary_offset=20000, rs_parity=16)
    return pset


def gate_period(lanes):
    """Read gate spacing, above the shortest allowed gate-to-gate time."""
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


def build_case(folder, lanes, seed=1, snr_db=None):
    """Write every file the top-level testbench reads; returns a summary dict."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    psets = [jh_pset.defaults(), second_pset()]

    def sector(lba, pset_id):
        data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
        return data, jh_write.encode_sector(data, lba, psets[pset_id])

    # Write sectors
    lbas = [0x0000_1234_5678, 0x0ABC_0000_0042, 0x7FFF_FFFF_0001, 0x0000_0000_0100, 0x0000_0000_0200]
    writes = []
    for index, (lba, pset_id, split, mode) in enumerate([
            (lbas[0], 0, 0, MODE_NORMAL),
            (lbas[1], 1, 0, MODE_NORMAL),
            (lbas[2], 0, 10000, MODE_NORMAL),
            (lbas[3], 0, 0, MODE_UNDERRUN),
            (lbas[4], 0, 0, MODE_BAD_TAG)]):
        data, encoded = sector(lba, pset_id)
        pset = psets[pset_id]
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
        write_beats(folder / f"w{index}_beats.hex", data)
        for number, bits in enumerate(frags):
            write_bits(folder / f"w{index}_f{number}.bin", bits)
        writes.append({"lba": lba, "pset": pset_id, "split": split, "mode": mode, "gates": gates,
                       "code": code, "data": data, "encoded": encoded})

    # Read sectors: the first two writes read back, then an empty gate
    period = gate_period(lanes)
    reads = []
    segments = []
    for index, source in enumerate([0, 1, None]):
        rise = READ_FIRST_GATE + index * period
        if source is None:
            lba, pset_id = 0x0000_0000_0300, 0
            data = bytes(jh_write.DATA_BYTES)
            length = 35520
            code = SC_SYNC_MISSED
        else:
            lba, pset_id = writes[source]["lba"], writes[source]["pset"]
            data = writes[source]["data"]
            nrz = writes[source]["encoded"]["nrz"]
            segments.append(((rise + READ_LEAD_CLOCKS) * lanes, nrz))
            length = nrz.size
            code = SC_OK
        gate = READ_LEAD_CLOCKS + -(-length // lanes) + 16
        write_beats(folder / f"r{index}_beats.hex", data)
        reads.append({"lba": lba, "pset": pset_id, "rise": rise, "gate": gate, "code": code})
    total_bits = (READ_FIRST_GATE + len(reads) * period + 200) * lanes
    wave = jh_channel.waveform(segments, total_bits, snr_db=snr_db, phase=0.5, seed=seed)
    wave.astype(">i2").tofile(folder / "wave.bin")

    # Header read by the testbench
    lines = [f"{lanes}", " ".join(f"{w:08x}" for w in jh_pset.words(psets[0])),
             " ".join(f"{w:08x}" for w in jh_pset.words(psets[1])), f"{len(writes)}"]
    for w in writes:
        gates = w["gates"] + [0]
        lines.append(f"{w['lba']:012x} {w['pset']} {1 if w['split'] else 0} {w['split']} "
                     f"{w['mode']} {len(w['gates'])} {gates[0]} {gates[1]} {w['code']}")
    lines.append(f"{len(reads)}")
    for r in reads:
        lines.append(f"{r['lba']:012x} {r['pset']} {r['rise']} {r['gate']} {r['code']}")
    lines.append(f"{wave.size}")
    (folder / "case.txt").write_text("\n".join(lines) + "\n")
    return {"writes": writes, "reads": reads, "wave": wave, "lanes": lanes}


def check_adc_log(folder, wave, lanes, gain=1, shift=8):
    """Recompute the testbench ADC samples from its logged PI codes.

    The log holds one line per clock from clock 0: the clock, the PI code
    and L samples. The waveform starts at the clock in adc_base.txt, so
    earlier points are zero. Returns (clocks checked, mismatches).
    """
    base = int(Path(folder, "adc_base.txt").read_text().split()[0])
    lines = Path(folder, "adc.log").read_text().split("\n")
    rows = np.array([[int(v) for v in line.split()] for line in lines if line.strip()],
                    dtype=np.int64)
    codes = rows[:, 1]
    offset = base * lanes * jh_adc.OS
    padded = np.concatenate([np.zeros(offset, dtype=np.int64), np.asarray(wave, dtype=np.int64)])
    expected = jh_adc.samples(padded, codes, lanes, gain, shift)
    seen = rows[:, 2:2 + lanes]
    assert np.array_equal(rows[:, 0], np.arange(rows.shape[0]))
    return rows.shape[0], int((expected != seen).any(axis=1).sum())
