"""Sector buffer tests: entries, LLR contexts, sample slots and the SISO port."""

import numpy as np
import pytest

import simrun
from jh_code import Code

SOURCES = ["rtl/jh_pkg.sv", "rtl/jh_code_main_pkg.sv", "rtl/jh_ram_sp.sv",
           "rtl/jh_sbuf_entry.sv", "rtl/jh_sbuf_place.sv", "rtl/jh_sbuf_merge.sv",
           "rtl/jh_sbuf_back.sv", "rtl/jh_sbuf_lanes.sv", "rtl/jh_sbuf_fetch.sv",
           "rtl/jh_sbuf_pair.sv", "rtl/jh_sbuf_slot.sv", "rtl/jh_sbuf_llr.sv", "rtl/jh_sbuf.sv"]

CW_BITS = 35328
INFO_BITS = 33792
GROUP_BITS = 256
GROUPS = 138
SUM_W = 10
COUNT_W = 3
FIELD_W = SUM_W + COUNT_W + 1
SECDED_DATA_W = 64
HALF_W = 72
LS_MAX = 31


def build_shape(build):
    """Lanes, SISO lanes and decoder rows of a build."""
    large = build == 0
    return (8 if large else 4), (32 if large else 16), (256 if large else 128)


def pack(values, width):
    """Pack lane values, lane 0 in the low bits."""
    total = 0
    for lane, value in enumerate(values):
        total |= (int(value) & ((1 << width) - 1)) << (lane * width)
    return total


