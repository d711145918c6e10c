"""Scheduler tests: jh_isched against a cycle timeline model written from doc/scheduler.rst."""

import os
import random
from dataclasses import dataclass
from pathlib import Path

import pytest

import simrun

# Build constants from the scheduler document
BUILDS = {
    "large": dict(param=0, siso=1150, dec=660, gate=4480, drain=960, slots=6, entries=8,
                  rows=16, latency=300),
    "small": dict(param=1, siso=2300, dec=1320, gate=8960, drain=960, slots=6, entries=8,
                  rows=16, latency=600),
}
AGE_MAX = 32767
EXTENDED_BUDGET = 15

FREE, FE, SISO, DEC, RS = range(5)
ARRIVING, WAITING, ACTIVE, DONE = range(4)
SC_OK, SC_OVERRUN, SC_SYNC_MISSED, SC_ABORTED = 0, 2, 3, 4
EXIT_CLEAN, EXIT_CONVERGED, EXIT_STALLED, EXIT_STOPPED = range(4)
FLAG_CLEAN, FLAG_SYNC, FLAG_ABORT, FLAG_SECONDARY, FLAG_ASPERITY = 1, 2, 4, 8, 16
SYNC_PRIMARY, SYNC_SECONDARY, SYNC_MISSED = 0, 1, 2

# Default times, from the gate rise, of the front end's per-sector reports
SYNC_DELAY = 120
ASPERITY_DELAY = 700
ABORT_DELAY = 2000


def stop_ages(c):
    span = 2 * (c["siso"] + 2)
    slot_age = max(c["gate"] - span - 8, 0)
    return slot_age, max(slot_age - c["drain"], 0)


@dataclass
class Sector:
    start: int
    arrive: int
    flags: int = 0
    need: int = 0          # decoder pass that converges, 0 = never
    stall: int = 0         # decoder pass that reports a stall, 0 = never
    pset: int = 0
    extended: int = 0
    sync_at: int = None    # clock of the sync result, -1 for none
    sync_kind: int = None
    abort_at: int = None   # clock of the gate abort pulse, -1 for none
    asperity_at: int = None
    found_at: int = -1     # clock of a second sync result that found the primary mark

    def place_reports(self):
        """Turn the flags into report times unless the test gave them."""
        if self.sync_at is None:
            self.sync_at = self.start + SYNC_DELAY
        if self.sync_kind is None:
            self.sync_kind = (SYNC_MISSED if self.flags & FLAG_SYNC else
                              SYNC_SECONDARY if self.flags & FLAG_SECONDARY else SYNC_PRIMARY)
        if self.abort_at is None:
            self.abort_at = self.start + ABORT_DELAY if self.flags & FLAG_ABORT else -1
        if self.asperity_at is None:
            self.asperity_at = self.start + ASPERITY_DELAY if self.flags & FLAG_ASPERITY else -1

    def shift(self, clocks):
        self.place_reports()
        for name in ("start", "arrive", "sync_at", "abort_at", "asperity_at", "found_at"):
            value = getattr(self, name)
            if value >= 0:
                setattr(self, name, value + clocks)


@dataclass
class Row:
    tag: int
    stored: bool
    state: int
    code: int = SC_OK
    slot: int = 0
    entry: int = 0
    ctx: int = 0
    next_dec: bool = False
    exit: int = EXIT_CLEAN
    iterations: int = 0
    budget_hit: int = 0
    secondary: int = 0
    asperity: int = 0
    sync_found: bool = False
    sync_missed: bool = False
    aborted: bool = False
    pset: int = 0
    extended: int = 0
    index: int = 0


