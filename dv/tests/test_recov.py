"""Recovery unit: descriptor queue, tags, gate pairing, arming, aborts, flush report and combining."""

import pytest

import simrun

CW_BITS = 35328
SOURCES = ["jh_pkg.sv", "jh_recov_combine.sv", "jh_recov_abort.sv", "jh_recov_flush.sv",
           "jh_recov.sv"]

# Framing of the sets under test: preamble, split preamble, search window, mark length and
# secondary offset. The second set holds no secondary mark, the third has a preamble that is not
# a multiple of the lanes, and the fourth a window wider than twice its preamble, so b_W = 0.
SETS = {
    "marked": (320, 64, 128, 16, 20000),
    "unmarked": (160, 64, 64, 20, CW_BITS),
    "ragged": (203, 77, 100, 24, 17664),
    "wide": (40, 40, 200, 16, 1500),
}


def sources():
    return [str(simrun.ROOT / "rtl" / name) for name in SOURCES]


def lanes(build):
    return 8 if build == 0 else 4


def window_block(preamble, search_window, lane_count):
    """b_W of the front-end document."""
    return max(preamble - search_window // 2, 0) // lane_count


def nominal_origin(preamble, search_window, mark_len, lane_count):
    """Stream position of the fragment's first codeword bit when its primary mark is on time."""
    return preamble - window_block(preamble, search_window, lane_count) * lane_count + mark_len


def gate_limit(framing, lane_count, origin, first_bit):
    """Fewest clocks of the gate, its rise counted, that cover the last codeword bit.

    E = origin + the fragment's codeword bits - 1, plus mark_len when the fragment holds the
    secondary mark before its last codeword bit, and the limit is ceil((b_W L + E + 1) / L).
    """
    preamble, split_preamble, search_window, mark_len, secondary_offset = framing
    fragment_preamble = split_preamble if first_bit else preamble
    last = origin + (CW_BITS - first_bit) - 1
    if first_bit <= secondary_offset < CW_BITS:
        last += mark_len
    position = window_block(fragment_preamble, search_window, lane_count) * lane_count + last + 1
    return -(-position // lane_count)


# Fields of a stimulus line: the expected abort clock, and the gap to the next read's rise
EXPECTED_FIELD = 13
GAP_FIELD = 14

# Gate-low clocks from a fall to the next read's gate rise
NEXT_GAPS = (1, 4, 9)
# Clock of the next read's sync result, counted from its rise
NEXT_SYNC_CLOCK = 40


def abort_clock(length, sync_clock, next_rise=None):
    """Clock of the abort pulse of a read cut short, counted from its rise.

    The judgement waits for the later of the gate fall and the sync result and is reported in
    the clock after it. A sync result in the clock of the next read start still belongs to this
    read, and its pulse comes in that clock, while the read is still the newest.
    """
    if next_rise is not None and sync_clock == next_rise:
        return next_rise
    return max(length, sync_clock) + 1


def make_cases(build):
    """Cases as stimulus lines, each with the abort clock that the rule gives, or -1."""
    lane_count = lanes(build)
    rows = []

    def add(framing, split, split_bit, first_length, length, sync_clock, missed, origin, first_bit,
            gap=0):
        preamble, split_preamble, search_window, mark_len, secondary_offset = framing
        next_rise = length + gap if gap else None
        expected = -1

        # A read still without its sync result at the next rise is aborted in the rise clock,
        # and the sync result that comes later is the next read's
        if next_rise is not None and sync_clock > next_rise:
            expected = next_rise
        elif not missed and length < gate_limit(framing, lane_count, origin, first_bit):
            expected = abort_clock(length, sync_clock, next_rise)

        # The next read covers its codeword, so every pulse is this read's, and it must come
        # no later than the next rise for the scheduler to give it to this read
        next_length = gate_limit(framing, lane_count, origin, 0) + 2 if gap else 0
        if gap and expected >= 0:
            assert expected <= next_rise
        rows.append([len(rows), preamble, split_preamble, search_window, mark_len,
                     secondary_offset, split, split_bit, first_length, length, sync_clock,
                     int(missed), origin, expected, gap, next_length,
                     NEXT_SYNC_CLOCK if gap else 0])
        return expected

    for framing in SETS.values():
        preamble, split_preamble, search_window, mark_len, _ = framing
        half = search_window // 2

        # Whole sectors placed early, on time and late, with gates at the limit and one short
        nominal = nominal_origin(preamble, search_window, mark_len, lane_count)
        for shift in (-half, 0, half):
            origin = max(nominal + shift, mark_len)
            limit = gate_limit(framing, lane_count, origin, 0)
            sync_clock = (preamble + 2 * mark_len) // lane_count + 30
            for length in (limit - 1, limit, limit + 1):
                add(framing, 0, 0, 0, length, sync_clock, False, origin, 0)

        # A sync result after the fall, in the clock of the fall, and a missed one
        origin = nominal + half
        limit = gate_limit(framing, lane_count, origin, 0)
        add(framing, 0, 0, 0, limit - 1, limit + 3, False, origin, 0)
        add(framing, 0, 0, 0, limit - 1, limit - 1, False, origin, 0)
        add(framing, 0, 0, 0, 200, 205, False, origin, 0)
        add(framing, 0, 0, 0, limit - 1, 60, True, 0, 0)
        add(framing, 0, 0, 0, 120, 125, True, 0, 0)

        # Second fragments of split reads, the secondary mark in either fragment
        split_nominal = nominal_origin(split_preamble, search_window, mark_len, lane_count)
        for split_bit in (1000, 30000):
            for shift in (-half, 0, half):
                origin = max(split_nominal + shift, mark_len)
                limit = gate_limit(framing, lane_count, origin, split_bit)
                sync_clock = (split_preamble + 2 * mark_len) // lane_count + 30
                for length in (limit - 1, limit):
                    add(framing, 1, split_bit, 100, length, sync_clock, False, origin, split_bit)

            # A short first fragment is never judged, and a second one with no mark is not either
            origin = split_nominal
            limit = gate_limit(framing, lane_count, origin, split_bit)
            add(framing, 1, split_bit, 10, limit, 40, False, origin, split_bit)
            add(framing, 1, split_bit, 100, limit - 1, 40, True, 0, split_bit)

        # A read cut short, then the next gate a few clocks after its fall, with the sync result
        # well before the fall, in the gap, in the clock of the next rise and in the clock after
        origin = nominal
        limit = gate_limit(framing, lane_count, origin, 0)
        length = limit - 40
        for gap in NEXT_GAPS:
            add(framing, 0, 0, 0, length, 60, False, origin, 0, gap)
            if gap > 2:
                add(framing, 0, 0, 0, length, length + gap - 2, False, origin, 0, gap)
            add(framing, 0, 0, 0, length, length + gap, False, origin, 0, gap)
            add(framing, 0, 0, 0, length, length + gap, True, 0, 0, gap)
            add(framing, 0, 0, 0, length, length + gap + 1, False, origin, 0, gap)
            add(framing, 0, 0, 0, length, length + gap + 1, True, 0, 0, gap)

        # A read that covers its codeword and a fast next gate, and the last fragment of a split
        # read cut short before one
        add(framing, 0, 0, 0, limit, 60, False, origin, 0, 1)
        split_origin = split_nominal
        split_limit = gate_limit(framing, lane_count, split_origin, 1000)
        add(framing, 1, 1000, 100, split_limit - 5, split_limit - 4, False, split_origin, 1000, 4)
    return rows


def test_rule_moves_with_the_data():
    """The limit moves one clock for every L bits that the data is placed late."""
    for build in (0, 1):
        lane_count = lanes(build)
        framing = SETS["marked"]
        nominal = nominal_origin(320, 128, 16, lane_count)
        base = gate_limit(framing, lane_count, nominal, 0)
        assert gate_limit(framing, lane_count, nominal + 64, 0) == base + 64 // lane_count
        assert gate_limit(framing, lane_count, nominal - 64, 0) == base - 64 // lane_count
    # Nominal placement gives the former span of preamble, marks and codeword
    assert gate_limit(SETS["marked"], 8, nominal_origin(320, 128, 16, 8), 0) == 4460
    assert gate_limit(SETS["unmarked"], 8, nominal_origin(160, 64, 20, 8), 0) == -(-35508 // 8)


def test_recov():
    sources_list = sources() + [str(simrun.ROOT / "dv/tb/recov/tb_recov.sv")]
    print("[recov] queue, tags, arming, write aborts, flush and combining", flush=True)
    binary = simrun.build("recov", "tb_recov", sources_list)
    simrun.run(binary)


@pytest.mark.parametrize("build", [0, 1])
def test_recov_gate_abort(build):
    rows = make_cases(build)
    aborts = sum(1 for row in rows if row[EXPECTED_FIELD] >= 0)
    following = sum(1 for row in rows if row[GAP_FIELD])
    print(f"[recov] build {build}: {len(rows)} read gate cases, {aborts} of them aborts, "
          f"{following} followed by a fast gate", flush=True)
    assert 0 < aborts < len(rows)
    folder = simrun.BUILD / "sim" / f"recov_abort_{build}"
    folder.mkdir(parents=True, exist_ok=True)
    case_file = folder / "cases.txt"
    case_file.write_text("".join(" ".join(str(value) for value in row) + "\n" for row in rows))
    binary = simrun.build(f"recov_abort_{build}", "tb_recov_abort",
                          sources() + [str(simrun.ROOT / "dv/tb/recov/tb_recov_abort.sv")],
                          parameters={"BUILD": build})
    output = simrun.run(binary, plusargs=[f"+cases={case_file}"], seed=build + 3)
    assert f"[recov_abort] {len(rows)} cases run" in output


def gate_sequence_binary():
    return simrun.build("recov_gate_rtl", "tb_recov_gate",
                        sources() + [str(simrun.ROOT / "dv/tb/gate/tb_recov_gate.sv")])


def test_recov_gate_sequence_on_rtl():
    """The directed sequence of the gate-level test on the RTL, so that a netlist failure of
    make gate can be told apart from a wrong expected value."""
    print("[recov] gate-level sequence on the RTL", flush=True)
    output = simrun.run(gate_sequence_binary())
    assert ", 0 failed over" in output


# Reads in flight that a read gate rise may find
READS_MAX = 16

# Soft reset cases: records whose TLAST was transferred before the pulse, a packet open at it,
# a TLAST and a held record's transfer in the pulse clock, and the new read after which the owed
# records transfer (0 holds them to the end). The read stream's status queue holds two records
# and the rearm waits for the open packet's TLAST, so the whole block can owe at most two at the
# rearm, and three at the pulse.
LIMIT_CASES = {
    "none_owed": (0, 0, 0, 0, 0),
    "one_held": (1, 0, 0, 0, 0),
    "two_held": (2, 0, 0, 0, 0),
    "one_held_one_open": (1, 1, 0, 0, 0),
    "two_held_one_open": (2, 1, 0, 0, 0),
    "transferred_after_four": (1, 1, 0, 0, 4),
    "last_in_pulse": (1, 0, 1, 0, 0),
    "sent_in_pulse": (2, 0, 0, 1, 0),
    "last_and_sent_in_pulse": (1, 0, 1, 1, 3),
}


def first_limit_error(owed, drain_after):
    """New read, counted from 1 after the rearm, whose gate rise is an error."""
    index = 1
    while True:
        held = owed if drain_after == 0 or index <= drain_after else 0
        if held + index - 1 >= READS_MAX:
            return index
        index += 1


@pytest.mark.parametrize("case", list(LIMIT_CASES))
def test_recov_limit_after_soft_reset(case):
    held, open_packet, last_in_pulse, sent_in_pulse, drain_after = LIMIT_CASES[case]
    owed = held + open_packet + last_in_pulse - sent_in_pulse
    # The closed packet's record waits for room, so one held record transfers before the rearm
    owed_at_rearm = min(owed, 2)
    expected = first_limit_error(owed_at_rearm, drain_after)
    print(f"[recov] read limit after a soft reset, {case}: {owed} records owed, gate error "
          f"expected at new read {expected}", flush=True)
    binary = simrun.build("recov_limit", "tb_recov_limit",
                          sources() + [str(simrun.ROOT / "dv/tb/recov/tb_recov_limit.sv")])
    output = simrun.run(binary, plusargs=[f"+owed={held}", f"+open={open_packet}",
                                          f"+last_in_pulse={last_in_pulse}",
                                          f"+sent_in_pulse={sent_in_pulse}",
                                          f"+drain={drain_after}", f"+expect={expected}",
                                          f"+gates={expected + 8}"])
    assert f"{owed} status records owed after the soft reset" in output
