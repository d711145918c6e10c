"""Scheduler tests: jh_isched against a cycle timeline model written from doc/scheduler.rst."""

import os
import random
import re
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
STOP_MARGIN = 8
# Decoder pass from which the older sector's last pass may run alone
SOLO_FROM = 8
# Passes the younger sector runs before the older one may keep the loop for its budget
PROBE_ITERATIONS = 2
# Largest need of two sectors beside a sector of 12, and of three sectors in a row, under the
# load condition
BESIDE_HEAVY = 7
WINDOW_LOAD = 10

FREE, FE, SISO, DEC, RS, HELD, MERGE = range(7)
ARRIVING, WAITING, ACTIVE, DONE, MERGING = range(5)
SC_OK, SC_OVERRUN, SC_SYNC_MISSED, SC_ABORTED = 0, 2, 3, 4
EXIT_CLEAN, EXIT_CONVERGED, EXIT_STALLED, EXIT_STOPPED = range(4)
FLAG_CLEAN, FLAG_SYNC, FLAG_ABORT, FLAG_SECONDARY, FLAG_ASPERITY = 1, 2, 4, 8, 16
# combining: merged at its sync result, RS fails, combine flag alone
FLAG_MERGE, FLAG_RS_FAIL, FLAG_COMBINE = 32, 64, 128
# a gate whose last fragment opens no window gives no arrival pulse
FLAG_NO_ARRIVAL = 256
SYNC_PRIMARY, SYNC_SECONDARY, SYNC_MISSED = 0, 1, 2

# Default times, from the gate rise, of the front end's per-sector reports
SYNC_DELAY = 120
WINDOW_DELAY = 60
ASPERITY_DELAY = 700
ABORT_DELAY = 2000
# First hard block and first info word of a sector, which come before the sector ahead arrives
HARD_DELAY = 200
INFO_DELAY = 260


def stop_ages(c, alone=False):
    span = c["siso"] + c["dec"] + 4 if alone else 2 * (c["siso"] + 2)
    slot_age = max(c["gate"] - span - STOP_MARGIN, 0)
    return slot_age, max(slot_age - c["drain"], 0)


def hold_younger(c, budget, older_iterations, younger_iterations, bound, free_slots,
                 free_entries, age):
    """Whether the younger sector's SISO pass stays out of the older one's decoder phase."""
    siso, dec = c["siso"] + 2, c["dec"] + 2
    if older_iterations >= budget:
        return False
    if free_entries <= free_slots:
        deadline = (free_entries + 1) * c["gate"] - c["drain"] - STOP_MARGIN
    else:
        deadline = (free_slots + 1) * c["gate"] - STOP_MARGIN

    # Last passes of a long sector
    if older_iterations + 1 >= SOLO_FROM and age + siso > deadline:
        return True

    # Budget of the older sector that only a run alone reaches
    if younger_iterations < PROBE_ITERATIONS:
        return False
    left = budget - older_iterations - 1
    alone = age + dec + left * (siso + dec)
    paired = age + siso + left * 2 * siso
    younger = age + max(bound - younger_iterations, 0) * 2 * siso
    return alone <= deadline < paired and younger > deadline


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
    found_at: int = -1     # clock of a second sync result, as from a second fragment
    sync2_kind: int = SYNC_PRIMARY
    window_at: int = None  # clock of the window start, -1 for none
    fragment_at: int = -1  # clock of the second fragment's start, -1 for a sector in one piece
    window2_at: int = -1   # clock of the second fragment's window start
    hard_at: int = None    # clock of the first hard block, -1 for none
    info_at: int = None    # clock of the first info word, -1 for none
    lost_at: int = -1      # first clock of timing_lost_i for this read, -1 for none

    def place_reports(self):
        """Turn the flags into report times unless the test gave them."""
        if self.sync_at is None:
            self.sync_at = self.start + SYNC_DELAY
        if self.window_at is None:
            self.window_at = self.start + WINDOW_DELAY
        if self.sync_kind is None:
            self.sync_kind = (SYNC_MISSED if self.flags & FLAG_SYNC else
                              SYNC_SECONDARY if self.flags & FLAG_SECONDARY else SYNC_PRIMARY)
        if self.abort_at is None:
            self.abort_at = self.start + ABORT_DELAY if self.flags & FLAG_ABORT else -1
        if self.asperity_at is None:
            self.asperity_at = self.start + ASPERITY_DELAY if self.flags & FLAG_ASPERITY else -1
        if self.hard_at is None:
            self.hard_at = self.start + HARD_DELAY
        if self.info_at is None:
            self.info_at = self.start + INFO_DELAY

    def shift(self, clocks):
        self.place_reports()
        for name in ("start", "arrive", "sync_at", "abort_at", "asperity_at", "found_at",
                     "hard_at", "info_at", "window_at", "fragment_at", "window2_at", "lost_at"):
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
    combine: bool = False
    combined: bool = False
    reads: int = 0
    lost: bool = False