class Timeline:
    """Clock-exact scheduler timeline, as the document states it."""

    def __init__(self, build, psets, drain, blocks=(), flush_at=-1):
        self.c = BUILDS[build]
        self.slot_age, self.entry_age = stop_ages(self.c)
        self.psets = psets
        self.drain = drain
        self.blocks = list(blocks)
        self.flush_at = flush_at
        self.clear()

    def clear(self):
        c = self.c
        self.slot_own = [FREE] * c["slots"]
        self.entry_own = [FREE] * c["entries"]
        self.ctx_own = [FREE, FREE]
        self.released = set()
        self.rows = []
        self.arriving = []
        self.active = []
        self.loop = "open"
        self.close_at = None
        self.siso_row = None
        self.dec_row = None
        self.age = AGE_MAX
        self.frees = {}

    def ready(self, t):
        return not any(a <= t < b for a, b in self.blocks)

    def report(self, t, sectors):
        """Give this clock's sync result, abort and asperity to the sector whose gate rose last."""
        if not self.arriving or not self.arriving[-1].stored:
            return
        r = self.arriving[-1]
        for s in sectors:
            if s.sync_at == t:
                if s.sync_kind == SYNC_MISSED:
                    r.sync_missed = True
                else:
                    r.sync_found = True
                    r.secondary |= int(s.sync_kind == SYNC_SECONDARY)
            if s.found_at == t:
                r.sync_found = True
            if s.abort_at == t:
                r.aborted = True
            if s.asperity_at == t:
                r.asperity = 1

    def run(self, sectors, cycles):
        starts = {s.start: (i, s) for i, s in enumerate(sectors)}
        arrivals = {s.arrive: s for s in sectors}
        reports = {t for s in sectors
                   for t in (s.sync_at, s.abort_at, s.asperity_at, s.found_at) if t >= 0}
        log = []
        for t in range(cycles):
            c = self.c
            free_slots = self.slot_own.count(FREE)
            free_entries = self.entry_own.count(FREE)
            slot_pick = next((k for k, o in enumerate(self.slot_own) if o == FREE), None)
            entry_pick = next((k for k, o in enumerate(self.entry_own) if o == FREE), None)
            count = len(self.rows)
            age = self.age
            self.age = min(age + 1, AGE_MAX)

            # entry returned by the RS decoder
            entry = self.frees.pop(t, None)
            if entry is not None and self.entry_own[entry] == RS:
                self.entry_own[entry] = FREE
                self.released.discard(entry)

            # in-order release
            if self.rows and self.rows[0].state == DONE and self.ready(t):
                r = self.rows.pop(0)
                log.append(("release", t, r.tag, int(r.stored), r.code, r.exit, r.iterations,
                            r.budget_hit, r.secondary, r.asperity, 0))
                if r.stored:
                    self.released.add(r.entry)
                    self.frees[t + self.drain] = r.entry

            self.step_loop(t, free_slots, free_entries, count, age, sectors, log)

            # reports of the sector in its gate
            if t in reports:
                self.report(t, sectors)

            # arrival of the oldest sector in arrival, where a missed mark ranks above an abort
            if t in arrivals and self.arriving:
                s = arrivals[t]
                r = self.arriving.pop(0)
                if r.stored:
                    missed = r.sync_missed and not r.sync_found
                    if missed or r.aborted:
                        r.state, r.stored = DONE, False
                        r.code = SC_SYNC_MISSED if missed else SC_ABORTED
                        self.slot_own[r.slot] = FREE
                        self.entry_own[r.entry] = FREE
                    elif s.flags & FLAG_CLEAN:
                        r.state, r.exit = DONE, EXIT_CLEAN
                        self.slot_own[r.slot] = FREE
                        self.entry_own[r.entry] = RS
                    else:
                        r.state = WAITING
                        self.slot_own[r.slot] = SISO
                        self.entry_own[r.entry] = DEC

            # read gate
            if t in starts:
                index, s = starts[t]
                self.age = 1
                if len(self.arriving) == 2:
                    r = self.arriving.pop(0)
                    if r.stored:
                        r.state, r.stored, r.code = DONE, False, SC_ABORTED
                        self.slot_own[r.slot] = FREE
                        self.entry_own[r.entry] = FREE
                if count < c["rows"]:
                    r = Row(tag=index & 0xFF, stored=False, state=DONE, pset=s.pset,
                            extended=s.extended, index=index)
                    if slot_pick is not None and entry_pick is not None:
                        r.stored, r.state, r.slot, r.entry = True, ARRIVING, slot_pick, entry_pick
                        self.slot_own[slot_pick] = FE
                        self.entry_own[entry_pick] = FE
                    else:
                        r.code = SC_OVERRUN
                        log.append(("overrun", t + 1))
                    self.rows.append(r)
                    self.arriving.append(r)
                else:
                    log.append(("overrun", t + 1))
                    self.arriving.append(Row(tag=index & 0xFF, stored=False, state=DONE))

            if t == self.flush_at:
                self.clear()
        return log

    def step_loop(self, t, free_slots, free_entries, count, age, sectors, log):
        c = self.c
        if self.loop == "open":
            waiting = next((r for r in self.rows if r.state == WAITING), None)
            if len(self.active) < 2 and waiting is not None:
                ctx = self.ctx_own.index(FREE)
                waiting.ctx, waiting.state, waiting.next_dec, waiting.iterations = ctx, ACTIVE, False, 0
                self.ctx_own[ctx] = SISO
                self.active.append(waiting)
            if self.active:
                older = self.active[0]
                issue = [older]
                if len(self.active) == 2 and self.active[1].next_dec != older.next_dec:
                    issue.append(self.active[1])
                self.siso_row = next((r for r in issue if not r.next_dec), None)
                self.dec_row = next((r for r in issue if r.next_dec), None)
                length = c["siso"] if self.siso_row is not None else c["dec"]
                self.close_at = t + 1 + length
                self.loop = "run"
        elif self.loop == "run":
            if t + 1 == self.close_at:
                self.loop = "close"
        elif self.loop == "close":
            self.loop = "open"
            if self.siso_row is not None:
                self.siso_row.next_dec = True
                self.ctx_own[self.siso_row.ctx] = DEC
            r = self.dec_row
            if r is not None:
                s = sectors[r.index]
                n = r.iterations + 1
                older = self.active[0] is r
                m = max(self.psets[r.pset], 1)
                h = min(free_slots, free_entries)
                if r.extended and count == 1:
                    budget = EXTENDED_BUDGET
                elif older or h >= 2:
                    budget = m
                else:
                    budget = max(m >> 1, 1)
                r.iterations = min(n, EXTENDED_BUDGET)
                leave = True
                if s.need and n >= s.need:
                    r.exit = EXIT_CONVERGED
                elif s.stall and n >= s.stall:
                    r.exit = EXIT_STALLED
                elif n >= budget:
                    r.exit, r.budget_hit = EXIT_STOPPED, 1
                elif older and ((free_slots == 0 and age > self.slot_age) or
                                (free_entries == 0 and age > self.entry_age)):
                    r.exit = EXIT_STOPPED
                    log.append(("forced", t + 1))
                else:
                    leave = False
                if leave:
                    r.state = DONE
                    self.slot_own[r.slot] = FREE
                    self.entry_own[r.entry] = RS
                    self.ctx_own[r.ctx] = FREE
                    self.active.remove(r)
                else:
                    r.next_dec = False
                    self.ctx_own[r.ctx] = SISO
            self.siso_row = self.dec_row = None


