"""Top-level corner-case scenarios"""

from pathlib import Path

import numpy as np

import jh_pset
import jh_read
import jh_write

SC_ABORTED = 4

# Read gates that fall in the codeword, and in the preamble once the search window is open
ABORT_GATE_CLOCKS = {8: 2000, 4: 4000}
PREAMBLE_GATE_CLOCKS = {8: 38, 4: 76}

# A read gate that falls before the search window opens, about 40 (76) clocks after its rise,
# and before the timing loop's first acquisition update
SHORT_GATE_CLOCKS = {8: 16, 4: 16}

# Primary mark bits flipped, well past the default mark_tolerance of 2
MARK_DAMAGE_BITS = 6

# Written bits flipped on each side of a mark
MARK_EDGE_BITS = 3

# Written bit flips of each read of bursty as groups of (count, seed), and the outer iterations
# that the model needs for each on a noise-free channel (0 is a clean sector). The builds sample
# the sectors differently, so each build has its own flips for the sector that needs 12.
# With the pad bits known the heavy sector's need jumps by several passes from one flip to the
# next, so a second group of one flip brings it to 12.
BURST_COMMON = [((1, 1),), ((1, 1),), None, ((1, 1),), ((1, 1),), ((10, 1),), ((14, 2),),
                ((10, 1),), ((1, 1),), ((0, 0),), ((4, 1),), ((1, 1),)]
BURST_HEAVY = {8: ((38, 1), (1, 19)), 4: ((39, 1), (1, 23))}
BURST_NEEDS = {8: [1, 1, 12, 1, 1, 2, 2, 2, 1, 0, 1, 1],
               4: [1, 1, 12, 1, 1, 2, 2, 2, 1, 0, 2, 1]}


def burst_flips(lanes):
    return [BURST_HEAVY[lanes] if groups is None else groups for groups in BURST_COMMON]


# Written bit flips of the base scenario's read that iterates, and the builds that add it
BASE_LOOP_FLIPS = 20
BASE_LOOP_LANES = (4,)

# Iteration limit when the model measures what a sector needs
NEED_LIMIT = 20

# Baseline bursts as (bits after the gate rise, length in bits, height in transition peaks)
SMALL_BURST = (18000, 300, 2.5)
LARGE_BURST = (12000, 1500, 4.0)

# Split bits away from the secondary mark, at its start and inside its search region
SPLIT_BITS = [10000, 17664, 17674]

# Split bits that leave a short fragment without the secondary mark, whose primary is then damaged
NO_MARK_SPLITS = [35000, 300]
WEDGE_CLOCKS = 40
FRAGMENT_EXTRA_CLOCKS = 4

# Split bit 32 bits before the secondary mark, whose search region then overlaps the second
# primary's, while the mark itself lies past it
CLOSE_MARK_SPLIT = 17632

# Split bit with the secondary mark in the first fragment and a short second fragment
LATE_SPLIT = 25000

# Written bits flipped on each side of a split bit, so that the loop decodes across it
SPLIT_EDGE_BITS = 3

# Combining groups as (LBA, SNR of each read). The reads use COMBINE_SET, whose short budget lets
# a retry rise COMBINE_SPACING periods later, after the failed read's formatter result.
# The second group runs at 16 dB because the known pad bits let two combined reads at 16.5 dB
# recover it, and the group must need its third read.
COMBINE_GROUPS = [(0x881, [17.5, 17.5]), (0x884, [16.0, 16.0, 16.0])]
COMBINE_SPACING = 3
GROUP_GAP_PERIODS = 2
COMBINE_RECOVERED = [2, 3]

# Throughput chunks at full rate at the edge of the load condition. Chunk n repeats the triple
# STREAM_TRIPLES[n % 5], or a random triple summing to STREAM_WINDOW for None, so every window
# of three needs exactly 10 outer iterations. One sector of 12 takes the place of a sector whose
# neighbour pairs sum to 7 or less. Every sector has data of its own and flipped written bits
# searched with the read model until it needs its target alone.
STREAM_PREFIX = "throughput_"
STREAM_CHUNK_LIMIT = 256
STREAM_SECTORS = 21
STREAM_WINDOW = 10
STREAM_BESIDE_HEAVY = 7
STREAM_HEAVY_NEED = 12
STREAM_HEAVY_SPACING = 32
STREAM_TRIPLES = [(4, 3, 3), (5, 5, 0), (10, 0, 0), (2, 4, 4), None]
STREAM_LBA = 0xA000
STREAM_SEED = 1 << 21
STREAM_HEAVY = 2
STREAM_MEAN_LOAD = 3.3

# Search of a sector's flips. The first flip count tried for each need comes from the needs seen
# over a few seeds. Past about 38 flips one flip more can add many passes or keep the sector
# from converging, so a need of 6 or more is reached by a single flip added at random to a count
# at or just above the last one that converged below it.
STREAM_FIRST_COUNT = {1: 4, 2: 16, 3: 28, 4: 34, 5: 37}
STREAM_COUNT_LIMIT = 48
STREAM_SEARCH_LIMIT = 300
STREAM_SINGLE_TRIES = 16

# A sector of 12 is rare past the cliff (none in 120 reads of the first four chunks), so after
# STREAM_HEAVY_TRIES reads the heavy sector of bursty takes its place (the third draw of data
# seed 1, at its own LBA)
STREAM_HEAVY_TRIES = 6
STREAM_HEAVY_FALLBACK = {"data_seed": 1, "data_draw": STREAM_HEAVY}
STREAM_HEAVY_LBA = 0x830 + STREAM_HEAVY

# Overload chunks at full rate, each with data and noise seeds of its own and one SNR drawn
# from OVERLOAD_SNR, about the first-read failure point of the recovery-rate scan. Near that
# point most sectors iterate far past 3.5 without flips, and the flips drawn from OVERLOAD_FLIPS
# add sectors that fail or reach RS with many errors. The seeds start at OVERLOAD_SEED so that
# no chunk shares the data of seed 1.
OVERLOAD_PREFIX = "overload_chunk_"
OVERLOAD_CHUNK_LIMIT = 512
OVERLOAD_SECTORS = 21
OVERLOAD_SNR = (17.3, 17.7)
OVERLOAD_FLIPS = [0, 0, 0, 4, 10, 20]
OVERLOAD_LBA = 0xC000
OVERLOAD_SEED = 1 << 20

# Mixed overload chunks, numbered from OVERLOAD_MIX_FIRST: sectors at 24 dB with bursts of
# sectors far past the load condition, and the host holding the read stream for 7 to 10 gate
# periods, so that gates overrun while most sectors still end SC_OK
OVERLOAD_MIX_FIRST = 256
OVERLOAD_MIX_SNR = 24.0
OVERLOAD_BURSTS = 2
OVERLOAD_BURST_SECTORS = (3, 4)
OVERLOAD_BURST_FLIPS = [36, 40, 40]
OVERLOAD_HOLD_SECTORS = (7, 10)

NAMES = ["read_abort", "write_abort", "secondary", "bursty", "slot_fill", "asperity", "split",
         "combine", "zones", "overrun"]
NAMES += [f"{STREAM_PREFIX}{chunk}" for chunk in range(STREAM_CHUNK_LIMIT)]
NAMES += [f"{OVERLOAD_PREFIX}{chunk}" for chunk in range(OVERLOAD_CHUNK_LIMIT)]


def flips(*groups):
    """Options that flip written bits, each group (count, seed) drawn on its own."""
    return {"flips": [group if isinstance(group, tuple) else (group, 1) for group in groups]}


