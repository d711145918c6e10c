"""RS decoder and read stream tests against the RS model, reedsolo, galois and bitwise references."""

import os
import random
import re
import subprocess

import numpy as np
import pytest
import reedsolo

import jh_rs
import simrun

os.environ.setdefault("NUMBA_CACHE_DIR", str(simrun.BUILD / "numba"))
import galois  # noqa: E402  (the cache folder must be set first)

RS_K = 2747
SYM_W = 12
DATA_BITS = 32768
CRC_POLY = 0x04C11DB7
MASK_PREFIX = 0x96
SUPERBLOCK_WORDS = 228
SUPERBLOCKS = 9
INFO_BITS = 33792
WORD_BITS = 128
DATA_INDEXES = INFO_BITS // WORD_BITS
ERASE_INDEXES = 22
BEATS = 512
LATENCY_LIMIT = 950
BUILDS = {"large": 0, "small": 1}
ASSERTION_LINE = re.compile(r"assertion (\w+) failed")

SC_OK, SC_FAILED, SC_OVERRUN, SC_SYNC_MISSED, SC_ABORTED, SC_FLUSHED, SC_MEM_ERROR = range(7)
CAUSE_NONE, CAUSE_RS, CAUSE_CRC, CAUSE_LBA = 0, 1, 2, 3
EXIT_CLEAN, EXIT_CONVERGED, EXIT_STALLED, EXIT_STOPPED = 0, 1, 2, 3

GF = None
CODES = {}


# ----------------------------------------------------------------------
# References written from the numeric conventions

def crc32_bits(bits, lba):
    """Bitwise CRC-32, MSB first, preset from the LBA, no final XOR."""
    register = (lba & 0xFFFFFFFF) ^ (((lba >> 32) & 0xFFFF) << 16)
    for bit in bits:
        feedback = ((register >> 31) & 1) ^ bit
        register = (register << 1) & 0xFFFFFFFF
        if feedback:
            register ^= CRC_POLY
    return register


def bytes_to_bits(data):
    return [(byte >> (7 - j)) & 1 for byte in data for j in range(8)]