def stream(build, needs, first=20, spacing=None, arrive_after=None, **extra):
    """Back-to-back reads at the shortest gate spacing with the given iteration needs."""
    c = BUILDS[build]
    spacing = spacing or c["gate"]
    arrive_after = arrive_after or c["gate"] + c["latency"]
    sectors = []
    for index, need in enumerate(needs):
        start = first + index * spacing
        flags = FLAG_CLEAN if need == 0 else 0
        sectors.append(Sector(start=start, arrive=start + arrive_after, flags=flags,
                              need=need if need else 0, **extra))
    return sectors


def write_case(path, sectors, cycles, psets, drain, blocks=(), flush_at=-1):
    lines = [f"cycles {cycles}", f"drain {drain}", f"flush {flush_at}"]
    for index, max_iterations in enumerate(psets):
        lines.append(f"pset {index} {max_iterations} 0")
    for a, b in blocks:
        lines.append(f"block {a} {b}")
    for s in sectors:
        lines.append(f"sector {s.start} {s.arrive} {s.flags} {s.need} {s.stall} {s.pset} "
                     f"{s.extended} {s.sync_at} {s.sync_kind} {s.abort_at} {s.asperity_at} "
                     f"{s.found_at}")
    path.write_text("\n".join(lines) + "\n")


_binaries = {}


def binary(build):
    if build not in _binaries:
        root = simrun.ROOT
        sources = [str(root / "rtl" / name) for name in
                   ("jh_pkg.sv", "jh_isched_pkg.sv", "jh_isched_loop.sv", "jh_isched.sv")]
        sources.append(str(root / "dv" / "tb" / "isched" / "tb_isched.sv"))
        _binaries[build] = simrun.build(f"isched_{build}", "tb_isched", sources,
                                        parameters={"BUILD": BUILDS[build]["param"]})
    return _binaries[build]