class Timeline:
    """Clock-exact scheduler timeline, as the document states it."""

    def __init__(self, build, psets, drain, blocks=(), flush_at=-1, merge=8, release_held=()):
        self.merge_clocks = merge
        self.release_held = set(release_held)
        self.c = BUILDS[build]
        self.slot_age, self.entry_age = stop_ages(self.c)
        self.alone_ages = stop_ages(self.c, alone=True)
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
        self.released_count = 0
        self.arriving = []
        self.active = []
        self.loop = "open"
        self.close_at = None
        self.siso_row = None
        self.dec_row = None
        self.age = AGE_MAX
        self.frees = {}
        self.held = None          # slot held for combining
        self.held_reads = 0
        self.held_wait = None     # entry whose RS result decides the held slot
        self.held_drop = False
        self.held_loop = False
        self.merge = None         # (source slot, clock of its done pulse)
        self.merge_row = None     # row still owed the merge result
        self.merge_ends = set()
        self.gate_split = False   # fragments and windows of the sector whose gate rose last
        self.gate_second = False
        self.gate_window = False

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
                if s.sync2_kind == SYNC_MISSED:
                    r.sync_missed = True
                else:
                    r.sync_found = True
                    r.secondary |= int(s.sync2_kind == SYNC_SECONDARY)
            if s.abort_at == t:
                r.aborted = True
            if s.asperity_at == t:
                r.asperity = 1

    def run(self, sectors, cycles):
        spans = lost_spans(sectors, self.flush_at)
        self.rs_fail = {}
        self.closed = 0
        self.held_seen = (0, 0)
        self.merge_starts = {s.sync_at + 1 for s in sectors if s.flags & FLAG_MERGE}
        starts = {s.start: (i, s) for i, s in enumerate(sectors)}
        arrivals = {s.arrive: s for s in sectors if not s.flags & FLAG_NO_ARRIVAL}
        reports = {t for s in sectors
                   for t in (s.sync_at, s.abort_at, s.asperity_at, s.found_at) if t >= 0}
        syncs = {t for s in sectors for t in (s.sync_at, s.found_at) if t >= 0}
        windows = {t for s in sectors for t in (s.window_at, s.window2_at) if t >= 0}
        fragments = {s.fragment_at for s in sectors if s.fragment_at >= 0}
        log = []
        events = {t for s in sectors for t in (s.start, s.arrive, s.fragment_at, s.window2_at)}
        events |= reports | syncs | windows | self.merge_starts | self.release_held | {self.flush_at}
        for t in self.clocks(cycles, events):
            c = self.c
            free_slots = self.slot_own.count(FREE)
            free_entries = self.entry_own.count(FREE)
            slot_pick = next((k for k, o in enumerate(self.slot_own) if o == FREE), None)
            entry_pick = next((k for k, o in enumerate(self.entry_own) if o == FREE), None)
            count = len(self.rows)
            age = self.age
            self.age = min(age + 1, AGE_MAX)

            # lock loss of the stored sector whose gate rose last
            if (any(a <= t <= b for a, b in spans) and self.arriving
                    and self.arriving[-1].stored):
                self.arriving[-1].lost = True

            # held state as registered at the start of the clock
            held_q, merge_q, owed_q = self.held, self.merge, self.merge_row
            busy = merge_q is not None or owed_q is not None or self.held_loop
            reads_q, drop_q = self.held_reads, self.held_drop
            self.leaving = False
            self.reported = None

            # entry returned by the RS decoder, and its RS result
            entry = self.frees.pop(t, None)
            if entry is not None and self.entry_own[entry] == RS:
                self.entry_own[entry] = FREE
                self.released.discard(entry)
            if entry is not None and held_q is not None and self.held_wait == entry:
                self.held_wait = None
                if not (self.rs_fail.get(entry, False)):
                    if busy:
                        self.held_drop = True
                    else:
                        self.free_held()

            # release request
            if t in self.release_held and held_q is not None:
                if busy:
                    self.held_drop = True
                else:
                    self.free_held()
            held_ab = self.held

            # in-order release
            if self.rows and self.rows[0].state == DONE and self.ready(t):
                r = self.rows.pop(0)
                self.released_count = r.iterations
                log.append(("release", t, r.tag, int(r.stored), r.code, r.exit, r.iterations,
                            r.budget_hit, r.secondary, r.asperity, r.reads, int(r.lost)))
                if r.stored:
                    self.released.add(r.entry)
                    self.frees[t + self.drain] = r.entry
                    self.rs_fail[r.entry] = bool(sectors[r.index].flags & FLAG_RS_FAIL)

            self.step_loop(t, free_slots, free_entries, count, age, sectors, log, held_q)

            # merge start, the clock after the sync result of the read in its gate
            newest = self.arriving[-1] if self.arriving else None
            if (t in self.merge_starts and merge_q is None and held_ab is not None and not busy
                    and newest is not None and newest.stored and newest.combine):
                self.merge = (newest.slot, t + self.merge_clocks - 1)
                self.merge_row = newest

            # merge done
            if merge_q is not None and merge_q[1] == t:
                self.merge = None
                self.held_reads = min(reads_q + 1, 3)
                r = owed_q
                if r is None:
                    self.slot_own[merge_q[0]] = FREE
                    if drop_q or reads_q == 2:
                        self.free_held()
                elif drop_q or r.lost:
                    self.free_held()
                    self.merge_row = None
                    if r.state == MERGING:
                        r.state = WAITING
                        self.slot_own[merge_q[0]] = SISO
                elif r.state == MERGING:
                    self.merge_row = None
                    self.held_loop = True
                    r.state, r.combined, r.reads, r.slot = WAITING, True, reads_q + 1, self.held
                    self.slot_own[merge_q[0]] = FREE
                    self.slot_own[self.held] = SISO
                else:
                    r.combined, r.reads = True, reads_q + 1

            # a retry judged out of lock after its merge ended gives up the hold at once
            r = self.merge_row
            if self.merge is None and r is not None and r.lost:
                self.free_held()
                self.merge_row = None
                r.combined, r.reads = False, 0

            # a sync result of a last fragment that opened no window closes the newest sector
            closing = None
            if (t in syncs and self.arriving and not (self.gate_window or t in windows)
                    and (not self.gate_split or self.gate_second)):
                closing = self.arriving[-1]

            # reports of the sector in its gate
            if t in reports:
                self.report(t, sectors)

            # arrival of the oldest sector in arrival, where a missed mark ranks above an abort
            if t in arrivals and self.arriving:
                s = arrivals[t]
                r = self.arriving.pop(0)
                if r.stored:
                    missed = r.sync_missed and not r.sync_found
                    merging = self.merge_row is r
                    running = self.merge is not None
                    if missed or r.aborted or s.flags & FLAG_CLEAN:
                        self.close(r, missed or r.aborted)
                    elif merging and running:
                        r.state = MERGING
                        self.slot_own[r.slot] = MERGE
                        self.entry_own[r.entry] = DEC
                    elif merging and r.combined and not self.held_drop:
                        r.state = WAITING
                        self.slot_own[r.slot] = FREE
                        r.slot = self.held
                        self.slot_own[self.held] = SISO
                        self.entry_own[r.entry] = DEC
                        self.merge_row = None
                        self.held_loop = True
                    else:
                        r.state, r.combined, r.reads = WAITING, False, 0
                        self.slot_own[r.slot] = SISO
                        self.entry_own[r.entry] = DEC
                        if merging:
                            self.merge_row = None
                            if self.held_drop and self.held is not None:
                                self.free_held()

            # the newest sector, still in arrival, leaves at once as missed or aborted
            if closing is not None and self.arriving and self.arriving[-1] is closing:
                self.arriving.pop()
                if closing.stored:
                    self.close(closing, True)
                self.closed += 1

            if t in windows:
                self.gate_window = True
            if t in fragments:
                self.gate_second, self.gate_window = True, False

            # read gate
            if t in starts:
                index, s = starts[t]
                self.age = 1
                self.gate_split = s.fragment_at >= 0
                self.gate_second = self.gate_window = False
                if len(self.arriving) == 2:
                    r = self.arriving.pop(0)
                    if r.stored:
                        merging = self.merge_row is r
                        r.state, r.stored, r.code = DONE, False, SC_ABORTED
                        running = merging and self.merge is not None
                        if running:
                            # A retry that lost lock leaves alone with no reads
                            r.combined = not r.lost
                            r.reads = 0 if r.lost else self.held_reads + 1
                            self.held_drop = self.held_drop or r.lost
                        self.slot_own[r.slot] = MERGE if running else FREE
                        self.entry_own[r.entry] = FREE
                        self.leaving = self.leaving or (merging and not running)
                        if merging:
                            self.merge_row = None
                if count < c["rows"]:
                    r = Row(tag=index & 0xFF, stored=False, state=DONE, pset=s.pset,
                            extended=s.extended, index=index,
                            combine=bool(s.flags & (FLAG_MERGE | FLAG_COMBINE)))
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

            # a combined read that leaves frees the slot after four reads or a release request
            if self.leaving and (self.held_reads == 3 or self.held_drop):
                self.free_held()
            elif self.reported is not None:
                self.held_wait = self.reported

            if t == self.flush_at:
                self.clear()

            held = (1, self.held) if self.held is not None else (0, 0)
            if held != self.held_seen:
                log.append(("held", t + 1) + held)
                self.held_seen = held
        return log

    # Long runs jump over clocks that change nothing but the age counter
    skip_idle = False

    def clocks(self, cycles, events):
        """Every clock of the run, or with skip_idle only those at which the timeline can act."""
        pending = sorted(t for t in events if t >= 0)
        index = 0
        t = 0
        while t < cycles:
            yield t
            t += 1
            if not self.skip_idle:
                continue
            while index < len(pending) and pending[index] < t:
                index += 1
            later = self.next_action(t, pending[index] if index < len(pending) else cycles)
            self.age = min(self.age + later - t, AGE_MAX)
            t = later

    def next_action(self, t, event):
        """First clock from t at which the loop, the release or the RS decoder acts, or event."""
        if self.rows and self.rows[0].state == DONE:
            return t
        if self.loop == "close":
            return t
        if self.loop == "open" and (self.active or any(r.state == WAITING for r in self.rows)):
            return t
        candidates = [event] + list(self.frees)
        if self.loop == "run":
            candidates.append(self.close_at - 1)
        if self.merge is not None:
            candidates.append(self.merge[1])
        return max(min(candidates), t)

    def close(self, r, ended):
        """Close a sector in arrival: clean, or ended as missed or aborted."""
        missed = r.sync_missed and not r.sync_found
        merging = self.merge_row is r
        running = self.merge is not None
        r.state = DONE
        if ended:
            r.stored = False
            r.code = SC_SYNC_MISSED if missed else SC_ABORTED
            self.entry_own[r.entry] = FREE
            if merging and running:
                r.combined = not r.lost
                r.reads = 0 if r.lost else self.held_reads + 1
                self.held_drop = self.held_drop or r.lost
        else:
            r.exit = EXIT_CLEAN
            self.entry_own[r.entry] = RS
            if merging or r.combined:
                self.reported = r.entry
        if merging and running:
            self.slot_own[r.slot] = MERGE
        else:
            self.slot_own[r.slot] = FREE
            self.leaving = self.leaving or merging
        if merging:
            self.merge_row = None

    def free_held(self):
        self.slot_own[self.held] = FREE
        self.held = None
        self.held_wait = None
        self.held_drop = False

    def budget(self, r, count):
        m = max(self.psets[r.pset], 1)
        return EXTENDED_BUDGET if r.extended and count == 1 else m

    def younger_bound(self, younger, older):
        """Largest need of the younger sector when the older one is the sector of 12."""
        index = self.rows.index(younger)
        if index - self.rows.index(older) > 2:
            # Window of the younger sector and the two rows ahead, clear of the older one
            return WINDOW_LOAD - self.rows[index - 1].iterations - self.rows[index - 2].iterations

        # Window of the older and the younger sector, with the row ahead passing over the older
        index -= 1
        if index >= 0 and self.rows[index] is older:
            index -= 1
        ahead = self.rows[index].iterations if index >= 0 else self.released_count
        return BESIDE_HEAVY - ahead

    def step_loop(self, t, free_slots, free_entries, count, age, sectors, log, held_q):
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
                    younger = self.active[1]
                    if not (older.next_dec and hold_younger(
                            c, self.budget(older, count), older.iterations, younger.iterations,
                            self.younger_bound(younger, older), free_slots, free_entries,
                            age)):
                        issue.append(younger)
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
                budget = self.budget(r, count)
                slot_age, entry_age = (self.alone_ages if n >= SOLO_FROM else
                                       (self.slot_age, self.entry_age))
                r.iterations = min(n, EXTENDED_BUDGET)
                leave = True
                if s.need and n >= s.need:
                    r.exit = EXIT_CONVERGED
                elif s.stall and n >= s.stall:
                    r.exit = EXIT_STALLED
                elif n >= budget:
                    r.exit, r.budget_hit = EXIT_STOPPED, 1
                elif older and ((free_slots == 0 and age > slot_age) or
                                (free_entries == 0 and age > entry_age)):
                    r.exit = EXIT_STOPPED
                    log.append(("forced", t + 1))
                else:
                    leave = False
                if leave:
                    r.state = DONE
                    self.entry_own[r.entry] = RS
                    # a read that lost lock or missed a mark in a fragment is never held
                    if r.combined:
                        self.held_loop = False
                        self.held_drop = self.held_drop or r.sync_missed
                        self.leaving = True
                        self.reported = r.entry
                        self.slot_own[r.slot] = HELD
                    elif r.combine and held_q is None and not r.lost and not r.sync_missed:
                        self.held, self.held_reads, self.held_wait = r.slot, 0, r.entry
                        self.held_drop = False
                        self.slot_own[r.slot] = HELD
                    else:
                        self.slot_own[r.slot] = FREE
                    self.ctx_own[r.ctx] = FREE
                    self.active.remove(r)
                else:
                    r.next_dec = False
                    self.ctx_own[r.ctx] = SISO
            self.siso_row = self.dec_row = None


