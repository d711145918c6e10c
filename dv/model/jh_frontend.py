"""Read front end and timing recovery models, clock by clock and integer-exact."""

import functools
from operator import mul

import numpy as np

from jh_adc import PI_LATENCY

FE_LATENCY = 4
EARLY_LATENCY = {8: 23, 4: 20}
# Zero-phase span by lanes, from the first block sampled at the code of the start clock, ending
# 8 bits before the end of a 64-bit split preamble
ZPS_FIRST = {lanes: PI_LATENCY * lanes for lanes in (8, 4)}
ZPS_LAST = {lanes: min(first + 31, 55) for lanes, first in ZPS_FIRST.items()}
ZPS_CLOCKS = 11
PREAMBLE_GUARD = 4
FIR_TAPS = 16
TARGET_TAPS = 5
TAP_FRACTION = 12
TAP_MIN, TAP_MAX = -(1 << 21), (1 << 21) - 1
GAIN_RESET = 16384
GAIN_MAX = 65535
BASE_MIN, BASE_MAX = -32768, 32767
MAGNITUDE_MAX = 65535
LOCK_UNIT_SHIFT = 5
# The lock monitor averages errors of eight bits, two blocks of the small build
LOCK_BITS = 8
LOCK_SHIFT = 3
FIR_INIT_W = 10
PHASE_BITS = 15
PHASE_CODE_SHIFT = 8
FREQ_FRACTION = 5
DAMP_SHIFT = 2
PLANT_BITS = 24
LOOP_DELAY = 7
ERROR_DELAY = 3
UPDATE_DELAY = 3
GAIN_STEP = 16
BASE_STEP = 8
SLICER_LEVEL = 32
CORDIC_ANGLE = (1024, 605, 319, 162, 81, 41, 20, 10)
CORDIC_HALF_TURN = 1024
MISSED_END_DELAY = 3
SYNC_DELAY = 2
HOLD_DELAY = 3


def sat(value, low, high):
    return max(low, min(high, value))


def sgn(value):
    return 1 if value >= 0 else -1


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def ideal_samples(target, history, bits):
    """yi[k] over a block of decisions, with the four decisions before it in history."""
    symbols = [2 * bit - 1 for bit in history] + [2 * bit - 1 for bit in bits]
    reverse = target[TARGET_TAPS - 1::-1]
    return [sum(map(mul, reverse, symbols[k:k + TARGET_TAPS])) for k in range(len(bits))]


def _disown(*steps):
    """Clear the own flag, the last item, of every block waiting in these steps."""
    for step in steps:
        for clock, block in step.items():
            step[clock] = block[:-1] + (False,)