def run_case(name, build, sectors, cycles=None, psets=(12, 12, 12, 12), drain=None,
             blocks=(), flush_at=-1, seed=1):
    """Run the testbench and the model on one scenario and compare every release."""
    c = BUILDS[build]
    drain = drain if drain is not None else c["drain"] - 40
    cycles = cycles or (max(s.arrive for s in sectors) + 40 * c["siso"] * 2)
    folder = simrun.BUILD / "isched_cases"
    folder.mkdir(parents=True, exist_ok=True)
    case = folder / f"{name}.txt"
    out = folder / f"{name}.out"
    for s in sectors:
        s.place_reports()
    write_case(case, sectors, cycles, psets, drain, blocks, flush_at)
    print(f"[isched] {name}: {len(sectors)} sectors, {cycles} cycles, build {build}", flush=True)
    simrun.run(binary(build), [f"+case={case}", f"+out={out}"], seed=seed)
    seen = []
    for line in out.read_text().splitlines():
        words = line.split()
        seen.append((words[0],) + tuple(int(w) for w in words[1:]))
    model = Timeline(build, list(psets), drain, blocks, flush_at)
    expected = model.run(sectors, cycles)
    # events of one clock may be logged in either order
    expected.sort(key=lambda e: (e[1], e[0]))
    seen.sort(key=lambda e: (e[1], e[0]))
    for index, (want, got) in enumerate(zip(expected, seen)):
        assert want == got, f"{name}: event {index} expected {want}, seen {got}"
    assert len(expected) == len(seen), f"{name}: {len(expected)} events expected, {len(seen)} seen"
    releases = [e for e in expected if e[0] == "release"]
    print(f"[isched] {name}: {len(releases)} releases match the model", flush=True)
    # a single read is recorded as zero reads beyond the first
    assert all(e[10] == 0 for e in releases), f"{name}: reads field is not 0"
    return releases, expected


def by_tag(releases):
    return {e[2]: e for e in releases}