def lost_spans(sectors, flush_at=-1):
    """Clocks in which timing_lost_i is high: from each read's judgement up to and including the
    next gate rise or flush."""
    spans = []
    for s in sectors:
        if s.lost_at < 0:
            continue
        ends = [t.start for t in sectors if t.start > s.lost_at]
        if flush_at > s.lost_at:
            ends.append(flush_at)
        spans.append((s.lost_at, min(ends) if ends else 1 << 30))
    return spans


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


def write_case(path, sectors, cycles, psets, drain, blocks=(), flush_at=-1, merge=8,
               release_held=()):
    lines = [f"cycles {cycles}", f"drain {drain}", f"flush {flush_at}", f"merge {merge}"]
    lines += [f"release_held {t}" for t in release_held]
    lines += [f"lost {a} {b}" for a, b in lost_spans(sectors, flush_at)]
    for index, max_iterations in enumerate(psets):
        lines.append(f"pset {index} {max_iterations} 0")
    for a, b in blocks:
        lines.append(f"block {a} {b}")
    for s in sectors:
        lines.append(f"sector {s.start} {s.arrive} {s.flags} {s.need} {s.stall} {s.pset} "
                     f"{s.extended} {s.sync_at} {s.sync_kind} {s.abort_at} {s.asperity_at} "
                     f"{s.found_at} {s.hard_at} {s.info_at} {s.window_at} {s.fragment_at} "
                     f"{s.window2_at} {s.sync2_kind}")
    path.write_text("\n".join(lines) + "\n")


