"""Register block tests against the documented register map."""

import random
import re
import shutil
import subprocess

import pytest

import jh_pset
import regs_doc
import simrun

# Kinds of table lines read by the testbench
LINE_REGISTER = 1
LINE_UNMAPPED = 2
LINE_FIELD = 3
LINE_MISALIGNED = 4
LINE_PARITY = 5

# Written rs_parity values whose committed value the testbench checks
PARITY_WRITES = [41, 25, 85, 0, 1, 40, 64, 65, 127]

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
PSET_WORDS = 19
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
    ("ta_run", 6, 24, 2, 2),
    ("vit_a", 7, 0, 4, 0),
    ("vit_b", 7, 4, 4, 0),
    ("long_filter_off", 7, 12, 4, 8),
    ("min_sum_offset", 7, 16, 3, 1),
    ("max_iterations", 7, 20, 4, 12),
    ("stall_iterations", 7, 24, 4, 3),
    ("event_enable", 8, 0, 8, 0xFF),
    ("rs_parity", 8, 8, 7, 40),
    ("erase_policy", 8, 16, 2, 3),
    ("erase_cap", 8, 24, 7, 24),
] + [
    (f"event_bias[{index}]", 9, 4 * index, 4, 0) for index in range(8)
] + [
    (f"fir_init[{tap}]", 10 + tap // 2, 16 * (tap % 2), 10, 128 if tap == 7 else 0)
    for tap in range(16)
] + [
    ("timing_freq_limit", 18, 0, 12, 512),
    ("timing_lock_threshold", 18, 16, 8, 128),
    ("timing_lock_window", 18, 24, 4, 8),
]

# Control registers: name, offset, access, reset, writable mask
CONTROL = [
    ("ID", 0x000, ACCESS_RO, None, 0),
    ("CTRL", 0x004, ACCESS_CTRL, 0x0, 0x3),
    ("STATUS", 0x008, ACCESS_RO, 0x2, 0),
    ("IRQ_STATUS", 0x00C, ACCESS_W1C, 0x0, 0x1FFFF),
    ("IRQ_ENABLE", 0x010, ACCESS_RW, 0x0, 0x1FFFF),
    ("FLUSH_RANGE", 0x014, ACCESS_FLUSH, 0x0, 0x80000000),
    ("COMMIT", 0x018, ACCESS_COMMIT, 0x0, 0xF),
    ("STAT_READS", 0x020, ACCESS_RC, 0x0, 0),
    ("STAT_FAILED", 0x024, ACCESS_RC, 0x0, 0),
    ("STAT_CORRECTED", 0x028, ACCESS_RC, 0x0, 0),
    ("STAT_OVERRUNS", 0x02C, ACCESS_RC, 0x0, 0),
    ("STAT_SECDED_SINGLE", 0x030, ACCESS_RC, 0x0, 0),
    ("STAT_SECDED_DOUBLE", 0x034, ACCESS_RC, 0x0, 0),
    ("STAT_ITERATIONS", 0x038, ACCESS_RC, 0x0, 0),
    ("STAT_TIMING_LOST", 0x03C, ACCESS_RC, 0x0, 0),
]
IRQ_ALL = 0x1FFFF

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


def committed_words(words):
    """Set words as a commit copies them, with the rs_parity rule applied."""
    _, word, low, width, _ = next(field for field in FIELDS if field[0] == "rs_parity")
    field = mask(low, width)
    result = list(words)
    result[word] = result[word] & ~field | jh_pset.legal_parity((words[word] & field) >> low) << low
    return result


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
    for written in PARITY_WRITES:
        lines.append((LINE_PARITY, written, jh_pset.legal_parity(written), 0, 0, 0))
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


def test_fields_match_document():
    """The set fields that the testbench checks are the rows of the specification."""
    documented = [(name, word, low, width) for name, word, low, width, _ in
                  regs_doc.register_map()["pset"]]
    listed = [(name, word, low, width) for name, word, low, width, _ in FIELDS]
    assert sorted(listed) == sorted(documented)
    print(f"[fields] {len(listed)} set fields match the specification", flush=True)


HEADER = simrun.ROOT / "sw" / "jh_rdc_regs.h"
DEFINE = re.compile(r"^#define\s+(JH_\w+)(\([^)]*\))?\s+(.*)$")


def header_macros():
    """Every macro of the header with the parameter-set word whose group holds it."""
    macros = {}
    group = None
    for line in HEADER.read_text().splitlines():
        match = DEFINE.match(line)
        if not match:
            continue
        name = match.group(1)
        word = re.fullmatch(r"JH_PSET_W(\d+)", name)
        if word:
            group = int(word.group(1))
        macros[name] = dict(group=group, arguments=match.group(2))
    return macros


def mask(low, width):
    return ((1 << width) - 1) << low


def expected_values(spec):
    """C expressions of the header with the value that the specification gives each."""
    items = []

    def add(expression, value, macro=None, word=None):
        items.append((expression, value, macro or expression.split("(")[0], word))

    # Offsets and windows
    for name, register in spec["registers"].items():
        add(f"JH_{name}_OFFSET", register["offset"])
    shadow, active = spec["windows"]["PSET_SHADOW"], spec["windows"]["PSET_ACTIVE"]
    assert shadow["stride"] == active["stride"] and shadow["words"] == active["words"]
    add("JH_PSETS", shadow["sets"])
    add("JH_PSET_WORDS", shadow["words"])
    add("JH_PSET_STRIDE", shadow["stride"])
    add("JH_PSET_SHADOW_BASE", shadow["base"])
    add("JH_PSET_ACTIVE_BASE", active["base"])
    for pset in range(shadow["sets"]):
        for word in range(shadow["words"]):
            add(f"JH_PSET_SHADOW_OFFSET({pset}u, {word}u)",
                shadow["base"] + shadow["stride"] * pset + 4 * word)
            add(f"JH_PSET_ACTIVE_OFFSET({pset}u, {word}u)",
                active["base"] + active["stride"] * pset + 4 * word)

    # Control register fields
    for (register, field), (low, width) in spec["fields"].items():
        if register == "COMMIT":
            for pset in range(width):
                add(f"JH_COMMIT_SET_SHIFT({pset}u)", low + pset)
            add("JH_COMMIT_MASK", mask(low, width))
            continue
        add(f"JH_{register}_{field}_SHIFT", low)
        add(f"JH_{register}_{field}_MASK", mask(low, width))
    add("JH_ID_MAGIC_VALUE", int(spec["values"][("ID", "MAGIC")], 16))
    add("JH_ID_VERSION_VALUE", int(spec["values"][("ID", "VERSION")], 16))
    for value, name in re.findall(r"(\d+) (\w+)", spec["values"][("ID", "BUILD")]):
        add(f"JH_BUILD_{name.upper()}", int(value))

    # Events
    for name, bit in spec["events"].items():
        add(f"JH_{name}", bit)
        add(f"JH_IRQ_BIT(JH_{name})", 1 << bit)
    add("JH_IRQ_MASK", mask(0, spec["irq_width"]))

    # Parameter-set words and fields
    for word in sorted({row[1] for row in spec["pset"]}):
        if not 10 <= word <= 17:
            add(f"JH_PSET_W{word}", word)
    for name, word, low, width, meaning in spec["pset"]:
        indexed = re.fullmatch(r"(\w+)\[(\d+)\]", name)
        if not indexed:
            add(f"JH_PSET_{name.upper()}_SHIFT", low, word=word)
            add(f"JH_PSET_{name.upper()}_MASK", mask(low, width), word=word)
            if name == "erase_policy":
                for value, label in re.findall(r"(\d+) (\w+)", meaning):
                    add(f"JH_ERASE_{label.upper()}", int(value))
            continue
        base, index = indexed.group(1), int(indexed.group(2))
        if base == "target" and index == 4:
            add("JH_PSET_TARGET4_SHIFT", low, word=word)
            add("JH_PSET_TARGET4_MASK", mask(low, width), word=word)
        elif base == "fir_init":
            add(f"JH_PSET_FIR_WORD({index}u)", word)
            add(f"JH_PSET_FIR_SHIFT({index}u)", low)
            add(f"JH_PSET_FIR_MASK({index}u)", mask(low, width))
        else:
            add(f"JH_PSET_{base.upper()}_SHIFT({index}u)", low, word=word)
            add(f"JH_PSET_{base.upper()}_MASK({index}u)", mask(low, width), word=word)

    # Field helpers, on a field away from bit 0
    rs_parity = next(row for row in spec["pset"] if row[0] == "rs_parity")
    add("JH_FIELD_SET(0xFFFFFFFFu, JH_PSET_RS_PARITY, 40u)",
        0xFFFFFFFF & ~mask(rs_parity[2], rs_parity[3]) | (40 << rs_parity[2]))
    add("JH_FIELD_GET(0xFFFFFFFFu, JH_PSET_RS_PARITY)", mask(0, rs_parity[3]))
    return items


def test_header_matches_map():
    """Compile the C header and compare every value it defines with the specification."""
    compiler = shutil.which("cc")
    assert compiler, "no C compiler (cc) on the path"
    spec = regs_doc.register_map()
    items = expected_values(spec)
    macros = header_macros()

    # Name the macros the specification needs and the header does not define
    missing = sorted({macro for _, _, macro, _ in items} - set(macros))
    assert not missing, f"header lacks {missing}"
    unchecked = sorted(set(macros) - {macro for _, _, macro, _ in items} - {"JH_RDC_REGS_H"})
    assert not unchecked, f"header defines values the specification does not give: {unchecked}"
    for expression, _, macro, word in items:
        if word is not None:
            assert macros[macro]["group"] == word, f"{expression} is not under word {word}"

    # Print every value from a program that includes the header alone
    folder = simrun.BUILD / "sim" / "regs_header"
    folder.mkdir(parents=True, exist_ok=True)
    lines = ['#include "jh_rdc_regs.h"', "#include <stdio.h>", "int main(void) {"]
    for expression, _, _, _ in items:
        lines.append(f'  printf("%lu\\n", (unsigned long)({expression}));')
    lines += ["  return 0;", "}"]
    source = folder / "header_check.c"
    source.write_text("\n".join(lines) + "\n")
    binary = folder / "header_check"
    print(f"[header] compiling {len(items)} values with {compiler}", flush=True)
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
                    "-I" + str(HEADER.parent), str(source), "-o", str(binary)], check=True)
    values = subprocess.run([str(binary)], capture_output=True, text=True,
                            check=True).stdout.split()
    assert len(values) == len(items)

    # Compare with the specification
    wrong = [f"{expression} = {int(value)}, specification {expected}"
             for (expression, expected, _, _), value in zip(items, values)
             if int(value) != expected]
    assert not wrong, "\n".join(wrong)
    print(f"[header] {len(macros) - 1} macros, {len(items)} values match the specification",
          flush=True)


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
    sources += simrun.bfm_sources("tb_apb_master")
    sources.append(str(root / "dv" / "tb" / "regs" / "tb_regs.sv"))
    binary = simrun.build(f"regs_{build}", "tb_regs", sources,
                          parameters={"BUILD_ID": BUILDS[build]})
    output = simrun.run(binary, plusargs=[f"+table={table}"], timeout=120)
    assert "reset values" in output


