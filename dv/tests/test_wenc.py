"""Write encoder tests: framed NRZ against the write-path model, and independent checks."""

import os
from pathlib import Path

import numpy as np
import pytest

import simrun

BUILD_DIR = simrun.BUILD
os.environ.setdefault("NUMBA_CACHE_DIR", str(BUILD_DIR / "numba"))

import jh_ldpc_code  # noqa: E402
import jh_write  # noqa: E402

ROOT = simrun.ROOT
RTL = ["jh_pkg.sv", "jh_code_main_pkg.sv", "jh_code_proof_pkg.sv", "jh_ram_sp.sv",
       "jh_ldpc_enc.sv", "jh_wenc_mod.sv", "jh_wenc_rs.sv", "jh_wenc_buf.sv", "jh_wenc_enc.sv",
       "jh_wenc_layout.sv", "jh_wenc_feed.sv", "jh_wenc_frame.sv",
       "jh_wenc_status.sv", "jh_wenc.sv"]
SOURCES = [str(ROOT / "rtl" / name) for name in RTL] + [str(ROOT / "dv" / "tb" / "wenc" / "tb_wenc.sv")]
BUILDS = {"large": (0, 8), "small": (1, 4)}
ABORTED, WRITTEN, UNDERRUN, WRITE_ERROR = 4, 8, 9, 10
FIRST_GATE = 7000

_binaries = {}


def binary(build):
    """Compile the testbench once per build."""
    if build not in _binaries:
        index, _ = BUILDS[build]
        _binaries[build] = simrun.build(f"wenc_{build}", "tb_wenc", SOURCES,
                                        parameters={"BUILD": index})
    return _binaries[build]


def pset(**fields):
    return jh_write.pset_defaults(**fields)


def random_data(rng):
    return rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()