_binaries = {}
# gates closed by their sync result, by case name
CLOSED = {}


def binary(build):
    if build not in _binaries:
        root = simrun.ROOT
        sources = [str(root / "rtl" / name) for name in
                   ("jh_pkg.sv", "jh_isched_pkg.sv", "jh_isched_loop.sv", "jh_isched_check.sv",
                    "jh_isched_pool.sv", "jh_isched_held.sv", "jh_isched_arrive.sv",
                    "jh_isched.sv")]
        sources.append(str(root / "dv" / "tb" / "isched" / "tb_isched.sv"))
        _binaries[build] = simrun.build(f"isched_{build}", "tb_isched", sources,
                                        parameters={"BUILD": BUILDS[build]["param"]})
    return _binaries[build]


def run_case(name, build, sectors, cycles=None, psets=(12, 12, 12, 12), drain=None,
             blocks=(), flush_at=-1, seed=1, merge=8, release_held=()):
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
    write_case(case, sectors, cycles, psets, drain, blocks, flush_at, merge, release_held)
    print(f"[isched] {name}: {len(sectors)} sectors, {cycles} cycles, build {build}", flush=True)
    output = simrun.run(binary(build), [f"+case={case}", f"+out={out}"], seed=seed)
    checked = re.search(r"decision targets checked in (\d+) clocks", output)
    assert checked and int(checked.group(1)) > 0, f"{name}: no decision target was checked"
    corrected = re.search(r"(\d+) buffer corrections reported, (\d+) releases flagged", output)
    assert corrected, f"{name}: no count of buffer corrections"
    CORRECTED[name] = (int(corrected.group(1)), int(corrected.group(2)))
    seen = []
    for line in out.read_text().splitlines():
        words = line.split()
        seen.append((words[0],) + tuple(int(w) for w in words[1:]))
    model = Timeline(build, list(psets), drain, blocks, flush_at, merge, release_held)
    expected = model.run(sectors, cycles)
    CLOSED[name] = model.closed
    # events of one clock may be logged in either order
    expected.sort(key=lambda e: (e[1], e[0]))
    seen.sort(key=lambda e: (e[1], e[0]))
    for index, (want, got) in enumerate(zip(expected, seen)):
        assert want == got, f"{name}: event {index} expected {want}, seen {got}"
    assert len(expected) == len(seen), f"{name}: {len(expected)} events expected, {len(seen)} seen"
    releases = [e for e in expected if e[0] == "release"]
    print(f"[isched] {name}: {len(releases)} releases match the model", flush=True)
    # only a combined read counts reads beyond the first
    combining = {i for i, s in enumerate(sectors) if s.flags & FLAG_MERGE}
    assert all(e[10] == 0 for e in releases if e[2] not in combining), \
        f"{name}: reads field set on a read that was not combined"
    return releases, expected