def test_rs_parity_committed_by_the_rule():
    """Odd and oversized rs_parity values reach psets_o and the active copy as the rule gives."""
    root = simrun.ROOT
    folder = simrun.BUILD / "sim" / "regs_parity"
    folder.mkdir(parents=True, exist_ok=True)
    table = folder / "regs_table.txt"
    write_table(table, BUILDS["large"])
    for written in PARITY_WRITES:
        print(f"[parity] rs_parity {written} commits as {jh_pset.legal_parity(written)}", flush=True)
    assert [jh_pset.legal_parity(value) for value in (41, 25, 85)] == [40, 24, 64]
    sources = [str(root / "rtl" / name) for name in (
        "jh_pkg.sv", "jh_sync.sv", "jh_rst_sync.sv", "jh_regs_pset.sv", "jh_regs.sv")]
    sources += simrun.bfm_sources("tb_apb_master")
    sources.append(str(root / "dv" / "tb" / "regs" / "tb_regs.sv"))
    binary = simrun.build("regs_parity", "tb_regs", sources, parameters={"BUILD_ID": 0})
    output = simrun.run(binary, plusargs=[f"+table={table}", "+parity_only"], timeout=120)
    assert f"{len(PARITY_WRITES)} rs_parity values committed by the rule" in output


def test_pset_commit_traffic():
    """Commits against reads and writes that are queued, in flight and at the RS decoder."""
    root = simrun.ROOT
    sources = [str(root / "rtl" / name) for name in (
        "jh_pkg.sv", "jh_isched_pkg.sv", "jh_sync.sv", "jh_rst_sync.sv", "jh_regs_pset.sv",
        "jh_regs.sv", "jh_recov.sv", "jh_isched_loop.sv", "jh_isched_check.sv",
        "jh_isched_pool.sv", "jh_isched_held.sv", "jh_isched_arrive.sv", "jh_isched.sv")]
    sources += simrun.bfm_sources("tb_apb_master")
    sources.append(str(root / "dv" / "tb" / "regs" / "tb_pset_traffic.sv"))
    binary = simrun.build("pset_traffic", "tb_pset_traffic", sources)
    output = simrun.run(binary)
    assert "kept one set from start to result" in output