class Case:
    """One scenario: descriptors, host packets, gates, flushes and the expected results."""

    def __init__(self, name, build, psets=None):
        self.name = name
        self.build = build
        self.lanes = BUILDS[build][1]
        self.psets = psets or [pset()]
        self.descs = []
        self.beats = []
        self.gates = []
        self.flushes = []
        self.resets = []
        self.statuses = []
        self.sectors = {}

    def sector(self, tag, data, lba, pset_index=0, split_bit=None):
        """Encode a sector with the model and remember it by tag."""
        ps = self.psets[pset_index]
        out = jh_write.encode_sector(data, lba, ps)
        self.sectors[tag] = dict(data=data, lba=lba, pset=ps, split_bit=split_bit, model=out)
        return out

    def desc(self, tag, lba, pset_index=0, split_bit=None, not_before=0):
        split = split_bit is not None
        self.descs.append((not_before, tag, lba, pset_index, int(split), split_bit or 0))

    def packet(self, data, user, rng=None, ready=0.0, not_before=0, last_at=511, beats=512,
               bad_user_at=None):
        """Queue one packet; the host idles at random before beats when ready > 0."""
        for beat in range(beats):
            chunk = data[8 * (beat % 512):8 * (beat % 512) + 8]
            word = int.from_bytes(chunk, "little")
            idle = int(rng.geometric(1.0 - ready) - 1) if (rng is not None and ready > 0) else 0
            tuser = user
            if bad_user_at is not None and beat == bad_user_at:
                tuser = (user + 1) & 0xFFFF
            self.beats.append((not_before if beat == 0 else 0, idle, int(beat == last_at),
                               tuser, word))
            if beat == last_at:
                break

    def gate(self, tag, length, expected, start=None, gap=None, words=None, second=False):
        """A gate at an absolute clock or after a gap; expected is the bit stream it writes.

        words is the number of clocks with nrz_enable_o high, the gate length unless a soft
        reset cuts the gate short. second marks the gate of a second fragment.
        """
        relative = 0 if start is not None else 1
        when = start if start is not None else gap
        words = length if words is None else words
        bits = np.asarray(expected, dtype=np.uint8)
        total = words * self.lanes
        if bits.size < total:
            bits = np.concatenate([bits, jh_write.two_t_pattern(total - bits.size)])
        self.gates.append((relative, when, tag, length, int(second), bits[:total]))

    def write_gate(self, tag, extra=8, fragment=None, **when):
        """A gate that writes a finished sector, followed by the continuing 2T pattern."""
        core = self.core_bits(tag, fragment)
        length = -(-core.size // self.lanes) + extra
        self.gate(tag, length, core, second=fragment == 1, **when)
        return length

    def core_bits(self, tag, fragment=None):
        sector = self.sectors[tag]
        ps = sector["pset"]
        written = sector["model"]["written"]
        if fragment is None:
            nrz = sector["model"]["nrz"]
            return nrz[:nrz.size - int(ps["postamble_bits"])]
        first, second = jh_write.frame_split(written, ps, sector["split_bit"])
        if fragment == 0:
            return first
        return second[:second.size - int(ps["postamble_bits"])]

    def pattern_gate(self, tag, length, **when):
        self.gate(tag, length, np.zeros(0, dtype=np.uint8), **when)

    def expect_status(self, tag, code):
        self.statuses.append((tag, code))

    def write(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        with open(folder / "psets.txt", "w") as f:
            for index, ps in enumerate(self.psets):
                f.write(f"{index} {ps['preamble_bits']} {ps['split_preamble_bits']} "
                        f"{ps['postamble_bits']} {ps['mark_primary']:x} {ps['mark_secondary']:x} "
                        f"{ps['mark_len']} {ps['secondary_offset']} {ps['rs_parity']}\n")
        with open(folder / "descs.txt", "w") as f:
            for not_before, tag, lba, index, split, split_bit in self.descs:
                f.write(f"{not_before} {tag} {lba:x} {index} {split} {split_bit}\n")
        with open(folder / "beats.txt", "w") as f:
            for not_before, idle, last, user, word in self.beats:
                f.write(f"{not_before} {idle} {last} {user:x} {word:016x}\n")
        words = []
        with open(folder / "gates.txt", "w") as f:
            for relative, when, tag, length, second, bits in self.gates:
                f.write(f"{relative} {when} {tag} {length} {second}\n")
                weights = 1 << np.arange(self.lanes)
                words.extend((bits.reshape(-1, self.lanes) * weights).sum(axis=1).tolist())
        with open(folder / "flushes.txt", "w") as f:
            for at in self.flushes:
                f.write(f"{at}\n")
        with open(folder / "resets.txt", "w") as f:
            for at in self.resets:
                f.write(f"{at}\n")
        with open(folder / "expect_nrz.txt", "w") as f:
            f.writelines(f"{word:x}\n" for word in words)
        with open(folder / "expect_status.txt", "w") as f:
            f.writelines(f"{tag} {code}\n" for tag, code in self.statuses)
        with open(folder / "counts.txt", "w") as f:
            f.write(f"{len(words)} {len(self.statuses)}\n")

    def run(self, max_cycles=400000):
        folder = BUILD_DIR / "wenc_cases" / f"{self.name}_{self.build}"
        self.write(folder)
        print(f"[case] {self.name} ({self.build}): {len(self.descs)} descriptors, "
              f"{len(self.gates)} gates, {len(self.statuses)} statuses", flush=True)
        simrun.run(binary(self.build), [f"+case={folder}", f"+max_cycles={max_cycles}"],
                   timeout=1800)
        return self.read_output(folder)

    def read_output(self, folder):
        """Split the recorded NRZ words into the bits of each gate."""
        words = [int(line, 16) for line in (folder / "out_nrz.txt").read_text().split()]
        gates = []
        position = 0
        for _, _, tag, _, _, expected in self.gates:
            count = expected.size // self.lanes
            chunk = np.asarray(words[position:position + count], dtype=np.int64)
            bits = ((chunk[:, None] >> np.arange(self.lanes)) & 1).astype(np.uint8).reshape(-1)
            gates.append((tag, bits))
            position += count
        return gates


# Independent checks of a written sector, from the RTL's own NRZ output


def crc_bitwise(bits, lba):
    """CRC-32 0x04C11DB7, MSB first, preset from the LBA, no final XOR."""
    register = (lba & 0xFFFFFFFF) ^ ((lba >> 32) << 16)
    for bit in bits:
        feedback = ((register >> 31) & 1) ^ int(bit)
        register = (register << 1) & 0xFFFFFFFF
        if feedback:
            register ^= 0x04C11DB7
    return register


def to_words(bits, width):
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, width)
    return (bits * (1 << np.arange(width - 1, -1, -1))).sum(axis=1)


def written_from_nrz(bits, ps):
    """Strip preamble and marks of one full-sector gate and check the marks on the way."""
    length = int(ps["mark_len"])
    offset = int(ps["secondary_offset"])
    position = int(ps["preamble_bits"])
    assert np.array_equal(bits[:position], jh_write.two_t_pattern(position)), "preamble"
    assert np.array_equal(bits[position:position + length],
                          jh_write.mark_bits(ps["mark_primary"], length)), "primary mark"
    position += length
    first = bits[position:position + offset]
    position += offset
    assert np.array_equal(bits[position:position + length],
                          jh_write.mark_bits(ps["mark_secondary"], length)), "secondary mark"
    position += length
    rest = bits[position:position + jh_write.CW_BITS - offset]
    return np.concatenate([first, rest])


def check_sector_independently(bits, sector):
    """H c = 0, RS parity by reedsolo and galois, CRC and mask rules, without the model."""
    import galois
    import reedsolo

    ps = sector["pset"]
    parity = int(ps["rs_parity"])
    code = jh_ldpc_code.tables()
    written = written_from_nrz(bits, ps)
    codeword = written[code.codeword_to_written]
    assert code.check(codeword), "H c != 0"
    h = code.matrix()
    assert not ((h.astype(np.int64) @ codeword.astype(np.int64)) % 2).any(), "dense H c != 0"

    info = codeword[:jh_write.INFO_BITS]
    rs_bits = info[:(jh_write.RS_K + parity) * 12]
    pad = info[rs_bits.size:]
    assert np.array_equal(pad, (np.arange(rs_bits.size, jh_write.INFO_BITS) % 2)), "info pad"
    symbols = [int(s) for s in to_words(rs_bits, 12)]
    message, check = symbols[:jh_write.RS_K], symbols[jh_write.RS_K:]
    if parity:
        rsc = reedsolo.RSCodec(nsym=parity, nsize=4095, c_exp=12, prim=0x1053, fcr=1, generator=2)
        assert list(rsc.encode(message))[-parity:] == check, "reedsolo parity"
        field = galois.GF(2 ** 12, irreducible_poly=0x1053)
        rs = galois.ReedSolomon(4095, 4095 - parity, field=field, c=1, alpha=field(2))
        expected = rs.encode(field(message))[-parity:]
        assert [int(v) for v in expected] == check, "galois parity"

    modulated = rs_bits[:jh_write.MOD_BITS]
    assert int(rs_bits[jh_write.MOD_BITS:jh_write.RS_K * 12].sum()) == 0, "RS pad bits"
    words = [int(w) for w in to_words(modulated, 16)]
    for word in words:
        assert word not in (0, 0xFFFF), "modulated word without a 0 and a 1"
    runs = np.diff(np.flatnonzero(np.diff(np.concatenate([[2], modulated, [2]])) != 0))
    assert runs.max() <= 30, "run over 30"
    data_words = []
    start = 0
    for size in [228] * 8 + [227]:
        mask = words[start]
        assert mask >> 8 == 0x96, "mask prefix"
        block = [w ^ mask for w in words[start + 1:start + 1 + size]]
        assert all(d not in (mask, mask ^ 0xFFFF) for d in block), "mask excluded"
        data_words.extend(block)
        start += size + 1
    user = np.concatenate([((np.int64(w) >> np.arange(15, -1, -1)) & 1) for w in data_words])
    data_bits = user[:32768]
    assert np.packbits(data_bits.astype(np.uint8)).tobytes() == sector["data"], "data"
    stored = int(to_words(user[32768:32800], 32)[0])
    assert stored == crc_bitwise(data_bits, sector["lba"]), "CRC"
    assert not user[32800:].any(), "zero pad after the CRC"


def check_gates(case, gates, full_tags):
    for tag, bits in gates:
        if tag in full_tags:
            print(f"[check] independent checks of tag {tag}", flush=True)
            check_sector_independently(bits, case.sectors[tag])
            full_tags = [t for t in full_tags if t != tag]


# Cases


@pytest.mark.parametrize("build", ["large", "small"])
def test_random_sectors(build):
    rng = np.random.default_rng(11 if build == "large" else 12)
    case = Case("random", build)
    tags = [3, 4, 5]
    for index, tag in enumerate(tags):
        data, lba = random_data(rng), int(rng.integers(0, 1 << 48))
        case.sector(tag, data, lba)
        case.desc(tag, lba)
        case.packet(data, lba & 0xFFFF)
        if index == 0:
            case.write_gate(tag, start=FIRST_GATE)
        else:
            case.write_gate(tag, gap=600)
        case.expect_status(tag, WRITTEN)
    gates = case.run()
    check_gates(case, gates, tags)


@pytest.mark.parametrize("build", ["large", "small"])
def test_back_to_back_backpressure(build):
    rng = np.random.default_rng(21)
    case = Case("back_to_back", build)
    tags = list(range(10, 15))
    for index, tag in enumerate(tags):
        data, lba = random_data(rng), int(rng.integers(0, 1 << 48))
        case.sector(tag, data, lba)
        case.desc(tag, lba)
        case.packet(data, lba & 0xFFFF, rng=rng, ready=0.3)
        if index == 0:
            case.write_gate(tag, extra=2, start=FIRST_GATE)
        else:
            case.write_gate(tag, extra=2, gap=4)
        case.expect_status(tag, WRITTEN)
    gates = case.run()
    check_gates(case, gates, tags[:2])


def test_parity_extremes_and_framing():
    rng = np.random.default_rng(31)
    psets = [pset(rs_parity=0), pset(rs_parity=64, preamble_bits=301, mark_len=24,
                                     mark_primary=0xF0A55A, mark_secondary=0x3C0FF1,
                                     secondary_offset=35328, postamble_bits=7),
             pset(rs_parity=2, preamble_bits=0, mark_len=1, secondary_offset=0)]
    case = Case("parity", "small", psets)
    for index, tag in enumerate([40, 41, 42]):
        data, lba = random_data(rng), int(rng.integers(0, 1 << 48))
        case.sector(tag, data, lba, pset_index=index)
        case.desc(tag, lba, pset_index=index)
        case.packet(data, lba & 0xFFFF)
        case.write_gate(tag, **({"start": FIRST_GATE} if index == 0 else {"gap": 200}))
        case.expect_status(tag, WRITTEN)
    gates = case.run()
    check_gates(case, gates, [40, 41, 42])


def test_superblock_excludes_228_candidates():
    """Every word of superblock 0 excludes a different candidate, so the mask must be 228."""
    rng = np.random.default_rng(41)
    data = bytearray(random_data(rng))
    for index in range(228):
        word = (0x9600 | index) if index % 2 == 0 else (~(0x9600 | index) & 0xFFFF)
        data[2 * index] = word >> 8
        data[2 * index + 1] = word & 0xFF
    data = bytes(data)
    lba = 0x123456789ABC
    case = Case("dr06", "large")
    model = case.sector(7, data, lba)
    first_mask = int(to_words(model["modulated"][:16], 16)[0])
    assert first_mask == 0x96E4, f"model picked mask {first_mask:04x}"
    case.desc(7, lba)
    case.packet(data, lba & 0xFFFF)
    case.write_gate(7, start=FIRST_GATE)
    case.expect_status(7, WRITTEN)
    gates = case.run()
    check_gates(case, gates, [7])


def test_underrun_and_late_packet():
    rng = np.random.default_rng(51)
    case = Case("underrun", "large")
    data_a, lba_a = random_data(rng), 0x5000
    data_b, lba_b = random_data(rng), 0x5001
    case.sector(1, data_a, lba_a)
    case.sector(2, data_b, lba_b)
    case.desc(1, lba_a)
    case.desc(2, lba_b)
    # Packet A arrives only after its gate, then B follows at once
    case.packet(data_a, lba_a & 0xFFFF, not_before=3000)
    case.packet(data_b, lba_b & 0xFFFF)
    case.pattern_gate(1, 500, start=1000)
    case.expect_status(1, UNDERRUN)
    case.write_gate(2, start=FIRST_GATE + 3000)
    case.expect_status(2, WRITTEN)
    # A gate for a tag nobody owns writes the pattern and reports nothing
    case.pattern_gate(99, 40, gap=20)
    gates = case.run()
    check_gates(case, gates, [2])


def test_underrun_during_encode():
    rng = np.random.default_rng(52)
    case = Case("underrun_encode", "small")
    data_a, lba_a = random_data(rng), 0x7000
    data_b, lba_b = random_data(rng), 0x7001
    case.sector(2, data_b, lba_b)
    case.desc(1, lba_a)
    case.desc(2, lba_b)
    case.packet(data_a, lba_a & 0xFFFF)
    case.packet(data_b, lba_b & 0xFFFF)
    # The gate of A rises while A is still in the RS phase
    case.pattern_gate(1, 300, start=1500)
    case.expect_status(1, UNDERRUN)
    case.write_gate(2, start=FIRST_GATE + 1000)
    case.expect_status(2, WRITTEN)
    gates = case.run()
    check_gates(case, gates, [2])


@pytest.mark.parametrize("fault", ["tag", "early", "missing"])
def test_bad_packet(fault):
    rng = np.random.default_rng(61)
    case = Case(f"bad_{fault}", "large")
    data_a, lba_a = random_data(rng), 0x1234_0000_8000
    data_b, lba_b = random_data(rng), 0x1234_0000_8001
    case.sector(6, data_b, lba_b)
    case.desc(5, lba_a)
    case.desc(6, lba_b)
    if fault == "tag":
        case.packet(data_a, lba_a & 0xFFFF, bad_user_at=100)
    elif fault == "early":
        case.packet(data_a, lba_a & 0xFFFF, last_at=300)
    else:
        case.packet(data_a, lba_a & 0xFFFF, last_at=599, beats=600)
    case.expect_status(5, WRITE_ERROR)
    case.packet(data_b, lba_b & 0xFFFF)
    case.pattern_gate(5, 200, start=FIRST_GATE)
    case.write_gate(6, gap=30)
    case.expect_status(6, WRITTEN)
    gates = case.run()
    check_gates(case, gates, [6])


def test_flush_mid_packet():
    rng = np.random.default_rng(71)
    case = Case("flush", "large")
    data_a, lba_a = random_data(rng), 0x9000
    data_b, lba_b = random_data(rng), 0x9001
    data_c, lba_c = random_data(rng), 0x9002
    case.sector(21, data_b, lba_b)
    case.sector(22, data_c, lba_c)
    case.desc(20, lba_a)
    case.packet(data_a, lba_a & 0xFFFF, rng=rng, ready=0.5)
    # The soft reset lands near beat 200 of packet A, whose tail is then discarded
    case.flushes.append(420)
    # Descriptor 21 is offered in the first clock after the pulse
    case.desc(21, lba_b, not_before=421)
    case.desc(22, lba_c, not_before=421)
    case.packet(data_b, lba_b & 0xFFFF)
    case.packet(data_c, lba_c & 0xFFFF)
    case.write_gate(21, start=FIRST_GATE + 2000)
    case.expect_status(21, WRITTEN)
    case.write_gate(22, gap=50)
    case.expect_status(22, WRITTEN)
    gates = case.run()
    check_gates(case, gates, [21, 22])


def test_flush_during_write():
    """A soft reset inside a gate ends the sector with the output idle and no status.

    The gate rise is taken in clock FIRST_GATE, so nrz_enable_o is high from FIRST_GATE + 2.
    The pulse in clock FIRST_GATE + cut drops it in the next clock, and it stays low for the
    rest of the gate, which leaves cut - 1 written words.
    """
    rng = np.random.default_rng(72)
    case = Case("flush_write", "large")
    data_a, lba_a = random_data(rng), 0xA000
    data_b, lba_b = random_data(rng), 0xA001
    case.sector(1, data_a, lba_a)
    case.sector(2, data_b, lba_b)
    case.desc(1, lba_a)
    case.packet(data_a, lba_a & 0xFFFF)
    cut = 1000
    core = case.core_bits(1)
    case.gate(1, 3000, core[:(cut - 1) * case.lanes], start=FIRST_GATE, words=cut - 1)
    case.flushes.append(FIRST_GATE + cut)
    case.desc(2, lba_b, not_before=FIRST_GATE + 3500)
    case.packet(data_b, lba_b & 0xFFFF, not_before=FIRST_GATE + 3500)
    case.write_gate(2, start=FIRST_GATE + 12000)
    case.expect_status(2, WRITTEN)
    gates = case.run()
    check_gates(case, gates, [2])


@pytest.mark.parametrize("when", ["packet", "encode"])
def test_hard_reset_mid_traffic(when):
    """Reset in mid-packet or mid-encode forgets sector A; B, offered as reset ends, is written."""
    rng = np.random.default_rng(91)
    case = Case(f"reset_{when}", "small")
    data_a, lba_a = random_data(rng), 0xB000
    data_b, lba_b = random_data(rng), 0xB001
    case.sector(2, data_b, lba_b)
    case.desc(1, lba_a)
    reset_at = 300 if when == "packet" else 1500
    if when == "packet":
        case.packet(data_a, lba_a & 0xFFFF, beats=200)
    else:
        case.packet(data_a, lba_a & 0xFFFF)
    case.resets.append(reset_at)
    # The descriptor is offered in the first clock after reset ends
    case.desc(2, lba_b, not_before=reset_at + 3)
    case.packet(data_b, lba_b & 0xFFFF, not_before=reset_at + 3)
    case.pattern_gate(1, 100, start=reset_at + 200)
    case.write_gate(2, start=FIRST_GATE + reset_at)
    case.expect_status(2, WRITTEN)
    gates = case.run()
    check_gates(case, gates, [2])


@pytest.mark.parametrize("split_bit", [10000, 20001])
def test_split_sector(split_bit):
    rng = np.random.default_rng(81)
    case = Case(f"split_{split_bit}", "large")
    data, lba = random_data(rng), 0xABCDE
    case.sector(30, data, lba, split_bit=split_bit)
    case.desc(30, lba, split_bit=split_bit)
    case.packet(data, lba & 0xFFFF)
    case.write_gate(30, extra=0, fragment=0, start=FIRST_GATE)
    case.write_gate(30, fragment=1, gap=100)
    case.expect_status(30, WRITTEN)
    gates = case.run()
    first, second = gates[0][1], gates[1][1]
    ps = case.sectors[30]["pset"]
    head = int(ps["preamble_bits"]) + int(ps["mark_len"])
    head2 = int(ps["split_preamble_bits"]) + int(ps["mark_len"])
    written = case.sectors[30]["model"]["written"]
    assert np.array_equal(first[head:head + min(split_bit, 17664)], written[:min(split_bit, 17664)])
    assert second.size > head2


@pytest.mark.parametrize("build,split_bit", [("large", 1), ("large", 35320), ("large", 35326),
                                             ("large", 35327), ("small", 35327)])
def test_split_short_fragments(build, split_bit):
    """Two split sectors with a fragment of a few bits, then two whole sectors.

    Every gate rises long after T_READY, so none may underrun and the write path must go on.
    """
    rng = np.random.default_rng(82)
    case = Case(f"split_short_{split_bit}", build)
    tags = [30, 31, 32, 33]
    for index, tag in enumerate(tags):
        data, lba = random_data(rng), 0xABC00 + index
        split = split_bit if index < 2 else None
        case.sector(tag, data, lba, split_bit=split)
        case.desc(tag, lba, split_bit=split)
        case.packet(data, lba & 0xFFFF)
    for index, tag in enumerate(tags[:2]):
        when = {"start": FIRST_GATE} if index == 0 else {"gap": 3000}
        case.write_gate(tag, extra=0, fragment=0, **when)
        case.write_gate(tag, fragment=1, gap=40)
        case.expect_status(tag, WRITTEN)
    # The packets of the whole sectors wait for a free buffer, then need T_READY to encode
    for tag in tags[2:]:
        case.write_gate(tag, gap=3000)
        case.expect_status(tag, WRITTEN)
    gates = case.run()
    check_gates(case, gates, tags[2:])


@pytest.mark.parametrize("build", ["large", "small"])
def test_split_second_underrun(build):
    """A second fragment whose gate was low for one clock only, far below the 32 of the rule.

    With a 321-bit preamble the codeword starts one bit into a chunk, so the feed holds
    L + 1 written bits while the first fragment is written. Its last chunk takes two of them,
    and one clock of refill leaves fewer than 2 L, so the second rise finds the buffer unprimed.
    The sector underruns, its buffer is freed, and the two whole sectors after it are written.
    """
    rng = np.random.default_rng(83)
    case = Case("split_second_underrun", build, [pset(preamble_bits=321)])
    split_bit = 10001
    tags = [34, 35, 36]
    for index, tag in enumerate(tags):
        data, lba = random_data(rng), 0xABD00 + index
        split = split_bit if index == 0 else None
        case.sector(tag, data, lba, split_bit=split)
        case.desc(tag, lba, split_bit=split)
        case.packet(data, lba & 0xFFFF)

    # Write the first fragment, then the 2T pattern for the whole second gate
    case.write_gate(tags[0], extra=0, fragment=0, start=FIRST_GATE)
    second = case.core_bits(tags[0], fragment=1)
    length = -(-second.size // case.lanes) + 8
    case.gate(tags[0], length, np.zeros(0, dtype=np.uint8), gap=0, second=True)
    case.expect_status(tags[0], UNDERRUN)

    # Write the whole sectors, the last one encoded into the freed buffer
    for tag in tags[1:]:
        case.write_gate(tag, gap=3000)
        case.expect_status(tag, WRITTEN)
    gates = case.run()
    assert len(gates) == 4
    check_gates(case, gates, tags[1:])



@pytest.mark.parametrize("build", ["large", "small"])
def test_split_first_fragment_cut(build):
    """A first fragment whose gate falls before it writes bit split_bit-1 aborts its sector.

    With split_bit 20,001 the first fragment holds 320 + 16 + 20,001 + 16 bits, one more than a
    whole number of clocks, so a gate one clock short of the full fragment misses bit
    split_bit-1 alone, and the full gate writes that bit alone in its last clock. Each cut
    sector ends at its fall, and the next rise takes the next descriptor.
    """
    rng = np.random.default_rng(84)
    case = Case("split_cut", build)
    split_bit = 20001
    splits = {50: split_bit, 51: None, 52: split_bit, 53: split_bit, 54: None}
    for tag, split in splits.items():
        data, lba = random_data(rng), 0xABE00 + tag
        case.sector(tag, data, lba, split_bit=split)
        case.desc(tag, lba, split_bit=split)
        case.packet(data, lba & 0xFFFF)

    # Check the boundary arithmetic of the chosen split
    ps = case.psets[0]
    first_bits = jh_write.first_fragment_bits(ps, split_bit)
    assert first_bits == case.core_bits(50, fragment=0).size
    assert first_bits % case.lanes == 1, "the last codeword bit must start a clock"
    full = -(-first_bits // case.lanes)

    def first_gate(tag, clocks, **when):
        """A first gate of the given length, and the sector's result if it aborts."""
        bits = case.core_bits(tag, fragment=0)
        case.gate(tag, clocks, bits[:clocks * case.lanes], **when)
        complete = jh_write.first_fragment_complete(ps, split_bit, clocks, case.lanes)
        if not complete:
            case.expect_status(tag, ABORTED)
        return complete

    # Cut the first fragment far from its split, then write a whole sector
    assert not first_gate(50, 1000, start=FIRST_GATE)
    case.write_gate(51, gap=3000)
    case.expect_status(51, WRITTEN)

    # Fall just after bit split_bit-1, which is a split
    assert first_gate(52, full, gap=3000)
    case.write_gate(52, fragment=1, gap=40)
    case.expect_status(52, WRITTEN)

    # Fall one bit before it, which is an abort
    assert not first_gate(53, full - 1, gap=3000)
    case.write_gate(54, gap=3000)
    case.expect_status(54, WRITTEN)

    gates = case.run()
    assert [tag for tag, _ in gates] == [50, 51, 52, 52, 53, 54]
    written = case.sectors[52]["model"]["written"]
    head = int(ps["preamble_bits"]) + int(ps["mark_len"])
    assert np.array_equal(gates[2][1][head:head + 17664], written[:17664])
    check_gates(case, gates, [51, 54])


# The write path behind the recovery unit's descriptor FIFO and gate pairing

RECOV_RTL = ["jh_recov_combine.sv", "jh_recov_abort.sv", "jh_recov_flush.sv", "jh_recov.sv"]
PAIR_SOURCES = (SOURCES[:-1] + [str(ROOT / "rtl" / name) for name in RECOV_RTL]
                + [str(ROOT / "dv" / "tb" / "wenc" / name)
                   for name in ("tb_wenc_cut_check.sv", "tb_wenc_recov.sv")])
PAIR_SCENARIOS = ["fifo", "underrun_refill", "gate_error_repeat", "gate_error_bad_packet",
                  "gate_error_started", "discard_states", "split_cut"]


@pytest.mark.parametrize("scenario", PAIR_SCENARIOS)
def test_wenc_recov(scenario):
    print(f"[wenc_recov] scenario {scenario}", flush=True)
    binary_path = simrun.build("wenc_recov_large", "tb_wenc_recov", PAIR_SOURCES,
                               parameters={"BUILD": 0})
    simrun.run(binary_path, [f"+scenario={scenario}"])