class FrontEnd:
    """jh_fe: baseline, gain, 16-tap FIR and their adaptation on early decisions."""

    def __init__(self, pset, lanes):
        self.pset = pset
        self.lanes = lanes
        self.latency = EARLY_LATENCY[lanes]
        self.target = [signed(g, 7) for g in pset["target"]]
        self.base = 0
        self.gain = GAIN_RESET
        self.taps = self._initial_taps()
        self.history = [0] * (FIR_TAPS - 1)
        self.decisions = [0] * (TARGET_TAPS - 1)
        self.clock_number = 0
        # Blocks between the steps, keyed by the clock of their next step
        self.baseline_out = {}
        self.gain_out = {}
        self.output = {}
        self.delay_line = {}
        self.updates = {}
        self.final = {}
        self.previous_burst = False
        self.tail = 0
        self.asperity = False

    def _initial_taps(self):
        return [signed(v, FIR_INIT_W) << TAP_FRACTION for v in self.pset["fir_init"]]

    def clock(self, rd_start=False, gate=False, adc=None, early_valid=False, early_bits=None,
              hold=False, fragment=False):
        """One clock. Returns the equalized block that leaves in this clock, or None.

        The asperity flag of that block is left in self.asperity.
        """
        n = self.clock_number
        lanes = self.lanes
        self.asperity = False

        # Baseline step
        if gate:
            level = 0 if rd_start else self.base >> 8
            self.baseline_out[n + 1] = [int(a) - level for a in adc]

        # Gain step and the asperity threshold on the block sum
        gain_over = False
        if n in self.baseline_out:
            z = self.baseline_out.pop(n)
            gain_over = abs(sum(z)) > lanes * int(self.pset["ta_threshold"])
            scale = self.gain >> 6
            self.gain_out[n + 1] = ([max(-128, min(127, (v * scale) >> 6)) for v in z],
                                    gain_over, True)

        # FIR step, tap 0 on the newest sample
        fir_over = False
        if n in self.gain_out:
            x, fir_over, own = self.gain_out.pop(n)
            window = self.history + x
            reverse = [w >> TAP_FRACTION for w in self.taps[::-1]]
            y = []
            for k in range(lanes):
                f = sum(map(mul, reverse, window[k:k + FIR_TAPS]))
                y.append(max(-128, min(127, f >> 7)))
            if own:
                self.history = window[-(FIR_TAPS - 1):]
            self.final[n + 1] = (window, y, fir_over, own)

        # Final step: a burst needs ta_run blocks in a row over the threshold, looking ahead
        # into the FIR and gain steps of this clock
        if n in self.final:
            window, y, over, own = self.final.pop(n)
            run = int(self.pset.get("ta_run", 2))
            rest = fir_over if run == 2 else (fir_over and gain_over) if run == 3 else True
            burst = over and (self.previous_burst or rest)
            flag = burst or self.tail != 0
            self.output[n + 1] = (window, y, flag, own)
            if own:
                self.previous_burst = burst
                if burst:
                    self.tail = int(self.pset["ta_hold"])
                elif self.tail:
                    self.tail -= 1

        # Output and the delay line to the early decisions
        out = None
        if n in self.output:
            window, y, flag, own = self.output.pop(n)
            out = y
            self.asperity = flag
            if own:
                self.delay_line[n + self.latency] = (window, y)

        # Early decisions meet their own samples
        if early_valid:
            window, y = self.delay_line.pop(n)
            ideal = ideal_samples(self.target, self.decisions, early_bits)
            self.decisions = (self.decisions + list(early_bits))[-(TARGET_TAPS - 1):]
            errors = [y[k] - ideal[k] for k in range(lanes)]
            terms = [sum(map(mul, errors, window[FIR_TAPS - 1 - i:FIR_TAPS - 1 - i + lanes]))
                     for i in range(FIR_TAPS)]
            gain_term = sum(e if v >= 0 else -e for e, v in zip(errors, ideal))
            base_term = sum(errors)
            self.updates[n + UPDATE_DELAY] = (terms, gain_term, base_term)
        for stale in [t for t in self.delay_line if t <= n]:
            del self.delay_line[stale]

        # Loop updates at the end of the clock
        if n in self.updates:
            terms, gain_term, base_term = self.updates.pop(n)
            if not hold:
                p = self.pset
                shift = p["lms_shift"]
                self.taps = [max(TAP_MIN, min(TAP_MAX, tap - (term >> shift)))
                             for tap, term in zip(self.taps, terms)]
                self.gain = sat(self.gain - ((gain_term * GAIN_STEP) >> p["gain_shift"]), 0,
                                GAIN_MAX)
                self.base = sat(self.base + ((base_term * BASE_STEP) >> p["baseline_shift"]),
                                BASE_MIN, BASE_MAX)

        # Sector start loads the loops, clears the histories and drops pending updates
        if rd_start:
            self.base = 0
            self.gain = GAIN_RESET
            self.taps = self._initial_taps()
            self.history = [0] * (FIR_TAPS - 1)
            self.decisions = [0] * (TARGET_TAPS - 1)
            self.updates.clear()
            self.delay_line.clear()
            self.previous_burst = False
            self.tail = 0

        # Second fragment of a split sector keeps the loops and starts the histories again
        if fragment:
            self.history = [0] * (FIR_TAPS - 1)
            self.decisions = [0] * (TARGET_TAPS - 1)
            self.previous_burst = False
            self.tail = 0

        # Blocks past their baseline step belong to the read before. They still leave, but they
        # stay out of the FIR history, P, C and the delay line of the new read.
        if rd_start or fragment:
            _disown(self.gain_out, self.final, self.output)
        self.clock_number += 1
        return out


def cordic_jump(i_sum, q_sum):
    """Zero-phase start jump J in PI steps from the preamble sums I and Q."""
    x, y = q_sum, i_sum
    if (x > 0 and y >= 0) or (x == 0 and y == 0):
        pass
    elif x <= 0 and y > 0:
        x, y = y, -x
    elif x < 0 and y <= 0:
        x, y = -x, -y
    else:
        x, y = -y, x
    z = 0
    for i, angle in enumerate(CORDIC_ANGLE):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
    return (CORDIC_HALF_TURN - z + 8) >> 4


class MarkSearch:
    """Primary and secondary sync mark search on the early decisions."""

    def __init__(self, pset, window_block, lanes):
        self.pset = pset
        self.length = pset["mark_len"]
        half = pset["search_window"] // 2
        self.nominal = pset["preamble_bits"] - window_block * lanes
        self.primary_last = self.nominal + half
        second = self.nominal + self.length + pset["secondary_offset"]
        self.secondary_first = second - half
        self.secondary_last = second + half
        self.no_secondary = bool(pset.get("no_secondary"))
        self.recent = 0
        self.position = -1
        self.result = None

    def _matches(self, mark):
        mask = (1 << self.length) - 1
        errors = bin((self.recent ^ mark) & mask).count("1")
        return self.position >= self.length - 1 and errors <= self.pset["mark_tolerance"]

    def push(self, bits):
        """Take one block of decisions; return (kind, origin) once the search ends."""
        if self.result is not None:
            return None
        for bit in bits:
            self.position += 1
            self.recent = ((self.recent << 1) | bit) & ((1 << self.length) - 1)
            start = self.position - self.length + 1
            if start <= self.primary_last:
                if self._matches(self.pset["mark_primary"]) and start >= 0:
                    self.result = ("primary", start + self.length)
                    return self.result
            elif self.secondary_first <= start <= self.secondary_last and not self.no_secondary:
                if self._matches(self.pset["mark_secondary"]):
                    self.result = ("secondary", start - self.pset["secondary_offset"])
                    return self.result

            # The search fails with the first decision past the last region it has
            if start > (self.primary_last if self.no_secondary else self.secondary_last):
                self.result = ("missed", 0)
                return self.result
        return None