# Buffer corrections reported and releases flagged with memory_corrected, by case
CORRECTED = {}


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
    reported, flagged = CORRECTED[f"twelve_{build}"]
    print(f"[isched] twelve_{build}: {reported} buffer corrections reported, {flagged} releases "
          "flagged with memory_corrected", flush=True)
    assert reported > 0 and flagged == reported, (reported, flagged)
    for e in releases:
        assert e[4] == SC_OK and e[6] == needs[e[2]], e


class LoadTargetMissed(AssertionError):
    """The throughput target missed, as against the timeline differing from the RTL."""


# Streams that meet the load condition at its edge. In the first a 7 runs as the younger sector
# behind a 12 while fewer than two slots or entries are free. In the second nine sectors of 10
# come ahead of the 12 and two after it.
EDGE_BEHIND_TWELVE = [0, 3, 7, 0, 12, 7] + [0, 3, 7] * 6
EDGE_TENS = [10, 0, 0] * 9 + [12, 0, 0] + [10, 0, 0] * 2


@pytest.mark.parametrize("build,name,needs", [("large", "seven", EDGE_BEHIND_TWELVE),
                                              ("small", "seven", EDGE_BEHIND_TWELVE),
                                              ("large", "tens", EDGE_TENS)])
def test_edge_of_load(build, name, needs):
    sectors = stream(build, needs)
    releases, events = run_case(f"edge_{name}_{build}", build, sectors)
    assert len(releases) == len(needs)
    short = [e for e in releases if e[6] != needs[e[2]] or e[7] or e[4] != SC_OK]
    for e in short:
        print(f"[isched] edge_{name}_{build}: tag {e[2]} needs {needs[e[2]]}, left after "
              f"{e[6]} iterations with budget_hit {e[7]}", flush=True)
    stops = [e for e in events if e[0] in ("forced", "overrun")]
    if short or stops:
        raise LoadTargetMissed(f"{len(short)} sectors left short of their need, {len(stops)} "
                               "forced stops or overruns")


# A sector of 12 (11 in the small build) behind a 10 and a 7, with a 7 and short sectors after it
HEAVY_BEHIND_SEVEN = {"large": [10, 0, 0, 7, 12, 0, 7, 2, 1, 7, 2],
                      "small": [10, 0, 0, 7, 11, 0, 7, 2, 1, 7, 2]}


@pytest.mark.parametrize("build", ["large", "small"])
def test_heavy_behind_seven(build):
    """Every sector of the stream reaches its need with no forced stop or budget stop."""
    needs = HEAVY_BEHIND_SEVEN[build]
    sectors = stream(build, needs)
    releases, events = run_case(f"heavy_seven_{build}", build, sectors)
    heavy = releases[4]
    print(f"[isched] heavy_seven_{build}: sector 4 leaves after {heavy[6]} iterations at clock "
          f"{heavy[1]}", flush=True)
    stops = [e for e in events if e[0] in ("forced", "overrun")]
    assert not stops, stops
    assert [e[2] for e in releases] == list(range(len(needs)))
    for e in releases:
        want = EXIT_CLEAN if needs[e[2]] == 0 else EXIT_CONVERGED
        assert e[4] == SC_OK and e[5] == want and e[6] == needs[e[2]] and e[7] == 0, e


# Sectors 196 to 245 of edge chunk 144 of the throughput model. The first 12 sets the phase of
# the loop against the gates, and the second runs beside a 7 three rows behind it, clear of its
# windows.
HEAVY_CLEAR_OF_SEVEN = [12, 7] + [0, 3, 7] * 12 + [0, 3, 12] + [0, 3, 7] * 3


@pytest.mark.parametrize("build", ["large", "small"])
def test_heavy_clear_of_seven(build):
    """The sector of 12 reaches its need while the 7 behind it is held out of its last passes."""
    needs = HEAVY_CLEAR_OF_SEVEN
    sectors = stream(build, needs)
    releases, events = run_case(f"heavy_clear_{build}", build, sectors)
    heavy = releases[40]
    print(f"[isched] heavy_clear_{build}: sector 40 leaves after {heavy[6]} iterations at clock "
          f"{heavy[1]}", flush=True)
    stops = [e for e in events if e[0] in ("forced", "overrun")]
    assert not stops, stops
    assert [e[2] for e in releases] == list(range(len(needs)))
    for e in releases:
        want = EXIT_CLEAN if needs[e[2]] == 0 else EXIT_CONVERGED
        assert e[4] == SC_OK and e[5] == want and e[6] == needs[e[2]] and e[7] == 0, e


@pytest.mark.parametrize("build", ["large", "small"])
def test_timeline_skip_idle(build):
    """The jump over idle clocks leaves every event where the clock-by-clock timeline has it."""
    c = BUILDS[build]
    rng = random.Random(11)
    needs = [rng.choice([0, 1, 3, 4, 7, 10, 12]) for _ in range(30)]
    logs = []
    for skip_idle in (False, True):
        sectors = stream(build, needs)
        for sector in sectors:
            sector.place_reports()
        model = Timeline(build, [12] * 4, c["drain"])
        model.skip_idle = skip_idle
        logs.append(model.run(sectors, sectors[-1].arrive + 80 * c["siso"]))
    kinds = sorted({event[0] for event in logs[0]})
    print(f"[isched] {build}: {len(logs[0])} events of kinds {kinds} in both runs", flush=True)
    assert "forced" in kinds and len([e for e in logs[0] if e[0] == "release"]) == len(needs)
    assert logs[0] == logs[1]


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


