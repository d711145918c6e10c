"""Sector buffer tests: entries, LLR contexts, sample slots and the SISO port."""

import numpy as np
import pytest

import simrun
from jh_code import Code

SOURCES = ["rtl/jh_pkg.sv", "rtl/jh_code_main_pkg.sv", "rtl/jh_ram_sp.sv",
           "rtl/jh_sbuf_entry.sv", "rtl/jh_sbuf_place.sv", "rtl/jh_sbuf_slot.sv",
           "rtl/jh_sbuf_llr.sv", "rtl/jh_sbuf.sv"]

CW_BITS = 35328
INFO_BITS = 33792
GROUP_BITS = 256
GROUPS = 138
FIELD_W = 13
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
        want["sample"].append(pack(stream_samples[stream], 10))
        want["count"].append(pack(np.ones(siso, dtype=np.int64), 2))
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
        sample_flip.append(pack(np.where(erased, 0, stream_samples[stream]), 10))
        count_flip.append(pack(np.where(erased, 0, 1), 2))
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
    write_hex(folder / "fe_sample.hex", [pack(row, 8) for row in samples], lanes * 8)
    write_hex(folder / "fe_asperity.hex", asperity, 1)
    write_hex(folder / "fe_hard.hex", [pack(row, 1) for row in hard], lanes)
    write_hex(folder / "ld.hex", [pack(row, 8) for row in ld], rows * 8)
    write_hex(folder / "write_hard.hex", [pack(row, 1) for row in new_hard], siso)
    write_hex(folder / "write_ls.hex", [pack(row, 6) for row in new_ls], siso * 6)
    widths = {"sample": 10, "count": 2, "asperity": 1, "hard": 1, "prior": 6, "hard_back": 1}
    for name, values in want.items():
        write_hex(folder / f"want_{name}.hex", values, siso * widths[name])
    write_hex(folder / "want_sample_flip.hex", sample_flip, siso * 10)
    write_hex(folder / "want_count_flip.hex", count_flip, siso * 2)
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