def write_hex(path, rows, width):
    digits = max(1, (width + 3) // 4)
    path.write_text("".join(f"{row:0{digits}x}\n" for row in rows))


def frame_map(mark_len, secondary_offset, length, written_to_codeword):
    """Codeword index of every frame position, -1 at marks and tail."""
    index = np.full(length, -1, dtype=np.int64)
    for frame in range(length):
        if mark_len <= frame < mark_len + secondary_offset:
            written = frame - mark_len
        elif mark_len * 2 + secondary_offset <= frame < mark_len * 2 + CW_BITS:
            written = frame - 2 * mark_len
        else:
            continue
        index[frame] = written_to_codeword[written]
    return index


def make_case(folder, build, seed):
    """Write stimulus and expected values for one sector through the slot."""
    lanes, siso, rows = build_shape(build)
    rng = np.random.default_rng(seed)
    code = Code.load(simrun.ROOT / "rtl" / "jh_code_main_pkg.sv")
    written_to_codeword = code.written_to_codeword()
    columns = GROUPS * GROUP_BITS // rows

    mark_len = int(rng.integers(8, 25))
    secondary_offset = int(rng.integers(1, CW_BITS))
    origin = int(rng.integers(mark_len + 1, 3000))
    frame_length = 2 * mark_len + CW_BITS + 4
    blocks = -(-frame_length // siso)
    base = origin - mark_len
    stream_blocks = -(-(base + blocks * siso + 2 * siso) // lanes)
    sync_block = (origin + mark_len) // lanes + 4
    print(f"[case] build {build}: origin {origin}, mark {mark_len}, "
          f"secondary offset {secondary_offset}, {blocks} SISO blocks", flush=True)

    # Front-end stream
    samples = rng.integers(-128, 128, size=(stream_blocks, lanes))
    asperity = (rng.random(stream_blocks) < 0.03).astype(np.int64)
    hard = rng.integers(0, 2, size=(stream_blocks, lanes))
    stream_samples = samples.reshape(-1)
    stream_asperity = np.repeat(asperity, lanes)
    stream_hard = hard.reshape(-1)

    # Decoder L_d and SISO write-back values
    ld = rng.integers(-128, 128, size=(columns, rows))
    new_hard = rng.integers(0, 2, size=(blocks, siso))
    new_ls = rng.integers(-31, 32, size=(blocks, siso))

    index = frame_map(mark_len, secondary_offset, blocks * siso, written_to_codeword)
    ld_flat = ld.reshape(-1)

    want = {name: [] for name in ("sample", "count", "asperity", "hard", "prior", "hard_back")}
    ls_codeword = np.zeros(CW_BITS, dtype=np.int64)
    for block in range(blocks):
        frame = np.arange(block * siso, (block + 1) * siso)
        stream = base + frame
        lane_index = index[frame]
        codeword = lane_index >= 0
        prior = np.where(codeword, np.clip(ld_flat[np.maximum(lane_index, 0)], -LS_MAX, LS_MAX),
                         0)
        want["sample"].append(pack(stream_samples[stream], SUM_W))
        want["count"].append(pack(np.ones(siso, dtype=np.int64), COUNT_W))
        want["asperity"].append(pack(stream_asperity[stream], 1))
        want["hard"].append(pack(stream_hard[stream], 1))
        want["prior"].append(pack(prior, 6))
        want["hard_back"].append(pack(new_hard[block], 1))
        ls_codeword[lane_index[codeword]] = new_ls[block][codeword]

    # Every codeword index is written exactly once by a pass
    placed = index[index >= 0]
    assert np.array_equal(np.sort(placed), np.arange(CW_BITS))

    # A double error in one sample code erases the fields that touch it
    sample_codes = -(-FIELD_W * siso // SECDED_DATA_W)
    first_word = (base + siso) // siso
    single_word = first_word + 10 + (first_word % 2)
    double_word = single_word + 40
    double_code = int(rng.integers(0, sample_codes))
    if double_code * 64 + 9 >= FIELD_W * siso:
        double_code = 0
    flipped_stream = set()
    for lane in range(siso):
        low = lane * FIELD_W
        high = low + FIELD_W - 1
        if low <= double_code * 64 + 63 and high >= double_code * 64:
            flipped_stream.add(double_word * siso + lane)
    sample_flip, count_flip, asperity_flip = [], [], []
    for block in range(blocks):
        stream = base + np.arange(block * siso, (block + 1) * siso)
        erased = np.array([position in flipped_stream for position in stream])
        sample_flip.append(pack(np.where(erased, 0, stream_samples[stream]), SUM_W))
        count_flip.append(pack(np.where(erased, 0, 1), COUNT_W))
        asperity_flip.append(pack(np.where(erased, 1, stream_asperity[stream]), 1))

    # L_s columns, then a double error in one code of one column
    ls_columns = ls_codeword.reshape(columns, rows)
    ls_single_column = int(rng.integers(0, INFO_BITS // rows))
    ls_double_column = (ls_single_column + 7) % (INFO_BITS // rows)
    ls_double_code = int(rng.integers(0, rows * 6 // 64))
    ls_flip = ls_columns.copy()
    for row in range(rows):
        low = row * 6
        if low <= ls_double_code * 64 + 63 and low + 5 >= ls_double_code * 64:
            ls_flip[ls_double_column, row] = 0

    folder.mkdir(parents=True, exist_ok=True)
    config = [origin, mark_len, secondary_offset, stream_blocks, sync_block, blocks,
              single_word, double_word, double_code, ls_single_column, ls_double_column,
              ls_double_code, 0, 0, 0, 0]
    write_hex(folder / "config.hex", config, 32)
    for name, width in (("sample", lanes * 8), ("asperity", 1), ("hard", lanes)):
        write_hex(folder / f"fe_{name}_second.hex", [0], width)
    write_hex(folder / "fe_sample.hex", [pack(row, 8) for row in samples], lanes * 8)
    write_hex(folder / "fe_asperity.hex", asperity, 1)
    write_hex(folder / "fe_hard.hex", [pack(row, 1) for row in hard], lanes)
    write_hex(folder / "ld.hex", [pack(row, 8) for row in ld], rows * 8)
    write_hex(folder / "write_hard.hex", [pack(row, 1) for row in new_hard], siso)
    write_hex(folder / "write_ls.hex", [pack(row, 6) for row in new_ls], siso * 6)
    widths = {"sample": SUM_W, "count": COUNT_W, "asperity": 1, "hard": 1, "prior": 6, "hard_back": 1}
    for name, values in want.items():
        write_hex(folder / f"want_{name}.hex", values, siso * widths[name])
    write_hex(folder / "want_sample_flip.hex", sample_flip, siso * SUM_W)
    write_hex(folder / "want_count_flip.hex", count_flip, siso * COUNT_W)
    write_hex(folder / "want_asperity_flip.hex", asperity_flip, siso)
    write_hex(folder / "want_ls.hex", [pack(row, 6) for row in ls_columns], rows * 6)
    write_hex(folder / "want_ls_flip.hex", [pack(row, 6) for row in ls_flip], rows * 6)


@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_round_trips_and_secded(build):
    sources = [str(simrun.ROOT / name) for name in SOURCES + ["dv/tb/sbuf/tb_sbuf.sv"]]
    print(f"[sbuf] build {build}: entry and LLR round trips, SECDED single and double",
          flush=True)
    binary = simrun.build(f"sbuf_{build}", "tb_sbuf", sources, parameters={"BUILD": build})
    output = simrun.run(binary, seed=build + 3)
    assert "[tb_sbuf] LLR round trips" in output


@pytest.mark.parametrize("first_word", [141, 77])
def test_sbuf_entry_split_without_first_fragment(first_word):
    """The first info word of a split read is odd when its first fragment gave none."""
    sources = [str(simrun.ROOT / name) for name in SOURCES + ["dv/tb/sbuf/tb_sbuf.sv"]]
    print(f"[sbuf] first fragment missing, info words from odd word {first_word}", flush=True)
    binary = simrun.build("sbuf_0", "tb_sbuf", sources, parameters={"BUILD": 0})
    output = simrun.run(binary, plusargs=[f"+split_first={first_word}"], seed=5)
    assert "[tb_sbuf] info words of a split read without its first fragment" in output


@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_first_pass_over_random_ram(build):
    sources = [str(simrun.ROOT / name) for name in SOURCES + ["dv/tb/sbuf/tb_sbuf.sv"]]
    binary = simrun.build(f"sbuf_{build}", "tb_sbuf", sources, parameters={"BUILD": build})
    for seed in (21, 22, 23):
        print(f"[sbuf] build {build}, seed {seed}: first SISO and decoder passes over "
              "random RAM contents", flush=True)
        output = simrun.run(binary, plusargs=["+first_only"], seed=seed)
        assert "[tb_sbuf] first pass with an L_s single error" in output


@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_slot_and_siso_port(build):
    sources = [str(simrun.ROOT / name) for name in SOURCES + ["dv/tb/sbuf/tb_sbuf_slot.sv"]]
    folder = simrun.BUILD / "sim" / f"sbuf_slot_{build}" / "case"
    print(f"[sbuf] build {build}: sample slot, SISO port and L_s through the decoder port",
          flush=True)
    make_case(folder, build, seed=11 + build)
    binary = simrun.build(f"sbuf_slot_{build}", "tb_sbuf_slot", sources,
                          parameters={"BUILD": build})
    output = simrun.run(binary, plusargs=[f"+cases={folder}"], seed=build + 5)
    assert "[tb_sbuf_slot] decoder pass over L_s" in output


def split_reference(q, mark_len, secondary_offset, split_bit, fragments):
    """Slot contents at frame positions q of a split sector, by the placement rule: past the
    boundary B a position holds stream position o + q - B of the second fragment, below it
    the first fragment's stream from its own origin. A fragment without a mark holds nothing."""
    boundary = mark_len + split_bit + (mark_len if secondary_offset < split_bit else 0)
    values = {name: np.zeros(q.size, dtype=np.int64) for name in ("sample", "count", "asperity",
                                                                  "hard")}
    for part, (origin, samples, asperity, hard) in enumerate(fragments):
        own = q < boundary if part == 0 else q >= boundary
        if origin is None:
            continue
        stream = origin - mark_len + q if part == 0 else origin + q - boundary
        stored = own & (stream >= 0) & (stream < samples.size)
        safe = np.clip(stream, 0, samples.size - 1)
        values["sample"] = np.where(stored, samples[safe], values["sample"])
        values["count"] = np.where(stored, 1, values["count"])
        values["asperity"] = np.where(stored, asperity[safe], values["asperity"])
        values["hard"] = np.where(stored, hard[safe], values["hard"])
    return boundary, values


def make_split_case(folder, build, seed, split_bit, secondary_offset, kinds, aligned=None,
                    short=None):
    """Write stimulus and expected values for a split sector. kinds gives each fragment's mark:
    primary, secondary or none. An aligned case moves the split so that B mod 64 is aligned,
    and a short case ends the first fragment's samples that many positions before B."""
    lanes, siso, rows = build_shape(build)
    rng = np.random.default_rng(seed)
    code = Code.load(simrun.ROOT / "rtl" / "jh_code_main_pkg.sv")
    written_to_codeword = code.written_to_codeword()
    columns = GROUPS * GROUP_BITS // rows

    mark_len = int(rng.integers(8, 25))
    frame_length = 2 * mark_len + CW_BITS + 4
    blocks = -(-frame_length // siso)
    if aligned is not None:
        split_bit += (aligned - mark_len - split_bit) % 64
    boundary = mark_len + split_bit + (mark_len if secondary_offset < split_bit else 0)
    origins = [int(rng.integers(mark_len + 1, 2000)), int(rng.integers(mark_len + 1, 600))]

    # The first fragment runs a little past the boundary, the second to the end of the frame
    first_blocks = -(-(origins[0] - mark_len + boundary + int(rng.integers(0, 200))) // lanes)
    if short is not None:
        first_blocks = (origins[0] - mark_len + boundary - short) // lanes
    second_blocks = -(-(origins[1] + blocks * siso - boundary + 2 * siso) // lanes)
    fragments, streams, syncs = [], [], []
    for part, stream_blocks in enumerate((first_blocks, second_blocks)):
        samples = rng.integers(-128, 128, size=(stream_blocks, lanes))
        asperity = (rng.random(stream_blocks) < 0.03).astype(np.int64)
        hard = rng.integers(0, 2, size=(stream_blocks, lanes))
        streams.append((samples, asperity, hard))
        origin = origins[part] if kinds[part] != "none" else None
        fragments.append((origin, samples.reshape(-1), np.repeat(asperity, lanes),
                          hard.reshape(-1)))
        # A mark found on the secondary comes after that mark, later in the fragment
        mark_end = origins[part] + mark_len
        if kinds[part] == "secondary":
            mark_end += secondary_offset - (split_bit if part else 0)
        syncs.append(mark_end // lanes + 4)
    print(f"[case] build {build}: split bit {split_bit}, secondary offset {secondary_offset}, "
          f"boundary {boundary}, mark {mark_len}, origins {origins}, marks {kinds}, "
          f"{blocks} SISO blocks", flush=True)

    ld = rng.integers(-128, 128, size=(columns, rows))
    new_hard = rng.integers(0, 2, size=(blocks, siso))
    new_ls = rng.integers(-31, 32, size=(blocks, siso))
    index = frame_map(mark_len, secondary_offset, blocks * siso, written_to_codeword)
    ld_flat = ld.reshape(-1)
    _, values = split_reference(np.arange(blocks * siso), mark_len, secondary_offset, split_bit,
                                fragments)

    want = {name: [] for name in ("sample", "count", "asperity", "hard", "prior", "hard_back")}
    ls_codeword = np.zeros(CW_BITS, dtype=np.int64)
    for block in range(blocks):
        frame = slice(block * siso, (block + 1) * siso)
        lane_index = index[frame]
        codeword = lane_index >= 0
        prior = np.where(codeword, np.clip(ld_flat[np.maximum(lane_index, 0)], -LS_MAX, LS_MAX),
                         0)
        for name in ("sample", "count", "asperity", "hard"):
            want[name].append(pack(values[name][frame], {"sample": SUM_W, "count": COUNT_W}.get(
                name, 1)))
        want["prior"].append(pack(prior, 6))
        want["hard_back"].append(pack(new_hard[block], 1))
        ls_codeword[lane_index[codeword]] = new_ls[block][codeword]
    erased = int(np.count_nonzero(values["count"][:frame_length] == 0))
    print(f"[case] {erased} of {frame_length} frame positions hold no sample", flush=True)

    folder.mkdir(parents=True, exist_ok=True)
    kind_code = {"none": 0, "primary": 1, "secondary": 2}
    config = [origins[0], mark_len, secondary_offset, first_blocks, syncs[0], blocks,
              0, 0, 0, 0, 0, 0, 1, split_bit, second_blocks, syncs[1], origins[1],
              kind_code[kinds[0]], kind_code[kinds[1]], 0, 0, 0, 0, 0]
    write_hex(folder / "config.hex", config, 32)
    for suffix, (samples, asperity, hard) in zip(("", "_second"), streams):
        write_hex(folder / f"fe_sample{suffix}.hex", [pack(row, 8) for row in samples], lanes * 8)
        write_hex(folder / f"fe_asperity{suffix}.hex", asperity, 1)
        write_hex(folder / f"fe_hard{suffix}.hex", [pack(row, 1) for row in hard], lanes)
    write_hex(folder / "ld.hex", [pack(row, 8) for row in ld], rows * 8)
    write_hex(folder / "write_hard.hex", [pack(row, 1) for row in new_hard], siso)
    write_hex(folder / "write_ls.hex", [pack(row, 6) for row in new_ls], siso * 6)
    widths = {"sample": SUM_W, "count": COUNT_W, "asperity": 1, "hard": 1, "prior": 6,
              "hard_back": 1}
    for name, rows_out in want.items():
        write_hex(folder / f"want_{name}.hex", rows_out, siso * widths[name])
        if name in ("sample", "count", "asperity"):
            write_hex(folder / f"want_{name}_flip.hex", rows_out, siso * widths[name])
    ls_columns = ls_codeword.reshape(columns, rows)
    write_hex(folder / "want_ls.hex", [pack(row, 6) for row in ls_columns], rows * 6)
    write_hex(folder / "want_ls_flip.hex", [pack(row, 6) for row in ls_columns], rows * 6)
    return erased


# Split bit, secondary offset and the marks of both fragments. The boundary B falls at several
# lanes of a block and, in the small build, at each block of a hard word.
SPLITS = {
    "secondary_after": (12_345, 17_664, ("primary", "primary")),
    "secondary_before": (25_003, 17_664, ("primary", "primary")),
    "at_secondary_mark": (17_664, 17_664, ("primary", "primary")),
    "second_by_secondary": (9_001, 17_664, ("primary", "secondary")),
    "first_by_secondary": (30_017, 17_664, ("secondary", "primary")),
    "second_without_mark": (10_000, 17_664, ("primary", "none")),
    "first_without_mark": (20_107, 17_664, ("none", "primary")),
    "inside_secondary_search": (17_674, 17_664, ("primary", "primary")),
    "block_inside_word": (4_000, 17_664, ("primary", "primary")),
    "block_inside_word_secondary": (10_000, 17_664, ("primary", "secondary")),
    "word_aligned": (4_000, 17_664, ("primary", "primary")),
    "first_ends_before_boundary": (12_345, 17_664, ("primary", "primary")),
    "first_ends_just_before_boundary": (25_003, 17_664, ("primary", "primary")),
    "first_ends_early_without_mark": (20_107, 17_664, ("none", "primary")),
}

# Boundaries B that start a block, inside a hard word or at its start
ALIGNED = {"block_inside_word": 32, "block_inside_word_secondary": 32, "word_aligned": 0}

# First fragments whose samples end this many positions before B
SHORT = {"first_ends_before_boundary": 700, "first_ends_just_before_boundary": 5,
         "first_ends_early_without_mark": 3000}


def run_split(build, name, split_bit, secondary_offset, kinds):
    sources = [str(simrun.ROOT / source) for source in SOURCES + ["dv/tb/sbuf/tb_sbuf_slot.sv"]]
    folder = simrun.BUILD / "sim" / f"sbuf_slot_{build}" / f"split_{name}"
    print(f"[sbuf] build {build}: split sector, {name}", flush=True)
    erased = make_split_case(folder, build, 101 + build + split_bit, split_bit, secondary_offset,
                             kinds, aligned=ALIGNED.get(name), short=SHORT.get(name))
    if "none" in kinds:
        assert erased > 1000, "the fragment without a mark must leave its positions erased"
    binary = simrun.build(f"sbuf_slot_{build}", "tb_sbuf_slot", sources,
                          parameters={"BUILD": build})
    output = simrun.run(binary, plusargs=[f"+cases={folder}"], seed=build + 9)
    assert "[tb_sbuf_slot] decoder pass over L_s" in output


@pytest.mark.parametrize("name", list(SPLITS))
@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_split_sector(build, name):
    """Both fragments of a split read land at their frame positions, through the SISO port,
    the hard path write-back and the decoder port."""
    run_split(build, name, *SPLITS[name])


@pytest.mark.parametrize("split_bit", [3, 30])
@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_split_in_first_block(build, split_bit):
    """A split a few bits into the codeword puts the seam in block 0 or 1, which takes the
    second fragment's first words from the fetch at the pass start."""
    run_split(build, f"first_block_{split_bit}", split_bit, 17_664, ("primary", "primary"))


MERGE_READS = 5
MERGE_STREAM = 12000
MERGE_READ_WORDS = 10
FRAGMENT_GAP = 40
COUNT_FULL = 4
CAPACITY = 40960
KINDS = {"none": 0, "primary": 1, "secondary": 2}


def unpack(value, width, count):
    """Split a packed hex value into lane values, lane 0 in the low bits."""
    mask = (1 << width) - 1
    return [(value >> (lane * width)) & mask for lane in range(count)]


def boundary_of(mark_len, secondary_offset, split_bit):
    """Frame position B at which a split sector's second fragment takes over."""
    return mark_len + split_bit + (mark_len if secondary_offset < split_bit else 0)


class Slot:
    """Where a read's fragments sit in its slot, by the Sample slots section of the scheduler
    document: the first fragment from position 0, the second from the first multiple of 64 at
    or after the end of the first fragment's samples and the first fragment's position of B."""

    def __init__(self, read, mark_len, secondary_offset, lanes):
        self.lanes = lanes
        self.split = read["split"]
        self.found = [read["kinds"][0] != "none", read["split"] and read["kinds"][1] != "none"]
        self.first_end = min(read["blocks"][0] * lanes, CAPACITY)
        self.bases = [read["origins"][0] - mark_len if self.found[0] else 0, 0]
        self.boundary = boundary_of(mark_len, secondary_offset, read["split_bit"])
        self.second_start = 0
        self.end = self.first_end
        if self.split:
            first_extent = max(self.first_end, self.bases[0] + self.boundary)
            self.second_start = -(-first_extent // 64) * 64
            self.bases[1] = self.second_start + read["origins"][1] - self.boundary
            self.end = min(self.second_start + read["blocks"][1] * lanes, CAPACITY)

    def fragment(self, q):
        """Fragment that holds frame position q."""
        return 1 if self.split and q >= self.boundary else 0

    def position(self, q):
        """Slot position of frame position q, or None where the read has no sample."""
        part = self.fragment(q)
        if not self.found[part]:
            return None
        position = self.bases[part] + q
        high = self.first_end if self.split and part == 0 else self.end
        low = self.second_start if part else 0
        return position if low <= position < high else None

    def written_at(self, position, windows):
        """Clock in which the front end's written extent first passes the slot position."""
        lanes = self.lanes
        if position < self.first_end:
            return windows[0] + position // lanes
        if self.split and position < self.end:
            return windows[1] + max(0, position - self.second_start) // lanes
        return None


def merge_reads(rng, build, reads, partial, secondary, late, split):
    """Random reads of one sector, the held read first. With split set to "seam" or "any",
    every read is split at one random bit, in the first two SISO blocks for "seam", with random
    fragment marks, and the held read finds both of its marks. "whole_held" holds a read that
    is not split and splits every retry at a bit of its own, and "whole_retry" splits the held
    read and gives it a retry that is not split, one split elsewhere and one split alike."""
    lanes, siso, _ = build_shape(build)
    mark_len = int(rng.integers(8, 25))
    secondary_offset = int(rng.integers(1, CW_BITS))
    frame_length = -(-(2 * mark_len + CW_BITS + 4) // siso) * siso
    split_bit = 0
    if split == "seam":
        split_bit = int(rng.integers(1, 2 * siso - mark_len))
    elif split:
        split_bit = int(rng.integers(1, CW_BITS))
    found = str(rng.choice(["primary", "secondary"]))
    reads_out = []
    for read in range(MERGE_READS):
        origin = int(rng.integers(mark_len + 1, 3000))
        base = origin - mark_len
        read_split = bool(split) and not ((split == "whole_held" and read == 0) or
                                          (split == "whole_retry" and read == 1))
        read_bit = split_bit
        if (split == "whole_held" and read) or (split == "whole_retry" and read == 2):
            read_bit = int(rng.integers(1, CW_BITS))
        entry = {"split": False, "split_bit": read_bit, "origins": [origin, 0],
                 "kinds": ["primary", "none"], "syncs": [(origin + mark_len) // lanes + 4, 0]}
        if not read_split:
            blocks = -(-(base + frame_length + 2 * siso) // lanes)
            if partial and read == reads - 1:
                # a retry whose gate fell at about bit 20,000
                blocks = (base + 20000) // lanes
            if secondary and read == reads - 1:
                # a retry whose primary mark was missed, placed by its secondary mark
                entry["kinds"][0] = "secondary"
                entry["syncs"][0] = (origin + secondary_offset + 2 * mark_len) // lanes + 4
            entry["blocks"] = [blocks, 0]
        else:
            kinds = ["primary", "primary"]
            if read:
                kinds = [str(rng.choice(["primary", "secondary", "none"])) for _ in range(2)]
                if kinds == ["none", "none"]:
                    kinds[int(rng.integers(0, 2))] = found
            boundary = boundary_of(mark_len, secondary_offset, read_bit)
            second_origin = int(rng.integers(mark_len + 1, 600))
            # The first fragment runs a little past B, the second to the end of the frame. A
            # retry's first fragment can also end before B, and then adds nothing up to B.
            first_blocks = -(-(base + boundary + int(rng.integers(1, 200))) // lanes)
            if read and boundary > 1500 and rng.random() < 0.25:
                first_blocks = (base + boundary - int(rng.integers(1, 1000))) // lanes
            # A first fragment holds at least its primary mark and the search after it
            first_blocks = max(first_blocks, (origin + mark_len) // lanes + 8)
            second_blocks = -(-(second_origin + frame_length - boundary + 2 * siso) // lanes)
            syncs = []
            for part, (start, blocks) in enumerate(((origin, first_blocks),
                                                    (second_origin, second_blocks))):
                primary = (start + mark_len) // lanes + 4
                if kinds[part] == "primary":
                    syncs.append(primary)
                else:
                    # a mark found late or a search that ends without one
                    syncs.append(int(rng.integers(primary, blocks)))
            entry.update(split=True, kinds=kinds, syncs=syncs, origins=[origin, second_origin],
                         blocks=[first_blocks, second_blocks])
        # request in the clock after the last sync result, or late clocks after the last sample
        last = (entry["blocks"][0] + FRAGMENT_GAP + entry["syncs"][1] if entry["split"]
                else entry["syncs"][0])
        end = (entry["blocks"][0] + FRAGMENT_GAP + entry["blocks"][1] if entry["split"]
               else entry["blocks"][0])
        entry["request"] = last + 1 if not late else end - 1 + late
        reads_out.append(entry)
    return mark_len, secondary_offset, frame_length, reads_out


def make_merge_case(folder, build, seed, reads, partial, secondary=False, late=0, split=False):
    """Write the reads of one sector, the held read first, and their slot layouts."""
    lanes, siso, _ = build_shape(build)
    rng = np.random.default_rng(seed)
    mark_len, secondary_offset, length, entries = merge_reads(rng, build, reads, partial,
                                                              secondary, late, split)
    blocks = length // siso
    slots = []
    sample_lines, asperity_lines = [], []
    streams = []
    for read, entry in enumerate(entries):
        stream_blocks = sum(entry["blocks"])
        samples = rng.integers(-128, 128, size=(stream_blocks, lanes))
        asperity = (rng.random(stream_blocks) < 0.03).astype(np.int64)
        # each read starts at its own address of the testbench arrays
        sample_lines += [f"@{read * MERGE_STREAM:x}"] + [f"{pack(row, 8):x}" for row in samples]
        asperity_lines += [f"@{read * MERGE_STREAM:x}"] + [f"{value:x}" for value in asperity]
        slot = Slot(entry, mark_len, secondary_offset, lanes)
        slots.append(slot)
        # slot position to stream position of each fragment
        flat = samples.reshape(-1)
        flags = np.repeat(asperity, lanes)
        first = entry["blocks"][0] * lanes
        streams.append((flat, flags, first))
    held = slots[0]
    assert held.found[0] and (not held.split or held.found[1])
    # The first merge corrects the error, in the held word of the first position that it merges
    error_word = next(held.position(q) for q in range(length)
                      if held.position(q) is not None and slots[1].position(q) is not None) // siso
    config = [reads, mark_len, blocks, secondary_offset, error_word]
    for entry in entries:
        config += [entry["origins"][0], entry["blocks"][0], entry["syncs"][0], entry["request"],
                   int(entry["split"]), entry["split_bit"], entry["origins"][1],
                   entry["blocks"][1], entry["syncs"][1],
                   KINDS[entry["kinds"][0]] | (KINDS[entry["kinds"][1]] << 2)]
    for read, entry in enumerate(entries[:reads]):
        print(f"[sbuf] read {read}: origin {entry['origins'][0]}"
              + (f", split at bit {entry['split_bit']} (B {slots[read].boundary}), second origin "
                 f"{entry['origins'][1]}, marks {entry['kinds']}" if entry["split"] else
                 f", mark {entry['kinds'][0]}"), flush=True)
    print(f"[sbuf] mark {mark_len}, {blocks} frame words, retry requests at "
          f"{'the clock after the last sync result' if not late else f'{late} clocks after the last sample'}",
          flush=True)
    (folder / "fe_sample.hex").write_text("\n".join(sample_lines) + "\n")
    (folder / "fe_asperity.hex").write_text("\n".join(asperity_lines) + "\n")
    write_hex(folder / "config.hex", config, 32)
    return blocks, length, slots, streams


def slot_sample(slot, stream, position):
    """Sample and asperity flag that the front end wrote at a slot position."""
    samples, flags, first = stream
    index = position if position < slot.first_end else position - slot.second_start + first
    return samples[index], flags[index]


def merge_reference(length, slots, streams, reads, exact):
    """Held slot after the merges, by frame position: sum, count and asperity flag. Every
    frame position takes the source sample of the fragment that holds it in the source, at
    that fragment's own origin, and a fragment without a mark adds nothing."""
    held = slots[0]
    total = np.zeros(length, dtype=np.int64)
    count = np.zeros(length, dtype=np.int64)
    flag = np.zeros(length, dtype=np.int64)
    for q in range(length):
        position = held.position(q)
        if position is not None:
            total[q], flag[q] = slot_sample(held, streams[0], position)
            count[q] = 1
    for read in range(1, reads):
        source = slots[read]
        for q in range(length):
            if held.position(q) is None:
                continue
            position = source.position(q)
            if position is None:
                continue
            value, asperity = slot_sample(source, streams[read], position)
            if asperity:
                continue
            if flag[q]:
                total[q], count[q], flag[q] = value, 1, 0
            elif exact or count[q] < COUNT_FULL:
                total[q] += value
                count[q] += 1
    return total, count, flag


def merge_pieces(held, source, length):
    """Frame pieces of a merge, cut at the boundary of every split slot, without the pieces in
    which either slot's fragment found no mark."""
    cuts = sorted({0, length} | {slot.boundary for slot in (held, source)
                                 if slot.split and slot.boundary < length})
    pieces = []
    for low, high in zip(cuts, cuts[1:]):
        held_part, source_part = held.fragment(low), source.fragment(low)
        if held.found[held_part] and source.found[source_part]:
            pieces.append((low, high, held.bases[held_part], source.bases[source_part]))
    return pieces


def merge_end(build, held, source, length, windows, request, store_end):
    """Clock of combine_done_o by the rule of the scheduler document (Merge)."""
    _, siso, _ = build_shape(build)
    pieces = merge_pieces(held, source, length)
    if not pieces:
        return request + 1

    def ready(word):
        if word < 0:
            return request + 7
        written = source.written_at((word + 1) * siso - 1, windows)
        if written is not None and written < store_end:
            return max(request + 7, written + 3)
        return max(request + 7, store_end + 2)

    step = None
    for low, high, held_base, source_base in pieces:
        first_word = (held_base + low) // siso
        last_word = (held_base + high - 1) // siso
        first_source = first_word + (source_base - held_base) // siso
        for word in range(first_source, first_source + last_word - first_word + 2):
            if step is None:
                step = ready(word)
            elif word == first_source:
                step = max(step + 7, ready(word))
            else:
                step = max(step + 2, ready(word))
    return step + 3


def run_merge(build, reads, partial, exact=False, secondary=False, late=0, split="", seed=None):
    sources = [str(simrun.ROOT / name) for name in SOURCES + ["dv/tb/sbuf/tb_sbuf_merge.sv"]]
    name = (f"sbuf_merge_{build}_{reads}{'_partial' if partial else ''}"
            f"{'_secondary' if secondary else ''}{f'_late{late}' if late else ''}"
            f"{f'_split_{split}{seed}' if split else ''}")
    folder = simrun.BUILD / "sim" / name / "case"
    folder.mkdir(parents=True, exist_ok=True)
    if seed is None:
        seed = 31 + 7 * reads + build
    blocks, length, slots, streams = make_merge_case(folder, build, seed, reads, partial,
                                                     secondary, late, split)
    print(f"[sbuf] build {build}: {reads} reads merged into the held slot"
          f"{', the last one partial' if partial else ''}", flush=True)
    binary = simrun.build(f"sbuf_merge_{build}", "tb_sbuf_merge", sources,
                          parameters={"BUILD": build})
    out = folder.parent / "merge.out"
    simrun.run(binary, plusargs=[f"+cases={folder}", f"+out={out}"], seed=build + 7)
    _, siso, _ = build_shape(build)
    total = np.zeros(length, dtype=np.int64)
    count = np.zeros(length, dtype=np.int64)
    flag = np.zeros(length, dtype=np.int64)
    timings = []
    for line in out.read_text().splitlines():
        words = line.split()
        if words[0] == "merge":
            timings.append(tuple(int(word) for word in words[1:6]))
            continue
        block = int(words[1])
        sums = unpack(int(words[2], 16), SUM_W, siso)
        frame = slice(block * siso, (block + 1) * siso)
        total[frame] = [value - (1 << SUM_W) if value >> (SUM_W - 1) else value for value in sums]
        count[frame] = unpack(int(words[3], 16), COUNT_W, siso)
        flag[frame] = unpack(int(words[4], 16), 1, siso)
    want_total, want_count, want_flag = merge_reference(length, slots, streams, reads, exact)
    assert len(timings) == reads - 1, timings
    ends = []
    for read, (window, second_window, request, store_end, done) in enumerate(timings, start=1):
        want = merge_end(build, slots[0], slots[read], length, (window, second_window), request,
                         store_end)
        pieces = len(merge_pieces(slots[0], slots[read], length))
        print(f"[sbuf] merge of read {read} in {pieces} pieces: done {done - request} clocks "
              f"after its request, {done - (store_end - 1)} after its last sample, rule "
              f"{want - request}", flush=True)
        ends.append(done - request)
        assert done == want, (f"read {read}: combine_done_o at clock {done}, the rule gives {want} "
                              f"(windows {window} {second_window}, request {request}, "
                              f"store end {store_end})")
    bad = np.flatnonzero((total != want_total) | (count != want_count) | (flag != want_flag))
    assert bad.size == 0, (f"{bad.size} positions differ, first at frame {bad[0]}: sum "
                           f"{total[bad[0]]} count {count[bad[0]]} flag {flag[bad[0]]}, want "
                           f"{want_total[bad[0]]} {want_count[bad[0]]} {want_flag[bad[0]]}")
    print(f"[sbuf] {length} frame positions of the held slot match the reference, read counts "
          f"{np.bincount(count, minlength=COUNT_FULL + 1).tolist()}", flush=True)
    return ends, count


@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_merge_three_reads(build):
    """Two retries merge into the held read within a sector time of their start."""
    gate = {0: 4480, 1: 8960}[build]
    ends, _ = run_merge(build, 3, partial=False)
    assert all(end < gate for end in ends), ends


def test_sbuf_merge_partial_read():
    """A retry cut short adds only the samples it wrote."""
    run_merge(0, 2, partial=True)


def test_sbuf_merge_four_reads_exact():
    """Every position that takes all four reads holds their sum and a count of four."""
    _, count = run_merge(0, 4, partial=False, exact=True)
    assert np.count_nonzero(count == COUNT_FULL) > 0, "no position holds four reads"


def test_sbuf_merge_fifth_read_keeps_four():
    """A position at a count of four keeps its reads, so a fifth read adds nothing there."""
    _, count = run_merge(0, 5, partial=False)
    assert np.count_nonzero(count == COUNT_FULL) > 0, "no position holds four reads"


@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_merge_secondary_origin(build):
    """A retry placed by its secondary mark catches up with its stream inside a sector time."""
    gate = {0: 4480, 1: 8960}[build]
    ends, _ = run_merge(build, 2, partial=False, secondary=True)
    assert all(end < gate for end in ends), ends


@pytest.mark.parametrize("late", [1, 300])
def test_sbuf_merge_after_last_sample(late):
    """A request after the retry's last sample merges every word at the full pace."""
    run_merge(0, 2, partial=False, late=late)


@pytest.mark.parametrize("split", ["any", "seam", "whole_held", "whole_retry"])
@pytest.mark.parametrize("seed", range(3))
@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_merge_split_reads(build, seed, split):
    """Split retries merge into the held read fragment by fragment, each at its own origin, with
    random split bits and marks found by the primary, the secondary or not at all. Held reads and
    retries that are not split, or split at another bit, merge by frame position."""
    ends, count = run_merge(build, 4, partial=False, split=split, seed=1000 + 17 * seed + build)
    gate = {0: 4480, 1: 8960}[build]
    assert all(end < 2 * gate for end in ends), ends
    assert np.count_nonzero(count >= 2) > 0, "no position took a retry sample"