# Cycle model of the register block, written from the register section of the specification

STATUS_LAYOUT = {"timing_lost": (100, 1), "tag": (92, 8), "lba": (44, 48), "pset": (42, 2), "code": (38, 4),
                 "cause": (36, 2), "exit_reason": (34, 2), "budget_hit": (33, 1),
                 "secondary_sync": (32, 1), "asperity": (31, 1), "memory_corrected": (30, 1),
                 "reads": (28, 2), "iterations": (24, 4), "rs_errors": (18, 6),
                 "rs_erasures": (11, 7), "unsatisfied": (0, 11)}
RESULT_LAYOUT = {"timing_lost": (14, 1), "tag": (6, 8), "op": (5, 1), "code": (1, 4),
                 "held": (0, 1)}
SC_OK, SC_FAILED, SC_OVERRUN, SC_SYNC_MISSED, SC_ABORTED, SC_FLUSHED, SC_MEM_ERROR = range(7)
SC_WRITTEN, SC_UNDERRUN, SC_WRITE_ERROR = 8, 9, 10
OP_READ, OP_WRITE = 0, 1
COUNTER_NAMES = ["STAT_READS", "STAT_FAILED", "STAT_CORRECTED", "STAT_OVERRUNS",
                 "STAT_SECDED_SINGLE", "STAT_SECDED_DOUBLE", "STAT_ITERATIONS",
                 "STAT_TIMING_LOST"]
COUNTER_MAX = 0xFFFFFFFF


def pack(fields, layout):
    value = 0
    for name, field in fields.items():
        low, width = layout[name]
        assert 0 <= field < (1 << width), name
        value |= field << low
    return value


def lane_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


class Cycle:
    """Inputs of one clock."""

    def __init__(self):
        self.select = self.enable = self.write = 0
        self.address = self.data = self.strobe = 0
        self.busy = 0
        self.pulses = 0
        self.record = None
        self.result = None
        self.report = None
        self.held = 0
        self.protection = 0
        self.label = ""

    def line(self):
        record = pack(self.record, STATUS_LAYOUT) if self.record else 0
        result = pack(self.result, RESULT_LAYOUT) if self.result else 0
        first, last = self.report or (0, 0)
        values = [self.select, self.enable, self.write, self.address, self.data, self.strobe,
                  self.busy, self.pulses, int(self.record is not None), record,
                  int(self.result is not None), result, int(self.report is not None), first,
                  last, self.held, self.protection]
        return " ".join(f"{value:x}" for value in values)