def bits_to_int(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | bit
    return value


def int_to_bits(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def superblock_sizes():
    return [SUPERBLOCK_WORDS] * (SUPERBLOCKS - 1) + [SUPERBLOCK_WORDS - 1]


def mask_encode(words):
    """Pick each superblock's smallest free mask and apply it."""
    out = []
    start = 0
    for size in superblock_sizes():
        block = words[start:start + size]
        start += size
        excluded = set()
        for word in block:
            if word >> 8 == MASK_PREFIX:
                excluded.add(word & 0xFF)
            if (~word & 0xFFFF) >> 8 == MASK_PREFIX:
                excluded.add(~word & 0xFF)
        choice = min(c for c in range(256) if c not in excluded)
        mask = (MASK_PREFIX << 8) | choice
        out.append(mask)
        out += [word ^ mask for word in block]
    return out


def mask_decode(words):
    """Strip each superblock's mask word."""
    out = []
    start = 0
    for size in superblock_sizes():
        mask = words[start]
        out += [word ^ mask for word in words[start + 1:start + 1 + size]]
        start += size + 1
    return out


def gf_field():
    global GF
    if GF is None:
        GF = galois.GF(2**12, irreducible_poly=0x1053)
    return GF


def rs_encode(message, parity):
    """Systematic RS codeword from galois, checked against reedsolo."""
    if parity == 0:
        return list(message)
    if parity not in CODES:
        field = gf_field()
        CODES[parity] = galois.ReedSolomon(4095, 4095 - parity, field=field,
                                           alpha=field(2), c=1)
    codeword = [int(x) for x in CODES[parity].encode(gf_field()(message))]
    check = reedsolo.RSCodec(nsym=parity, c_exp=12, prim=0x1053, fcr=1, generator=2,
                             nsize=4095).encode(list(message))
    assert list(check) == codeword, "galois and reedsolo disagree on the encoding"
    return codeword


def rs_decode(received, parity, erasures):
    """Return the decoded codeword from reedsolo, or None on failure."""
    if parity == 0:
        return list(received)
    codec = reedsolo.RSCodec(nsym=parity, c_exp=12, prim=0x1053, fcr=1, generator=2,
                             nsize=4095)
    try:
        _, codeword, _ = codec.decode(list(received), erase_pos=list(erasures) or None)
    except reedsolo.ReedSolomonError:
        return None
    codeword = list(codeword)
    if codec.check(codeword)[0] is not True:
        return None
    return codeword


def berlekamp_massey(synd, parity, locators):
    """Errata locator, lowest degree first, and its length L, started from the erasures."""
    sigma = [1]
    for x in locators:
        sigma = [a ^ jh_rs.mul(x, b) for a, b in zip(sigma + [0], [0] + sigma)]
    f = len(locators)
    prev = list(sigma)
    length = f
    shift = 1
    prev_disc = 1
    for r in range(f, parity):
        disc = 0
        for j, coef in enumerate(sigma):
            if j <= r:
                disc ^= jh_rs.mul(coef, synd[r - j])
        if disc == 0:
            shift += 1
            continue
        scale = jh_rs.mul(disc, jh_rs.inv(prev_disc))
        candidate = sigma + [0] * max(0, len(prev) + shift - len(sigma))
        for j, coef in enumerate(prev):
            candidate[j + shift] ^= jh_rs.mul(scale, coef)
        if 2 * length <= r + f:
            length = r + 1 + f - length
            prev = sigma
            prev_disc = disc
            shift = 1
        else:
            shift += 1
        sigma = candidate
    return sigma, length


def evaluate(poly, x):
    result = 0
    for coef in reversed(poly):
        result = jh_rs.mul(result, x) ^ coef
    return result


def decode_attempt(received, parity, erasures):
    """One attempt as the decoder makes it: (locator passed, search passed, L, corrections).

    The corrections are the Forney values at every root of the locator that
    falls on a data symbol and is not repeated. A sector decoded without
    erasures streams while its search runs, so they are applied even when that
    search fails.
    """
    n = len(received)
    synd = jh_rs.syndromes(received, parity)
    locators = [jh_rs.power(n - 1 - p) for p in erasures]
    sigma, length = berlekamp_massey(synd, parity, locators)
    f = len(erasures)
    if 2 * length - f > parity:
        return False, False, length, {}
    omega = [0] * length
    for k in range(length):
        for i in range(min(k + 1, len(sigma))):
            omega[k] ^= jh_rs.mul(sigma[i], synd[k - i])
    derivative = [sigma[j] if j % 2 == 1 else 0 for j in range(1, len(sigma))]
    roots = 0
    repeated = False
    corrections = {}
    for p in range(n):
        x_inv = jh_rs.power(-(n - 1 - p))
        if evaluate(sigma, x_inv):
            continue
        roots += 1
        denominator = evaluate(derivative, x_inv)
        if denominator == 0:
            repeated = True
        elif p < RS_K:
            corrections[p] = jh_rs.mul(evaluate(omega, x_inv), jh_rs.inv(denominator))
    return True, roots == length and not repeated, length, corrections


def reference_decode(received, parity, erasures):
    """Return (success, corrected word, errors, erasures, attempts) of the decoder's procedure.

    Each attempt is (erasures used, locator passed, search passed, corrections found).
    """
    if parity == 0 or not any(jh_rs.syndromes(received, parity)):
        return True, list(received), 0, 0, []
    tried = []
    plans = [sorted(erasures), []] if erasures else [[]]
    for flags in plans:
        located, searched, length, corrections = decode_attempt(received, parity, flags)
        tried.append((len(flags), located, searched, len(corrections)))
        # Only a first errors-only attempt streams before its search ends
        if searched or (located and len(plans) == 1):
            word = list(received)
            for position, value in corrections.items():
                word[position] ^= value
            if searched:
                return True, word, length - len(flags), len(flags), tried
            return False, word, 0, 0, tried
    return False, list(received), 0, 0, tried


def symbols_to_bits(symbols):
    return [bit for symbol in symbols for bit in int_to_bits(symbol, SYM_W)]


def host_data_from_codeword(codeword):
    """Demodulate the message symbols into the 4,096 host bytes."""
    bits = symbols_to_bits(codeword[:RS_K])[:32960]
    words = [bits_to_int(bits[16 * i:16 * i + 16]) for i in range(2060)]
    data_bits = []
    for word in mask_decode(words):
        data_bits += int_to_bits(word, 16)
    return data_bits


def beats_from_bits(bits):
    data = bytes(bits_to_int(bits[8 * b:8 * b + 8]) for b in range(4096))
    return [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(BEATS)]


def entry_words(codeword, parity, flags):
    """Lay the codeword into the entry map of the decoder."""
    bits = symbols_to_bits(codeword)
    bits += [k % 2 for k in range(len(bits), INFO_BITS)]
    words = []
    for index in range(DATA_INDEXES):
        chunk = bits[WORD_BITS * index:WORD_BITS * (index + 1)]
        words.append(sum(bit << j for j, bit in enumerate(chunk)))
    for index in range(ERASE_INDEXES):
        value = 0
        for j in range(WORD_BITS):
            if WORD_BITS * index + j in flags:
                value |= 1 << j
        words.append(value)
    return words


# ----------------------------------------------------------------------
# Sector builder

class Sector:
    """One sector with its entry contents and expected results."""

    def __init__(self, rng, tag, parity, pset=0, errors=0, erased_errors=0,
                 clean_flags=0, exit_reason=EXIT_CLEAN, erase_cap=0, stored=True,
                 code=SC_OK, lba=None, written_lba=None, error_index=-1, mode=0,
                 after_flush=0, error_values=None, secondary_sync=0, budget_hit=0,
                 corrected_index=-1):
        self.tag = tag
        self.secondary_sync = secondary_sync
        self.budget_hit = budget_hit
        self.corrected_index = corrected_index
        self.pset = pset
        self.entry = tag % 8
        self.stored = stored
        self.code = code
        self.exit_reason = exit_reason
        self.iterations = tag % 13
        self.error_index = error_index
        self.mode = mode
        self.after_flush = after_flush
        self.lba = rng.getrandbits(48) if lba is None else lba
        written_lba = self.lba if written_lba is None else written_lba

        # Build the written sector
        data = bytes(rng.getrandbits(8) for _ in range(4096))
        bits = bytes_to_bits(data)
        crc = crc32_bits(bits, written_lba)
        bits += int_to_bits(crc, 32) + [0] * 16
        words = [bits_to_int(bits[16 * i:16 * i + 16]) for i in range(2051)]
        modulated = mask_encode(words)
        assert mask_decode(modulated) == words
        message_bits = []
        for word in modulated:
            message_bits += int_to_bits(word, 16)
        message_bits += [0] * 4
        message = [bits_to_int(message_bits[12 * i:12 * i + 12]) for i in range(RS_K)]
        codeword = rs_encode(message, parity)
        self.codeword = codeword

        # Corrupt symbols, the first erased_errors of them flagged
        positions = rng.sample(range(len(codeword)), errors + clean_flags)
        received = list(codeword)
        for position in positions[:errors]:
            received[position] ^= rng.randrange(1, 4096)
        for position, value in (error_values or {}).items():
            received[position] ^= value
        self.received = received
        flags = set(positions[:erased_errors]) | set(positions[errors:])
        flag_count = len(flags)

        # Decide as the specification says, and check the success cases with reedsolo
        limit = min(erase_cap, max(parity - 2, 0))
        use_erasures = (exit_reason not in (EXIT_CLEAN, EXIT_CONVERGED) and 0 < flag_count <= limit)
        erasures = sorted(flags) if use_erasures else []
        rs_ok, output, self.rs_errors, self.rs_erasures, self.attempts = reference_decode(
            received, parity, erasures)
        # Only data symbols are corrected, parity symbols do not leave
        if rs_ok and received != codeword and parity:
            check = rs_decode(received, parity, erasures if self.rs_erasures else [])
            assert output[:RS_K] == check[:RS_K], "the reference decoder and reedsolo disagree"
        if use_erasures and 2 * (errors - erased_errors) + flag_count <= parity:
            assert rs_ok and output[:RS_K] == codeword[:RS_K]
        if 2 * (errors + len(error_values or {})) <= parity:
            assert rs_ok and output[:RS_K] == codeword[:RS_K]
        data_bits = host_data_from_codeword(output)
        crc_ok = crc32_bits(data_bits[:DATA_BITS], self.lba) == bits_to_int(data_bits[DATA_BITS:DATA_BITS + 32])

        self.beats = beats_from_bits(data_bits[:DATA_BITS])
        self.words = entry_words(received, parity, flags)
        self.success = int(stored and rs_ok and error_index < 0)
        if not stored:
            self.expect_code, self.expect_cause = code, CAUSE_NONE
            self.beats = [0] * BEATS
            self.rs_errors = self.rs_erasures = 0
        elif error_index >= 0:
            self.expect_code, self.expect_cause = SC_MEM_ERROR, CAUSE_NONE
        elif not rs_ok:
            self.expect_code, self.expect_cause = SC_FAILED, CAUSE_RS
            self.rs_errors = self.rs_erasures = 0
        elif not crc_ok:
            difference = (self.lba ^ written_lba)
            low_only = difference != 0 and difference >> 16 == 0
            self.expect_code = SC_FAILED
            self.expect_cause = CAUSE_LBA if low_only and output[:RS_K] == codeword[:RS_K] else CAUSE_CRC
        else:
            self.expect_code, self.expect_cause = SC_OK, CAUSE_NONE
        if mode == 1:
            self.expect_code, self.expect_cause = SC_FLUSHED, CAUSE_NONE

    def lines(self):
        head = (f"{self.tag} {self.lba:012x} {self.pset} {self.entry} {int(self.stored)} "
                f"{self.code} {self.exit_reason} {self.iterations} {self.error_index} "
                f"{self.mode} {self.after_flush} {self.expect_code} {self.expect_cause} "
                f"{self.rs_errors} {self.rs_erasures} {self.success} {self.secondary_sync} "
                f"{self.budget_hit} {self.corrected_index}")
        words = " ".join(f"{word:032x}" for word in self.words)
        beats = " ".join(f"{beat:016x}" for beat in self.beats)
        return [head, words, beats]


# ----------------------------------------------------------------------
# Build once and run each case

@pytest.fixture(scope="module", params=list(BUILDS))
def binary(request):
    names = ["jh_rsdec_gf_pkg.sv", "jh_rsdec_table_pkg.sv", "jh_rsdec_syndrome.sv",
             "jh_rsdec_read.sv", "jh_rsdec_bm.sv", "jh_rsdec_gfinv.sv",
             "jh_rsdec_chien.sv", "jh_rsdec_fixlist.sv", "jh_rsdec_decode.sv",
             "jh_rsdec_stream.sv"]
    root = simrun.ROOT
    wanted = [str(root / "rtl" / "jh_pkg.sv")]
    wanted += [str(root / "rtl" / name) for name in names]
    wanted += [str(root / "rtl" / "jh_ram_sp.sv"), str(root / "rtl" / "jh_rsdec.sv"),
               str(root / "dv" / "tb" / "rsdec" / "tb_rsdec.sv")]
    build = request.param
    print(f"[build] RS decoder, {build} build", flush=True)
    return simrun.build(f"rsdec_{build}", "tb_rsdec", wanted,
                        parameters={"BUILD_ID": BUILDS[build]})


def write_case(binary, name, sectors, psets, ready, status_ready, gap, flush_sector, flush_beat):
    folder = simrun.BUILD / "rsdec_cases"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"{name}_{binary.parent.parent.name}.txt"
    lines = [f"{len(sectors)} {ready} {status_ready} {gap} {flush_sector} {flush_beat}"]
    lines += [f"{parity} {cap}" for parity, cap in psets]
    for sector in sectors:
        lines += sector.lines()
    path.write_text("\n".join(lines) + "\n")
    print(f"[case] {name}: {len(sectors)} sectors", flush=True)
    return path


def write_starts(binary, name, tags):
    """Write the tags that the read starts carry, in start order, and give the plusarg."""
    folder = simrun.BUILD / "rsdec_cases"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"{name}_starts_{binary.parent.parent.name}.txt"
    path.write_text("\n".join(str(tag) for tag in tags) + "\n")
    print(f"[case] {name}: read starts carry tags {list(tags)}", flush=True)
    return f"+starts={path}"


def sequence_starts(tags, restarts=()):
    """Tags that the shared sequence gives the reads when no write takes a tag between them.

    The first read carries the first sector's tag, every read after it one more, and the read of
    a sector in restarts (the first sector after a taken rearm) carries 0.
    """
    starts = []
    tag = tags[0]
    for index in range(len(tags)):
        if index in restarts:
            tag = 0
        starts.append(tag)
        tag = (tag + 1) % 256
    return starts


def run_case(binary, name, sectors, psets, ready=100, status_ready=100, gap=0,
             flush_sector=-1, flush_beat=-1, status_hold=0, rearm_before=-1, rearm_armed=False,
             rearm_new=-1, rearm_next=(-1, -1), output_lines=None, starts=None):
    path = write_case(binary, name, sectors, psets, ready, status_ready, gap, flush_sector,
                      flush_beat)
    plusargs = [f"+case={path}", f"+status_hold={status_hold}", f"+rearm_before={rearm_before}",
                f"+rearm_new={rearm_new}", f"+rearm_next_before={rearm_next[0]}",
                f"+rearm_next_new={rearm_next[1]}"]
    plusargs += ["+rearm_armed"] if rearm_armed else []
    plusargs += [write_starts(binary, name, starts)] if starts is not None else []
    output = simrun.run(binary, plusargs, timeout=300)
    if output_lines is not None:
        output_lines.extend(output.splitlines())
    latencies = {int(k): int(v) for k, v in re.findall(r"^latency (\d+) (\d+)", output, re.M)}
    gaps = {int(k): int(v) for k, v in re.findall(r"^gap (\d+) (\d+)", output, re.M)}
    return latencies, gaps


def run_expect_tag_order(binary, path, plusargs, expected="rsdec_tag_order"):
    """Run a case past its design assertions and check that the expected one alone fires."""
    # Let the run go on past the design assertion, so that the testbench's own checks count too
    command = [str(binary), "+verilator+seed+1", "+verilator+rand+reset+2",
               "+verilator+error+limit+100", f"+case={path}"] + plusargs
    command += simrun.coverage_file(binary)
    print(f"[run] {' '.join(command[1:])}", flush=True)
    result = subprocess.run(command, capture_output=True, text=True, timeout=300,
                            cwd=str(simrun.ROOT))
    output = result.stdout + result.stderr
    print(output[-3000:], flush=True)
    fired = ASSERTION_LINE.findall(output)
    print(f"[check] design assertions fired: {fired}", flush=True)
    assert fired and set(fired) == {expected}, f"expected {expected} alone to fire, got {fired}"
    counts = simrun.RESULT_LINE.findall(output)
    assert counts, "testbench printed no 'N passed, N failed' line"
    passed, failed = (int(value) for value in counts[-1])
    assert failed == 0 and passed > 0, f"testbench checks: {passed} passed, {failed} failed"


PSETS = [(16, 14), (32, 30), (64, 62), (0, 0)]


def find_sector(rng, wanted, tag, parity, tries=200, **options):
    """Draw sectors until one meets the wanted condition."""
    for _ in range(tries):
        sector = Sector(rng, tag, parity, **options)
        if wanted(sector):
            return sector
    raise AssertionError(f"no sector of tag {tag} met the condition in {tries} draws")


def test_outputs_zero_in_reset(binary):
    """Hold reset for eight clocks and check every output of jh_rsdec is 0."""
    print("[case] reset held for eight clocks", flush=True)
    output = simrun.run(binary, ["+reset_hold"], timeout=300)
    assert "every output checked over 8 clocks in reset" in output


@pytest.mark.parametrize("tags, new", [((0, 0), 1), ((3, 4, 0, 1), 2), ((6, 2), 1),
                                       ((3, 7), 1)],
                         ids=["restart", "old_ahead", "restart_lower", "restart_higher"])
def test_rearm_restarts_tags(binary, tags, new):
    """A taken rearm before the second sector restarts tags, old tags ahead of the new ones."""
    rng = random.Random(61)
    sectors = [Sector(rng, tag, 16, pset=0, errors=index % 3) for index, tag in enumerate(tags)]
    print(f"[case] tags {list(tags)}, rearm before the second sector, new sequence from sector "
          f"{new}", flush=True)
    name = "rearm_" + "_".join(str(tag) for tag in tags)
    run_case(binary, name, sectors, PSETS, gap=-2, rearm_before=1, rearm_new=new)


# Tags, sector before which the rearm is written, first sector of the new sequence, release gap
# and the fewest reads that must still be open at the rearm
REARM_LEGAL = {
    "none_open_ahead": ((250, 0, 1, 2), 1, 1, -2, 0),
    "one_open_ahead": ((250, 251, 0, 1), 1, 2, -2, 1),
    "several_open_near_255": ((252, 253, 254, 255, 0, 2, 3), 3, 4, 0, 3),
    "several_open_wrap": ((254, 255, 0, 1, 0, 1), 2, 4, 0, 3),
    "several_open_behind": ((3, 4, 5, 6, 1, 2), 3, 4, 0, 3),
    "open_before_first_record": ((0, 1, 0, 1), 1, 2, 0, 2),
    "writes_before_first_read": ((250, 200, 201), 1, 1, -2, 0),
}

@pytest.mark.parametrize("case", list(REARM_LEGAL))
def test_rearm_order_legal(binary, case):
    """Old reads still open at a taken rearm finish in order, then the tags restart from 0."""
    tags, before, new, gap, fewest_open = REARM_LEGAL[case]
    rng = random.Random(73)
    sectors = [Sector(rng, tag, 16, pset=0, errors=index % 2) for index, tag in enumerate(tags)]
    print(f"[case] tags {list(tags)}, rearm before sector {before}, new sequence from sector "
          f"{new}", flush=True)
    lines = []
    run_case(binary, f"rearm_legal_{case}", sectors, PSETS, gap=gap, rearm_before=before,
             rearm_new=new, output_lines=lines)
    open_counts = [int(line.split()[-1]) for line in lines if line.startswith("rearm reads open")]
    print(f"[check] reads open at the rearm: {open_counts}", flush=True)
    assert len(open_counts) == 1 and open_counts[0] >= fewest_open, \
        f"expected at least {fewest_open} reads open at the rearm, got {open_counts}"


# Tags, sector before which the rearm is written and first sector of the new sequence
REARM_ILLEGAL = {
    "backward_after_restart": ((250, 0, 2, 1), 1, 1),
    "restart_before_old_done": ((10, 0, 1), 1, 2),
    "first_far_from_zero": ((250, 200, 201), 1, 1),
}


@pytest.mark.parametrize("case", list(REARM_ILLEGAL))
def test_rearm_order_illegal(binary, case):
    """A tag order that a taken rearm does not explain fires rsdec_tag_order."""
    tags, before, new = REARM_ILLEGAL[case]
    rng = random.Random(79)
    sectors = [Sector(rng, tag, 16, pset=0) for tag in tags]
    path = write_case(binary, f"rearm_illegal_{case}", sectors, PSETS, 100, 100, -2, -1, -1)
    print(f"[case] tags {list(tags)}, rearm before sector {before}, new sequence from sector "
          f"{new}", flush=True)
    starts = write_starts(binary, f"rearm_illegal_{case}", sequence_starts(tags, {new}))
    run_expect_tag_order(binary, path, [f"+rearm_before={before}", f"+rearm_new={new}", starts])


# Tags, then the sector before which each of two rearms is written and the first sector of the
# sequence it starts
REARM_NESTED_LEGAL = {
    "two_restarts_open": ((250, 251, 0, 1, 0, 1), (1, 2), (3, 4)),
    "second_before_first_done": ((100, 101, 102, 0, 1, 0), (1, 3), (4, 5)),
}
REARM_NESTED_ILLEGAL = {
    "backward_in_middle": ((250, 251, 0, 2, 1, 0), (1, 2), (4, 5)),
    "late_restart": ((250, 251, 0, 1, 0, 1), (1, 2), (3, 3)),
}


@pytest.mark.parametrize("case", list(REARM_NESTED_LEGAL))
def test_rearm_nested_legal(binary, case):
    """A second rearm while reads of two sequences are open keeps both restart points."""
    tags, first, second = REARM_NESTED_LEGAL[case]
    rng = random.Random(83)
    sectors = [Sector(rng, tag, 16, pset=0) for tag in tags]
    print(f"[case] tags {list(tags)}, rearms before sectors {first[0]} and {second[0]}, new "
          f"sequences from sectors {first[1]} and {second[1]}", flush=True)
    lines = []
    run_case(binary, f"rearm_nested_{case}", sectors, PSETS, gap=0, rearm_before=first[0],
             rearm_new=first[1], rearm_next=second, output_lines=lines)
    open_counts = [int(line.split()[-1]) for line in lines if line.startswith("rearm reads open")]
    print(f"[check] reads open at the rearms: {open_counts}", flush=True)
    assert len(open_counts) == 2 and open_counts[1] > second[1] - first[1], \
        f"expected reads of the first sequence still open at the second rearm, got {open_counts}"


@pytest.mark.parametrize("case", list(REARM_NESTED_ILLEGAL))
def test_rearm_nested_illegal(binary, case):
    """A tag order that two taken rearms do not explain fires rsdec_tag_order."""
    tags, first, second = REARM_NESTED_ILLEGAL[case]
    rng = random.Random(89)
    sectors = [Sector(rng, tag, 16, pset=0) for tag in tags]
    path = write_case(binary, f"rearm_nested_illegal_{case}", sectors, PSETS, 100, 100, 0, -1, -1)
    print(f"[case] tags {list(tags)}, rearms before sectors {first[0]} and {second[0]}, new "
          f"sequences from sectors {first[1]} and {second[1]}", flush=True)
    starts = write_starts(binary, f"rearm_nested_illegal_{case}",
                          sequence_starts(tags, {first[1], second[1]}))
    run_expect_tag_order(binary, path, [f"+rearm_before={first[0]}", f"+rearm_new={first[1]}",
                                        f"+rearm_next_before={second[0]}",
                                        f"+rearm_next_new={second[1]}", starts])


@pytest.mark.parametrize("tags", [(3, 0), (6, 2)], ids=["to_zero", "to_lower"])
def test_rearm_while_armed_keeps_order_check(binary, tags):
    """A rearm written while armed restarts nothing, so a backward tag step fires the check."""
    rng = random.Random(67)
    sectors = [Sector(rng, tag, 16, pset=0) for tag in tags]
    path = write_case(binary, f"rearm_armed_{tags[1]}", sectors, PSETS, 100, 100, -2, -1, -1)
    print(f"[case] tags {list(tags)}, rearm written while armed before the second sector",
          flush=True)
    starts = write_starts(binary, f"rearm_armed_{tags[1]}", sequence_starts(tags))
    run_expect_tag_order(binary, path, ["+rearm_before=1", "+rearm_armed", starts])


def test_rearm_while_armed_forward(binary):
    """A rearm written while armed, with tags that keep stepping forward, passes."""
    rng = random.Random(71)
    sectors = [Sector(rng, tag, 16, pset=0) for tag in (3, 4)]
    print("[case] tags [3, 4], rearm written while armed before the second sector", flush=True)
    run_case(binary, "rearm_armed_forward", sectors, PSETS, gap=-2, rearm_before=1,
             rearm_armed=True)


# Record tags, with the reads started in the same order
TAG_ORDER_LEGAL = {
    "writes_between": (10, 200, 201),
    "writes_across_wrap": (100, 50, 51),
    "skips_of_129": (1, 130, 3, 132),
}


@pytest.mark.parametrize("case", list(TAG_ORDER_LEGAL))
def test_tag_order_writes_between(binary, case):
    """Reads with 127 or more write tags between them leave in start order and pass."""
    tags = TAG_ORDER_LEGAL[case]
    rng = random.Random(97)
    sectors = [Sector(rng, tag, 16, pset=0, errors=index % 2) for index, tag in enumerate(tags)]
    print(f"[case] tags {list(tags)}, reads started in the same order", flush=True)
    run_case(binary, f"tag_order_{case}", sectors, PSETS, gap=0)


# Record tags and the tags of the read starts, in start order
TAG_ORDER_ILLEGAL = {
    "first_start_last": ((100, 201, 2), (2, 100, 201)),
    "start_without_record": ((5, 7, 8), (5, 6, 7)),
}


@pytest.mark.parametrize("case", list(TAG_ORDER_ILLEGAL))
def test_tag_order_start_mismatch(binary, case):
    """Records that step forward but leave out of start order fire rsdec_tag_order."""
    tags, start_tags = TAG_ORDER_ILLEGAL[case]
    rng = random.Random(101)
    sectors = [Sector(rng, tag, 16, pset=0) for tag in tags]
    path = write_case(binary, f"tag_order_illegal_{case}", sectors, PSETS, 100, 100, 0, -1, -1)
    print(f"[case] record tags {list(tags)}, start tags {list(start_tags)}", flush=True)
    starts = write_starts(binary, f"tag_order_illegal_{case}", start_tags)
    run_expect_tag_order(binary, path, [starts])


def test_clean(binary):
    rng = random.Random(11)
    sectors = [Sector(rng, tag, 16) for tag in range(2)]
    latencies, _ = run_case(binary, "clean", sectors, PSETS, gap=-1)
    print(f"[result] clean latency {latencies}")
    assert latencies[0] < LATENCY_LIMIT


def test_max_errors(binary):
    rng = random.Random(12)
    sectors = [Sector(rng, 0, 16, pset=0, errors=8),
               Sector(rng, 1, 32, pset=1, errors=16),
               Sector(rng, 2, 64, pset=2, errors=32)]
    latencies, _ = run_case(binary, "max_errors", sectors, PSETS, gap=-1)
    print(f"[result] max errors latency {latencies}")


def test_latency(binary):
    rng = random.Random(21)
    sectors = [Sector(rng, 0, 64, pset=2), Sector(rng, 1, 64, pset=2, errors=32),
               Sector(rng, 2, 16, pset=0), Sector(rng, 3, 16, pset=0, errors=8)]
    latencies, _ = run_case(binary, "latency", sectors, PSETS, gap=-2)
    for k, label in enumerate(["clean, 2t = 64", "32 errors, 2t = 64", "clean, 2t = 16",
                               "8 errors, 2t = 16"]):
        print(f"[result] release to last beat, {label}: {latencies[k]} clocks "
              f"(limit {LATENCY_LIMIT})")
    assert all(latencies[k] < LATENCY_LIMIT for k in range(len(sectors)))


def test_errors_and_erasures(binary):
    rng = random.Random(13)
    sectors = [
        Sector(rng, 0, 32, pset=1, errors=14, erased_errors=12, exit_reason=EXIT_STALLED,
               erase_cap=30),
        Sector(rng, 1, 64, pset=2, errors=40, erased_errors=30, exit_reason=EXIT_STALLED,
               erase_cap=62),
        # More flags than the cap, decoded errors-only
        Sector(rng, 2, 16, pset=0, errors=6, erased_errors=6, clean_flags=10,
               exit_reason=EXIT_STALLED, erase_cap=14),
        # A converged sector ignores its flags
        Sector(rng, 3, 32, pset=1, errors=3, erased_errors=3, exit_reason=EXIT_CONVERGED,
               erase_cap=30),
    ]
    run_case(binary, "errors_erasures", sectors, PSETS, gap=-1)


def test_too_many_errors(binary):
    rng = random.Random(14)
    sectors = [Sector(rng, 0, 16, pset=0, errors=12), Sector(rng, 1, 16, pset=0, errors=2)]
    assert sectors[0].expect_cause == CAUSE_RS
    run_case(binary, "too_many", sectors, PSETS, gap=-1)


def test_search_failure(binary):
    rng = random.Random(22)

    # Locator of the right length whose roots fall short, some on data symbols
    def search_fails(sector):
        return any(located and not searched and found
                   for _, located, searched, found in sector.attempts)

    errors_only = find_sector(rng, search_fails, 0, 16, pset=0, errors=9)
    assert errors_only.expect_cause == CAUSE_RS

    # The erasure search fails after its locator passed, and errors-only succeeds
    def erasure_search_fails(sector):
        return (len(sector.attempts) == 2 and search_fails(sector) and sector.attempts[0][0]
                and sector.rs_erasures == 0 and sector.expect_code == SC_OK)

    fallback = find_sector(rng, erasure_search_fails, 1, 16, pset=0, errors=4, clean_flags=12,
                           exit_reason=EXIT_STALLED, erase_cap=14)
    # Both attempts fail, and the retry's search found corrections it must not apply
    def retry_search_fails(sector):
        return (len(sector.attempts) == 2 and sector.attempts[1][1]
                and not sector.attempts[1][2] and sector.attempts[1][3])

    retry_fails = find_sector(rng, retry_search_fails, 4, 16, pset=0, errors=9, clean_flags=6,
                              exit_reason=EXIT_STALLED, erase_cap=14)
    assert retry_fails.expect_cause == CAUSE_RS
    sectors = [errors_only, fallback, Sector(rng, 2, 16, pset=0, errors=3),
               find_sector(rng, erasure_search_fails, 3, 32, pset=1, errors=10, clean_flags=16,
                           exit_reason=EXIT_STOPPED, erase_cap=30),
               retry_fails, Sector(rng, 5, 16, pset=0, errors=2)]
    for sector in sectors:
        print(f"[case] sector {sector.tag}: attempts {sector.attempts}, "
              f"expected code {sector.expect_code} cause {sector.expect_cause}")
    run_case(binary, "search_failure", sectors, PSETS, gap=0)


def locator_failure_pattern(rng, parity):
    """Error values at 2t positions whose syndromes are all zero but the last.

    The last syndrome alone gives Berlekamp-Massey a locator of length 2t, so 2L > 2t and the
    decode fails before the search.
    """
    field = gf_field()
    n = RS_K + parity
    positions = rng.sample(range(n), parity)
    locators = field([jh_rs.power(n - 1 - p) for p in positions])
    powers = field([[int(x ** j) for x in locators] for j in range(1, parity + 1)])
    target = field([0] * (parity - 1) + [1])
    values = np.linalg.solve(powers, target)
    pattern = {p: int(v) for p, v in zip(positions, values) if int(v)}
    return pattern


def test_locator_failure(binary):
    """Uncorrectable patterns that fail in Berlekamp-Massey leave as read with CAUSE_RS."""
    rng = random.Random(23)
    sectors = []
    for tag, (parity, pset) in enumerate([(16, 0), (32, 1)]):
        pattern = locator_failure_pattern(rng, parity)
        sector = Sector(rng, tag, parity, pset=pset, error_values=pattern)
        synd = jh_rs.syndromes(sector.received, parity)
        print(f"[case] sector {tag}: {len(pattern)} symbol errors at 2t = {parity}, last "
              f"syndrome {synd[-1]:#05x}, attempts {sector.attempts}", flush=True)
        assert not any(synd[:-1]) and synd[-1], "the pattern's syndromes are not 0 ... 0, x"
        assert sector.attempts == [(0, False, False, 0)], "the reference passed the locator step"
        assert rs_decode(sector.received, parity, []) is None, "reedsolo decoded the pattern"
        assert (sector.expect_code, sector.expect_cause) == (SC_FAILED, CAUSE_RS)
        sectors.append(sector)
    sectors.append(Sector(rng, 2, 16, pset=0, errors=5))
    run_case(binary, "locator_failure", sectors, PSETS, gap=0)


def test_release_flags_and_unstored(binary):
    """Secondary-sync, budget and memory flags pass through, aborted and missed sectors send zeros."""
    rng = random.Random(24)
    sectors = [
        Sector(rng, 0, 16, pset=0, errors=3, secondary_sync=1),
        Sector(rng, 1, 16, pset=0, stored=False, code=SC_ABORTED),
        Sector(rng, 2, 32, pset=1, errors=6, secondary_sync=1, budget_hit=1,
               exit_reason=EXIT_STOPPED, corrected_index=100),
        Sector(rng, 3, 16, pset=0, stored=False, code=SC_SYNC_MISSED),
        Sector(rng, 4, 16, pset=0, stored=False, code=SC_ABORTED),
        Sector(rng, 5, 16, pset=0, corrected_index=7),
    ]
    for sector in sectors:
        print(f"[case] sector {sector.tag}: stored {int(sector.stored)}, expected code "
              f"{sector.expect_code}, secondary_sync {sector.secondary_sync}, corrected word "
              f"{sector.corrected_index}", flush=True)
    run_case(binary, "release_flags", sectors, PSETS, ready=60, status_ready=60, gap=0)


def test_status_held(binary):
    """Records queue behind a status stream held low until they fill its room, then drain in order."""
    rng = random.Random(25)
    sectors = [Sector(rng, tag, 16, pset=0, errors=rng.randrange(0, 9)) for tag in range(6)]
    run_case(binary, "status_held", sectors, PSETS, ready=100, status_ready=50, gap=0,
             status_hold=4000)


def test_erasure_fallback(binary):
    rng = random.Random(15)
    sectors = [Sector(rng, 0, 16, pset=0, errors=4, clean_flags=12, exit_reason=EXIT_STALLED,
                      erase_cap=14)]
    assert sectors[0].rs_erasures == 0 and sectors[0].rs_errors == 4
    run_case(binary, "fallback", sectors, PSETS)


def test_no_parity_and_checks(binary):
    rng = random.Random(16)
    sectors = [
        Sector(rng, 0, 0, pset=3),
        Sector(rng, 1, 0, pset=3, errors=1),
        Sector(rng, 2, 16, pset=0, lba=0x123456789ABC, written_lba=0x12345678F0F0),
        Sector(rng, 3, 16, pset=0, lba=0x123456789ABC, written_lba=0x923456789ABC),
    ]
    assert [s.expect_cause for s in sectors] == [CAUSE_NONE, CAUSE_CRC, CAUSE_LBA, CAUSE_CRC]
    run_case(binary, "checks", sectors, PSETS)


def test_back_to_back(binary):
    rng = random.Random(17)
    sectors = [Sector(rng, 0, 16), Sector(rng, 1, 16, errors=3), Sector(rng, 2, 16),
               Sector(rng, 3, 64, pset=2, errors=20), Sector(rng, 4, 64, pset=2, errors=32),
               Sector(rng, 5, 16)]
    latencies, gaps = run_case(binary, "back_to_back", sectors, PSETS, gap=0)
    print(f"[result] back-to-back gaps {gaps}, first latency {latencies[0]}")
    assert latencies[0] < LATENCY_LIMIT
    assert len(gaps) == len(sectors) - 1 and all(value == 0 for value in gaps.values())


def test_back_pressure(binary):
    rng = random.Random(18)
    sectors = [Sector(rng, tag, 32, pset=1, errors=rng.randrange(0, 17)) for tag in range(5)]
    run_case(binary, "back_pressure", sectors, PSETS, ready=40, status_ready=30, gap=-1)


def test_unstored_and_memory_error(binary):
    rng = random.Random(19)
    sectors = [Sector(rng, 0, 16), Sector(rng, 1, 16, stored=False, code=SC_OVERRUN),
               Sector(rng, 2, 16, errors=2, error_index=100), Sector(rng, 3, 16, errors=1)]
    run_case(binary, "unstored_memory", sectors, PSETS, ready=70, gap=0)


def test_flush(binary):
    rng = random.Random(20)
    sectors = [Sector(rng, 0, 16), Sector(rng, 1, 16, errors=2, mode=1),
               Sector(rng, 2, 16, mode=2), Sector(rng, 3, 16, errors=1, after_flush=1)]
    run_case(binary, "flush", sectors, PSETS, ready=30, status_ready=50, gap=0,
             flush_sector=1, flush_beat=200)


def test_flush_records_owed(binary):
    """A flush while two records wait on a held status stream leaves them and the closed
    packet's record owed."""
    rng = random.Random(21)
    sectors = [Sector(rng, 0, 16), Sector(rng, 1, 16, errors=1),
               Sector(rng, 2, 16, errors=2, mode=1), Sector(rng, 3, 16, mode=2),
               Sector(rng, 4, 16, after_flush=1)]
    output = []
    run_case(binary, "flush_owed", sectors, PSETS, ready=100, status_ready=100, gap=0,
             flush_sector=2, flush_beat=100, status_hold=6000, output_lines=output)
    assert "[tb] 3 status records owed at the flush, TLAST not transferred in its clock" in output


def test_flush_with_last_beat(binary):
    """A flush in the clock of a TLAST transfer leaves that sector's record owed, and the sector
    completes."""
    rng = random.Random(22)
    sectors = [Sector(rng, 0, 16), Sector(rng, 1, 16, errors=1), Sector(rng, 2, 16, mode=2),
               Sector(rng, 3, 16, after_flush=1)]
    output = []
    run_case(binary, "flush_last_beat", sectors, PSETS, ready=100, status_ready=100, gap=0,
             flush_sector=1, flush_beat=BEATS - 3, status_hold=6000, output_lines=output)
    assert "[tb] 2 status records owed at the flush, TLAST transferred in its clock" in output


def test_flush_record_start_mismatch(binary):
    """An SC_FLUSHED record whose tag is not the oldest open read start fires rsdec_flushed_tag."""
    rng = random.Random(20)
    sectors = [Sector(rng, 0, 16), Sector(rng, 1, 16, errors=2, mode=1),
               Sector(rng, 2, 16, mode=2), Sector(rng, 3, 16, errors=1, after_flush=1)]
    path = write_case(binary, "flush_start_mismatch", sectors, PSETS, 30, 50, 0, 1, 200)
    print("[case] flush while sector 1 streams, its read started with tag 5", flush=True)
    starts = write_starts(binary, "flush_start_mismatch", (0, 5, 2, 3))
    run_expect_tag_order(binary, path, [starts], expected="rsdec_flushed_tag")