def no_window(sector, closes_at, abort_after=None):
    """Give a sector a last fragment that opens no window: its missed result closes it."""
    sector.flags = (sector.flags & ~FLAG_CLEAN) | FLAG_NO_ARRIVAL
    sector.hard_at = sector.info_at = -1
    sector.arrive = closes_at
    if abort_after is not None:
        sector.abort_at = closes_at - abort_after


@pytest.mark.parametrize("build", ["large", "small"])
def test_gate_without_window(build):
    """A gate with no window leaves as missed at its result, and the sectors around it go on."""
    c = BUILDS[build]
    sectors = stream(build, [3, 0, 0, 2, 0, 4, 0, 0, 3, 0])
    # a short gate while the sector ahead still arrives, with its abort pulse first
    sectors[1].window_at, sectors[1].sync_kind = -1, SYNC_MISSED
    sectors[1].sync_at = sectors[1].start + 40
    no_window(sectors[1], sectors[1].sync_at, abort_after=6)
    # its result in the clock of the arrival of the sector ahead
    sectors[3].window_at, sectors[3].sync_kind = -1, SYNC_MISSED
    sectors[3].sync_at = sectors[2].arrive
    no_window(sectors[3], sectors[3].sync_at)
    # a split sector whose first fragment found its mark and whose second opened no window
    split = sectors[6]
    split.sync_kind, split.fragment_at = SYNC_PRIMARY, split.start + 900
    split.found_at, split.sync2_kind = split.fragment_at + 40, SYNC_MISSED
    no_window(split, split.found_at, abort_after=6)
    split.hard_at = split.start + HARD_DELAY
    # the same with no mark in the first fragment either
    both = sectors[8]
    both.window_at, both.sync_kind, both.sync_at = -1, SYNC_MISSED, both.start + 40
    both.fragment_at, both.found_at, both.sync2_kind = both.start + 900, both.start + 940, \
        SYNC_MISSED
    no_window(both, both.found_at)
    releases, _ = run_case(f"no_window_{build}", build, sectors)
    tags = by_tag(releases)
    assert [e[2] for e in releases] == list(range(len(sectors)))
    for tag, code in ((1, SC_SYNC_MISSED), (3, SC_SYNC_MISSED), (6, SC_ABORTED),
                      (8, SC_SYNC_MISSED)):
        assert tags[tag][3] == 0 and tags[tag][4] == code, tags[tag]
    assert tags[2][5] == EXIT_CLEAN and tags[4][5] == EXIT_CLEAN and tags[7][5] == EXIT_CLEAN
    assert tags[5][6] == 4 and tags[9][4] == SC_OK
    # the closed sectors leave right after their results once the sector ahead has left
    assert tags[1][1] > sectors[0].arrive and tags[3][1] == tags[2][1] + 1
    assert tags[6][1] == max(split.found_at, tags[5][1]) + 1
    print(f"[isched] no window: {CLOSED[f'no_window_{build}']} gates closed at their results, "
          f"{c['latency']} clocks of arrival overlap", flush=True)


def test_gate_without_window_first_fragment():
    """A first fragment with no window gives a missed result that leaves its sector open."""
    sectors = stream("large", [2, 3, 0, 2, 0])
    first = sectors[1]
    first.window_at, first.sync_kind, first.sync_at = -1, SYNC_MISSED, first.start + 40
    first.fragment_at, first.window2_at = first.start + 900, first.start + 960
    first.found_at, first.sync2_kind = first.start + 1020, SYNC_SECONDARY
    # the first hard block and info word come from the second fragment
    first.hard_at, first.info_at = first.start + 1100, first.start + 1160
    releases, _ = run_case("no_window_first", "large", sectors)
    tags = by_tag(releases)
    assert tags[1][4] == SC_OK and tags[1][6] == 3 and tags[1][8] == 1, tags[1]
    assert CLOSED["no_window_first"] == 0


def test_split_fragment_results():
    """Both sync results of a split sector count: missed only when neither fragment found a mark,
    and placed by its secondary mark when either fragment was."""
    kinds = (SYNC_PRIMARY, SYNC_SECONDARY, SYNC_MISSED)
    pairs = [(a, b) for a in kinds for b in kinds]
    sectors = stream("large", [2] * len(pairs) + [0])
    for s, (first, second) in zip(sectors, pairs):
        s.sync_kind, s.fragment_at = first, s.start + 2000
        s.window2_at, s.found_at, s.sync2_kind = s.start + 2060, s.start + 2120, second
    releases, _ = run_case("split_results", "large", sectors)
    tags = by_tag(releases)
    for tag, (first, second) in enumerate(pairs):
        missed = first == second == SYNC_MISSED
        assert tags[tag][4] == (SC_SYNC_MISSED if missed else SC_OK), (tag, tags[tag])
        assert tags[tag][8] == int(SYNC_SECONDARY in (first, second) and not missed), tags[tag]
    print(f"[isched] split results: {len(pairs)} pairs of fragment results", flush=True)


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