class RegisterModel:
    """Register state and outputs clock by clock, reset values first."""

    def __init__(self, build, spec):
        self.build = build
        self.events = {name[3:]: bit for name, bit in spec["events"].items()}
        self.offsets = {offset["offset"]: name for name, offset in spec["registers"].items()}
        self.access = {name: register["access"] for name, register in spec["registers"].items()}
        self.windows = spec["windows"]
        self.sets = spec["windows"]["PSET_SHADOW"]["sets"]
        self.irq_bits = (1 << spec["irq_width"]) - 1
        self.unit_events = sum(1 << self.events[name] for name in
                               ("FLUSHED", "SECDED_SINGLE", "SECDED_DOUBLE", "GATE_ERROR"))
        self.reset_words, self.masks = pset_words()
        self.read_enable = self.write_enable = 0
        self.soft_reset = self.rearm = self.release_held = 0
        self.armed, self.flushing = 1, 0
        self.irq_status = self.irq_enable = 0
        self.irq = 0
        self.flush_valid, self.flush_first, self.flush_last = 0, 0, 0
        self.pending = 0
        self.counters = [0] * len(COUNTER_NAMES)
        self.shadow = [list(self.reset_words) for _ in range(self.sets)]
        self.active = [list(self.reset_words) for _ in range(self.sets)]

    def decode(self, address, write):
        """Target of an address and whether the access is an error."""
        if address & 3:
            return None, True
        if address in self.offsets:
            name = self.offsets[address]
            return name, bool(write) and self.access[name] == "RO"
        for window in ("PSET_SHADOW", "PSET_ACTIVE"):
            layout = self.windows[window]
            relative = address - layout["base"]
            if 0 <= relative < self.sets * layout["stride"]:
                pset, word = divmod(relative, layout["stride"])
                if word // 4 < layout["words"]:
                    return (window, pset, word // 4), bool(write) and layout["access"] == "RO"
        return None, True

    def read(self, target, cycle):
        if isinstance(target, tuple):
            window, pset, word = target
            return (self.shadow if window == "PSET_SHADOW" else self.active)[pset][word]
        if target in COUNTER_NAMES:
            return self.counters[COUNTER_NAMES.index(target)]
        return {
            "ID": (ID_MAGIC << 16) | (ID_VERSION << 8) | self.build,
            "CTRL": self.read_enable | (self.write_enable << 1),
            "STATUS": int(cycle.busy != 0) | (self.armed << 1) | (cycle.held << 2)
                      | (self.flushing << 3),
            "IRQ_STATUS": self.irq_status,
            "IRQ_ENABLE": self.irq_enable,
            "FLUSH_RANGE": self.flush_first | (self.flush_last << 8) | (self.flush_valid << 31),
            "COMMIT": self.pending,
        }[target]

    def record_events(self, record):
        ev = self.events
        code, reason = record["code"], record["exit_reason"]
        raised = 1 << ev["READ_DONE"]
        raised |= int(code not in (SC_OK, SC_FLUSHED)) << ev["READ_FAILED"]
        raised |= int(code == SC_OVERRUN) << ev["OVERRUN"]
        raised |= int(code == SC_SYNC_MISSED) << ev["SYNC_MISSED"]
        raised |= record["asperity"] << ev["ASPERITY"]
        raised |= int(reason == 3) << ev["FORCED_STOP"]
        raised |= int(reason == 2) << ev["STALLED"]
        raised |= int(code == SC_OK and record["rs_errors"] > 0) << ev["CORRECTED"]
        raised |= record["timing_lost"] << ev["TIMING_LOST"]
        return raised

    def result_events(self, result):
        ev = self.events
        if result["op"] != OP_WRITE:
            return 0
        code = result["code"]
        return ((int(code == SC_WRITTEN) << ev["WRITE_DONE"])
                | (int(code == SC_UNDERRUN) << ev["UNDERRUN"])
                | (int(code in (SC_WRITE_ERROR, SC_ABORTED)) << ev["WRITE_ERROR"]))

    def step(self, cycle):
        """Outputs of this clock, then the state after its rising edge."""
        ev = self.events
        out = {"irq": self.irq, "ctrl": (self.read_enable, self.write_enable, self.soft_reset,
                                         self.rearm, self.release_held)}
        access = bool(cycle.select and cycle.enable)
        target, error = self.decode(cycle.address, cycle.write)
        out["pslverr"] = int(error) if access else None
        out["prdata"] = None
        if access and not cycle.write:
            out["prdata"] = 0 if error else self.read(target, cycle)
        written = target if access and cycle.write and not error else None
        lanes = lane_mask(cycle.strobe)
        bits = cycle.data & lanes

        # Commands
        soft_reset = rearm = release_held = 0
        if written == "CTRL":
            if cycle.strobe & 1:
                self.read_enable, self.write_enable = bits & 1, bits >> 1 & 1
            soft_reset = int(bool(bits >> 2 & 1) and not self.flushing)
            rearm = int(bool(bits >> 3 & 1) and not bits >> 2 & 1 and not self.armed
                        and not self.flushing)
            release_held = bits >> 4 & 1

        # Events of this clock
        commit = self.pending & ~cycle.busy & ((1 << self.sets) - 1)
        raised = cycle.pulses & self.unit_events
        if cycle.record is not None:
            raised |= self.record_events(cycle.record)
        if cycle.result is not None:
            raised |= self.result_events(cycle.result)
        raised |= int(commit != 0) << ev["COMMIT_DONE"]

        # Arming and flushing
        if rearm:
            self.armed = 1
        if soft_reset or cycle.pulses >> ev["GATE_ERROR"] & 1:
            self.armed = 0
        self.flushing = int((self.flushing and not cycle.pulses >> ev["FLUSHED"] & 1)
                            or soft_reset)

        # Interrupt state, where an event beats its own clear
        if written == "IRQ_STATUS":
            self.irq_status &= ~bits
        self.irq_status = (self.irq_status | raised) & self.irq_bits
        if written == "IRQ_ENABLE":
            self.irq_enable = ((self.irq_enable & ~lanes) | bits) & self.irq_bits

        # Flush range, where a report beats the clear of VALID
        if written == "FLUSH_RANGE" and bits >> 31 & 1:
            self.flush_valid = 0
        if cycle.report is not None:
            self.flush_valid = 1
            self.flush_first, self.flush_last = cycle.report

        # Commits copy the shadow as it was before this clock's write
        for pset in range(self.sets):
            if commit >> pset & 1:
                self.active[pset] = committed_words(self.shadow[pset])
        self.pending &= ~commit
        if written == "COMMIT":
            self.pending |= bits & ((1 << self.sets) - 1)
        if isinstance(written, tuple):
            _, pset, word = written
            old = self.shadow[pset][word]
            self.shadow[pset][word] = ((old & ~lanes) | bits) & self.masks[word]

        # Counters, where a clear keeps this clock's increment alone
        increment = [0] * len(COUNTER_NAMES)
        increment[0] = raised >> ev["READ_DONE"] & 1
        increment[1] = raised >> ev["READ_FAILED"] & 1
        increment[3] = raised >> ev["OVERRUN"] & 1
        increment[4] = raised >> ev["SECDED_SINGLE"] & 1
        increment[5] = raised >> ev["SECDED_DOUBLE"] & 1
        increment[7] = raised >> ev["TIMING_LOST"] & 1
        if cycle.record is not None:
            increment[2] = cycle.record["rs_errors"]
            increment[6] = cycle.record["iterations"]
        for index, name in enumerate(COUNTER_NAMES):
            base = 0 if (written == name and cycle.strobe != 0) else self.counters[index]
            self.counters[index] = min(base + increment[index], COUNTER_MAX)

        self.soft_reset, self.rearm, self.release_held = soft_reset, rearm, release_held
        self.irq = int(self.irq_status & self.irq_enable != 0)
        return out


class Trace:
    """Clocks of stimulus, placed by index."""

    def __init__(self):
        self.cycles = []

    def at(self, index):
        while len(self.cycles) <= index:
            self.cycles.append(Cycle())
        return self.cycles[index]

    def end(self):
        return len(self.cycles)

    def apb(self, access, write, address, data=0, strobe=0xF, label="", protection=0):
        """An APB transfer whose access phase is clock access."""
        for index in (access - 1, access):
            cycle = self.at(index)
            assert not cycle.select, f"two transfers meet in clock {index}"
            cycle.select, cycle.write, cycle.address = 1, int(write), address
            cycle.protection = protection
            cycle.data = data if write else 0
            cycle.strobe = strobe if write else 0
            cycle.label = label
        self.at(access).enable = 1

    def busy(self, first, last, mask):
        for index in range(first, last):
            self.at(index).busy |= mask


def record(**fields):
    value = {name: 0 for name in STATUS_LAYOUT}
    value.update(fields)
    return value


def result(**fields):
    value = {name: 0 for name in RESULT_LAYOUT}
    value.update(fields)
    return value


def offset(spec, name):
    return spec["registers"][name]["offset"]


def shadow_address(spec, pset, word):
    layout = spec["windows"]["PSET_SHADOW"]
    return layout["base"] + layout["stride"] * pset + 4 * word


def active_address(spec, pset, word):
    layout = spec["windows"]["PSET_ACTIVE"]
    return layout["base"] + layout["stride"] * pset + 4 * word


RELATIONS = {-1: "one clock before", 0: "in the same clock", 1: "one clock after"}


def event_sources(spec):
    """One way to raise each event: a record, a write result, a unit pulse or a commit."""
    ev = {name[3:]: bit for name, bit in spec["events"].items()}
    sources = {
        "READ_DONE": ("record", record(code=SC_OK)),
        "READ_FAILED": ("record", record(code=SC_FAILED, cause=1)),
        "OVERRUN": ("record", record(code=SC_OVERRUN)),
        "SYNC_MISSED": ("record", record(code=SC_SYNC_MISSED)),
        "ASPERITY": ("record", record(code=SC_OK, asperity=1)),
        "WRITE_DONE": ("result", result(op=OP_WRITE, code=SC_WRITTEN)),
        "UNDERRUN": ("result", result(op=OP_WRITE, code=SC_UNDERRUN)),
        "WRITE_ERROR": ("result", result(op=OP_WRITE, code=SC_ABORTED)),
        "FLUSHED": ("pulse", None),
        "SECDED_SINGLE": ("pulse", None),
        "SECDED_DOUBLE": ("pulse", None),
        "GATE_ERROR": ("pulse", None),
        "FORCED_STOP": ("record", record(code=SC_FAILED, exit_reason=3, iterations=4)),
        "STALLED": ("record", record(code=SC_OK, exit_reason=2, iterations=6)),
        "CORRECTED": ("record", record(code=SC_OK, rs_errors=9)),
        "COMMIT_DONE": ("commit", None),
        "TIMING_LOST": ("record", record(code=SC_FAILED, timing_lost=1)),
    }
    assert set(sources) == set(ev)
    return [(name, ev[name]) + sources[name] for name in sorted(ev, key=ev.get)]


def raise_event(trace, clock, name, bit, kind, value):
    """Drive the source of one event so that it is raised in the given clock."""
    cycle = trace.at(clock)
    if kind == "record":
        cycle.record = dict(value, tag=clock % 256)
    elif kind == "result":
        cycle.result = dict(value, tag=clock % 256)
    elif kind == "pulse":
        cycle.pulses |= 1 << bit
    else:
        # Set 3 is busy while its request waits, and the copy falls where busy drops
        trace.apb(clock - 4, True, 0x018, 1 << 3, label="COMMIT request")
        trace.busy(clock - 5, clock, 1 << 3)


def scenario_interrupt_clear(trace, spec):
    """Each event one clock before, with and after a W1C of its bit, and reads around it."""
    irq_status = offset(spec, "IRQ_STATUS")
    enable = offset(spec, "IRQ_ENABLE")
    for name, bit, kind, value in event_sources(spec):
        for relation in RELATIONS:
            start = trace.end() + 2
            trace.apb(start + 1, True, enable, 1 << bit, label=f"enable {name}")
            event = start + 10
            raise_event(trace, event, name, bit, kind, value)
            trace.apb(event + relation, True, irq_status, 1 << bit,
                      label=f"W1C {name} {RELATIONS[relation]} the event")
            trace.apb(event + 4, False, irq_status, label=f"IRQ_STATUS after {name}")
            trace.apb(event + 6, True, irq_status, IRQ_ALL, label="clear all")
            if name == "GATE_ERROR":
                trace.apb(event + 8, True, offset(spec, "CTRL"), 1 << 3, label="rearm")
            trace.apb(event + 10, True, enable, 0, label="disable")
        # Reads of IRQ_STATUS one clock before, with and after the event
        for relation in RELATIONS:
            event = trace.end() + 8
            raise_event(trace, event, name, bit, kind, value)
            trace.apb(event + relation, False, irq_status,
                      label=f"IRQ_STATUS read {RELATIONS[relation]} {name}")
            trace.apb(event + 4, True, irq_status, IRQ_ALL, label="clear all")
            if name == "GATE_ERROR":
                trace.apb(event + 6, True, offset(spec, "CTRL"), 1 << 3, label="rearm")


def scenario_counter_clear(trace, spec):
    """Counter increments one clock before, with and after the write that clears it."""
    ev = {name[3:]: bit for name, bit in spec["events"].items()}
    pulses = (1 << ev["SECDED_SINGLE"]) | (1 << ev["SECDED_DOUBLE"])
    for name in COUNTER_NAMES:
        address = offset(spec, name)
        for relation in RELATIONS:
            start = trace.end() + 2
            # Two records first, so that the clear has something to remove
            for step in range(2):
                cycle = trace.at(start + step)
                cycle.record = record(code=SC_OVERRUN, rs_errors=5 + step, iterations=3 + step,
                                      timing_lost=step)
                cycle.pulses = pulses
            event = start + 8
            cycle = trace.at(event)
            cycle.record = record(code=SC_FAILED, cause=2, rs_errors=7, iterations=9,
                                  timing_lost=1, tag=event % 256)
            cycle.pulses = pulses
            trace.apb(event + relation, True, address, 0,
                      label=f"clear {name} {RELATIONS[relation]} an increment")
            for index, other in enumerate(COUNTER_NAMES):
                trace.apb(event + 3 + 2 * index, False, offset(spec, other), label=f"read {other}")
            cleared = event + 4 + 2 * len(COUNTER_NAMES)
            for index, other in enumerate(COUNTER_NAMES):
                trace.apb(cleared + 2 * index, True, offset(spec, other), 0,
                          label=f"clear {other}")
        # Reads one clock before, with and after an increment
        for relation in RELATIONS:
            event = trace.end() + 6
            cycle = trace.at(event)
            cycle.record = record(code=SC_OVERRUN, rs_errors=11, iterations=2, timing_lost=1)
            cycle.pulses = pulses
            trace.apb(event + relation, False, address,
                      label=f"read {name} {RELATIONS[relation]} an increment")
    # A write without strobes leaves a counter alone
    event = trace.end() + 4
    trace.at(event).record = record(code=SC_OK, rs_errors=3, iterations=1)
    trace.apb(event + 3, True, offset(spec, "STAT_CORRECTED"), 0, strobe=0,
              label="write without strobes")
    trace.apb(event + 5, False, offset(spec, "STAT_CORRECTED"), label="read STAT_CORRECTED")


def scenario_commit(trace, spec, rng):
    """Accesses one clock before, with and after the clock in which a commit copies its set."""
    commit = offset(spec, "COMMIT")
    irq_status = offset(spec, "IRQ_STATUS")
    kinds = ["shadow write", "commit request", "active read", "commit read", "W1C", "busy again"]
    for pset in range(4):
        for kind in kinds:
            for relation in RELATIONS:
                word = rng.randrange(PSET_WORDS)
                start = trace.end() + 2
                trace.apb(start + 1, True, irq_status, IRQ_ALL, label="clear all")
                trace.apb(start + 3, True, offset(spec, "IRQ_ENABLE"), 1 << 15,
                          label="enable commit")
                trace.apb(start + 5, True, shadow_address(spec, pset, word), rng.getrandbits(32),
                          label="shadow before the request")
                trace.busy(start, start + 14, 1 << pset)
                trace.apb(start + 7, True, commit, 1 << pset, label=f"COMMIT {pset}")
                copy = start + 14
                access = copy + relation
                label = f"{kind} {RELATIONS[relation]} the copy of set {pset}"
                if kind == "shadow write":
                    trace.apb(access, True, shadow_address(spec, pset, word),
                              rng.getrandbits(32), label=label)
                elif kind == "commit request":
                    trace.apb(access, True, commit, 1 << pset, label=label)
                elif kind == "active read":
                    trace.apb(access, False, active_address(spec, pset, word), label=label)
                elif kind == "commit read":
                    trace.apb(access, False, commit, label=label)
                elif kind == "W1C":
                    trace.apb(access, True, irq_status, 1 << 15, label=label)
                else:
                    # A sector start in the copy clock holds the commit back
                    trace.busy(access, access + 3, 1 << pset)
                    trace.apb(copy - 2, False, commit, label=label)
                for step, address in enumerate([commit, active_address(spec, pset, word),
                                                shadow_address(spec, pset, word), irq_status]):
                    trace.apb(copy + 3 + 2 * step, False, address, label="read after the copy")
                trace.apb(copy + 12, False, commit, label="read COMMIT later")
                trace.apb(copy + 14, False, active_address(spec, pset, word),
                          label="read ACTIVE later")
                trace.apb(copy + 16, True, offset(spec, "IRQ_ENABLE"), 0, label="disable")
    # Requests for every set at once, each waiting for its own busy set
    start = trace.end() + 2
    trace.busy(start, start + 30, 0b1010)
    trace.busy(start, start + 12, 0b0100)
    trace.apb(start + 3, True, commit, 0xF, label="COMMIT all")
    for step in range(14):
        trace.apb(start + 5 + 2 * step, False, commit, label="COMMIT while sets drain")


def scenario_errors(trace, spec, build):
    """Every word address, read and written, and misaligned and read-only accesses."""
    model = RegisterModel(build, spec)
    clock = trace.end() + 2
    for address in range(0, ADDRESS_SPACE, 4):
        target, _ = model.decode(address, False)
        trace.apb(clock, False, address, label=f"read {address:03x}")
        clock += 2
        if target is None or model.decode(address, True)[1]:
            # Write only where the specification gives an error, so that nothing changes
            trace.apb(clock, True, address, 0xFFFFFFFF, label=f"error write {address:03x}")
            trace.apb(clock + 2, False, address, label=f"read back {address:03x}")
            clock += 4
        trace.apb(clock, False, address + 1 + address % 3, label=f"misaligned {address:03x}")
        trace.apb(clock + 2, True, address + 2, 0xFFFFFFFF, label=f"misaligned {address:03x}")
        clock += 4


def scenario_random(trace, spec, rng, clocks):
    """Random accesses against random records, results, pulses, reports and busy sets."""
    ev = {name[3:]: bit for name, bit in spec["events"].items()}
    mapped = [register["offset"] for register in spec["registers"].values()]
    mapped += [shadow_address(spec, pset, word) for pset in range(4) for word in range(PSET_WORDS)]
    mapped += [active_address(spec, pset, word) for pset in range(4) for word in range(PSET_WORDS)]
    start = trace.end() + 2
    clock = start
    ctrl_writes = set()
    while clock < start + clocks:
        clock += 1 + rng.randrange(3)
        roll = rng.random()
        if roll < 0.85:
            address = rng.choice(mapped)
        elif roll < 0.95:
            address = rng.randrange(0, ADDRESS_SPACE, 4)
        else:
            address = rng.randrange(ADDRESS_SPACE)
        write = rng.random() < 0.5
        data = rng.getrandbits(32)
        if address == offset(spec, "CTRL"):
            # Rare soft resets, answered by EV_FLUSHED a few clocks on
            data &= ~(1 << 2) if rng.random() < 0.8 else ~0
            if write and data >> 2 & 1:
                trace.at(clock + 5 + rng.randrange(6)).pulses |= 1 << ev["FLUSHED"]
            if write:
                ctrl_writes.add(clock)
        # pprot_i is ignored, so every protection type must give the same response
        trace.apb(clock, write, address, data, strobe=rng.randrange(16), label="random",
                  protection=rng.randrange(8))
        clock += 1
    codes = [SC_OK, SC_FAILED, SC_OVERRUN, SC_SYNC_MISSED, SC_ABORTED, SC_FLUSHED, SC_MEM_ERROR]
    for index in range(start, clock):
        cycle = trace.at(index)
        if rng.random() < 0.3:
            cycle.record = record(tag=rng.randrange(256), lba=rng.getrandbits(48),
                                  pset=rng.randrange(4), code=rng.choice(codes),
                                  cause=rng.randrange(3), exit_reason=rng.randrange(4),
                                  budget_hit=rng.randrange(2), asperity=rng.randrange(2),
                                  iterations=rng.randrange(16), rs_errors=rng.randrange(64),
                                  rs_erasures=rng.randrange(128),
                                  unsatisfied=rng.randrange(2048),
                                  timing_lost=int(rng.random() < 0.2))
        if rng.random() < 0.2:
            cycle.result = result(tag=rng.randrange(256), op=rng.randrange(2),
                                  code=rng.choice([SC_WRITTEN, SC_UNDERRUN, SC_WRITE_ERROR,
                                                   SC_ABORTED, SC_OK, SC_FAILED]),
                                  held=rng.randrange(2), timing_lost=rng.randrange(2))
        if rng.random() < 0.1:
            cycle.pulses |= 1 << ev[rng.choice(["SECDED_SINGLE", "SECDED_DOUBLE"])]
        # A gate error and a rearm in one clock is left out, the specification orders neither
        if rng.random() < 0.01 and index not in ctrl_writes:
            cycle.pulses |= 1 << ev["GATE_ERROR"]
        if rng.random() < 0.02:
            cycle.report = (rng.randrange(256), rng.randrange(256))
        cycle.held = int(rng.random() < 0.1)
    # Busy sets in runs
    index = start
    while index < clock:
        length = 1 + rng.randrange(12)
        trace.busy(index, min(index + length, clock), rng.randrange(16))
        index += length


def compare_trace(trace, responses, model):
    """Step the model over the trace and list every output that differs."""
    differences = []
    checked = 0
    for index, (cycle, line) in enumerate(zip(trace.cycles, responses)):
        fields = line.split()
        prdata = int(fields[0], 16)
        pslverr, _, irq = (int(value) for value in fields[1:4])
        ctrl = tuple(int(value) for value in fields[4:9])
        expected = model.step(cycle)
        found = []
        if irq != expected["irq"]:
            found.append(f"irq_o {irq}, expected {expected['irq']}")
        if ctrl != expected["ctrl"]:
            found.append(f"ctrl_o {ctrl}, expected {expected['ctrl']}")
        if expected["pslverr"] is not None and pslverr != expected["pslverr"]:
            found.append(f"pslverr_o {pslverr}, expected {expected['pslverr']}")
        if expected["prdata"] is not None and prdata != expected["prdata"]:
            found.append(f"prdata_o {prdata:08x}, expected {expected['prdata']:08x}")
        checked += 2 + (expected["pslverr"] is not None) + (expected["prdata"] is not None)
        if found:
            differences.append(f"clock {index} ({cycle.label}, address {cycle.address:03x}): "
                               + "; ".join(found))
    return checked, differences


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_access_against_events(build):
    """APB accesses in every clock relation to commits, counter and interrupt clears."""
    spec = regs_doc.register_map()
    rng = random.Random(31 + BUILDS[build])
    trace = Trace()
    scenario_interrupt_clear(trace, spec)
    print(f"[trace] interrupt clears to clock {trace.end()}", flush=True)
    scenario_counter_clear(trace, spec)
    print(f"[trace] counter clears to clock {trace.end()}", flush=True)
    scenario_commit(trace, spec, rng)
    print(f"[trace] commits to clock {trace.end()}", flush=True)
    scenario_errors(trace, spec, BUILDS[build])
    print(f"[trace] address errors to clock {trace.end()}", flush=True)
    scenario_random(trace, spec, rng, 20000)
    print(f"[trace] random traffic to clock {trace.end()}", flush=True)

    folder = simrun.BUILD / "sim" / f"regs_trace_{build}"
    folder.mkdir(parents=True, exist_ok=True)
    stimulus = folder / "stimulus.txt"
    response = folder / "response.txt"
    stimulus.write_text("".join(cycle.line() + "\n" for cycle in trace.cycles))
    root = simrun.ROOT
    sources = [str(root / "rtl" / name) for name in ("jh_pkg.sv", "jh_regs_pset.sv", "jh_regs.sv")]
    sources.append(str(root / "dv" / "tb" / "regs" / "tb_regs_trace.sv"))
    binary = simrun.build(f"regs_trace_{build}", "tb_regs_trace", sources,
                          parameters={"BUILD_ID": BUILDS[build]})
    simrun.run(binary, plusargs=[f"+stimulus={stimulus}", f"+response={response}"])

    responses = response.read_text().splitlines()
    assert len(responses) == trace.end(), "the testbench left clocks out"
    checked, differences = compare_trace(trace, responses, RegisterModel(BUILDS[build], spec))
    print(f"[trace] {trace.end()} clocks, {checked} outputs compared with the model, "
          f"{len(differences)} differ", flush=True)
    assert not differences, "\n".join(differences[:30])
