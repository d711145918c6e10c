"""Asperity flags from the sample slot through the LLR context to the decoder port."""

import numpy as np
import pytest

import simrun
from jh_code import Code
from test_sbuf import (CW_BITS, GROUP_BITS, GROUPS, SOURCES, build_shape, frame_map, make_case,
                       pack, write_hex)

LS_W = 6


def read_hex(path):
    return [int(line, 16) for line in path.read_text().split()]


def unpack(value, width, count):
    """Signed lane values, lane 0 in the low bits."""
    mask = (1 << width) - 1
    lanes = [(value >> (lane * width)) & mask for lane in range(count)]
    return np.array([v - (1 << width) if v >> (width - 1) else v for v in lanes], dtype=np.int64)


def make_asperity_case(folder, build, seed):
    """Take the slot case and make the SISO write L_s = 0 on every flagged bit."""
    make_case(folder, build, seed)
    lanes, siso, rows = build_shape(build)
    columns = GROUPS * GROUP_BITS // rows
    config = read_hex(folder / "config.hex")
    origin, mark_len, secondary_offset, blocks = config[0], config[1], config[2], config[5]
    base = origin - mark_len
    stream_flags = read_hex(folder / "fe_asperity.hex")
    write_ls = [unpack(value, LS_W, siso) for value in read_hex(folder / "write_ls.hex")]

    code = Code.load(simrun.ROOT / "rtl" / "jh_code_main_pkg.sv")
    index = frame_map(mark_len, secondary_offset, blocks * siso, code.written_to_codeword())

    # Flag of each frame position, as the slot returns it
    frame = np.arange(blocks * siso)
    flags = np.array([stream_flags[(base + f) // lanes] for f in frame], dtype=np.int64)

    ls_codeword = np.zeros(CW_BITS, dtype=np.int64)
    flag_codeword = np.zeros(CW_BITS, dtype=np.int64)
    for block in range(blocks):
        positions = frame[block * siso:(block + 1) * siso]
        values = np.where(flags[positions] == 1, 0, write_ls[block])
        write_ls[block] = values
        lane_index = index[positions]
        codeword = lane_index >= 0
        ls_codeword[lane_index[codeword]] = values[codeword]
        flag_codeword[lane_index[codeword]] = flags[positions][codeword]

    flagged = int(flag_codeword.sum())
    config[12] = flagged
    print(f"[case] build {build}: {flagged} flagged codeword bits, "
          f"{int(((ls_codeword == 0) & (flag_codeword == 0)).sum())} unflagged zero L_s", flush=True)
    write_hex(folder / "config.hex", config, 32)
    write_hex(folder / "write_ls.hex", [pack(row, LS_W) for row in write_ls], siso * LS_W)
    write_hex(folder / "want_ls.hex",
              [pack(row, LS_W) for row in ls_codeword.reshape(columns, rows)], rows * LS_W)
    write_hex(folder / "want_flag.hex",
              [pack(row, 1) for row in flag_codeword.reshape(columns, rows)], rows)
    return flagged


@pytest.mark.parametrize("build", [0, 1])
def test_sbuf_asperity_to_decoder(build):
    sources = [str(simrun.ROOT / name) for name in SOURCES + ["dv/tb/sbuf/tb_sbuf_asperity.sv"]]
    folder = simrun.BUILD / "sim" / f"sbuf_asperity_{build}" / "case"
    print(f"[sbuf] build {build}: asperity flags from the slot to the decoder port", flush=True)
    flagged = make_asperity_case(folder, build, seed=21 + build)
    assert flagged > 0, "the case flags no codeword bit"
    binary = simrun.build(f"sbuf_asperity_{build}", "tb_sbuf_asperity", sources,
                          parameters={"BUILD": build})
    output = simrun.run(binary, plusargs=[f"+cases={folder}"], seed=build + 7)
    assert f"{flagged} flagged codeword bits reached the decoder port" in output