@pytest.mark.parametrize("build", ["large", "small"])
def test_decision_target_follows_stream(build):
    """Hard bits and info words stay with the draining sector until the next one's first block."""
    c = BUILDS[build]
    rng = random.Random(11)
    needs = [rng.choice([0, 2, 3, 4]) for _ in range(16)]
    sectors = stream(build, needs)
    for s, previous in zip(sectors[1:], sectors):
        # first blocks anywhere from just after the gate to the clock of the previous arrival
        s.hard_at = rng.choice([s.start + 1, previous.arrive - 1, previous.arrive,
                                s.start + rng.randrange(2, c["latency"])])
        s.info_at = min(s.hard_at + rng.randrange(0, 80), previous.arrive)
    # a sector with no hard block and one with no info word leave nothing stored
    sectors[5].hard_at = -1
    sectors[9].info_at = -1
    for s in sectors:
        s.place_reports()
    overlaps = sum(s.hard_at >= 0 and s.hard_at <= p.arrive for s, p in zip(sectors[1:], sectors))
    releases, events = run_case(f"targets_{build}", build, sectors)
    assert overlaps >= 10, "too few first blocks before the previous arrival"
    assert [e[2] for e in releases] == list(range(len(needs)))
    print(f"[isched] targets: {overlaps} sectors start their decisions before the one ahead "
          f"arrives", flush=True)


def test_decision_target_overrun():
    """A sector with no slot gives no decision target, and the sector ahead keeps its own."""
    c = BUILDS["large"]
    spacing = c["gate"] // 3
    sectors = stream("large", [12] * 10, spacing=spacing, arrive_after=spacing + 100)
    for s in sectors:
        s.hard_at = s.start + 50
        s.info_at = s.start + 80
    releases, events = run_case("targets_overrun", "large", sectors)
    assert [e for e in releases if e[4] == SC_OVERRUN], "no sector overran"
    assert [e[2] for e in releases] == list(range(10))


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


def held_events(events):
    return [e for e in events if e[0] == "held"]


def combining_stream(roles, spacing=None):
    """Reads at twice the gate spacing, each given flags and a converging pass (0 = never)."""
    c = BUILDS["large"]
    spacing = spacing or 2 * c["gate"]
    sectors = []
    for index, (flags, need) in enumerate(roles):
        start = 20 + index * spacing
        sectors.append(Sector(start=start, arrive=start + c["gate"] + c["latency"], flags=flags,
                              need=need, pset=1))
    return sectors


COMBINE_FAIL = FLAG_COMBINE | FLAG_RS_FAIL
MERGE_FAIL = FLAG_MERGE | FLAG_RS_FAIL
PSETS_SHORT = (12, 2, 12, 12)


@pytest.mark.parametrize("merge", [8, 6000])
def test_held_slot_merge_and_release(merge):
    """A failed combining read is held, a retry merges into it and its RS success frees it."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (0, 3), (0, 0), (FLAG_MERGE, 2), (0, 2)])
    releases, events = run_case(f"held_merge_{merge}", "large", sectors, psets=PSETS_SHORT,
                                merge=merge)
    tags = by_tag(releases)
    held = held_events(events)
    assert tags[0][5] == EXIT_STOPPED and tags[0][10] == 0
    assert tags[3][10] == 1 and tags[3][5] == EXIT_CONVERGED and tags[3][6] == 2, tags[3]
    assert [e[2] for e in held] == [1, 0], held
    assert held[1][1] > tags[3][1], "the held slot outlived the combined read's RS result"
    print(f"[isched] held slot {held[0][3]} from clock {held[0][1]} to {held[1][1]}, "
          f"merge of {merge} clocks", flush=True)


def test_held_second_failure_freed():
    """With a slot held, a second failing combining read frees its own slot."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (COMBINE_FAIL, 0), (0, 2), (0, 0)])
    releases, events = run_case("held_second", "large", sectors, psets=PSETS_SHORT)
    held = held_events(events)
    assert len(held) == 1 and held[0][2] == 1, held
    assert all(e[10] == 0 for e in releases)


def test_held_fourth_read_releases():
    """Three merged retries that all fail count reads up to four, then the slot is freed."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (MERGE_FAIL, 0), (MERGE_FAIL, 0),
                                (MERGE_FAIL, 0), (0, 2)], spacing=3 * BUILDS["large"]["gate"])
    releases, events = run_case("held_fourth", "large", sectors, psets=PSETS_SHORT)
    tags = by_tag(releases)
    held = held_events(events)
    assert [tags[tag][10] for tag in range(4)] == [0, 1, 2, 3]
    assert [e[2] for e in held] == [1, 0], held
    assert tags[3][1] <= held[1][1] < tags[4][1], "the fourth read did not free the slot"


@pytest.mark.parametrize("when", ["idle", "merge", "loop"])
def test_held_release_request(when):
    """RELEASE_HELD frees an idle slot at once, and a slot in use once its read is done with it."""
    c = BUILDS["large"]
    sectors = combining_stream([(COMBINE_FAIL, 0), (0, 2), (MERGE_FAIL, 3), (0, 2)])
    merge = 3000 if when == "merge" else 8
    pulse = {"idle": sectors[1].start, "merge": sectors[2].sync_at + 1000 if sectors[2].sync_at
             else sectors[2].start + SYNC_DELAY + 1000,
             "loop": sectors[2].arrive + 2 * c["siso"]}[when]
    releases, events = run_case(f"held_release_{when}", "large", sectors, psets=PSETS_SHORT,
                                merge=merge, release_held=[pulse])
    tags = by_tag(releases)
    held = held_events(events)
    # a retry decoded alone fails again and is held in its own slot
    assert [e[2] for e in held] == ([1, 0] if when == "loop" else [1, 0, 1]), held
    assert held[1][1] > pulse
    assert tags[2][10] == (1 if when == "loop" else 0), tags[2]
    if when == "idle":
        assert held[1][1] == pulse + 1


def test_held_clean_and_aborted_retries():
    """An aborted retry still counts its merged read, and a clean merged retry frees the slot."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (MERGE_FAIL | FLAG_ABORT, 0),
                                (FLAG_MERGE | FLAG_CLEAN, 0), (0, 2)])
    releases, events = run_case("held_clean", "large", sectors, psets=PSETS_SHORT)
    tags = by_tag(releases)
    held = held_events(events)
    assert tags[1][4] == SC_ABORTED and tags[2][5] == EXIT_CLEAN and tags[2][10] == 2, releases
    assert [e[2] for e in held] == [1, 0], held