def scenario(name, lanes, period, first, read_set):
    """Settings of a corner-case scenario, in the form of jh_model.scenario()."""
    full = jh_read.GATE_CLOCKS[lanes]
    if name == "zones":
        return zone_scenario(period, first)
    if name == "read_abort":
        # An abort inside the codeword, a gate that ends in the preamble, then good sectors
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", read_set, first, 0x800, None),
                          ("random", read_set, first + period, 0x801, None,
                           {"gate": ABORT_GATE_CLOCKS[lanes]}),
                          ("random", read_set, first + 2 * period, 0x802, None),
                          ("random", read_set, first + 3 * period, 0x803, None,
                           {"gate": PREAMBLE_GATE_CLOCKS[lanes]}),
                          ("random", read_set, first + 4 * period, 0x804, 24.0)]}
    if name == "mark_edges":
        # Written bits flipped beside both marks, on a clean and a noisy channel
        edges = {"flip_bits": mark_edge_bits(jh_pset.defaults())}
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", read_set, first, 0x8B0, None, edges),
                          ("random", read_set, first + period, 0x8B1, 22.0, edges),
                          ("random", read_set, first + 2 * period, 0x8B2, None)]}
    if name == "short_gate":
        # A gate that opens no search window, between good sectors
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", read_set, first, 0x8A0, None),
                          ("random", read_set, first + period, 0x8A1, None,
                           {"gate": SHORT_GATE_CLOCKS[lanes]}),
                          ("random", read_set, first + 2 * period, 0x8A2, None)]}
    if name == "write_abort":
        # The second base write loses its gate in mid-sector, and the writes after it run as usual
        return {"writes": True, "soft_reset_read": True, "ready": (70, 70),
                "abort_write": (1, 0.5),
                "reads": [("write 0", read_set, first, None, None),
                          ("random", read_set, first + period, 0x810, None)]}
    if name == "secondary":
        damage = {"damage_primary": MARK_DAMAGE_BITS}
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", read_set, first, 0x820, None),
                          ("random", read_set, first + period, 0x821, None, damage),
                          ("random", read_set, first + 2 * period, 0x822, 22.0, damage),
                          ("random", read_set, first + 3 * period, 0x823, None, damage | flips(10)),
                          ("random", read_set, first + 4 * period, 0x824, 24.0)]}
    if name == "bursty":
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", read_set, first + k * full, 0x830 + k, None, flips(*groups))
                          for k, groups in enumerate(burst_flips(lanes))]}
    if name == "asperity":
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", read_set, first, 0x850, None),
                          ("random", read_set, first + period, 0x851, None,
                           {"asperities": [SMALL_BURST]}),
                          ("random", read_set, first + 2 * period, 0x852, 22.0,
                           {"asperities": [SMALL_BURST]}),
                          ("random", read_set, first + 3 * period, 0x853, None,
                           {"asperities": [LARGE_BURST]}),
                          ("random", read_set, first + 4 * period, 0x854, 24.0)]}
    if name == "split":
        # A clean split, then a split inside the secondary's search region that needs the loop
        splits = [{"split": SPLIT_BITS[0]},
                  {"split": SPLIT_BITS[2], "flip_bits": split_edge_bits(SPLIT_BITS[2])}]

        # A missed primary mark in the second and in the first fragment, and a second fragment
        # whose secondary mark follows its damaged primary by 32 bits
        second_missed = {"damage_second_primary": MARK_DAMAGE_BITS}
        first_missed = {"damage_primary": MARK_DAMAGE_BITS}
        splits += [{"split": SPLIT_BITS[0]} | second_missed, {"split": LATE_SPLIT} | first_missed,
                   {"split": CLOSE_MARK_SPLIT} | second_missed]

        # A fragment with no mark at all, first the second one and then the first
        splits += [{"split": NO_MARK_SPLITS[0]} | second_missed,
                   {"split": NO_MARK_SPLITS[1]} | first_missed]

        # Neither fragment finds a mark, the secondary in the second fragment damaged as well
        splits.append({"split": NO_MARK_SPLITS[1], "damage_secondary": MARK_DAMAGE_BITS}
                      | first_missed | second_missed)

        # Written bits flipped beside both marks, split where the secondary mark starts
        splits.append({"split": SPLIT_BITS[1], "flip_bits": mark_edge_bits(jh_pset.defaults())})
        reads = []
        rise = first
        for k, options in enumerate(splits):
            reads.append(("random", read_set, rise, 0x860 + k, None, options))
            rise += split_span(options["split"], lanes) + period
        reads.append(("random", read_set, rise, 0x860 + len(splits), None))
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100), "reads": reads}
    if name == "pad_parity":
        # Noisy sectors with short and full RS parity in turn, all at one SNR
        reads = []
        for k in range(PAD_PAIRS):
            for j, pset_id in enumerate(PAD_SETS):
                number = 2 * k + j
                reads.append(("random", pset_id, first + number * period, 0x920 + number,
                              PAD_SNR, flips(PAD_FLIPS)))
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "psets": {pset_id: tuned_pset(rs_parity=parity)
                          for pset_id, parity in PAD_SETS.items()},
                "reads": reads}
    if name == "late_gate":
        # Data placed late by half a search window, its gate falling short of it and just long
        # enough
        pset = tuned_pset()
        late = late_bits(pset)
        nominal = jh_read.gate_clocks_needed(pset, lanes)
        placed = jh_read.gate_clocks_placed(pset, lanes, late_last_position(pset, lanes))
        margin = {"late_bits": late, "gate": (nominal + placed) // 2}
        enough = {"late_bits": late, "gate": placed}
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", read_set, first, 0x930, None),
                          ("random", read_set, first + period, 0x931, None, margin),
                          ("random", read_set, first + 2 * period, 0x932, None, enough),
                          ("random", read_set, first + 3 * period, 0x933, None)]}
    if name == "lock_loss":
        # A read that loses timing lock, and a clean read at once after it
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": [("random", read_set, first, 0x940, None),
                          ("random", read_set, first + period, 0x941, LOCK_LOSS_SNR),
                          ("random", read_set, first + period + full, 0x942, None),
                          ("random", read_set, first + 2 * period + full, 0x943, None)]}
    if name in RECOVERY_NAMES:
        return recovery_scenario(name, lanes, period, first, read_set)
    if name == "lock_range":
        return lock_range_scenario(lanes, period, first, read_set)
    if name in LOCK_NAMES:
        return lock_scenario(name, lanes, period, first, read_set)
    if name == "slot_fill":
        return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "reads": slot_fill_reads(lanes, first, read_set)}
    if name == "overrun":
        return overrun_scenario(lanes, first, read_set)
    if name.startswith(OVERLOAD_PREFIX):
        return overload_scenario(int(name[len(OVERLOAD_PREFIX):]), lanes, first, read_set)
    if name.startswith(STREAM_PREFIX):
        return stream_scenario(int(name[len(STREAM_PREFIX):]), lanes, first, read_set)
    if name in GAP_CLOCKS:
        return gate_gap_scenario(name, lanes, period, first, read_set)
    if name in DEFECT_NAMES:
        return defect_scenario(name, lanes, period, first, read_set)
    raise ValueError(f"unknown scenario {name}")


# Sectors arrive at full rate while the host holds the read stream. The RS decoder frees the
# entries of the first two packets before the hold stops it, so the next eight sectors keep every
# entry and the two gates after them overrun. The hold ends soon after the last of those gates,
# and the sector that follows is stored again.
OVERRUN_READS = 13
OVERRUN_HOLD_END_CLOCKS = 500


def overrun_scenario(lanes, first, read_set):
    """Sectors at full rate behind a held read stream, the last two gates of the hold overrun."""
    full = jh_read.GATE_CLOCKS[lanes]
    rises = [first + k * full for k in range(OVERRUN_READS)]
    hold = (0, rises[-2] + OVERRUN_HOLD_END_CLOCKS)
    reads = [("random", read_set, rise, 0x8E0 + k, None, {"read_hold": hold} if k == 0 else {})
             for k, rise in enumerate(rises)]
    return {"writes": False, "soft_reset_read": False, "ready": (100, 100), "reads": reads,
            "read_hold": hold}


def stream_scenario(chunk, lanes, first, read_set):
    """An edge-of-load chunk at full rate with one heavy sector."""
    full = jh_read.GATE_CLOCKS[lanes]
    seed = STREAM_SEED + chunk
    rng = np.random.default_rng(seed)
    triple = STREAM_TRIPLES[chunk % len(STREAM_TRIPLES)] or edge_triple(rng)
    needs, heavy = edge_needs(triple, STREAM_SECTORS, rng)
    print(f"[stream] chunk {chunk}, {lanes} lanes: triple {triple}, heavy sector {heavy[0]}",
          flush=True)
    reads = []
    for k, need in enumerate(needs):
        lba = STREAM_LBA + chunk * STREAM_SECTORS + k
        limit = STREAM_HEAVY_TRIES if need == STREAM_HEAVY_NEED else STREAM_SEARCH_LIMIT
        try:
            options, tries = sector_for_need(lanes, lba, need, rng, limit)
        except RuntimeError:
            if need != STREAM_HEAVY_NEED:
                raise
            lba = STREAM_HEAVY_LBA
            options, tries = dict(STREAM_HEAVY_FALLBACK, **flips(*BURST_HEAVY[lanes])), limit
        print(f"[stream] sector {k}: need {need} after {tries} tries, LBA 0x{lba:x}, {options}",
              flush=True)
        reads.append(("random", read_set, first + k * full, lba, None, options))
    return {"writes": False, "soft_reset_read": False, "ready": (100, 100), "reads": reads,
            "heavy": heavy[0], "targets": needs, "triple": list(triple), "noise_seed": seed}


def edge_triple(rng):
    """A random triple of needs summing to STREAM_WINDOW."""
    triples = [(a, b, STREAM_WINDOW - a - b) for a in range(STREAM_WINDOW + 1)
               for b in range(STREAM_WINDOW + 1 - a)]
    return triples[int(rng.integers(0, len(triples)))]


def heavy_allowed(needs, index, exact=False):
    """Whether a sector of 12 may take this place: every pair beside it sums to 7 or less, or
    to exactly 7 when exact is set."""
    pairs = [(index - 2, index - 1), (index - 1, index + 1), (index + 1, index + 2)]
    sums = [needs[a] + needs[b] for a, b in pairs if a >= 0 and b < len(needs)]
    return all(total <= STREAM_BESIDE_HEAVY and (total == STREAM_BESIDE_HEAVY or not exact)
               for total in sums)


def edge_needs(pattern, sectors, rng, spacing=STREAM_HEAVY_SPACING, exact=False):
    """Needs of a stream repeating pattern at a random phase, with sectors of 12 at least
    spacing apart (one in a stream shorter than spacing), and the heavy sectors' places."""
    phase = int(rng.integers(0, len(pattern)))
    needs = [pattern[(k + phase) % len(pattern)] for k in range(sectors)]
    heavy = []
    start = int(rng.integers(0, min(spacing, sectors - 2)))
    while start < sectors:
        places = [k for k in range(start, min(start + len(pattern), sectors))
                  if heavy_allowed(needs, k, exact)]
        if not places:
            break
        place = places[int(rng.integers(0, len(places)))]
        needs[place] = STREAM_HEAVY_NEED
        heavy.append(place)
        start = place + spacing + int(rng.integers(0, len(pattern) + 6))
    return needs, heavy