@pytest.mark.parametrize("pattern", [(4, 1), (6, 3, 1)])
def test_small_patterns_no_forced_stop(pattern):
    needs = list(pattern) * (24 // len(pattern))
    sectors = stream("small", needs)
    releases, events = run_case(f"pattern_{'_'.join(map(str, pattern))}", "small", sectors)
    assert not [e for e in events if e[0] in ("forced", "overrun")]
    assert len(releases) == len(needs)
    for e in releases:
        assert e[4] == SC_OK and e[5] == EXIT_CONVERGED and e[6] == needs[e[2]], e


@pytest.mark.parametrize("build", ["large", "small"])
def test_one_sector_of_twelve(build):
    needs = [3, 4, 3, 4, 3, 12, 4, 3, 3, 4, 3, 4, 3, 4, 3, 4, 3, 4]
    sectors = stream(build, needs)
    releases, events = run_case(f"twelve_{build}", build, sectors)
    assert not [e for e in events if e[0] in ("forced", "overrun")]
    for e in releases:
        assert e[4] == SC_OK and e[6] == needs[e[2]], e


@pytest.mark.parametrize("build", ["large", "small"])
def test_forced_stop_exact(build):
    rng = random.Random(7)
    needs = [rng.choice([0, 5, 8, 11, 12, 12]) for _ in range(20)]
    sectors = stream(build, needs)
    releases, events = run_case(f"forced_{build}", build, sectors)
    assert [e for e in events if e[0] == "forced"], "scenario never forced a stop"
    assert not [e for e in events if e[0] == "overrun"]
    assert len(releases) == len(needs)


@pytest.mark.parametrize("build", ["large", "small"])
def test_forced_stop_entry_shortage(build):
    c = BUILDS[build]
    needs = [12, 3, 3, 0, 0, 3, 12, 4, 0, 3, 12, 12]
    sectors = stream(build, needs)
    blocks = [(sectors[2].arrive, sectors[2].arrive + 5 * c["gate"])]
    releases, events = run_case(f"entries_{build}", build, sectors, blocks=blocks)
    assert len(releases) == len(needs)
    if build == "large":
        assert [e for e in events if e[0] == "forced"], "entry shortage forced no stop"


def test_budget_and_stall():
    sectors = stream("large", [0, 9, 9, 9, 2, 9], pset=1)
    sectors[4].stall = 1
    sectors[4].need = 0
    releases, events = run_case("budget", "large", sectors, psets=(12, 3, 12, 12))
    tags = by_tag(releases)
    assert tags[1][5] == EXIT_STOPPED and tags[1][6] == 3 and tags[1][7] == 1
    assert tags[4][5] == EXIT_STALLED and tags[4][6] == 1


def test_clean_shortcut():
    sectors = stream("large", [0] * 6)
    sectors[2].flags |= FLAG_SECONDARY | FLAG_ASPERITY
    releases, _ = run_case("clean", "large", sectors)
    for e, s in zip(releases, sectors):
        assert e[5] == EXIT_CLEAN and e[6] == 0 and e[3] == 1
        assert e[1] == s.arrive + 1, "a clean sector is released the clock after it arrives"
    assert releases[2][8] == 1 and releases[2][9] == 1


def test_sync_missed_and_aborted():
    sectors = stream("large", [3, 0, 4, 2, 0, 3, 0, 2, 0])
    sectors[1].flags = FLAG_SYNC
    sectors[3].flags = FLAG_ABORT
    # a missed mark ranks above an abort
    sectors[5].flags = FLAG_SYNC | FLAG_ABORT
    # an abort and an asperity in the clock of the arrival still count
    sectors[6].arrive = sectors[6].start + ABORT_DELAY
    sectors[6].abort_at = sectors[6].arrive
    sectors[7].arrive = sectors[7].start + ABORT_DELAY
    sectors[7].asperity_at = sectors[7].arrive
    # a missed result followed by a found one, as from two fragments, leaves the sector found
    sectors[8].sync_kind = SYNC_MISSED
    sectors[8].found_at = sectors[8].start + 2 * SYNC_DELAY
    releases, _ = run_case("arrival_codes", "large", sectors)
    tags = by_tag(releases)
    assert tags[1][3] == 0 and tags[1][4] == SC_SYNC_MISSED
    assert tags[3][3] == 0 and tags[3][4] == SC_ABORTED
    assert tags[5][3] == 0 and tags[5][4] == SC_SYNC_MISSED
    assert tags[6][3] == 0 and tags[6][4] == SC_ABORTED
    assert tags[7][4] == SC_OK and tags[7][9] == 1
    assert tags[8][4] == SC_OK and tags[8][5] == EXIT_CLEAN
    assert tags[2][6] == 4


def test_reports_kept_per_sector():
    """Sync results and asperities land in their own sector while the one before still arrives."""
    c = BUILDS["large"]
    sectors = stream("large", [3, 0, 4, 0, 2, 0, 3, 0])
    sectors[2].flags |= FLAG_SYNC
    sectors[3].flags |= FLAG_SECONDARY
    sectors[5].flags |= FLAG_SYNC
    sectors[6].asperity_at = sectors[6].start + 200
    for s, previous in zip(sectors[1:], sectors):
        s.place_reports()
        assert s.sync_at < previous.arrive, "each report must fall inside the previous arrival"
    assert sectors[6].asperity_at < sectors[5].arrive
    releases, _ = run_case("reports", "large", sectors)
    tags = by_tag(releases)
    for tag in range(8):
        want = SC_SYNC_MISSED if tag in (2, 5) else SC_OK
        assert tags[tag][4] == want, (tag, tags[tag])
        assert tags[tag][8] == int(tag == 3), (tag, tags[tag])
        assert tags[tag][9] == int(tag == 6), (tag, tags[tag])
    assert tags[4][6] == 2 and tags[6][6] == 3
    print(f"[isched] reports: {c['latency']} clocks of arrival overlap, every flag in its own row",
          flush=True)


def test_overrun_when_no_slot():
    c = BUILDS["large"]
    spacing = c["gate"] // 3
    sectors = stream("large", [12] * 10, spacing=spacing, arrive_after=spacing - 10)
    releases, events = run_case("overrun_slot", "large", sectors)
    assert [e for e in releases if e[4] == SC_OVERRUN], "no sector overran"
    assert [e[2] for e in releases] == list(range(10))


def test_overrun_when_no_entry():
    c = BUILDS["large"]
    sectors = stream("large", [0] * 12)
    blocks = [(0, sectors[-1].arrive + 10)]
    releases, events = run_case("overrun_entry", "large", sectors, blocks=blocks)
    codes = [e[4] for e in releases]
    assert codes[:8] == [SC_OK] * 8 and SC_OVERRUN in codes[8:]
    assert [e[2] for e in releases] == list(range(12))


@pytest.mark.parametrize("seed", [1, 2])
def test_release_backpressure(seed):
    rng = random.Random(seed)
    needs = [rng.choice([0, 1, 2, 3, 4, 5]) for _ in range(24)]
    sectors = stream("large", needs)
    blocks = []
    t = 1000
    while t < sectors[-1].arrive + 20000:
        length = rng.randrange(50, 4000)
        blocks.append((t, t + length))
        t += length + rng.randrange(100, 6000)
    releases, _ = run_case(f"backpressure_{seed}", "large", sectors, blocks=blocks, seed=seed)
    assert [e[2] for e in releases] == list(range(24))


def test_flush_mid_traffic():
    needs = [5, 3, 12, 4, 0, 3, 4, 2, 0, 3]
    sectors = stream("large", needs)
    flush_at = sectors[4].start + 100
    for s in sectors[5:]:
        s.shift(3000)
    # sector 4 never arrives because the flush discards it
    sectors[3].arrive = flush_at - 1
    sectors[4].arrive = -5
    sectors[4].sync_at = -1
    releases, _ = run_case("flush", "large", sectors, flush_at=flush_at)
    after = [e[2] for e in releases if e[1] > flush_at]
    assert after == list(range(5, 10))