class TimingRecovery:
    """jh_tr: zero-phase start, acquisition and tracking loop, search window and marks."""

    def __init__(self, pset, lanes):
        self.pset = pset
        self.lanes = lanes
        self.shift = lanes.bit_length() - 1
        self.latency = EARLY_LATENCY[lanes]
        self.target = [signed(g, 7) for g in pset["target"]]
        self.phi = 0
        self.clock_number = 0
        self.sector = False
        self.start_clock = None
        self.timing_lost = False
        self.second = False
        self._clear()

    def _clear(self):
        p = self.pset
        self.block = 0
        self.freq_fine = 0
        self.lock_sum = 0
        self.lock_pending = None
        self.plant = 0
        self.plant_past = {}
        self.running = False
        self.stopped = False
        self.ended = False
        self.window_open = False
        self.tracking = False
        self.i_sum = 0
        self.q_sum = 0
        self.jump_at = None
        self.errors = {}
        self.last = {}
        self.decisions = [0] * (TARGET_TAPS - 1)
        self.samples = {}
        self.window_block = max(p["preamble_bits"] - p["search_window"] // 2, 0) >> self.shift
        self.jump_block = (ZPS_LAST[self.lanes] + 1) // self.lanes + ZPS_CLOCKS - 1
        self.acq_first = self.jump_block + p["plant_delay"] + 4
        self.marks = MarkSearch(p, self.window_block, self.lanes)
        self.sync_at = {}
        self.last_early = None
        self.holds = set()

    def _error(self, mode, samples, ideals):
        """Mueller-Muller error of one block, paired with the last block of the same mode."""
        before_y, before_ideal = self.last.get(mode, (0, 0))
        ys = [before_y] + list(samples)
        yis = [before_ideal] + list(ideals)
        total = sum(map(mul, ys, yis[1:])) - sum(map(mul, ys[1:], yis))
        self.last[mode] = (samples[-1], ideals[-1])
        self.last_total = total
        return (GAIN_STEP * total) >> self.shift

    @property
    def freq(self):
        """F rounded down to 1/256 PI step a clock, the part that Phi takes."""
        return self.freq_fine >> FREQ_FRACTION

    def hold(self, n):
        """hold_o of clock n, known before the clock runs."""
        return n in self.holds

    def clock(self, rd_start=False, eq_valid=False, eq=None, early_valid=False,
              early_bits=None, asperity=False, fragment=False):
        """One clock. Returns (pi_code, window_start, window_active, sync) of this clock."""
        n = self.clock_number
        p = self.pset
        pi_code = self.phi >> PHASE_CODE_SHIFT
        self.clock_number += 1
        self.holds.discard(n)
        # Read and fragment starts load the same loop state, but a fragment keeps F and runs on it
        if rd_start or fragment:
            self.second = fragment and not rd_start
            kept = self.freq_fine if self.second and not self.timing_lost else 0
            self.sector = True
            self._clear()
            self.freq_fine = kept
            # A read start holds Phi, so that the jump adds to the code the measured blocks saw
            if self.second:
                self.phi = 0
            self.running = self.second
            if rd_start:
                self.start_clock = n
                self.timing_lost = False
            return pi_code, False, False, None

        # Blocks gated before the read start belong to the read before
        own = eq_valid and (self.start_clock is None or n - self.start_clock >= FE_LATENCY)
        flagged = bool(asperity and own)
        if flagged:
            self.holds.add(n + self.latency + HOLD_DELAY)

        in_sector = self.sector and own and not self.ended
        window_start = in_sector and not self.window_open and self.block == self.window_block
        window_active = in_sector and (self.window_open or window_start)
        stop_now = self.sector and not self.stopped and self.block > 0 and not eq_valid
        stopping = self.stopped or stop_now

        # A second fragment's blocks sampled before its jump give no tracking error, and they
        # hold the front-end loops so that the equalizer does not learn their phase
        if window_active:
            early = self.second and self.block < self.acq_first
            self.samples[n + self.latency] = (list(eq), flagged or early)
            if early:
                self.holds.add(n + self.latency + HOLD_DELAY)

        # Zero-phase start sums over the front of the preamble
        first, last = ZPS_FIRST[self.lanes], ZPS_LAST[self.lanes]
        if in_sector and self.block * self.lanes <= last:
            for k in range(self.lanes):
                position = self.block * self.lanes + k
                if first <= position <= last:
                    phase = position % 4
                    if phase == 0:
                        self.i_sum += eq[k]
                    elif phase == 2:
                        self.i_sum -= eq[k]
                    elif phase == 1:
                        self.q_sum += eq[k]
                    else:
                        self.q_sum -= eq[k]
                if position == last:
                    self.jump_at = n + ZPS_CLOCKS - 1
        jump = cordic_jump(self.i_sum, self.q_sum) if self.jump_at == n else 0

        # Timing error of the block that enters the detector
        # A flagged block gives no error, and the next block of its mode starts a fresh pairing
        if early_valid and self.sector and (n in self.samples):
            samples, held = self.samples.pop(n)
            ideals = ideal_samples(self.target, self.decisions, early_bits)
            self.decisions = (self.decisions + list(early_bits))[-(TARGET_TAPS - 1):]
            if held:
                self.last.pop(True, None)
            else:
                e = self._error(True, samples, ideals)
                self.errors[n + ERROR_DELAY] = (True, e, self.last_total)
            self.tracking = True
        elif (in_sector and not self.tracking and self.block >= self.acq_first
              and self.block * self.lanes + self.lanes + PREAMBLE_GUARD <= p["preamble_bits"]):
            ideals = [SLICER_LEVEL * sgn(v) for v in eq]
            if flagged:
                self.last.pop(False, None)
            else:
                self.errors[n + ERROR_DELAY] = (False, self._error(False, list(eq), ideals), 0)

        # Sync search on the early decisions
        sync = self.sync_at.pop(n, None)
        if early_valid and self.sector:
            found = self.marks.push(list(early_bits))
            if found is not None:
                self.sync_at[n + SYNC_DELAY] = found
            self.last_early = n
        if (self.ended and self.marks.result is None and self.last_early is not None
                and n == self.last_early + MISSED_END_DELAY):
            self.marks.result = ("missed", 0)
            sync = ("missed", 0)

        # Loop filter with the plant model
        self.plant_past[n] = self.plant
        error = self.errors.pop(n, None) if not stopping else None
        if error is not None:
            tracking, e, total = error
            delay = p["plant_delay"] + LOOP_DELAY + (self.latency if tracking else 0)
            past = self.plant_past.get(n - delay, 0)
            recent = signed(self.plant - past, PLANT_BITS)
            kp = p["timing_kp_track"] if tracking else p["timing_kp_acq"]
            ki = p["timing_ki_track"] if tracking else p["timing_ki_acq"]
            c = e + recent
            step = (c << FREQ_FRACTION) >> ki
            u = -(c >> kp) - ((step >> DAMP_SHIFT) if tracking else 0)
            limit = p["timing_freq_limit"] << FREQ_FRACTION
            self.phi = (self.phi + self.freq + u) % (1 << PHASE_BITS)
            self.freq_fine = sat(self.freq_fine - step, -limit, limit)
            self.plant = (self.plant + u) % (1 << PLANT_BITS)
            self.running = True

            # Lock judgement, sticky until the next read start
            if tracking:
                if abs(self.freq_fine) == limit:
                    self.timing_lost = True
                if self.lanes < LOCK_BITS and self.lock_pending is None:
                    self.lock_pending = total
                else:
                    if self.lanes < LOCK_BITS:
                        e = (GAIN_STEP * (self.lock_pending + total)) >> LOCK_SHIFT
                        self.lock_pending = None
                    window = p["timing_lock_window"]
                    self.lock_sum += min(abs(e), MAGNITUDE_MAX) - (self.lock_sum >> window)
                    mean = self.lock_sum >> (window + LOCK_UNIT_SHIFT)
                    if mean >= p["timing_lock_threshold"]:
                        self.timing_lost = True
        elif self.running and not stopping:
            self.phi = (self.phi + self.freq) % (1 << PHASE_BITS)
        # The jump of a read enters the plant model too, so errors of blocks sampled before it
        # keep it
        if jump and not stopping:
            self.phi = (self.phi + 256 * jump) % (1 << PHASE_BITS)
            if not self.second:
                self.plant = (self.plant + 256 * jump) % (1 << PLANT_BITS)

        # Stop once the gate has fallen, with Phi at 0 until the next start
        if stop_now:
            self.stopped = True
            self.ended = True
            self.running = False
            self.errors.clear()
            self.jump_at = None
            self.phi = 0

        # Sector clock
        if in_sector:
            self.block += 1
        if window_start:
            self.window_open = True
        return pi_code, window_start, window_active, sync


# Sectors in lock-step
#
# The classes below run B sectors at once along a leading array axis. Every sector of a batch
# reads with the same parameter set and the same gate, so the clocks of every pipeline step are
# shared and only the values differ. Their results equal those of FrontEnd, TimingRecovery and
# MarkSearch run on each sector alone.

MARK_NONE, MARK_PRIMARY, MARK_SECONDARY, MARK_MISSED = 0, 1, 2, 3
MARK_KINDS = {MARK_PRIMARY: "primary", MARK_SECONDARY: "secondary", MARK_MISSED: "missed"}


def _clip(values, low, high):
    return np.minimum(np.maximum(values, low), high)


@functools.lru_cache(maxsize=16)
def _runs(count, width, reverse=False):
    """Index of value k + t (or k + width - 1 - t) at row k and column t."""
    taps = np.arange(width)[::-1] if reverse else np.arange(width)
    return np.arange(count)[:, None] + taps[None, :]


def ideal_samples_batch(target, history, bits):
    """ideal_samples of every sector: history is (B, 4) and bits is (B, S)."""
    symbols = 2 * np.concatenate([history, bits], axis=1) - 1
    reverse = np.asarray(target[TARGET_TAPS - 1::-1], dtype=np.int64)
    return symbols[:, _runs(bits.shape[1], TARGET_TAPS)] @ reverse


def cordic_jump_batch(i_sum, q_sum):
    """cordic_jump of every sector."""
    x0 = np.asarray(q_sum, dtype=np.int64)
    y0 = np.asarray(i_sum, dtype=np.int64)
    first = ((x0 > 0) & (y0 >= 0)) | ((x0 == 0) & (y0 == 0))
    second = ~first & (x0 <= 0) & (y0 > 0)
    third = ~first & ~second & (x0 < 0) & (y0 <= 0)
    x = np.select([first, second, third], [x0, y0, -x0], -y0)
    y = np.select([first, second, third], [y0, -x0, -y0], x0)
    z = np.zeros_like(x)
    for i, angle in enumerate(CORDIC_ANGLE):
        up = y >= 0
        x, y, z = (np.where(up, x + (y >> i), x - (y >> i)),
                   np.where(up, y - (x >> i), y + (x >> i)),
                   np.where(up, z + angle, z - angle))
    return (CORDIC_HALF_TURN - z + 8) >> 4


class FrontEndBatch:
    """FrontEnd over a batch of sectors; adc and early_bits are (B, S), hold is (B,)."""

    def __init__(self, pset, lanes, batch):
        self.pset = pset
        self.lanes = lanes
        self.batch = batch
        self.latency = EARLY_LATENCY[lanes]
        self.target = [signed(g, 7) for g in pset["target"]]
        self.clock_number = 0
        self._start()
        self.baseline_out = {}
        self.gain_out = {}
        self.output = {}
        self.delay_line = {}
        self.updates = {}
        self.final = {}
        self.asperity = np.zeros(batch, dtype=bool)

    def _start(self):
        batch = self.batch
        self.base = np.zeros(batch, dtype=np.int64)
        self.gain = np.full(batch, GAIN_RESET, dtype=np.int64)
        taps = [signed(v, FIR_INIT_W) << TAP_FRACTION for v in self.pset["fir_init"]]
        self.taps = np.tile(np.asarray(taps, dtype=np.int64), (batch, 1))
        self._restart()

    def _restart(self):
        batch = self.batch
        self.history = np.zeros((batch, FIR_TAPS - 1), dtype=np.int64)
        self.decisions = np.zeros((batch, TARGET_TAPS - 1), dtype=np.int64)
        self.previous_burst = np.zeros(batch, dtype=bool)
        self.tail = np.zeros(batch, dtype=np.int64)

    def clock(self, rd_start=False, gate=False, adc=None, early_valid=False, early_bits=None,
              hold=None, fragment=False):
        n = self.clock_number
        lanes = self.lanes
        none = np.zeros(self.batch, dtype=bool)
        self.asperity = none

        # Baseline step
        if gate:
            level = np.zeros(self.batch, dtype=np.int64) if rd_start else self.base >> 8
            self.baseline_out[n + 1] = np.asarray(adc, dtype=np.int64) - level[:, None]

        # Gain step and the asperity threshold
        gain_over = none
        if n in self.baseline_out:
            z = self.baseline_out.pop(n)
            gain_over = np.abs(z.sum(axis=1)) > lanes * int(self.pset["ta_threshold"])
            scale = self.gain >> 6
            self.gain_out[n + 1] = (_clip((z * scale[:, None]) >> 6, -128, 127), gain_over,
                                    True)

        # FIR step
        fir_over = none
        if n in self.gain_out:
            x, fir_over, own = self.gain_out.pop(n)
            window = np.concatenate([self.history, x], axis=1)
            reverse = (self.taps >> TAP_FRACTION)[:, ::-1]
            y = _clip((window[:, _runs(lanes, FIR_TAPS)] @ reverse[:, :, None])[:, :, 0] >> 7,
                      -128, 127)
            if own:
                self.history = window[:, -(FIR_TAPS - 1):]
            self.final[n + 1] = (window, y, fir_over, own)

        # Final step and burst run
        if n in self.final:
            window, y, over, own = self.final.pop(n)
            run = int(self.pset.get("ta_run", 2))
            rest = fir_over if run == 2 else (fir_over & gain_over) if run == 3 else ~none
            burst = over & (self.previous_burst | rest)
            flag = burst | (self.tail != 0)
            self.output[n + 1] = (window, y, flag, own)
            if own:
                self.previous_burst = burst
                self.tail = np.where(burst, int(self.pset["ta_hold"]),
                                     np.where(self.tail != 0, self.tail - 1, 0))

        # Output and delay line
        out = None
        if n in self.output:
            window, y, flag, own = self.output.pop(n)
            out = y
            self.asperity = flag
            if own:
                self.delay_line[n + self.latency] = (window, y)

        # Early decisions meet their samples
        if early_valid:
            window, y = self.delay_line.pop(n)
            bits = np.asarray(early_bits, dtype=np.int64)
            ideal = ideal_samples_batch(self.target, self.decisions, bits)
            self.decisions = np.concatenate([self.decisions, bits], axis=1)[:, -(TARGET_TAPS - 1):]
            errors = y - ideal
            terms = (errors[:, None, :] @ window[:, _runs(lanes, FIR_TAPS, True)])[:, 0]
            gain_term = np.where(ideal >= 0, errors, -errors).sum(axis=1)
            base_term = errors.sum(axis=1)
            self.updates[n + UPDATE_DELAY] = (terms, gain_term, base_term)
        for stale in [t for t in self.delay_line if t <= n]:
            del self.delay_line[stale]

        # Loop updates, skipped by held sectors
        if n in self.updates:
            terms, gain_term, base_term = self.updates.pop(n)
            held = none if hold is None else np.asarray(hold, dtype=bool)
            p = self.pset
            taps = _clip(self.taps - (terms >> p["lms_shift"]), TAP_MIN, TAP_MAX)
            gain = _clip(self.gain - ((gain_term * GAIN_STEP) >> p["gain_shift"]), 0, GAIN_MAX)
            base = _clip(self.base + ((base_term * BASE_STEP) >> p["baseline_shift"]),
                           BASE_MIN, BASE_MAX)
            self.taps = np.where(held[:, None], self.taps, taps)
            self.gain = np.where(held, self.gain, gain)
            self.base = np.where(held, self.base, base)

        # Sector and fragment starts
        if rd_start:
            self._start()
            self.updates.clear()
            self.delay_line.clear()
        if fragment:
            self._restart()

        # Blocks of the read before
        if rd_start or fragment:
            _disown(self.gain_out, self.final, self.output)
        self.clock_number += 1
        return out


class MarkSearchBatch:
    """MarkSearch over a batch; result holds a MARK_ kind and origin holds the origin."""

    def __init__(self, pset, window_block, lanes, batch):
        self.pset = pset
        self.length = pset["mark_len"]
        half = pset["search_window"] // 2
        self.nominal = pset["preamble_bits"] - window_block * lanes
        self.primary_last = self.nominal + half
        second = self.nominal + self.length + pset["secondary_offset"]
        self.secondary_first = second - half
        self.secondary_last = second + half
        self.no_secondary = bool(pset.get("no_secondary"))
        self.recent = np.zeros(batch, dtype=np.int64)
        self.position = -1
        self.result = np.zeros(batch, dtype=np.int64)
        self.origin = np.zeros(batch, dtype=np.int64)

    def _matches(self, mark):
        mask = (1 << self.length) - 1
        errors = np.bitwise_count((self.recent ^ mark) & mask)
        return (errors <= self.pset["mark_tolerance"]) & (self.position >= self.length - 1)

    def push(self, bits):
        """Take one block of decisions (B, S); return the mask of sectors whose search ended."""
        ended = np.zeros(self.recent.size, dtype=bool)
        mask = (1 << self.length) - 1
        for column in np.asarray(bits, dtype=np.int64).T:
            open_ = self.result == MARK_NONE
            if not open_.any():
                break
            self.position += 1
            self.recent = ((self.recent << 1) | column) & mask
            start = self.position - self.length + 1
            found = None
            if start <= self.primary_last:
                if start >= 0:
                    found = open_ & self._matches(self.pset["mark_primary"])
                    kind, origin = MARK_PRIMARY, start + self.length
            elif self.secondary_first <= start <= self.secondary_last and not self.no_secondary:
                found = open_ & self._matches(self.pset["mark_secondary"])
                kind, origin = MARK_SECONDARY, start - self.pset["secondary_offset"]
            if found is not None and found.any():
                self.result[found] = kind
                self.origin[found] = origin
                ended |= found
            if start > (self.primary_last if self.no_secondary else self.secondary_last):
                missed = self.result == MARK_NONE
                self.result[missed] = MARK_MISSED
                ended |= missed
        return ended


class TimingRecoveryBatch:
    """TimingRecovery over a batch of sectors.

    clock returns (pi codes (B,), window_start, window_active, sync), where sync is None or
    (mask, kinds, origins) of the sectors whose sync result comes in this clock.
    """

    def __init__(self, pset, lanes, batch):
        self.pset = pset
        self.lanes = lanes
        self.batch = batch
        self.shift = lanes.bit_length() - 1
        self.latency = EARLY_LATENCY[lanes]
        self.target = [signed(g, 7) for g in pset["target"]]
        self.phi = np.zeros(batch, dtype=np.int64)
        self.clock_number = 0
        self.sector = False
        self.start_clock = None
        self.timing_lost = np.zeros(batch, dtype=bool)
        self.second = False
        self._clear()

    def _clear(self):
        p = self.pset
        batch = self.batch
        self.block = 0
        self.freq_fine = np.zeros(batch, dtype=np.int64)
        self.lock_sum = np.zeros(batch, dtype=np.int64)
        self.lock_pending = np.zeros(batch, dtype=np.int64)
        self.lock_paired = np.zeros(batch, dtype=bool)
        self.plant = np.zeros(batch, dtype=np.int64)
        self.plant_past = {}
        self.running = np.zeros(batch, dtype=bool)
        self.stopped = False
        self.ended = False
        self.window_open = False
        self.tracking = False
        self.i_sum = np.zeros(batch, dtype=np.int64)
        self.q_sum = np.zeros(batch, dtype=np.int64)
        self.jump_at = None
        self.errors = {}
        self.last = {}
        self.decisions = np.zeros((batch, TARGET_TAPS - 1), dtype=np.int64)
        self.samples = {}
        self.window_block = max(p["preamble_bits"] - p["search_window"] // 2, 0) >> self.shift
        self.jump_block = (ZPS_LAST[self.lanes] + 1) // self.lanes + ZPS_CLOCKS - 1
        self.acq_first = self.jump_block + p["plant_delay"] + 4
        self.marks = MarkSearchBatch(p, self.window_block, self.lanes, batch)
        self.sync_at = {}
        self.last_early = None
        self.holds = {}

    def _error(self, mode, samples, ideals, keep):
        """Mueller-Muller error of every sector; sectors not in keep restart the pairing."""
        zero = np.zeros(self.batch, dtype=np.int64)
        before_y, before_ideal = self.last.get(mode, (zero, zero))
        ys = np.concatenate([before_y[:, None], samples], axis=1)
        yis = np.concatenate([before_ideal[:, None], ideals], axis=1)
        total = (ys[:, :-1] * yis[:, 1:]).sum(axis=1) - (ys[:, 1:] * yis[:, :-1]).sum(axis=1)
        self.last[mode] = (np.where(keep, samples[:, -1], 0), np.where(keep, ideals[:, -1], 0))
        self.last_total = total
        return (GAIN_STEP * total) >> self.shift

    @property
    def freq(self):
        return self.freq_fine >> FREQ_FRACTION

    def hold(self, n):
        return self.holds.get(n, np.zeros(self.batch, dtype=bool))

    def clock(self, rd_start=False, eq_valid=False, eq=None, early_valid=False,
              early_bits=None, asperity=None, fragment=False):
        n = self.clock_number
        p = self.pset
        pi_code = self.phi >> PHASE_CODE_SHIFT
        self.clock_number += 1
        self.holds.pop(n, None)
        if rd_start or fragment:
            self.second = fragment and not rd_start
            kept = (np.where(self.timing_lost, 0, self.freq_fine) if self.second
                    else np.zeros_like(self.freq_fine))
            self.sector = True
            self._clear()
            self.freq_fine = kept
            if self.second:
                self.phi = np.zeros(self.batch, dtype=np.int64)
            self.running = np.full(self.batch, self.second)
            if rd_start:
                self.start_clock = n
                self.timing_lost = np.zeros(self.batch, dtype=bool)
            return pi_code, False, False, None

        # Blocks of the read before
        own = eq_valid and (self.start_clock is None or n - self.start_clock >= FE_LATENCY)
        flagged = np.zeros(self.batch, dtype=bool)
        if own and asperity is not None:
            flagged = np.asarray(asperity, dtype=bool)
            if flagged.any():
                at = n + self.latency + HOLD_DELAY
                self.holds[at] = self.holds.get(at, np.zeros(self.batch, dtype=bool)) | flagged

        in_sector = self.sector and own and not self.ended
        window_start = in_sector and not self.window_open and self.block == self.window_block
        window_active = in_sector and (self.window_open or window_start)
        stop_now = self.sector and not self.stopped and self.block > 0 and not eq_valid
        stopping = self.stopped or stop_now
        if window_active:
            early = self.second and self.block < self.acq_first
            self.samples[n + self.latency] = (np.asarray(eq, dtype=np.int64), flagged | early)
            if early:
                at = n + self.latency + HOLD_DELAY
                self.holds[at] = np.ones(self.batch, dtype=bool)

        # Zero-phase start sums
        first, last = ZPS_FIRST[self.lanes], ZPS_LAST[self.lanes]
        if in_sector and self.block * self.lanes <= last:
            for k in range(self.lanes):
                position = self.block * self.lanes + k
                if first <= position <= last:
                    phase = position % 4
                    if phase == 0:
                        self.i_sum = self.i_sum + eq[:, k]
                    elif phase == 2:
                        self.i_sum = self.i_sum - eq[:, k]
                    elif phase == 1:
                        self.q_sum = self.q_sum + eq[:, k]
                    else:
                        self.q_sum = self.q_sum - eq[:, k]
                if position == last:
                    self.jump_at = n + ZPS_CLOCKS - 1
        jump = cordic_jump_batch(self.i_sum, self.q_sum) if self.jump_at == n else None

        # Timing error of the block entering the detector, or of the slicer in acquisition
        if early_valid and self.sector and (n in self.samples):
            samples, held = self.samples.pop(n)
            bits = np.asarray(early_bits, dtype=np.int64)
            ideals = ideal_samples_batch(self.target, self.decisions, bits)
            self.decisions = np.concatenate([self.decisions, bits], axis=1)[:, -(TARGET_TAPS - 1):]
            e = self._error(True, samples, ideals, ~held)
            self.errors[n + ERROR_DELAY] = (True, e, ~held, self.last_total)
            self.tracking = True
        elif (in_sector and not self.tracking and self.block >= self.acq_first
              and self.block * self.lanes + self.lanes + PREAMBLE_GUARD <= p["preamble_bits"]):
            samples = np.asarray(eq, dtype=np.int64)
            ideals = SLICER_LEVEL * np.where(samples >= 0, 1, -1)
            self.errors[n + ERROR_DELAY] = (False, self._error(False, samples, ideals, ~flagged),
                                            ~flagged, None)

        # Sync search
        sync = self.sync_at.pop(n, None)
        if early_valid and self.sector:
            found = self.marks.push(early_bits)
            if found.any():
                self.sync_at[n + SYNC_DELAY] = (found, self.marks.result.copy(),
                                                self.marks.origin.copy())
            self.last_early = n
        if self.ended and self.last_early is not None and n == self.last_early + MISSED_END_DELAY:
            missed = self.marks.result == MARK_NONE
            if missed.any():
                self.marks.result[missed] = MARK_MISSED
                self.marks.origin[missed] = 0
                if sync is None:
                    sync = (missed, self.marks.result.copy(), self.marks.origin.copy())
                else:
                    mask, kinds, origins = sync
                    sync = (mask | missed, np.where(missed, MARK_MISSED, kinds),
                            np.where(missed, 0, origins))

        # Loop filter with the plant model
        self.plant_past[n] = self.plant
        error = self.errors.pop(n, None) if not stopping else None
        idle = self.running & (not stopping)
        if error is not None:
            tracking, e, valid, total = error
            delay = p["plant_delay"] + LOOP_DELAY + (self.latency if tracking else 0)
            past = self.plant_past.get(n - delay, 0)
            recent = self.plant - past
            recent &= (1 << PLANT_BITS) - 1
            recent = np.where(recent >> (PLANT_BITS - 1), recent - (1 << PLANT_BITS), recent)
            kp = p["timing_kp_track"] if tracking else p["timing_kp_acq"]
            ki = p["timing_ki_track"] if tracking else p["timing_ki_acq"]
            c = e + recent
            step = (c << FREQ_FRACTION) >> ki
            u = -(c >> kp) - ((step >> DAMP_SHIFT) if tracking else 0)
            limit = p["timing_freq_limit"] << FREQ_FRACTION
            phi = (self.phi + self.freq + u) % (1 << PHASE_BITS)
            freq = _clip(self.freq_fine - step, -limit, limit)
            plant = (self.plant + u) % (1 << PLANT_BITS)
            coast = (self.phi + self.freq) % (1 << PHASE_BITS)
            self.phi = np.where(valid, phi, np.where(idle, coast, self.phi))
            self.freq_fine = np.where(valid, freq, self.freq_fine)
            self.plant = np.where(valid, plant, self.plant)
            self.running = self.running | valid

            # Lock judgement, on the errors of eight bits
            if tracking:
                update = valid
                lock_e = e
                if self.lanes < LOCK_BITS:
                    update = valid & self.lock_paired
                    lock_e = (GAIN_STEP * (self.lock_pending + total)) >> LOCK_SHIFT
                    self.lock_pending = np.where(valid & ~self.lock_paired, total,
                                                 self.lock_pending)
                    self.lock_paired = np.where(valid, ~self.lock_paired, self.lock_paired)
                window = p["timing_lock_window"]
                lock_sum = self.lock_sum + np.minimum(np.abs(lock_e), MAGNITUDE_MAX) - (
                    self.lock_sum >> window)
                self.lock_sum = np.where(update, lock_sum, self.lock_sum)
                mean = self.lock_sum >> (window + LOCK_UNIT_SHIFT)
                judged = (valid & (np.abs(self.freq_fine) == limit)) | (
                    update & (mean >= p["timing_lock_threshold"]))
                self.timing_lost = self.timing_lost | judged
        elif idle.any():
            self.phi = np.where(idle, (self.phi + self.freq) % (1 << PHASE_BITS), self.phi)
        if jump is not None and not stopping:
            self.phi = (self.phi + 256 * jump) % (1 << PHASE_BITS)
            if not self.second:
                self.plant = (self.plant + 256 * jump) % (1 << PLANT_BITS)

        # Stop once the gate has fallen
        if stop_now:
            self.stopped = True
            self.ended = True
            self.running = np.zeros(self.batch, dtype=bool)
            self.errors.clear()
            self.jump_at = None
            self.phi = np.zeros(self.batch, dtype=np.int64)

        if in_sector:
            self.block += 1
        if window_start:
            self.window_open = True
        return pi_code, window_start, window_active, sync