def window_loads(needs):
    """Mean and largest window of three, in outer iterations a sector, away from the heavy
    sectors, and the largest window that holds one."""
    heavy = set()
    for start in range(len(needs) - 2):
        window = needs[start:start + 3]
        if sum(window) > 3 * 3.5:
            heavy.add(start + window.index(max(window)))
    plain = []
    beside = []
    for start in range(len(needs) - 2):
        load = sum(needs[start:start + 3]) / 3
        (beside if heavy & set(range(start, start + 3)) else plain).append(load)
    mean = sum(plain) / len(plain) if plain else 0.0
    return mean, max(plain, default=0.0), max(beside, default=0.0)


def sector_need(lanes, lba, data_seed, groups):
    """Outer iterations that one sector needs when read alone on the noise-free channel."""
    import jh_model
    pset = jh_model.tuned_pset()
    data = np.random.default_rng(data_seed).integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8)
    encoded = jh_write.encode_sector(data.tobytes(), lba, pset)
    nrz = shape_nrz({"flips": list(groups)} if groups else {}, encoded, encoded["nrz"], pset, 1)
    rise = jh_model.READ_FIRST_GATE
    gate = -(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS
    entry = {"tag": 0, "lba": lba, "pset": pset, "pset_id": 0, "rise": rise, "gate": gate,
             "written": data.tobytes(), "snr_db": None, "asperities": ()}
    wave = jh_model.read_waveform([entry], [(rise * lanes, nrz)], (rise + gate + 300) * lanes,
                                  lanes, 1)
    _, results, _ = jh_read.model_reads(wave, [entry], lanes)
    return needed_iterations(results[0], STREAM_HEAVY_NEED + 2)


def sector_for_need(lanes, lba, need, rng, limit=STREAM_SEARCH_LIMIT):
    """Data seed and flips of a sector that needs exactly need, and the model runs it took."""
    tries = 0

    def measure(data_seed, groups):
        nonlocal tries
        tries += 1
        if tries > limit:
            raise RuntimeError(f"no sector needing {need} found in {limit} tries")
        found = sector_need(lanes, lba, data_seed, groups)
        return STREAM_HEAVY_NEED + 3 if found is None else found

    while True:
        data_seed = int(rng.integers(1, 1 << 31))
        flip_seed = int(rng.integers(1, 1 << 16))
        if need == 0:
            if measure(data_seed, []) == 0:
                return {"data_seed": data_seed, "flips": []}, tries
            continue

        # Bracket the count between a need below and one above the target
        low, high = 0, STREAM_COUNT_LIMIT
        count = STREAM_FIRST_COUNT.get(need, STREAM_FIRST_COUNT[5])
        while high - low > 1:
            seen = measure(data_seed, [(count, flip_seed)])
            if seen == need:
                return {"data_seed": data_seed, "flips": [(count, flip_seed)]}, tries
            if seen < need:
                low = count
            else:
                high = count
            count = (low + high) // 2

        # Try single flips on top of the bracket's lower count, as the needs are not monotonic
        for _ in range(STREAM_SINGLE_TRIES if need > 1 else 0):
            count = low + int(rng.integers(0, 2))
            groups = [(count, flip_seed), (1, int(rng.integers(1, 1 << 16)))]
            if measure(data_seed, groups) == need:
                return {"data_seed": data_seed, "flips": groups}, tries


def overload_scenario(chunk, lanes, first, read_set):
    """A noisy chunk at full rate beyond the load condition."""
    if chunk >= OVERLOAD_MIX_FIRST:
        return overload_mix_scenario(chunk, lanes, first, read_set)
    full = jh_read.GATE_CLOCKS[lanes]
    seed = OVERLOAD_SEED + chunk
    rng = np.random.default_rng(seed)
    snr_db = round(float(rng.uniform(*OVERLOAD_SNR)), 3)
    reads = []
    for k in range(OVERLOAD_SECTORS):
        count = OVERLOAD_FLIPS[int(rng.integers(0, len(OVERLOAD_FLIPS)))]
        group = (count, int(rng.integers(1, 1 << 16)))
        reads.append(("random", read_set, first + k * full,
                      OVERLOAD_LBA + chunk * OVERLOAD_SECTORS + k, snr_db,
                      flips(group) if count else {}))
    return {"writes": False, "soft_reset_read": False, "ready": (100, 100), "reads": reads,
            "data_seed": seed, "noise_seed": seed, "snr_db": snr_db}


def overload_mix_scenario(chunk, lanes, first, read_set):
    """Clean sectors at full rate with overloaded bursts and a held read stream."""
    full = jh_read.GATE_CLOCKS[lanes]
    seed = OVERLOAD_SEED + chunk
    rng = np.random.default_rng(seed)

    # Place the bursts, which may overlap
    counts = [0] * OVERLOAD_SECTORS
    for _ in range(OVERLOAD_BURSTS):
        length = int(rng.integers(OVERLOAD_BURST_SECTORS[0], OVERLOAD_BURST_SECTORS[1] + 1))
        start = int(rng.integers(0, OVERLOAD_SECTORS - length + 1))
        for k in range(start, start + length):
            counts[k] = OVERLOAD_BURST_FLIPS[int(rng.integers(0, len(OVERLOAD_BURST_FLIPS)))]

    # Hold the read stream from one gate for several gate periods
    periods = int(rng.integers(OVERLOAD_HOLD_SECTORS[0], OVERLOAD_HOLD_SECTORS[1] + 1))
    held_from = int(rng.integers(0, OVERLOAD_SECTORS - periods - 1))
    hold = (first + held_from * full,
            first + (held_from + periods) * full + OVERRUN_HOLD_END_CLOCKS)
    reads = []
    for k, count in enumerate(counts):
        options = flips((count, int(rng.integers(1, 1 << 16)))) if count else {}
        if k == 0:
            options["read_hold"] = hold
        reads.append(("random", read_set, first + k * full,
                      OVERLOAD_LBA + chunk * OVERLOAD_SECTORS + k, OVERLOAD_MIX_SNR, options))
    return {"writes": False, "soft_reset_read": False, "ready": (100, 100), "reads": reads,
            "read_hold": hold, "data_seed": seed, "noise_seed": seed, "snr_db": OVERLOAD_MIX_SNR}


def write_read_hold(folder, settings):
    """The first and last clock of the host's hold on the read stream, for the testbench."""
    hold = settings.get("read_hold")
    if hold is None:
        return
    (folder / "read_hold.txt").write_text(f"{hold[0]} {hold[1]}\n")


# Recovery scenarios: re-read combining, extended mode and the erasure policies

RECOVERY_NAMES = ["combine", "combine_retry", "combine_cycle", "combine_pressure", "combine_pset",
                  "extended", "erasure", "erasure_cap"]
NAMES += [name for name in RECOVERY_NAMES if name not in NAMES]

# A short budget keeps combining scenarios inside the waveform, and a cap well under 2t - 2 keeps
# an uncorrectable sector an RS failure, because a map of 38 erasures with 2t = 40 leaves RS two
# check symbols and it often decodes a wrong codeword, which frees the slot
COMBINE_SET = 3
ALTERNATE_SET = 1
OTHER_FIR_SET = 2
COMBINE_SNR = 17.0

# Written bits flipped so that every read of a sector fails RS, whatever is combined
HOPELESS_FLIPS = 900

# Extended mode: a low budget next to the raised one, with stall detection off
EXTENDED_SET = 1
EXTENDED_BUDGET_SET = 4


def tuned_pset(**changes):
    """The scenarios' read set with changes (imported here, because jh_model imports this file)."""
    import jh_model
    pset = jh_model.tuned_pset()
    pset.update(changes)
    return pset


def combine_pset(**changes):
    return tuned_pset(**dict({"max_iterations": 2, "erase_cap": 20}, **changes))


def group(reads, rise, lba, snrs, spacing, pset_ids=None, extra=None):
    """Reads of one sector with combine set, each after the previous one's result."""
    origin = len(reads)
    for k, snr_db in enumerate(snrs):
        options = {"combine": 1} if k == 0 else {"combine": 1, "again": origin}
        options.update((extra or {}).get(k, {}))
        pset_id = pset_ids[k] if pset_ids else COMBINE_SET
        reads.append(("random", pset_id, rise, lba, snr_db, options))
        rise += spacing
    return rise


def recovery_scenario(name, lanes, period, first, read_set):
    """Settings of a recovery scenario, in the form of jh_model.scenario()."""
    full = jh_read.GATE_CLOCKS[lanes]
    spacing = COMBINE_SPACING * period
    settings = {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "psets": {COMBINE_SET: combine_pset()}}
    reads = []
    if name == "combine":
        # Sectors recovered by two and by three reads. A group starts once the previous one's
        # slot is freed, because a combining read that meets a held slot it cannot join is
        # never held.
        reads.append(("random", read_set, first, 0x880, None))
        rise = first + period
        for lba, noise in COMBINE_GROUPS:
            rise = group(reads, rise, lba, noise, spacing) - spacing + GROUP_GAP_PERIODS * period
        reads.append(("random", read_set, rise - (GROUP_GAP_PERIODS - 1) * period, 0x88F, None))
    elif name == "combine_retry":
        # Retries that are aborted, miss the primary mark and meet an asperity, the last one the
        # fourth read of the held slot
        extra = {0: {"asperities": [SMALL_BURST]}, 1: {"gate": ABORT_GATE_CLOCKS[lanes]},
                 2: {"damage_primary": MARK_DAMAGE_BITS}, 3: {"asperities": [LARGE_BURST]}}
        group(reads, first, 0x8B0, [COMBINE_SNR] * 4, spacing, extra=extra)
    elif name == "combine_cycle":
        # Sectors that iterate to their budget take every free slot between the failed read and
        # its retry, then a soft reset comes while the slot is held
        group(reads, first, 0x8C0, [None], spacing, extra={0: {"flips": [(HOPELESS_FLIPS, 3)]}})
        rise = first + 2 * period
        for k in range(jh_read.SLOTS - 1):
            reads.append(("random", read_set, rise, 0x8C1 + k, None, flips(STUCK_FLIPS)))
            rise += full
        reads.append(("random", COMBINE_SET, rise, 0x8C0, None, {"combine": 1, "again": 0}))
        settings["soft_reset_read"] = True
    elif name == "combine_pressure":
        # Host back-pressure on the read stream while a retry merges and other sectors arrive
        settings["ready"] = (25, 40)
        rises = [first + round(periods * period) for periods in PRESSURE_PERIODS]
        for k, rise in enumerate(rises):
            if k in (1, 3):
                options = {"combine": 1} if k == 1 else {"combine": 1, "again": 1}
                reads.append(("random", COMBINE_SET, rise, 0x8D0, COMBINE_SNR, options))
            else:
                reads.append(("random", read_set, rise, 0x8D1 + k, 22.0))
    elif name == "combine_pset":
        # A retry with another FIR start is decoded alone and never held, and a retry in another
        # set with the same target and FIR start joins and is decoded with its own set
        settings["psets"][ALTERNATE_SET] = combine_pset(max_iterations=1)
        other = combine_pset()
        other["fir_init"] = list(other["fir_init"])
        other["fir_init"][6] += 4
        settings["psets"][OTHER_FIR_SET] = other
        group(reads, first, 0x8E0, [COMBINE_SNR] * 3, spacing,
              pset_ids=[COMBINE_SET, OTHER_FIR_SET, ALTERNATE_SET])
    elif name == "extended":
        # An extended read alone gets the raised budget, and next to another sector the set's
        settings["psets"] = {EXTENDED_SET: tuned_pset(max_iterations=EXTENDED_BUDGET_SET,
                                                      stall_iterations=0)}
        stuck = dict(flips(STUCK_FLIPS), extended=1)
        reads.append(("random", EXTENDED_SET, first, 0x8F0, None, stuck))
        rise = first + EXTENDED_ALONE_PERIODS * period
        reads.append(("random", EXTENDED_SET, rise, 0x8F1, None, stuck))
        reads.append(("random", EXTENDED_SET, rise + period, 0x8F2, None, flips(STUCK_FLIPS)))
    elif name in ("erasure", "erasure_cap"):
        # Sectors with an asperity burst stopped after one pass, one per erasure policy, and a cap
        # below the map in the last
        settings["psets"] = {}
        rise = first
        for pset_id, (policy, cap) in ERASE_POLICIES[name]:
            settings["psets"][pset_id] = tuned_pset(max_iterations=1, rs_parity=ERASE_PARITY,
                                                    erase_policy=policy, erase_cap=cap)
            reads.append(("random", pset_id, rise, 0x900 + len(reads), None,
                          {"asperities": [ERASE_BURST]}))
            rise += 2 * period
    else:
        raise ValueError(f"unknown scenario {name}")
    settings["reads"] = reads
    return settings


# Gate rises of the back-pressure scenario in periods: the failed read, and its retry between
# sectors whose data leave while the retry is merged
PRESSURE_PERIODS = [0, 1, 3.5, 4.5, 5.5]

# Periods between the extended read that runs alone and the next, long enough for 15 passes
EXTENDED_ALONE_PERIODS = 8

# (set, (erase_policy, erase_cap)) per read. The full parity leaves RS room for the burst's
# erasures and a few errors besides.
ERASE_POLICIES = {"erasure": [(1, (0, 48)), (2, (1, 48)), (3, (3, 48))],
                  "erasure_cap": [(1, (2, 48)), (3, (3, 6))]}
ERASE_PARITY = 64
ERASE_BURST = (18000, 200, 2.5)


def split_span(split_bit, lanes):
    """Clocks from a split read's first gate rise to its second, with the reset framing."""
    pset = jh_pset.defaults()
    bits = int(pset["preamble_bits"]) + int(pset["mark_len"]) + split_bit
    if int(pset["secondary_offset"]) < split_bit:
        bits += int(pset["mark_len"])
    return -(-bits // lanes) + FRAGMENT_EXTRA_CLOCKS + WEDGE_CLOCKS


def split_edge_bits(split_bit):
    """Written bits on both sides of a split bit."""
    return list(range(split_bit - SPLIT_EDGE_BITS, split_bit + SPLIT_EDGE_BITS))


NAMES += ["short_gate", "mark_edges", "pad_parity", "late_gate", "lock_loss"]

# Sets of the pad-bit pair by rs_parity. Parity 16 leaves 636 known pad bits and parity 64
# leaves 60.
PAD_SETS = {1: 16, 3: 64}
PAD_SNR = 18.0
PAD_PAIRS = 3

# Written bit flips that keep every sector of the pair from leaving clean
PAD_FLIPS = 10

def late_bits(pset):
    """Half a search window, less the FIR's main-tap delay rounded up to whole 2T periods.

    The stream carries the data that many bits later again, and the primary mark must still
    start inside its search region.
    """
    main_tap = int(np.argmax(np.abs(pset["fir_init"])))
    return (int(pset["search_window"]) // 2 - main_tap) // 4 * 4


def late_last_position(pset, lanes):
    """Stream position of the last codeword bit of a sector placed late_bits late."""
    window = jh_read.window_block(pset, lanes) * lanes
    main_tap = int(np.argmax(np.abs(pset["fir_init"])))
    mark_len = int(pset["mark_len"])
    origin = int(pset["preamble_bits"]) - window + mark_len + main_tap + late_bits(pset)
    return origin + jh_write.CW_BITS - 1 + mark_len


# SNR at which the timing loop loses lock
LOCK_LOSS_SNR = 15.5


def mark_edge_bits(pset):
    """Written bits next to the primary mark and on both sides of the secondary mark."""
    offset = int(pset["secondary_offset"])
    before_and_after = range(offset - MARK_EDGE_BITS, offset + MARK_EDGE_BITS)
    return list(range(MARK_EDGE_BITS)) + list(before_and_after)


def slot_fill_reads(lanes, first, read_set):
    """Sectors that never converge fill the slots, and the last slot fills as the oldest stops.

    Five stuck sectors at full rate leave one slot free, so the oldest is never forced to stop
    and runs its last passes alone. The sixth stuck sector's gate takes that slot a few clocks
    before the oldest sector's twelfth decoder pass ends, and the read after it at full rate
    finds the slot that the oldest frees at its budget.
    """
    full = jh_read.GATE_CLOCKS[lanes]
    rises = [first + k * full for k in range(SLOT_FILL_EARLY)]
    rises.append(SLOT_FILL_RISE[lanes])
    rises.append(rises[-1] + full)
    counts = [STUCK_FLIPS] * (SLOT_FILL_EARLY + 1) + [1]
    return [("random", read_set, rise, 0x840 + k, None, flips(count))
            for k, (rise, count) in enumerate(zip(rises, counts))]


# Written bit flips that keep a sector from converging and from stalling within its budget
STUCK_FLIPS = 40

# Stuck sectors at full rate ahead of the one that takes the last slot. A sixth one at full rate
# would leave no slot free while the oldest still iterates, and it would be forced to stop.
SLOT_FILL_EARLY = 5

# Gate rise of the sixth stuck sector, 24 clocks before the oldest sector's twelfth decoder pass
# ends (30,331 and 60,429) on the model's timeline
SLOT_FILL_RISE = {8: 30307, 4: 60405}


def shape_nrz(options, encoded, nrz, pset, seed):
    """Apply a read's written-bit flips and mark damage to its NRZ."""
    written = encoded["written"]
    if options.get("flip_bits"):
        written = written.copy()
        written[list(options["flip_bits"])] ^= 1
        nrz = jh_write.frame(written, pset)
    if options.get("flips"):
        written = written.copy()
        # Draw a permutation so that a larger count of one seed keeps the smaller count's bits
        for count, group_seed in options["flips"]:
            rng = np.random.default_rng(seed * 7919 + group_seed)
            written[rng.permutation(jh_write.CW_BITS)[:count]] ^= 1
        nrz = jh_write.frame(written, pset)
    if options.get("damage_primary"):
        nrz = damage_mark(nrz, int(pset["preamble_bits"]), pset, options["damage_primary"])

    # Place the data late with a longer preamble, in whole 2T periods to keep its phase
    if options.get("late_bits"):
        nrz = np.concatenate([jh_write.two_t_pattern(int(options["late_bits"])), nrz])
    return nrz


def damage_mark(bits, start, pset, count):
    """Flip count bits spread over the mark that starts at bit start."""
    bits = bits.copy()
    length = int(pset["mark_len"])
    bits[start + np.linspace(0, length - 1, count).astype(int)] ^= 1
    return bits


def written_bits(nrz, pset):
    """Written codeword bits of a framed sector, marks taken out."""
    length = int(pset["mark_len"])
    offset = int(pset["secondary_offset"])
    start = int(pset["preamble_bits"]) + length
    bits = nrz[start:start + jh_write.CW_BITS + length]
    return np.concatenate([bits[:offset], bits[offset + length:]])


def shape_read(reads, options, segments, lanes):
    """Give the newest read its combine bit, its re-read sector and its split fragments."""
    read = reads[-1]
    read["combine"] = options.get("combine", 0)
    if options.get("combine_bit"):
        read["combine_bit"] = options["combine_bit"]
    read["extended"] = options.get("extended", 0)
    if options.get("read_hold"):
        read["read_hold"] = options["read_hold"]
    if read["written"] is None:
        return
    read["nrz"] = segments[-1][1]
    if options.get("again") is not None:
        earlier = reads[options["again"]]
        read.update(written=earlier["written"], nrz=earlier["nrz"])
        segments[-1] = (segments[-1][0], earlier["nrz"])

        # Damage the re-read copy of the mark, as the earlier read's own damage is already in
        if options.get("damage_primary") and not options.get("split"):
            pset = read["pset"]
            nrz = damage_mark(earlier["nrz"], int(pset["preamble_bits"]), pset,
                              options["damage_primary"])
            read["nrz"] = nrz
            segments[-1] = (segments[-1][0], nrz)
        if options.get("damage_secondary") and not options.get("split"):
            pset = read["pset"]
            start = int(pset["preamble_bits"]) + int(pset["mark_len"]) + int(pset["secondary_offset"])
            nrz = damage_mark(read["nrz"], start, pset, options["damage_secondary"])
            read["nrz"] = nrz
            segments[-1] = (segments[-1][0], nrz)

    # Cut the written sector short to leave room for the next one
    if options.get("written_bits"):
        segments[-1] = (segments[-1][0], segments[-1][1][:options["written_bits"]])
    if not options.get("split"):
        return
    pset = read["pset"]
    split_bit = options["split"]
    rise, nrz = segments.pop()
    first, second = jh_write.frame_split(written_bits(nrz, pset), pset, split_bit)
    if options.get("damage_primary"):
        first = damage_mark(first, int(pset["preamble_bits"]), pset, options["damage_primary"])
    if options.get("damage_second_primary"):
        second = damage_mark(second, int(pset["split_preamble_bits"]), pset,
                             options["damage_second_primary"])

    # Damage the secondary mark in whichever fragment holds it
    if options.get("damage_secondary"):
        length = int(pset["mark_len"])
        offset = int(pset["secondary_offset"])
        if offset < split_bit:
            first = damage_mark(first, int(pset["preamble_bits"]) + length + offset, pset,
                                options["damage_secondary"])
        else:
            start = int(pset["split_preamble_bits"]) + length + offset - split_bit
            second = damage_mark(second, start, pset, options["damage_secondary"])

    # The first fragment's 2T pattern runs on until its gate falls, as the write side leaves it
    gate = -(-first.size // lanes) + FRAGMENT_EXTRA_CLOCKS
    first = np.concatenate([first, jh_write.two_t_pattern(gate * lanes - first.size)])
    rise2 = read["rise"] + gate + options.get("wedge", WEDGE_CLOCKS)
    read.update(gate=gate, split=split_bit, rise2=rise2,
                gate2=-(-second.size // lanes) + FRAGMENT_EXTRA_CLOCKS)
    segments += [(rise, first.astype(np.uint8)), (rise2 * lanes, second)]


def shape_writes(settings, writes, lanes):
    """Cut the named write's gate at a fraction of its frame; it then ends SC_ABORTED."""
    if "abort_write" not in settings:
        return
    index, fraction = settings["abort_write"]
    write = writes[index]
    nrz = write["encoded"]["nrz"]
    gate = int(nrz.size * fraction) // lanes
    write.update(gates=[gate], frags=[nrz[:gate * lanes].astype(np.uint8)], code=SC_ABORTED)


def needed_iterations(result, limit=NEED_LIMIT):
    """Outer iterations after which the sector converges with no budget, 0 when clean."""
    loop = result["sector"]["loop"]
    if loop is None:
        return 0
    for count in range(1, limit + 1):
        if loop.upto(count)["converged"]:
            return count
    return None


def load_condition(needs):
    """The throughput load condition on the needed iterations of consecutive sectors."""
    if any(need is None for need in needs):
        return False
    windows = [needs[k:k + 3] for k in range(max(len(needs) - 2, 1))]

    # A window over the average is forgiven only through its one heavy sector
    heavy = set()
    for start, window in enumerate(windows):
        if sum(window) > 10.5:
            heavy.add(start + window.index(max(window)))
    for start, window in enumerate(windows):
        inside = [k for k in range(start, start + len(window)) if k in heavy]
        if not inside and sum(window) > 10.5:
            return False
        if inside and (len(inside) > 1 or sum(window) - needs[inside[0]] > 7):
            return False
    ordered = sorted(heavy)
    if any(needs[k] > 12 for k in ordered):
        return False
    return all(later - earlier >= 32 for earlier, later in zip(ordered, ordered[1:]))


# Zones: parameter-set commits while the sectors that hold the set are in flight

ZONE_ONCE = 0
ZONE_GATE = 1
ZONE_ARRIVAL = 2
ZONE_RELEASE = 3

# Another FIR start and target that the test channel still decodes with
ZONE_FIR = [0, 1, -5, 1, 14, -26, -45, 190, 14, -25, -4, 8, -3, -1, 1, 0]
ZONE_TARGET = [14, 32, 18, 0, 0]

# Commits as (set, trigger, read of the trigger, delay in clocks, changed fields). Set 3 starts at
# its reset values and set 1 with another framing, so both take the channel's set before any read.
ZONE_COMMITS = [
    (3, ZONE_ONCE, -1, 0, "tuned"),
    (1, ZONE_ONCE, -1, 0, "tuned"),
    (2, ZONE_ARRIVAL, 0, 100, {"fir_init": ZONE_FIR, "target": ZONE_TARGET}),
    (3, ZONE_RELEASE, 1, 0, {"vit_a": 2, "vit_b": -1}),
    (2, ZONE_GATE, 5, 200, {"event_enable": 0x03, "event_bias": [4, 4, 0, 0, 0, 0, 0, 0]}),
    (3, ZONE_ARRIVAL, 4, 100, {"max_iterations": 1}),
    (3, ZONE_RELEASE, 7, 0, {"erase_policy": 0}),
    (2, ZONE_RELEASE, 6, 0, {"rs_parity": 16, "event_enable": 0xFF,
                             "event_bias": [0, 0, 0, 0, 0, 0, 0, 0]}),
    (2, ZONE_ARRIVAL, 9, 200, {"stall_iterations": 1}),
]

# Reads as (set, gate slot in read periods, snr_db, written bit flips). Each set is read every
# third period, so a sector that iterates has left before its set is read again, and the waveform
# stays within the testbench's 2^25 points.
ZONE_READS = [
    (2, 0, None, 10),
    (3, 1, None, 0),
    (1, 2, None, 0),
    (2, 3, 22.0, 0),
    (3, 4, 20.0, 0),
    (1, 5, None, 0),
    (2, 6, None, 10),
    (3, 7, None, 10),
    (1, 8, None, 0),
    (2, 9, 22.0, 0),
    (3, 10, None, 10),
    (1, 11, None, 0),
    (2, 13, 22.0, 0),
]

# Clocks that a copy must keep from the gate of the first read that uses it
ZONE_MARGIN = 1000

# Clocks of the 18 shadow writes and the commit request, with room for a busy APB
ZONE_REQUEST_CLOCKS = 200


def zone_start(set_id):
    """Values of a zone set before the reads: the channel's tuned set for both."""
    import jh_model
    del set_id
    return jh_model.tuned_pset()


def zone_next(commit):
    """Index of the first read that must see a commit's values."""
    set_id, _, read, _, _ = commit
    return next(k for k, entry in enumerate(ZONE_READS) if entry[0] == set_id and k > read)


def zone_values():
    """Parameter-set values of every read, and the values every commit writes."""
    current = {set_id: zone_start(set_id) for set_id, _, _, _ in ZONE_READS}
    written = []
    for commit in ZONE_COMMITS:
        set_id, _, _, _, fields = commit
        values = dict(current[set_id]) if fields != "tuned" else zone_start(set_id)
        if fields != "tuned":
            values.update(fields)
        current[set_id] = values
        written.append(values)
    per_read = []
    for k, (set_id, _, _, _) in enumerate(ZONE_READS):
        values = zone_start(set_id)
        for commit, words in zip(ZONE_COMMITS, written):
            if commit[0] == set_id and zone_next(commit) <= k:
                values = words
        per_read.append(values)
    return per_read, written


def zone_scenario(period, first):
    per_read, written = zone_values()
    reads = []
    for k, ((set_id, slot, snr_db, count), values) in enumerate(zip(ZONE_READS, per_read)):
        options = {"pset": values}
        if count:
            options.update(flips(count))
        reads.append(("random", set_id, first + slot * period, 0x8C0 + k, snr_db, options))
    commits = [dict(set=set_id, kind=kind, read=read, delay=delay, next=zone_next(commit),
                    words=jh_pset.words(values))
               for commit, values in zip(ZONE_COMMITS, written)
               for set_id, kind, read, delay, _ in [commit]]
    return {"writes": False, "soft_reset_read": False, "ready": (100, 100), "reads": reads,
            "zones": commits}


def write_zones(folder, settings):
    """The commits of a zones scenario for the testbench, one line each."""
    commits = settings.get("zones")
    if not commits:
        return
    lines = [f"{len(commits)}"]
    for commit in commits:
        lines.append(f"{commit['kind']} {commit['read']} {commit['delay']} {commit['set']} "
                     f"{commit['next']} " + " ".join(f"{w:08x}" for w in commit["words"]))
    (folder / "zones.txt").write_text("\n".join(lines) + "\n")


def zone_hold_end(sector):
    """Clock of a sector's formatter result, after which its set is free."""
    if sector.get("stream_start") is None:
        return sector["complete"] + 2
    return sector["stream_start"] + jh_read.RS_STREAM_CLOCKS + 2


def zone_timeline(case):
    """Request and copy clock of every zone commit from the model, and what breaks the plan."""
    reads = case["reads"]
    sectors = [read["result"]["sector"] for read in reads]
    holds = [(read["pset_id"], read["rise"], zone_hold_end(sector))
             for read, sector in zip(reads, sectors)]
    rows = []
    problems = []
    for index, commit in enumerate(case["settings"]["zones"]):
        set_id, kind, read = commit["set"], commit["kind"], commit["read"]
        if kind == ZONE_ONCE:
            trigger = -20
        elif kind == ZONE_GATE:
            trigger = reads[read]["rise"]
        elif kind == ZONE_ARRIVAL:
            trigger = sectors[read]["arrived"]
        else:
            trigger = sectors[read]["released"]
        request = trigger + commit["delay"] + ZONE_REQUEST_CLOCKS
        copy = request
        while True:
            covering = [end for held, rise, end in holds if held == set_id and rise <= copy < end]
            if not covering:
                break
            copy = max(covering)
        held = [k for k, (owner, rise, end) in enumerate(holds)
                if owner == set_id and rise <= request < end]
        upcoming = reads[commit["next"]]["rise"]
        rows.append({"commit": index, "set": set_id, "request": request, "copy": copy,
                     "held": held, "next": commit["next"], "next_rise": upcoming})
        if copy + ZONE_MARGIN > upcoming:
            problems.append(f"commit {index}: copy at {copy} within {ZONE_MARGIN} of read "
                            f"{commit['next']} at {upcoming}")
        earlier = [k for k, (owner, rise, _) in enumerate(holds)
                   if owner == set_id and k < commit["next"] and rise + ZONE_MARGIN > request
                   and k not in held]
        if earlier:
            problems.append(f"commit {index}: reads {earlier} of set {set_id} rise close to the "
                            f"request at {request}")
        if kind == ZONE_ARRIVAL and not (read in held and request < sectors[read]["complete"]):
            problems.append(f"commit {index}: read {read} is not in the loop at the request")
        if kind == ZONE_RELEASE and read not in held:
            problems.append(f"commit {index}: read {read} no longer holds the set at the request")
        if kind == ZONE_GATE and held:
            problems.append(f"commit {index}: reads {held} still hold the set at the request")
    return rows, problems


def zone_variants():
    """(commit, field, read) of every field a commit changes, and the read that shows it."""
    out = []
    for index, commit in enumerate(ZONE_COMMITS):
        if commit[4] == "tuned":
            continue
        for field in commit[4]:
            out.append((index, field, zone_next(commit)))
    return out


def zone_before(commit_index):
    """Values of a commit's set just before the commit."""
    set_id = ZONE_COMMITS[commit_index][0]
    _, written = zone_values()
    values = zone_start(set_id)
    for index in range(commit_index):
        if ZONE_COMMITS[index][0] == set_id:
            values = written[index]
    return values


def zone_read_alone(lanes, read, values, written_values, seed=1):
    """One zone read on its own channel, written with one set and read with another.

    Returns what the testbench and the trace compare: the status record, the data, the final
    and early decisions, the equalized samples and the soft values of every pass.
    """
    import jh_model
    set_id, _, snr_db, count = ZONE_READS[read]
    # Draw the data as the scenario draws it, one sector per read in order
    rng = np.random.default_rng(seed)
    for _ in range(read + 1):
        data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
    lba = 0x8C0 + read
    encoded = jh_write.encode_sector(data, lba, written_values)
    nrz = shape_nrz(flips(count) if count else {}, encoded, encoded["nrz"], written_values, seed)
    rise = jh_model.READ_FIRST_GATE
    gate = -(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS
    entry = {"tag": 0, "lba": lba, "pset": values, "pset_id": set_id, "rise": rise, "gate": gate,
             "written": data, "snr_db": snr_db, "asperities": ()}
    wave = jh_model.read_waveform([entry], [(rise * lanes, nrz)], (rise + gate + 300) * lanes,
                                  lanes, seed)
    _, results, _ = jh_read.model_reads(wave, [entry], lanes)
    sector = results[0]["sector"]
    passes = sector["loop"].checkpoints[:sector["iterations"]] if sector["loop"] else []
    soft = [np.asarray(c["siso_extrinsic"]) for c in passes] + [np.asarray(c["ld"]) for c in passes]
    return {"status": jh_read.pack_status(results[0]["status"]), "data": results[0]["data"],
            "final": np.asarray(sector["detection"].final),
            "early": np.asarray(sector["front"].early), "eq": np.asarray(sector["front"].eq),
            "soft": np.concatenate(soft) if soft else np.zeros(0, dtype=np.int64)}


def zone_differences(first, second):
    """Names of the compared results that differ between two zone_read_alone results."""
    out = [name for name in ("status", "data") if first[name] != second[name]]
    for name in ("final", "early", "eq", "soft"):
        if first[name].shape != second[name].shape or np.any(first[name] != second[name]):
            out.append(name)
    return out


# Gate-low clocks between a read cut short and the next gate rise. The wide set keeps every gap
# past the front-end latency, and the mark set cuts its reads just past the primary mark, so
# that their sync results come after the fall.
GAP_CLOCKS = {"gate_gap": [1, 4, 9], "gate_gap_wide": [9, 12], "gate_gap_mark": [9, 40]}
NAMES += list(GAP_CLOCKS)

# Clocks that a gate of the mark set stays high past the block that holds the last mark bit
MARK_GATE_EXTRA = 4


def gate_gap_scenario(name, lanes, period, first, read_set):
    """Reads cut short, each followed by a full gate after a gap of a few clocks."""
    import jh_model
    short = ABORT_GATE_CLOCKS[lanes]
    if name == "gate_gap_mark":
        pset = tuned_pset()
        mark_end = int(pset["preamble_bits"]) + int(pset["mark_len"])
        short = -(-mark_end // lanes) + MARK_GATE_EXTRA
    reads = [("random", read_set, first, 0x950, None)]
    rise = first + period
    for number, gap in enumerate(GAP_CLOCKS[name]):
        follow = rise + short + gap

        # End the written bits where the next read's waveform span starts
        written = min(short, short + gap - jh_model.SPAN_LEAD_BITS // lanes) * lanes
        options = {"gate": short, "written_bits": written}
        reads.append(("random", read_set, rise, 0x951 + 2 * number, None, options))
        reads.append(("random", read_set, follow, 0x952 + 2 * number, None))
        rise = follow + period
    reads.append(("random", read_set, rise, 0x951 + 2 * len(GAP_CLOCKS[name]), None))
    return {"writes": False, "soft_reset_read": False, "ready": (100, 100), "reads": reads}


# Retries around reads that lose lock, and combining of split sectors

LOCK_NAMES = ["lock_retry", "split_combine", "lock_range"]
NAMES += LOCK_NAMES

# Bit-rate offset of a read that must lose lock. At the reset frequency limit and lock threshold
# the model judges a noise-free read at 1,500 ppm out of lock in the large build but decodes it,
# and does not judge one at 2,500 ppm in the small build, while 4,000 ppm is judged early and
# fails in both builds.
LOST_PPM = 4000.0

# Periods from a read that is not held to its retry, which then rises once the read's formatter
# result is out, and the retry could have joined a slot that was wrongly held
AFTER_RESULT_PERIODS = 2.5

# SNR of a failed read that is held, and of a retry that needs the loop but decodes alone
HELD_SNR = 16.0
ALONE_SNR = 20.0

# Split sector of split_combine and its SNR. The second fragment holds the secondary mark, so
# damage to both of its marks leaves it with none.
SPLIT_COMBINE_BIT = SPLIT_BITS[0]
SPLIT_COMBINE_SNR = 16.0


def lock_scenario(name, lanes, period, first, read_set):
    """Settings of a lock or split combining scenario, in the form of jh_model.scenario()."""
    spacing = COMBINE_SPACING * period
    settings = {"writes": False, "soft_reset_read": False, "ready": (100, 100),
                "psets": {COMBINE_SET: combine_pset()}}
    lost = {"ppm": LOST_PPM}
    reads = []
    if name == "lock_retry":
        # A failed first read that lost lock is not held, so its retry is decoded alone
        after_result = round(AFTER_RESULT_PERIODS * period)
        reads.append(("random", COMBINE_SET, first, 0x960, None, {"combine": 1} | lost))
        rise = first + after_result
        reads.append(("random", COMBINE_SET, rise, 0x960, ALONE_SNR, {"combine": 1, "again": 0}))

        # A merged retry that lost lock and is aborted releases the slot, so the next sector's
        # failed read takes the hold instead of joining it
        rise += period
        origin = len(reads)
        reads.append(("random", COMBINE_SET, rise, 0x962, HELD_SNR, {"combine": 1}))
        rise += spacing
        reads.append(("random", COMBINE_SET, rise, 0x962, None,
                      {"combine": 1, "again": origin, "gate": ABORT_GATE_CLOCKS[lanes]} | lost))

        # A merged retry that lost lock releases the slot, and the clean retry after it is alone
        rise += period
        origin = len(reads)
        reads.append(("random", COMBINE_SET, rise, 0x961, HELD_SNR, {"combine": 1}))
        rise += spacing
        reads.append(("random", COMBINE_SET, rise, 0x961, None,
                      {"combine": 1, "again": origin} | lost))
        rise += after_result
        reads.append(("random", COMBINE_SET, rise, 0x961, None, {"combine": 1, "again": origin}))
    elif name == "split_combine":
        # A failed split read whose second fragment finds no mark is never held
        split = {"split": SPLIT_COMBINE_BIT}
        span = split_span(SPLIT_COMBINE_BIT, lanes)
        unmarked = {"damage_second_primary": MARK_DAMAGE_BITS, "damage_secondary": MARK_DAMAGE_BITS}
        reads.append(("random", COMBINE_SET, first, 0x970, SPLIT_COMBINE_SNR,
                      {"combine": 1} | split | unmarked))
        rise = first + span + spacing
        reads.append(("random", COMBINE_SET, rise, 0x970, ALONE_SNR,
                      {"combine": 1, "again": 0} | split))

        # A failed split sector combined with split retries, the last one placed by the secondary
        # mark in the fragment whose primary is damaged
        rise += span + period
        origin = len(reads)
        reads.append(("random", COMBINE_SET, rise, 0x971, SPLIT_COMBINE_SNR, {"combine": 1} | split))
        for extra in ({}, {"damage_second_primary": MARK_DAMAGE_BITS}):
            rise += span + spacing
            reads.append(("random", COMBINE_SET, rise, 0x971, SPLIT_COMBINE_SNR,
                          {"combine": 1, "again": origin} | split | extra))
        reads.append(("random", read_set, rise + span + period, 0x972, None))
    else:
        raise ValueError(f"unknown scenario {name}")
    settings["reads"] = reads
    return settings


# Scenarios of open defects, each failing on a rule that the design breaks

DEFECT_NAMES = ["odd_parity", "fullrate_gap", "split_tiny", "held_other_sector", "lost_lock_held",
                "offset_gap", "split_phase"]
NAMES += DEFECT_NAMES

# An odd rs_parity, used as 40
ODD_PARITY = 41
ODD_PARITY_SET = 1

# Exact target with the window at block 0, gates that fall 12 clocks before the next rise
EXACT_TARGET = [12, 40, 12, 0, 0]
FULLRATE_SEARCH_WINDOW = 640
FULLRATE_LOW_CLOCKS = 12
FULLRATE_READS = 3

# A split whose first fragment holds a few codeword bits, behind a whole sector at full rate,
# its second gate rising 32 clocks after its first
TINY_SPLIT_BIT = 4
TINY_PREAMBLE_BITS = 128
TINY_POSTAMBLE_BITS = 255
TINY_SET = 1
TINY_WEDGE_CLOCKS = 9

# Lock loss forced by a frequency limit of 0, in a set that a held slot can still join
LOST_LOCK_SET = 1

# Reads at a bit-rate offset whose gates stay high until a few clocks before the next rise, each
# followed at full rate by a noise-free read at 0 ppm. At -300 ppm the offset reads end 44 to 64
# PI steps from code 0, so the next gate rises while the code is still on its way back to 0.
OFFSET_GAP_CLOCKS = [1, 2, 4, 6, 9]
OFFSET_PPM = -300.0
OFFSET_LBA = 0x9F0

# Reads at +200 and -200 ppm whose gates fall 1 or 2 clocks before a noise-free read at 0 ppm
# rises, with the exact target and the search window open from block 0. The clean read then
# adapts from its first early decisions, which start right after its rise.
WINDOW_GAP_NAMES = ["offset_gap_window"]
DEFECT_NAMES += WINDOW_GAP_NAMES
NAMES += WINDOW_GAP_NAMES
WINDOW_GAP_PAIRS = [(200.0, 1), (-200.0, 1), (200.0, 2), (-200.0, 2)]
WINDOW_PREAMBLE_BITS = 320
WINDOW_SEARCH_WINDOW = 640
WINDOW_LBA = 0xC10

# Split reads with the exact target and otherwise reset values, the gate low 40 and 100 clocks
# between the fragments, then the first sector read whole
PHASE_SPLITS = {8: [(15000, 40), (26000, 100)], 4: [(19000, 40), (8000, 100)]}
PHASE_LBA = 0x9F8


def defect_scenario(name, lanes, period, first, read_set):
    """Settings of a defect scenario, in the form of jh_model.scenario()."""
    full = jh_read.GATE_CLOCKS[lanes]
    settings = {"writes": False, "soft_reset_read": False, "ready": (100, 100)}
    if name == "odd_parity":
        # Write 1 uses the odd set, and is read back with it beside a fresh sector of that set
        settings.update(writes=True, soft_reset_read=True,
                        psets={ODD_PARITY_SET: tuned_pset(rs_parity=ODD_PARITY)})
        settings["reads"] = [("write 1", ODD_PARITY_SET, first, None, None),
                             ("random", ODD_PARITY_SET, first + period, 0x9A0, None)]
    elif name == "fullrate_gap":
        pset = tuned_pset(target=EXACT_TARGET, search_window=FULLRATE_SEARCH_WINDOW)
        settings["psets"] = {read_set: pset}
        settings["reads"] = [("random", read_set, first + k * full, 0x9B0 + k, None,
                              {"gate": full - FULLRATE_LOW_CLOCKS})
                             for k in range(FULLRATE_READS)]
    elif name == "split_tiny":
        settings["psets"] = {TINY_SET: tuned_pset(preamble_bits=TINY_PREAMBLE_BITS,
                                                  postamble_bits=TINY_POSTAMBLE_BITS)}
        rise = first + full
        settings["reads"] = [("random", TINY_SET, first, 0x9C0, None),
                             ("random", TINY_SET, rise, 0x9C1, None,
                              {"split": TINY_SPLIT_BIT, "wedge": TINY_WEDGE_CLOCKS}),
                             ("random", TINY_SET, rise + split_span(TINY_SPLIT_BIT, lanes) + period,
                              0x9C2, None)]
    elif name == "held_other_sector":
        # Sector A fails, is held and joined by two retries, and its fourth read finds no mark.
        # B is another sector with combine set, which releases A's slot and is decoded from its
        # own samples.
        spacing = COMBINE_SPACING * period
        settings["psets"] = {COMBINE_SET: combine_pset()}
        reads = []
        rise = group(reads, first, 0x9D0, [None] * 3, spacing,
                     extra={0: {"flips": [(HOPELESS_FLIPS, 4)]}})
        unmarked = {"combine": 1, "again": 0, "damage_primary": MARK_DAMAGE_BITS,
                    "damage_secondary": MARK_DAMAGE_BITS}
        reads.append(("random", COMBINE_SET, rise, 0x9D0, None, unmarked))
        reads.append(("random", COMBINE_SET, rise + spacing, 0x9D1, ALONE_SNR, {"combine": 1}))
        settings["reads"] = reads
    elif name == "lost_lock_held":
        # A is held. The stream is held back while R, a merged retry that loses lock, releases
        # the slot, and S fails and takes the same slot before R leaves.
        spacing = COMBINE_SPACING * period
        settings["psets"] = {COMBINE_SET: combine_pset(),
                             LOST_LOCK_SET: combine_pset(timing_freq_limit=0)}
        hopeless = {"flips": [(HOPELESS_FLIPS, 5)]}
        rise = first + spacing
        hold = (rise, rise + 3 * period + spacing)
        settings["read_hold"] = hold
        settings["reads"] = [
            ("random", COMBINE_SET, first, 0x9E0, HELD_SNR, {"combine": 1}),
            ("random", LOST_LOCK_SET, rise, 0x9E1, None,
             {"combine": 1, "read_hold": hold} | hopeless),
            ("random", COMBINE_SET, rise + 2 * period, 0x9E2, None, {"combine": 1} | hopeless)]
    elif name == "offset_gap":
        settings["psets"] = {read_set: tuned_pset(target=EXACT_TARGET)}
        reads = []
        rise = first
        for number, gap in enumerate(OFFSET_GAP_CLOCKS):
            reads.append(("random", read_set, rise, OFFSET_LBA + 2 * number, None,
                          {"ppm": OFFSET_PPM, "gate": full - gap}))
            reads.append(("random", read_set, rise + full, OFFSET_LBA + 2 * number + 1, None))
            rise += full + period
        settings["reads"] = reads
    elif name == "offset_gap_window":
        settings["psets"] = {read_set: tuned_pset(target=list(EXACT_TARGET),
                                                  preamble_bits=WINDOW_PREAMBLE_BITS,
                                                  search_window=WINDOW_SEARCH_WINDOW)}
        reads = []
        rise = first
        for number, (ppm, gap) in enumerate(WINDOW_GAP_PAIRS):
            reads.append(("random", read_set, rise, WINDOW_LBA + 2 * number, None,
                          {"ppm": ppm, "gate": full - gap}))
            reads.append(("random", read_set, rise + full, WINDOW_LBA + 2 * number + 1, None))
            rise += full + period
        settings["reads"] = reads
    elif name == "split_phase":
        settings["psets"] = {read_set: dict(jh_pset.defaults(), target=list(EXACT_TARGET))}
        reads = []
        rise = first
        for number, (split_bit, wedge) in enumerate(PHASE_SPLITS[lanes]):
            reads.append(("random", read_set, rise, PHASE_LBA + number, None,
                          {"split": split_bit, "wedge": wedge}))
            rise += split_span(split_bit, lanes) - WEDGE_CLOCKS + wedge + period
        reads.append(("random", read_set, rise, PHASE_LBA, None, {"again": 0}))
        settings["reads"] = reads
    else:
        raise ValueError(f"unknown scenario {name}")
    return settings


# Directed top-level checks, which the testbench runs alone without a read model case

DIRECTED_NAMES = ["split_short", "gate_error_write", "gate_error_tuser", "desc_fifo",
                  "reset_outputs"]

# Read limit across a soft reset. Two reads leave their packets and keep their status records
# waiting, and after the rearm the records drain before the new reads or after the second one.
LIMIT_NAMES = ["read_limit_owed", "read_limit_drained"]
DIRECTED_NAMES += LIMIT_NAMES
LIMIT_OLD_READS = 2
LIMIT_NEW_READS = 17
LIMIT_LBA = 0x0000_0000_0B00

# Gate periods from the last old read to the first new one, room for the old packets to leave
LIMIT_REARM_PERIODS = 3

# Largest split bit, which leaves one written bit to the second fragment
SHORT_SPLIT_BIT = jh_write.CW_BITS - 1

# Writes of each directed check, by split bit (0 for a whole sector)
DIRECTED_WRITES = {"split_short": [SHORT_SPLIT_BIT, SHORT_SPLIT_BIT, 0, 0],
                   "gate_error_write": [0, 0, 0, 0], "gate_error_tuser": [0],
                   "desc_fifo": [], "reset_outputs": []}
DIRECTED_LBA = 0x0000_0000_0A00


def directed_case(folder, lanes, name, seed=1):
    """Write the sets, write sectors and expected NRZ of a directed check for the testbench."""
    import jh_model
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    if name in LIMIT_NAMES:
        return limit_case(folder, lanes, name, seed)
    rng = np.random.default_rng(seed)
    pset = jh_pset.defaults()
    lines = ["0", f"{len(DIRECTED_WRITES[name])}"]
    for index, split in enumerate(DIRECTED_WRITES[name]):
        lba = DIRECTED_LBA + index
        data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
        encoded = jh_write.encode_sector(data, lba, pset)
        jh_model.write_beats(folder / f"w{index}_beats.hex", data)

        # The fragments' gates cover their frames, and only whole sectors are compared
        if split:
            first, second = jh_write.frame_split(encoded["written"], pset, split)
            gates = [-(-first.size // lanes), -(-second.size // lanes) + jh_model.WRITE_EXTRA_CLOCKS]
            compare = 0
        else:
            nrz = encoded["nrz"]
            gates = [-(-nrz.size // lanes) + jh_model.WRITE_EXTRA_CLOCKS, 0]
            jh_model.write_bits(folder / f"w{index}_f0.bin", jh_model.continue_pattern(
                nrz, gates[0] * lanes, int(pset["postamble_bits"])))
            compare = 1
        lines.append(f"{lba:012x} 0 {1 if split else 0} {split} {gates[0]} {gates[1]} "
                     f"{jh_model.SC_WRITTEN} {compare}")
    (folder / "directed.txt").write_text("\n".join(lines) + "\n")
    return {"name": name, "lanes": lanes, "writes": DIRECTED_WRITES[name]}


def limit_case(folder, lanes, name, seed=1):
    """Noise-free sectors under the reads of a read-limit check, one every GATE_CLOCKS.

    directed.txt commits the scenarios' read set. limit.txt gives the old reads, the reads and
    that set, then each read as LBA, rise and gate clocks from the waveform base, then the
    waveform size, and r<k>_beats.hex holds the data written for read k.
    """
    import jh_model
    full = jh_read.GATE_CLOCKS[lanes]
    pset = jh_model.tuned_pset()
    rng = np.random.default_rng(seed)
    rises = [jh_model.READ_FIRST_GATE + k * full for k in range(LIMIT_OLD_READS)]
    first_new = rises[-1] + LIMIT_REARM_PERIODS * full
    rises += [first_new + k * full for k in range(LIMIT_NEW_READS)]

    # Write one sector under every read
    reads = []
    segments = []
    for index, rise in enumerate(rises):
        lba = LIMIT_LBA + index
        data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
        nrz = jh_write.encode_sector(data, lba, pset)["nrz"]
        gate = min(-(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS,
                   full - jh_model.GATE_GAP_CLOCKS)
        jh_model.write_beats(folder / f"r{index}_beats.hex", data)
        segments.append((rise * lanes, nrz))
        reads.append({"lba": lba, "rise": rise, "gate": gate, "snr_db": None})
    total_bits = (rises[-1] + full + 300) * lanes
    wave = jh_model.read_waveform(reads, segments, total_bits, lanes, seed)
    wave.astype(">i2").tofile(folder / "wave.bin")

    lines = [f"{LIMIT_OLD_READS} {len(reads)} {jh_model.READ_SET}"]
    lines += [f"{read['lba']:012x} {read['rise']} {read['gate']}" for read in reads]
    lines.append(f"{wave.size}")
    (folder / "limit.txt").write_text("\n".join(lines) + "\n")
    words = " ".join(f"{w:08x}" for w in jh_pset.words(pset))
    (folder / "directed.txt").write_text(f"1\n{jh_model.READ_SET} {words}\n0\n")
    print(f"[limit] {name}: {len(reads)} reads, first new read at clock {first_new}, "
          f"{wave.size} waveform points", flush=True)
    return {"name": name, "lanes": lanes, "reads": reads}


# Reads past the timing loop's frequency range

# Bit-rate offsets, each on a sector of its own, at least 1,000 ppm past the offset that the reset
# frequency limit of 512 covers (about 1,950 ppm in the large build and 3,900 ppm in the small)
RANGE_PPM = {8: [3000.0, -3000.0, 4000.0, -4000.0], 4: [5000.0, -5000.0, 6000.0, -6000.0]}
RANGE_LBA = 0x980

# Retries at 0 ppm of the last offset sector and of the first. A failed read of another sector
# would release a wrongly held slot, so only the retry of the sector read last can join it.
RANGE_RETRIES = [-1, 0]

# Gate periods from a gate fall to the next rise, which leaves the read's formatter result well
# ahead of the rise
RANGE_AFTER_PERIODS = 2.5


def range_pset():
    """Exact target, a budget of 2, no stall detection, and otherwise reset values."""
    return dict(jh_pset.defaults(), target=list(EXACT_TARGET), max_iterations=2,
                stall_iterations=0)


def range_gate(pset, lanes, ppm):
    """Gate that covers a whole sector stretched by a bit-rate offset, with the usual margin."""
    import jh_model
    needed = jh_read.gate_clocks_needed(pset, lanes)
    return needed + -(-round(needed * abs(ppm)) // 10**6) + jh_model.GATE_EXTRA_CLOCKS


def lock_range_scenario(lanes, period, first, read_set):
    """Noise-free combining reads at offsets past the frequency limit, then retries at 0 ppm."""
    pset = range_pset()
    after = round(RANGE_AFTER_PERIODS * period)
    offsets = RANGE_PPM[lanes]
    plan = [(number, ppm, {}) for number, ppm in enumerate(offsets)]

    # Read each retry from the written bits of its offset read
    for again in RANGE_RETRIES:
        origin = again % len(offsets)
        plan.append((origin, 0.0, {"again": origin}))
    reads = []
    rise = first
    for number, ppm, retry in plan:
        gate = range_gate(pset, lanes, ppm)
        options = {"combine": 1, "ppm": ppm, "gate": gate} | retry
        reads.append(("random", read_set, rise, RANGE_LBA + number, None, options))
        rise += gate + after
    return {"writes": False, "soft_reset_read": False, "ready": (100, 100),
            "psets": {read_set: pset}, "reads": reads}


def range_problems(outcomes, lanes):
    """Where the outcome of lock_range breaks the lock rule, one line each.

    Each outcome gives a read's code, whether its data is as written (data_ok), timing_lost of
    its status record and of its formatter result (result_lost), held and reads. None stands
    for a read with no result.
    """
    offsets = len(RANGE_PPM[lanes])
    problems = []
    for index, outcome in enumerate(outcomes):
        if outcome is None:
            problems.append(f"read {index}: no status record or formatter result")
            continue
        seen = (f"code {outcome['code']} timing_lost {outcome['timing_lost']} (formatter "
                f"{outcome['result_lost']}) held {outcome['held']} reads {outcome['reads']}")
        decoded = outcome["code"] == jh_read.SC_OK and outcome["data_ok"]
        if index < offsets:
            if decoded:
                problems.append(f"offset read {index} decoded ({seen}), so it judges nothing")
            elif not (outcome["timing_lost"] and outcome["result_lost"]) or outcome["held"]:
                problems.append(f"offset read {index} failed with {seen}, expected timing_lost "
                                f"1 and held 0")
        elif not decoded or outcome["reads"] or outcome["timing_lost"] or outcome["held"]:
            problems.append(f"retry {index} gave {seen}, expected SC_OK alone with reads 0")
    return problems


def range_model_outcomes(case):
    """Each read's outcome in the model, as range_problems takes it."""
    outcomes = []
    for read in case["reads"]:
        result = read["result"]
        status = result["status"]
        outcomes.append({"code": status["code"], "data_ok": result["data"] == read["written"],
                         "timing_lost": status["timing_lost"], "result_lost": status["timing_lost"],
                         "held": result["held"], "reads": status["reads"]})
    return outcomes
