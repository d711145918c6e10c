"""Register block tests against the documented register map."""

import random
import re
import subprocess

import pytest

import simrun

# Kinds of table lines read by the testbench
LINE_REGISTER = 1
LINE_UNMAPPED = 2
LINE_FIELD = 3
LINE_MISALIGNED = 4

# Access codes of the register table
ACCESS_RO = 0
ACCESS_RW = 1
ACCESS_W1C = 2
ACCESS_RC = 3
ACCESS_CTRL = 4
ACCESS_FLUSH = 5
ACCESS_COMMIT = 6
ACCESS_SHADOW = 7
ACCESS_ACTIVE = 8

ID_MAGIC = 0x4A48
ID_VERSION = 0x01
PSETS = 4
PSET_WORDS = 18
PSET_STRIDE = 0x80
SHADOW_BASE = 0x200
ACTIVE_BASE = 0x400
ADDRESS_SPACE = 0x1000

# Parameter set fields: name, word, low bit, width, reset value
FIELDS = [
    ("preamble_bits", 0, 0, 12, 320),
    ("split_preamble_bits", 0, 16, 8, 64),
    ("postamble_bits", 0, 24, 8, 32),
    ("mark_primary", 1, 0, 24, 0x00F791),
    ("mark_len", 1, 24, 5, 16),
    ("mark_secondary", 2, 0, 24, 0x00F748),
    ("mark_tolerance", 2, 24, 3, 2),
    ("secondary_offset", 3, 0, 16, 17664),
    ("search_window", 3, 16, 12, 64),
    ("target[0]", 4, 0, 7, 16),
    ("target[1]", 4, 8, 7, 32),
    ("target[2]", 4, 16, 7, 16),
    ("target[3]", 4, 24, 7, 0),
    ("target[4]", 5, 0, 7, 0),
    ("lms_shift", 5, 8, 4, 3),
    ("gain_shift", 5, 12, 4, 6),
    ("baseline_shift", 5, 16, 4, 6),
    ("plant_delay", 5, 20, 3, 4),
    ("ta_threshold", 5, 24, 6, 24),
    ("ta_hold", 6, 0, 8, 64),
    ("timing_kp_acq", 6, 8, 4, 2),
    ("timing_ki_acq", 6, 12, 4, 7),
    ("timing_kp_track", 6, 16, 4, 4),
    ("timing_ki_track", 6, 20, 4, 9),
    ("vit_a", 7, 0, 4, 0),
    ("vit_b", 7, 4, 4, 0),
    ("siso_f", 7, 8, 4, 0),
    ("long_filter_off", 7, 12, 4, 8),
    ("min_sum_offset", 7, 16, 3, 1),
    ("max_iterations", 7, 20, 4, 12),
    ("stall_iterations", 7, 24, 4, 3),
    ("event_enable", 8, 0, 8, 0xFF),
    ("rs_parity", 8, 8, 7, 40),
    ("erase_policy", 8, 16, 2, 3),
    ("erase_cap", 8, 24, 7, 38),
] + [
    (f"event_bias[{index}]", 9, 4 * index, 4, 0) for index in range(8)
] + [
    (f"fir_init[{tap}]", 10 + tap // 2, 16 * (tap % 2), 10, 128 if tap == 7 else 0)
    for tap in range(16)
]

# Control registers: name, offset, access, reset, writable mask
CONTROL = [
    ("ID", 0x000, ACCESS_RO, None, 0),
    ("CTRL", 0x004, ACCESS_CTRL, 0x0, 0x3),
    ("STATUS", 0x008, ACCESS_RO, 0x2, 0),
    ("IRQ_STATUS", 0x00C, ACCESS_W1C, 0x0, 0xFFFF),
    ("IRQ_ENABLE", 0x010, ACCESS_RW, 0x0, 0xFFFF),
    ("FLUSH_RANGE", 0x014, ACCESS_FLUSH, 0x0, 0x80000000),
    ("COMMIT", 0x018, ACCESS_COMMIT, 0x0, 0xF),
    ("STAT_READS", 0x020, ACCESS_RC, 0x0, 0),
    ("STAT_FAILED", 0x024, ACCESS_RC, 0x0, 0),
    ("STAT_CORRECTED", 0x028, ACCESS_RC, 0x0, 0),
    ("STAT_OVERRUNS", 0x02C, ACCESS_RC, 0x0, 0),
    ("STAT_SECDED_SINGLE", 0x030, ACCESS_RC, 0x0, 0),
    ("STAT_SECDED_DOUBLE", 0x034, ACCESS_RC, 0x0, 0),
    ("STAT_ITERATIONS", 0x038, ACCESS_RC, 0x0, 0),
]

BUILDS = {"large": 0, "small": 1}


def pset_words():
    """Return the reset value and writable mask of every set word."""
    reset = [0] * PSET_WORDS
    mask = [0] * PSET_WORDS
    for _, word, low, width, value in FIELDS:
        assert value < (1 << width)
        field_mask = ((1 << width) - 1) << low
        assert mask[word] & field_mask == 0, "fields overlap"
        mask[word] |= field_mask
        reset[word] |= value << low
    return reset, mask


def register_table(build):
    """List every mapped register with its expected reset value."""
    rows = []
    for name, offset, access, reset, mask in CONTROL:
        if name == "ID":
            reset = (ID_MAGIC << 16) | (ID_VERSION << 8) | build
        rows.append((offset, access, reset, mask))
    reset, mask = pset_words()
    for pset in range(PSETS):
        for word in range(PSET_WORDS):
            rows.append((SHADOW_BASE + PSET_STRIDE * pset + 4 * word, ACCESS_SHADOW,
                         reset[word], mask[word]))
            rows.append((ACTIVE_BASE + PSET_STRIDE * pset + 4 * word, ACCESS_ACTIVE,
                         reset[word], 0))
    return rows


def write_table(path, build):
    """Write the expected map in the testbench's line format."""
    rows = register_table(build)
    mapped = {offset for offset, _, _, _ in rows}
    lines = []
    for offset, access, reset, mask in rows:
        lines.append((LINE_REGISTER, offset, access, reset, mask, 0))
    for offset in range(0, ADDRESS_SPACE, 4):
        if offset not in mapped:
            lines.append((LINE_UNMAPPED, offset, 0, 0, 0, 0))
    for index, (_, word, low, width, value) in enumerate(FIELDS):
        lines.append((LINE_FIELD, index, word, low, width, value))
    picker = random.Random(7)
    for offset in picker.sample(sorted(mapped), 12):
        lines.append((LINE_MISALIGNED, offset + picker.choice((1, 2, 3)), 0, 0, 0, 0))
    with open(path, "w") as handle:
        for line in lines:
            handle.write(" ".join(f"{value:x}" for value in line) + "\n")
    print(f"[table] {len(rows)} registers, {len(FIELDS)} fields, "
          f"{len(lines) - len(rows) - len(FIELDS)} error addresses -> {path}", flush=True)


def test_table_matches_word_count():
    """Every set word holds at least one field and the fields fit the window."""
    _, mask = pset_words()
    assert all(value != 0 for value in mask)
    assert max(word for _, word, _, _, _ in FIELDS) == PSET_WORDS - 1


def header_macro(field):
    """Name the header's shift and mask expressions of one field."""
    match = re.fullmatch(r"(\w+)\[(\d+)\]", field)
    if not match:
        return f"JH_PSET_{field.upper()}_SHIFT", f"JH_PSET_{field.upper()}_MASK"
    name, index = match.group(1), int(match.group(2))
    if name == "target" and index == 4:
        return "JH_PSET_TARGET4_SHIFT", "JH_PSET_TARGET4_MASK"
    if name == "target":
        return f"JH_PSET_TARGET_SHIFT({index})", f"JH_PSET_TARGET_MASK({index})"
    if name == "event_bias":
        return f"JH_PSET_EVENT_BIAS_SHIFT({index})", f"JH_PSET_EVENT_BIAS_MASK({index})"
    return f"JH_PSET_FIR_SHIFT({index})", f"JH_PSET_FIR_MASK({index})"


def test_header_matches_map():
    """Compile the C header and compare every offset, shift and mask."""
    folder = simrun.BUILD / "sim" / "regs_header"
    folder.mkdir(parents=True, exist_ok=True)
    lines = ["#include <stdio.h>", "#include <stdint.h>", '#include "jh_rdc_regs.h"',
             "int main(void) {"]
    for name, offset, _, _, _ in CONTROL:
        lines.append(f'  printf("%u\\n", (unsigned)JH_{name}_OFFSET);')
    for field, word, _, _, _ in FIELDS:
        shift, mask = header_macro(field)
        if field.startswith("fir_init"):
            index = int(field[len("fir_init["):-1])
            lines.append(f'  printf("%u\\n", (unsigned)JH_PSET_FIR_WORD({index}));')
        lines.append(f'  printf("%u %u\\n", (unsigned)({shift}), (unsigned)({mask}));')
    lines += ["  return 0;", "}"]
    source = folder / "header_check.c"
    source.write_text("\n".join(lines) + "\n")
    binary = folder / "header_check"
    print(f"[header] compiling {source}", flush=True)
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I" + str(simrun.ROOT / "sw"),
                    str(source), "-o", str(binary)], check=True)
    values = subprocess.run([str(binary)], capture_output=True, text=True,
                            check=True).stdout.split()
    position = 0
    for name, offset, _, _, _ in CONTROL:
        assert int(values[position]) == offset, name
        position += 1
    for field, word, low, width, _ in FIELDS:
        if field.startswith("fir_init"):
            assert int(values[position]) == word, field
            position += 1
        shift, mask = int(values[position]), int(values[position + 1])
        position += 2
        assert shift == low, field
        assert mask == ((1 << width) - 1) << low, field
    print(f"[header] {len(CONTROL)} offsets and {len(FIELDS)} fields match", flush=True)


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_regs(build):
    """Run the register testbench against the documented map."""
    root = simrun.ROOT
    folder = simrun.BUILD / "sim" / f"regs_{build}"
    folder.mkdir(parents=True, exist_ok=True)
    table = folder / "regs_table.txt"
    write_table(table, BUILDS[build])
    sources = [str(root / "rtl" / name) for name in (
        "jh_pkg.sv", "jh_sync.sv", "jh_rst_sync.sv", "jh_regs_pset.sv", "jh_regs.sv")]
    sources.append(str(root / "dv" / "tb" / "regs" / "tb_regs.sv"))
    binary = simrun.build(f"regs_{build}", "tb_regs", sources,
                          parameters={"BUILD_ID": BUILDS[build]})
    output = simrun.run(binary, plusargs=[f"+table={table}"], timeout=120)
    assert "reset values" in output


def test_pset_commit_traffic():
    """Commits against reads and writes that are queued, in flight and at the RS decoder."""
    root = simrun.ROOT
    sources = [str(root / "rtl" / name) for name in (
        "jh_pkg.sv", "jh_isched_pkg.sv", "jh_sync.sv", "jh_rst_sync.sv", "jh_regs_pset.sv",
        "jh_regs.sv", "jh_recov.sv", "jh_isched_loop.sv", "jh_isched.sv")]
    sources.append(str(root / "dv" / "tb" / "regs" / "tb_pset_traffic.sv"))
    binary = simrun.build("pset_traffic", "tb_pset_traffic", sources)
    output = simrun.run(binary, timeout=600)
    assert "kept one set from start to result" in output