def test_held_flush():
    """A soft reset frees the held slot."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (0, 2), (0, 0)])
    flush_at = sectors[2].start - 50
    sectors[2].shift(200)
    releases, events = run_case("held_flush", "large", sectors, psets=PSETS_SHORT,
                                flush_at=flush_at)
    held = held_events(events)
    assert [e[2] for e in held] == [1, 0] and held[1][1] == flush_at + 1, held


# Lock loss and the held slot

def fall_clock(held):
    falls = [e[1] for e in held if e[2] == 0]
    assert falls, f"the held slot never fell: {held}"
    return falls[0]


def test_lost_first_read_not_held():
    """A failed combining read judged out of lock is not held, and the flag stays with it."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (0, 2), (COMBINE_FAIL, 0), (0, 2)])
    sectors[0].lost_at = sectors[0].start + 1500
    releases, events = run_case("lost_first", "large", sectors, psets=PSETS_SHORT)
    tags = by_tag(releases)
    held = held_events(events)
    print(f"[isched] lost first read: flags {[tags[tag][11] for tag in range(4)]}, "
          f"held events {held}", flush=True)
    assert [tags[tag][11] for tag in range(4)] == [1, 0, 0, 0]
    assert tags[0][5] == EXIT_STOPPED
    # only the later failed read, which kept lock, holds its slot
    assert [e[2] for e in held] == [1], held
    assert tags[1][1] < held[0][1] <= tags[2][1] + 1, held


@pytest.mark.parametrize("when", ["before", "during", "after"])
def test_lost_merged_retry_releases(when):
    """A merged retry judged out of lock frees the held slot at the later of the judgement and
    the merge end, and is decoded alone from its own slot."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (0, 2), (MERGE_FAIL, 2), (0, 2)])
    retry = sectors[2]
    retry.place_reports()
    merge = {"before": 8, "during": 3000, "after": 8}[when]
    retry.lost_at = {"before": retry.sync_at - 50, "during": retry.sync_at + 1000,
                     "after": retry.sync_at + 1000}[when]
    releases, events = run_case(f"lost_retry_{when}", "large", sectors, psets=PSETS_SHORT,
                                merge=merge)
    tags = by_tag(releases)
    held = held_events(events)
    merge_end = retry.sync_at + merge
    expected = max(retry.lost_at, merge_end) + 1
    print(f"[isched] lost retry {when}: judged {retry.lost_at}, merge end {merge_end}, "
          f"held events {held}", flush=True)
    assert [e[2] for e in held] == [1, 0], held
    assert fall_clock(held) == expected, (fall_clock(held), expected)
    assert tags[2][10] == 0 and tags[2][11] == 1, tags[2]
    assert tags[2][5] == EXIT_CONVERGED, tags[2]


@pytest.mark.parametrize("merge", [8, 6000])
def test_lost_aborted_retry_releases(merge):
    """A merged retry that loses lock and is then aborted frees the held slot too, at the merge
    end when the merge outlasts it."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (0, 2), (MERGE_FAIL | FLAG_ABORT, 0),
                                (0, 2)])
    retry = sectors[2]
    retry.place_reports()
    retry.lost_at = retry.start + 1000
    releases, events = run_case(f"lost_aborted_{merge}", "large", sectors, psets=PSETS_SHORT,
                                merge=merge)
    tags = by_tag(releases)
    held = held_events(events)
    merge_end = retry.sync_at + merge
    expected = max(retry.lost_at, merge_end) + 1
    print(f"[isched] lost aborted retry, merge {merge}: held events {held}", flush=True)
    assert tags[2][4] == SC_ABORTED and tags[2][11] == 1, tags[2]
    assert [e[2] for e in held] == [1, 0], held
    assert fall_clock(held) == expected, (fall_clock(held), expected)


@pytest.mark.parametrize("second", ["marked", "unmarked"])
def test_split_read_held_unless_unmarked(second):
    """A failed split read is held, unless one of its fragments found no mark."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (0, 2), (0, 0)])
    first = sectors[0]
    first.fragment_at, first.window2_at, first.found_at = (first.start + 2000, first.start + 2060,
                                                           first.start + 2120)
    first.sync2_kind = SYNC_PRIMARY if second == "marked" else SYNC_MISSED
    releases, events = run_case(f"split_held_{second}", "large", sectors, psets=PSETS_SHORT)
    tags = by_tag(releases)
    held = held_events(events)
    print(f"[isched] split read, second fragment {second}: held events {held}", flush=True)
    assert tags[0][4] == SC_OK and tags[0][5] == EXIT_STOPPED, tags[0]
    assert [e[2] for e in held] == ([1] if second == "marked" else []), held


def test_late_release_frees_new_hold():
    """A RELEASE_HELD written after a lost retry freed the slot acts on the hold that another
    sector's failed read has taken since."""
    sectors = combining_stream([(COMBINE_FAIL, 0), (0, 2), (MERGE_FAIL, 0), (0, 2),
                                (COMBINE_FAIL, 0), (0, 2)])
    retry = sectors[2]
    retry.place_reports()
    retry.lost_at = retry.sync_at + 1000
    pulse = sectors[5].start
    releases, events = run_case("lost_late_release", "large", sectors, psets=PSETS_SHORT,
                                release_held=[pulse])
    held = held_events(events)
    print(f"[isched] late release at {pulse}: held events {held}", flush=True)
    assert [e[2] for e in held] == [1, 0, 1, 0], held
    assert held[1][1] == retry.lost_at + 1
    assert held[2][1] < pulse and held[3][1] == pulse + 1, held
