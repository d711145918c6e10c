"""Closed-loop read model of a scenario"""

import numpy as np

import jh_crc
import jh_decoder
import jh_frontend
import jh_ldpc_code
import jh_pset
import jh_rs
import jh_siso
import jh_viterbi
import jh_write
from jh_adc import ADC_MAX, ADC_MIN, PI_LATENCY, PI_STEPS

# Build constants
SISO_LANES = {8: 32, 4: 16}
SISO_CLOCKS = {8: 1150, 4: 2300}
DEC_CLOCKS = {8: 660, 4: 1320}
GATE_CLOCKS = {8: 4480, 4: 8960}
FINAL_LATENCY = {8: 78, 4: 75}
DRAIN_CLOCKS = 960
STOP_MARGIN = 8
# Decoder pass from which the older sector's last pass may run alone
SOLO_FROM = 8
# Passes the younger sector runs before the older one may keep the loop for its budget
PROBE_ITERATIONS = 2
# Largest need of two sectors beside a sector of 12, and of three sectors in a row, under the
# load condition
BESIDE_HEAVY = 7
WINDOW_LOAD = 10
SLOTS = 6
ENTRIES = 8
CONTEXTS = 2
SLOT_CAPACITY = 40960
AGE_MAX = 32767
EXTENDED_BUDGET = 15
SAMPLE_SUM_MAX = 511
READS_MAX = 3
COUNT_MAX = 4
UNSATISFIED_MAX = 2047
RS_ERRORS_MAX = 63
EARLY_WARMUP = 16
EARLY_TAIL = 8
METRIC_REACH = 6
PRIOR_MAX = 31
TAIL_BITS = 4

# Clocks from the formatter's gate rise to rd_start of the front end
GATE_DELAY = 0
# Clocks from the last block of a gate that closed before its window to its missed result
MISSED_EARLY_DELAY = 3

# Completion codes, exit reasons and causes
SC_OK = 0
SC_FAILED = 1
SC_OVERRUN = 2
SC_SYNC_MISSED = 3
SC_ABORTED = 4
SC_FLUSHED = 5
EXIT_CLEAN = 0
EXIT_CONVERGED = 1
EXIT_STALLED = 2
EXIT_STOPPED = 3
CAUSE_NONE = 0
CAUSE_RS = 1
CAUSE_CRC = 2
CAUSE_LBA = 3

# RS decoder step times, used only to place entry frees on the timeline
RS_READ_EXTRA = 20
RS_STREAM_CLOCKS = 520
RS_DECODE_EXTRA = 20
CHIEN_DEGREE = 2811

# Decisions closer than this to a timing-dependent threshold are flagged
TIMING_MARGIN = 64
RS_MARGIN = 400

# The model places a formatter result this long after the sector's stream starts, and flags a
# combining gate rise closer than JOIN_MARGIN to it, because back-pressure moves the result
FORMATTER_CLOCKS = RS_STREAM_CLOCKS + 2
JOIN_MARGIN = 3000

# Merge steps: 2 clocks a word, the first one 7 clocks after the request, a word that follows the
# stream 3 clocks after its last position is written, or 2 after the store ends, and the done
# pulse 3 clocks after the last step
MERGE_WORD_CLOCKS = 2
MERGE_FIRST_CLOCKS = 7
MERGE_WRITTEN_CLOCKS = 3
MERGE_STORE_END_CLOCKS = 2
MERGE_DONE_CLOCKS = 3

# The model's clocks against the buffer's inputs. The request comes in the clock after the sync
# result, a sample reaches its slot in the clock it leaves the front end, and the store ends in
# the clock after the arrival pulse. The specification does not give these three offsets.
MERGE_REQUEST_DELAY = 1
MERGE_STORE_DELAY = 0
MERGE_STORE_END_DELAY = 1


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def target_of(pset):
    return [signed(g, 7) for g in pset["target"]]


def whitening_of(pset):
    return signed(pset["vit_a"], 4), signed(pset["vit_b"], 4)


def effective_parity(pset):
    return jh_write.effective_parity(pset["rs_parity"])


def fragment_psets(pset, split_bit):
    """Framing of the two fragments of a split read, each searched as its own window.

    The second fragment has the short preamble and counts the secondary mark from
    written bit split_bit. Only the fragment that holds the secondary mark searches it.
    """
    second_holds = int(pset["secondary_offset"]) >= split_bit
    first = dict(pset, no_secondary=second_holds)
    second = dict(pset, no_secondary=not second_holds)
    second["preamble_bits"] = int(pset["split_preamble_bits"])
    second["secondary_offset"] = max(int(pset["secondary_offset"]) - split_bit, 0)
    return first, second


def window_opens(pset, lanes):
    """Clocks from a gate rise past which the search window has opened, with margin."""
    blocks = max(int(pset["preamble_bits"]) - int(pset["search_window"]) // 2, 0) // lanes
    return blocks + jh_frontend.FE_LATENCY + 2


def gate_clocks_needed(pset, lanes, first=0, stop=jh_write.CW_BITS, second_fragment=False):
    """Shortest read gate, in clocks from its rise, that covers a fragment's last codeword bit."""
    preamble = int(pset["split_preamble_bits" if second_fragment else "preamble_bits"])
    mark_len = int(pset["mark_len"])
    bits = preamble + mark_len + (stop - first)
    if first <= int(pset["secondary_offset"]) < stop:
        bits += mark_len
    return -(-bits // lanes)


def window_block(pset, lanes):
    """b_W, the block of a fragment that holds stream position 0."""
    return max(int(pset["preamble_bits"]) - int(pset["search_window"]) // 2, 0) // lanes


def gate_clocks_placed(pset, lanes, last_position):
    """Shortest read gate that covers the last codeword bit where the sync result placed it.

    pset is the fragment's own framing, and last_position the stream position E of its last
    codeword bit. Data placed late inside the search window moves the limit with it.
    """
    return -(-(window_block(pset, lanes) * lanes + int(last_position) + 1) // lanes)


class Adc:
    """Testbench ADC model, one clock at a time from clock 0 with all earlier codes 0.

    rises holds the clocks in which a read gate rises, where the phase starts again.
    """

    def __init__(self, wave, lanes, gain=1, shift=8, rises=()):
        self.points = np.asarray(wave, dtype=np.int64).tolist()
        self.rises = set(rises)
        self.lanes = lanes
        self.gain = gain
        self.shift = shift
        self.codes = []
        self.phase = 0
        self.effective = 0

    def _point(self, index):
        return self.points[index] if 0 <= index < len(self.points) else 0

    def clock(self, n):
        """Samples of clock n; codes of clocks up to n-1 must be in self.codes."""
        assert n == len(self.codes)
        effective = self.codes[n - PI_LATENCY] if n >= PI_LATENCY else 0
        self.phase += ((effective - self.effective + 64) % 128) - 64
        self.effective = effective
        if n in self.rises:
            self.phase = ((effective + 64) % 128) - 64
        first = (n * self.lanes * PI_STEPS + self.phase) >> 1
        stride = PI_STEPS // 2
        stop = first + stride * self.lanes
        odd = self.phase & 1
        if 0 <= first and stop - stride + odd < len(self.points):
            twice = self.points[first:stop:stride]
            if odd:
                twice = [a + b for a, b in zip(twice, self.points[first + 1:stop + 1:stride])]
            else:
                twice = [2 * a for a in twice]
        else:
            index = range(first, stop, stride)
            if odd:
                twice = [self._point(i) + self._point(i + 1) for i in index]
            else:
                twice = [2 * self._point(i) for i in index]
        rounding = 1 << self.shift
        shift = self.shift + 1
        gain = self.gain
        return [max(ADC_MIN, min(ADC_MAX, (value * gain + rounding) >> shift)) for value in twice]


class EarlyDetector:
    """Early decisions of one window stream, each from its own short window."""

    def __init__(self, pset, lanes):
        self.lanes = lanes
        self.target = target_of(pset)
        self.a, self.b = whitening_of(pset)
        self.corr = jh_viterbi.correlation(self.target, self.a, self.b)
        self.buffer = np.zeros(SLOT_CAPACITY, dtype=np.int64)
        self.count = 0
        self.ended = False
        self.decided = {}

    @property
    def samples(self):
        return self.buffer[:self.count]

    def push(self, block):
        block = np.asarray(block, dtype=np.int64)
        if self.count + block.size > self.buffer.size:
            self.buffer = np.concatenate([self.buffer, np.zeros(self.buffer.size, dtype=np.int64)])
        self.buffer[self.count:self.count + block.size] = block
        self.count += block.size

    def end(self):
        self.ended = True

    def _ready(self, window):
        """The samples that window needs have all arrived."""
        last = window * self.lanes + self.lanes + EARLY_TAIL - 1 + METRIC_REACH
        return self.ended or last < len(self.samples)

    def bits(self, window):
        if window not in self.decided:
            self._run(window)
        return self.decided.pop(window)

    def _run(self, first):
        assert self._ready(first), f"early window {first} decided before its samples arrived"
        blocks = -(-len(self.samples) // self.lanes)
        last = first
        while last + 1 < blocks and self._ready(last + 1):
            last += 1
        lanes = self.lanes
        low = max(0, first * lanes - EARLY_WARMUP)
        stop = last * lanes + lanes + EARLY_TAIL
        metric = jh_viterbi.metric_range(self.samples, low, stop, self.target, self.a, self.b)

        # Windows that start at position 0 run alone
        batch = []
        for n in range(first, last + 1):
            start = n * lanes - EARLY_WARMUP
            if start < 0:
                length = n * lanes + lanes + EARLY_TAIL
                bits = jh_viterbi.run_windows(metric, self.corr, [0 - low], [length - low])
                self.decided[n] = [int(v) for v in bits[0, n * lanes:n * lanes + lanes]]
            else:
                batch.append(n)
        if batch:
            starts = np.array(batch) * lanes - EARLY_WARMUP - low
            stops = starts + EARLY_WARMUP + lanes + EARLY_TAIL
            bits = jh_viterbi.run_windows(metric, self.corr, starts, stops)
            for row, n in enumerate(batch):
                self.decided[n] = [int(v) for v in bits[row, EARLY_WARMUP:EARLY_WARMUP + lanes]]


class ReadFront:
    """What the front end, the timing loop and the early detector give for one read."""

    def __init__(self, index, read, lanes):
        self.index = index
        self.read = read
        self.pset = read["pset"]
        self.lanes = lanes
        self.start = read["rise"] + GATE_DELAY
        self.gate_end = read["rise"] + read["gate"]
        self.detector = EarlyDetector(self.pset, lanes)
        self.blocks = []
        self.block_clocks = []
        self.block_flags = []
        self.asperity = False
        self.window_clock = None
        self.end_clock = None
        self.sync = None
        self.sync_clock = None
        self.early = []
        self.early_clocks = []
        self.eq = []
        self.eq_clocks = []
        self.dropped_early = 0
        self.timing_lost = False
        self.lost_clock = None


def loop_state(fe, tr):
    return {"taps": [w >> jh_frontend.TAP_FRACTION for w in fe.taps], "gain": fe.gain,
            "base": fe.base, "freq": tr.freq, "phi": tr.phi}


def end_stream(front, clock, loops):
    front.end_clock = clock
    front.detector.end()
    front.loops_end = loops


def run_front(wave, reads, lanes, gain=1, shift=8, tail_clocks=200, flags=None):
    """Run ADC, front end and timing loop clock by clock over every read of a scenario.

    reads are dicts with rise, gate (clocks the gate is high) and pset, in time
    order and without overlap. flags, when given, receives hold_o and timing_lost_o of every
    clock. Returns (codes per clock, list of ReadFront).
    """
    fronts = [ReadFront(index, read, lanes) for index, read in enumerate(reads)]
    for before, after in zip(fronts, fronts[1:]):
        assert before.gate_end < after.read["rise"], "read gates overlap"
    adc = Adc(wave, lanes, gain, shift, rises=[read["rise"] for read in reads])
    latency = jh_frontend.EARLY_LATENCY[lanes]
    fe = jh_frontend.FrontEnd(reads[0]["pset"], lanes)
    tr = jh_frontend.TimingRecovery(reads[0]["pset"], lanes)
    starts = {f.start: f for f in fronts}
    pending = {}
    current = None
    previous = None
    last_clock = fronts[-1].gate_end + tail_clocks
    for n in range(last_clock):
        samples = adc.clock(n)
        start = n in starts
        if start:
            previous = current
            current = starts[n]
            for unit in (fe, tr):
                unit.pset = current.pset
                unit.target = target_of(current.pset)

        # A start before the earlier stream ended ends it after the block of the start clock,
        # which the earlier window still takes. The blocks after it are dropped.
        cut = (start and previous is not None and previous.window_clock is not None
               and previous.end_clock is None)
        loops = loop_state(fe, tr) if cut else None

        # The second fragment of a split read continues its sector without a read start
        fragment = start and current.read.get("fragment", False)
        rd_start = start and not fragment
        gate = current is not None and current.read["rise"] <= n < current.gate_end

        # Early decisions due in this clock
        # rd_start clears jh_vit at the end of its clock, so an older read's decision still reaches
        # the front end in that clock and none after it
        due = pending.pop(n, None)
        early_bits = None
        if due is not None and due[0] is not current and not start:
            due[0].dropped_early += 1
            due = None
        if due is not None:
            owner, window = due
            early_bits = owner.detector.bits(window)
            owner.early.extend(early_bits)
            owner.early_clocks.append(n)

        hold = tr.hold(n)
        if flags is not None:
            flags.append((hold, bool(getattr(tr, "timing_lost", False))))
        y = fe.clock(rd_start=rd_start, gate=gate, adc=samples, early_valid=due is not None,
                     early_bits=early_bits, hold=hold, fragment=fragment)
        if y is not None and current is not None:
            current.eq.extend(y)
            current.eq_clocks.append(n)
        if cut:
            if y is not None:
                previous.blocks.append(list(y))
                previous.block_clocks.append(n)
                previous.block_flags.append(fe.asperity)
                previous.detector.push(y)
                previous.dropped_early += 1
            end_stream(previous, n, loops)

        # An asperity flag in the clock of a read start still counts for the read before
        if fe.asperity:
            owner = previous if start else current
            if owner is not None:
                owner.asperity = True

        # Take the lock flag that timing_lost_o shows in this clock, the register value before
        # the clock runs, which at a read start still belongs to the read before
        if getattr(tr, "timing_lost", False):
            owner = previous if start else current
            if owner is not None and not owner.timing_lost:
                owner.timing_lost = True
                owner.lost_clock = n
        ended_before = tr.ended
        code, window_start, window_active, sync = tr.clock(
            rd_start=rd_start, eq_valid=y is not None, eq=y, early_valid=due is not None,
            early_bits=early_bits, asperity=fe.asperity, fragment=fragment)
        adc.codes.append(code)

        # Window stream into the detector
        if window_start:
            current.window_clock = n
        if window_active:
            pending[n + latency] = (current, len(current.blocks))
            current.blocks.append(list(y))
            current.block_clocks.append(n)
            current.block_flags.append(fe.asperity)
            current.detector.push(y)
        if current is not None and tr.ended and not ended_before and current.end_clock is None:
            end_stream(current, n, loop_state(fe, tr))
        if sync is not None and current is not None and current.sync is None:
            current.sync = sync
            current.sync_clock = n
    for front in fronts:
        if front.window_clock is None:
            assert front.gate_end - front.start <= window_opens(front.pset, lanes), \
                f"read {front.index}: the window never opened"
            continue
        assert front.end_clock is not None, f"read {front.index}: the stream never ended"
        assert len(front.early) + front.dropped_early * lanes == len(front.blocks) * lanes
    return adc.codes, fronts


class Detection:
    """Final decisions, written bits and the clean test of one read."""

    def __init__(self, front, code, first=0, stop=jh_write.CW_BITS):
        pset = front.pset
        lanes = front.lanes
        self.front = front
        self.stream = np.array([v for block in front.blocks for v in block], dtype=np.int64)
        self.flags = np.repeat(np.asarray(front.block_flags, dtype=np.int64), lanes)
        target = target_of(pset)
        a, b = whitening_of(pset)
        self.final = (jh_viterbi.final_decisions(self.stream, target, a, b) if self.stream.size
                      else np.zeros(0, dtype=np.int64))
        kind, origin = front.sync if front.sync is not None else ("missed", 0)
        self.kind = kind
        self.origin = origin
        self.mark_len = int(pset["mark_len"])
        self.secondary_offset = int(pset["secondary_offset"])

        # Stream position of every written codeword bit of the fragment, counted from its origin
        written = np.arange(stop - first)
        mark_before = written >= self.secondary_offset
        if pset.get("no_secondary"):
            mark_before = np.zeros(written.size, dtype=bool)
        self.positions = origin + written + np.where(mark_before, self.mark_len, 0)
        self.complete = kind != "missed" and self.positions[-1] < self.stream.size
        whole = (first, stop) == (0, jh_write.CW_BITS)
        self.info_words = kind == "primary" and self.complete and whole
        self.codeword = None
        self.info = None
        self.clean = False
        self.unsatisfied = None
        if self.info_words:
            written_bits = self.final[self.positions]
            self.codeword = np.zeros(jh_write.CW_BITS, dtype=np.uint8)
            self.codeword[code.written_to_codeword] = written_bits
            self.info = self.codeword[:jh_write.INFO_BITS].copy()
            syndrome = code.syndrome_blocks(self.codeword)
            self.unsatisfied = int(syndrome.sum())
            self.clean = self.unsatisfied == 0

        # A gate that falls before the search window opens leaves no stream, and the model takes
        # its sector as missed when the gate falls
        if front.window_clock is None:
            self.window_block = None
            self.last_sample_clock = front.gate_end
            self.arrival_clock = front.gate_end + FINAL_LATENCY[lanes] + 1
            return

        # Clock that holds the sample of the last codeword bit
        self.window_block = front.eq_clocks.index(front.window_clock)
        last_position = self.window_block * lanes + int(self.positions[-1])
        self.last_sample_clock = front.start + last_position // lanes

        # Syndrome pulse of the detector, its latest clock by the specification
        if self.complete and kind == "primary":
            block = int(self.positions[-1]) // lanes
        else:
            block = len(front.blocks) - 1
        self.arrival_clock = front.block_clocks[block] + FINAL_LATENCY[lanes] + 1

    def frame_sources(self, q):
        """Sample, count, hard bit and asperity flag that the slot holds at frame positions q."""
        position = self.origin - self.mark_len + q
        limit = min(self.stream.size, SLOT_CAPACITY)
        stored = (position >= 0) & (position < limit)
        safe = np.clip(position, 0, max(self.stream.size - 1, 0))
        return (np.where(stored, self.stream[safe], 0), stored.astype(np.int64),
                np.where(stored, self.final[safe], 0).astype(np.int64),
                np.where(stored, self.flags[safe], 0))


class SplitDetection:
    """The two fragments of a split sector, each with its own window and marks."""

    def __init__(self, fronts, code, split_bit):
        first = Detection(fronts[0], code, 0, split_bit)
        second = Detection(fronts[1], code, split_bit)
        parts = [first, second]
        self.parts = parts
        self.front = first.front
        self.fronts = [part.front for part in parts]
        self.split_bit = split_bit
        self.mark_len = first.mark_len
        self.secondary_offset = first.secondary_offset
        kinds = [part.kind for part in parts]
        found = [kind for kind in kinds if kind != "missed"]
        self.kind = "missed" if not found else ("secondary" if "secondary" in found else "primary")
        self.origin = first.origin
        self.final = np.concatenate([part.final for part in parts])
        self.last_sample_clock = second.last_sample_clock
        self.arrival_clock = second.arrival_clock

        # Frame position of written bit split_bit, where the second fragment takes over
        self.boundary = self.mark_len + split_bit
        if self.secondary_offset < split_bit:
            self.boundary += self.mark_len

        # The detector sees two windows, so the model takes the sector as clean only when both
        # fragments found their primary marks and the joined decisions satisfy every check
        self.info = None
        self.unsatisfied = None
        self.clean = False
        size = 2 * self.mark_len + jh_write.CW_BITS
        _, count, hard, _ = self.frame_sources(np.arange(size))
        if kinds == ["primary", "primary"] and count[self.mark_len:].all():
            q = np.arange(self.mark_len, size)
            written = q - self.mark_len - np.where(q >= self.mark_len + self.secondary_offset,
                                                   self.mark_len, 0)
            keep = (q < self.mark_len + self.secondary_offset) | \
                (q >= 2 * self.mark_len + self.secondary_offset)
            codeword = np.zeros(jh_write.CW_BITS, dtype=np.uint8)
            codeword[code.written_to_codeword[written[keep]]] = hard[q[keep]]
            self.info = codeword[:jh_write.INFO_BITS].copy()
            self.unsatisfied = int(code.syndrome_blocks(codeword).sum())
            self.clean = self.unsatisfied == 0

    def frame_sources(self, q):
        """Frame positions before the boundary come from the first fragment, the rest from the
        second. A fragment with no mark found holds zeros, as positions never written do, so
        its bits are erased."""
        q = np.asarray(q)
        first, second = self.parts
        own = q < self.boundary
        values = []
        for part, local in ((first, q), (second, q - self.boundary + self.mark_len)):
            sample, count, hard, flags = part.frame_sources(local)
            if part.kind == "missed":
                sample, count, hard, flags = (np.zeros_like(v) for v in (sample, count, hard, flags))
            values.append((sample, count, hard, flags))
        return tuple(np.where(own, a, b) for a, b in zip(*values))


class JoinedFront:
    """The two fragments of a split read seen as one read by the trace comparison: every block,
    sample and early decision in order, with the first fragment's start, window and sync."""

    def __init__(self, fronts):
        first = fronts[0]
        for name in ("index", "read", "pset", "lanes", "start", "window_clock", "sync",
                     "sync_clock", "loops_end"):
            setattr(self, name, getattr(first, name, None))
        self.gate_end = fronts[-1].gate_end
        self.end_clock = fronts[-1].end_clock
        self.asperity = any(front.asperity for front in fronts)
        self.timing_lost = any(front.timing_lost for front in fronts)
        lost = [front.lost_clock for front in fronts if front.lost_clock is not None]
        self.lost_clock = min(lost) if lost else None
        for name in ("blocks", "block_clocks", "block_flags", "early", "early_clocks", "eq",
                     "eq_clocks"):
            setattr(self, name, [item for front in fronts for item in getattr(front, name)])


class SectorLoop:
    """SISO and decoder passes of one sector, with a checkpoint per outer iteration."""

    def __init__(self, detection, code, lanes):
        pset = detection.front.pset
        self.pset = pset
        self.code = code
        ml = detection.mark_len
        so = detection.secondary_offset
        siso_lanes = SISO_LANES[lanes]
        size = jh_siso.blocks(pset, siso_lanes) * siso_lanes
        q = np.arange(size)
        self.frame_from(*detection.frame_sources(q))
        self.own = self.frame()

        # Codeword index of every frame position, -1 outside the codeword
        written = np.full(size, -1, dtype=np.int64)
        first = (q >= ml) & (q < ml + so)
        second = (q >= 2 * ml + so) & (q < 2 * ml + jh_write.CW_BITS)
        written[first] = q[first] - ml
        written[second] = q[second] - 2 * ml
        self.index = np.where(written >= 0, code.written_to_codeword[np.maximum(written, 0)], -1)
        self.codeword_frame = self.index >= 0
        self.frame_from(self.sample, self.count, self.hard, self.asperity)
        self.ls = np.zeros(jh_write.CW_BITS, dtype=np.int64)
        self.ld = np.zeros(jh_write.CW_BITS, dtype=np.int64)
        self.context = jh_decoder.Context(code)
        self.checkpoints = []

    def frame_from(self, sample, count, hard, asperity):
        """Load the slot contents that the first SISO pass reads."""
        self.sample, self.count, self.hard, self.asperity = sample, count, hard, asperity
        if hasattr(self, "codeword_frame"):
            self.bit_asperity = np.zeros(jh_write.CW_BITS, dtype=bool)
            self.bit_asperity[self.index[self.codeword_frame]] = asperity[self.codeword_frame] != 0

    def frame(self):
        """Slot contents now: the sums and counts as stored, the hard path of the last pass."""
        return self.sample, self.count, self.hard, self.asperity

    def outer(self):
        """One SISO pass and one decoder pass; returns the checkpoint of the iteration."""
        iteration = len(self.checkpoints)
        prior = np.zeros(self.sample.size, dtype=np.int64)
        prior[self.codeword_frame] = np.clip(self.ld[self.index[self.codeword_frame]],
                                             -PRIOR_MAX, PRIOR_MAX)
        frame = {"sample": self.sample, "count": self.count,
                 "asperity": self.asperity, "hard": self.hard,
                 "prior": prior}
        hard, extrinsic = jh_siso.siso_pass(frame, self.pset, iteration)
        self.hard = np.asarray(hard, dtype=np.int64)
        self.ls = np.zeros(jh_write.CW_BITS, dtype=np.int64)
        self.ls[self.index[self.codeword_frame]] = np.asarray(extrinsic)[self.codeword_frame]
        result = jh_decoder.decode_pass(self.code, self.context, self.ls, self.ld,
                                        iteration == 0, int(self.pset["min_sum_offset"]),
                                        parity=int(self.pset["rs_parity"]))
        self.ld = np.asarray(result["message_sum"], dtype=np.int64)
        syndrome = self.code.syndrome_blocks(result["hard"]).reshape(-1)
        erasures = jh_decoder.erasure_map(self.code, syndrome, self.pset, self.bit_asperity)
        checkpoint = {
            "iteration": iteration + 1,
            "siso_hard": self.hard.copy(),
            "siso_extrinsic": np.asarray(extrinsic, dtype=np.int64),
            "ls": self.ls.copy(),
            "ld": self.ld.copy(),
            "hard": np.asarray(result["hard"], dtype=np.uint8),
            "unsatisfied": int(result["unsatisfied"]),
            "converged": bool(result["converged"]),
            "syndrome": syndrome,
            "erasures": erasures,
        }
        self.checkpoints.append(checkpoint)
        return checkpoint

    def upto(self, count):
        while len(self.checkpoints) < count:
            self.outer()
        return self.checkpoints[count - 1]


def merge_frame(held, source):
    """Held slot contents after a retry's merge, position by position.

    A position changes only where both reads placed a sample and the retry's is unflagged. A
    flagged held sample is replaced with count 1, and a position that holds COUNT_MAX reads
    keeps them.
    """
    held_sample, held_count, held_hard, held_flags = (np.asarray(v, dtype=np.int64) for v in held)
    sample, count, _, flags = (np.asarray(v, dtype=np.int64) for v in source)
    placed = (held_count > 0) & (count > 0) & (flags == 0)
    replace = placed & (held_flags != 0)
    add = placed & (held_flags == 0) & (held_count < COUNT_MAX)
    total = np.clip(held_sample + sample, -SAMPLE_SUM_MAX - 1, SAMPLE_SUM_MAX)
    merged_sample = np.where(replace, sample, np.where(add, total, held_sample))
    merged_count = np.where(replace, 1, np.where(add, np.minimum(held_count + count, COUNT_MAX),
                                                 held_count))
    merged_flags = np.where(replace, 0, held_flags)
    return merged_sample, merged_count, held_hard, merged_flags


def merge_end(sector, lanes, held):
    """Clock of a retry's combine_done, by the merge rule of the scheduler document.

    held gives the held slot's frame origin (base) and set. The merge steps through held words
    f_0 .. f_1 with the retry's words s_0 .. s_0 + F, 2 clocks apart at the least, each once its
    source word is ready: stored in full, or past the store's end.
    """
    detection = sector["detection"]
    if hasattr(detection, "parts") or held.get("layout", {}).get("split"):
        return split_merge_end(sector, lanes, held)
    front = getattr(detection, "fronts", [detection.front])[-1]
    size = SISO_LANES[lanes]
    base = held["base"]
    last_block = (jh_siso.blocks(held["pset"], size) - 1) * size
    first_word = base // size
    words = (base + last_block + size - 1) // size - first_word + 1
    source_base = detection.origin - detection.mark_len
    source_first = first_word + (source_base - base) // size

    # Clocks of the request, of each stored block and of the store's end at the buffer
    request = front.sync_clock + MERGE_REQUEST_DELAY
    store_end = sector["arrival"] + MERGE_STORE_END_DELAY
    written = [clock + MERGE_STORE_DELAY for clock in front.block_clocks]
    written = [clock for clock in written if clock < store_end]
    stored = min(len(written) * lanes, SLOT_CAPACITY)

    # Step through the source words, each at its ready clock and 2 clocks after the one before
    first = request + MERGE_FIRST_CLOCKS
    step = None
    for word in range(source_first, source_first + words + 1):
        last_position = (word + 1) * size - 1
        if word < 0:
            ready = first
        elif last_position < stored:
            ready = max(first, written[last_position // lanes] + MERGE_WRITTEN_CLOCKS)
        else:
            ready = max(first, store_end + MERGE_STORE_END_CLOCKS)
        step = ready if step is None else max(step + MERGE_WORD_CLOCKS, ready)
    return step + MERGE_DONE_CLOCKS


def slot_layout(detection, lanes):
    """Where each fragment of a read sits in its slot: the first from position 0, the second
    from the first multiple of 64 at or after the first fragment's samples and its position of
    the boundary."""
    parts = getattr(detection, "parts", [detection])
    fronts = [part.front for part in parts]
    found = [part.kind != "missed" for part in parts] + [False]
    first_end = min(len(fronts[0].block_clocks) * lanes, SLOT_CAPACITY)
    layout = {"split": len(parts) > 1, "found": found[:2], "first_end": first_end,
              "end": first_end, "second_start": 0, "boundary": getattr(detection, "boundary", 0),
              "bases": [parts[0].origin - parts[0].mark_len if found[0] else 0, 0],
              "clocks": [front.block_clocks for front in fronts]}
    if layout["split"]:
        extent = max(first_end, layout["bases"][0] + layout["boundary"])
        layout["second_start"] = -(-extent // 64) * 64
        layout["bases"][1] = layout["second_start"] + parts[1].origin - layout["boundary"]
        layout["end"] = min(layout["second_start"] + len(fronts[1].block_clocks) * lanes,
                            SLOT_CAPACITY)
    return layout


def split_merge_end(sector, lanes, held):
    """Clock of combine_done when the held read or the retry is split.

    The frame is cut at the boundary of every split slot, and a piece in which either slot's
    fragment found no mark is skipped. Each piece steps through its words like a whole merge,
    and a new piece starts 7 clocks after the last word of the one before.
    """
    detection = sector["detection"]
    size = SISO_LANES[lanes]
    length = jh_siso.blocks(held["pset"], size) * size
    source = slot_layout(detection, lanes)
    target = held["layout"]
    parts = getattr(detection, "parts", [detection])
    request = max(part.front.sync_clock for part in parts
                  if part.front.sync_clock is not None) + MERGE_REQUEST_DELAY
    store_end = sector["arrival"] + MERGE_STORE_END_DELAY

    # Frame pieces between the boundaries, each with the held and the retry base
    def fragment(layout, q):
        return 1 if layout["split"] and q >= layout["boundary"] else 0

    cuts = sorted({0, length} | {layout["boundary"] for layout in (target, source)
                                 if layout["split"] and layout["boundary"] < length})
    pieces = []
    for low, high in zip(cuts, cuts[1:]):
        held_part, source_part = fragment(target, low), fragment(source, low)
        if target["found"][held_part] and source["found"][source_part]:
            pieces.append((low, high, target["bases"][held_part], source["bases"][source_part]))
    if not pieces:
        return request + 1

    # Clock in which the retry's store passes a slot position
    def written_at(position):
        if position < source["first_end"]:
            clocks, index = source["clocks"][0], position // lanes
        elif source["split"] and position < source["end"]:
            clocks = source["clocks"][1]
            index = max(0, position - source["second_start"]) // lanes
        else:
            return None
        return clocks[index] + MERGE_STORE_DELAY if index < len(clocks) else None

    def ready(word):
        if word < 0:
            return request + MERGE_FIRST_CLOCKS
        written = written_at((word + 1) * size - 1)
        if written is not None and written < store_end:
            return max(request + MERGE_FIRST_CLOCKS, written + MERGE_WRITTEN_CLOCKS)
        return max(request + MERGE_FIRST_CLOCKS, store_end + MERGE_STORE_END_CLOCKS)

    step = None
    for low, high, held_base, source_base in pieces:
        first_word = (held_base + low) // size
        last_word = (held_base + high - 1) // size
        first_source = first_word + (source_base - held_base) // size
        for word in range(first_source, first_source + last_word - first_word + 2):
            if step is None:
                step = ready(word)
            elif word == first_source:
                step = max(step + MERGE_FIRST_CLOCKS, ready(word))
            else:
                step = max(step + MERGE_WORD_CLOCKS, ready(word))
    return step + MERGE_DONE_CLOCKS


def stalled(checkpoints, count, stall_iterations):
    """The decoder's stalled flag after pass count (1-based) of a sector."""
    sets = [c["syndrome"] for c in checkpoints[:count]]
    return jh_decoder.stall_flags(sets, stall_iterations)[count - 1]


def rs_read_clocks(parity):
    chunks = -(-(jh_rs.K + parity) // 16)
    return -(-3 * chunks // 2) + RS_READ_EXTRA


def rs_decode_clocks(parity, roots):
    return 2 * parity + parity + -(-CHIEN_DEGREE // 16) + roots + RS_DECODE_EXTRA


def crc_cause(data, lba, stored):
    """CAUSE_LBA when the CRC difference is that of a written LBA differing in bits 15..0."""
    difference = stored ^ jh_crc.crc32(data, lba)
    register = difference
    for _ in range(jh_write.DATA_BITS):
        if register & 1:
            register = ((register ^ jh_crc.POLY) >> 1) | 0x80000000
        else:
            register >>= 1
    return CAUSE_LBA if register != 0 and (register >> 16) == 0 else CAUSE_CRC


def rs_finish(info, lba, pset, flags=None, exit_reason=EXIT_CLEAN):
    """RS decode, demodulation and CRC of a sector's entry; returns its status fields and data."""
    parity = effective_parity(pset)
    received = jh_write.info_to_rs(info, parity)
    erasures = [] if flags is None else [int(m) for m in np.flatnonzero(flags)]
    use = (exit_reason not in (EXIT_CLEAN, EXIT_CONVERGED) and 0 < len(erasures)
           <= jh_decoder.erasure_cap(pset))
    result = jh_rs.decode(received, parity, erasures) if use else None
    if result is None:
        # Erasure decoding that fails is retried errors-only
        result = jh_rs.decode(received, parity, ())
    if result is None:
        data, _ = jh_write.rs_to_user(received)
        return {"code": SC_FAILED, "cause": CAUSE_RS, "rs_errors": 0, "rs_erasures": 0,
                "data": data, "roots": 0, "erasures_offered": len(erasures) if use else 0}
    corrected, errors, erased = result
    data, stored = jh_write.rs_to_user(corrected)
    changed = sum(1 for a, b in zip(corrected, received) if a != b)
    fields = {"rs_errors": min(errors, RS_ERRORS_MAX), "rs_erasures": erased, "data": data,
              "roots": changed + erased, "erasures_offered": len(erasures) if use else 0}
    if jh_crc.check(data, lba, stored):
        fields.update(code=SC_OK, cause=CAUSE_NONE)
    else:
        fields.update(code=SC_FAILED, cause=crc_cause(data, lba, stored))
    return fields


class Pool:
    """Owners of one resource pool; a change at clock x is seen by decisions after x."""

    def __init__(self, size):
        self.changes = [[(-1, None)] for _ in range(size)]

    def owner(self, index, clock):
        owner = None
        for when, who in self.changes[index]:
            if when < clock:
                owner = who
        return owner

    def free(self, clock):
        return [i for i in range(len(self.changes)) if self.owner(i, clock) is None]

    def set(self, index, clock, owner):
        self.changes[index].append((clock, owner))


def stream_end(start, holds):
    """End of a packet offered from start, where the host holds the read stream in each hold.

    A hold is (first, last) in model clocks, and the stream takes no beat from first to last.
    """
    clock, remaining = start, RS_STREAM_CLOCKS
    for first, last in sorted(holds):
        if last <= clock:
            continue
        if first >= clock + remaining:
            break
        remaining -= max(first - clock, 0)
        clock = last
    return clock + remaining


class Scheduler:
    """Loop controller, pools and release order of the iteration scheduler."""

    def __init__(self, sectors, lanes, holds=()):
        self.sectors = sorted(sectors, key=lambda s: s["start"])
        self.lanes = lanes
        self.holds = list(holds)
        self.siso_clocks = SISO_CLOCKS[lanes]
        self.dec_clocks = DEC_CLOCKS[lanes]
        span = 2 * (self.siso_clocks + 2)
        self.slot_stop_age = max(GATE_CLOCKS[lanes] - span - STOP_MARGIN, 0)
        self.entry_stop_age = max(self.slot_stop_age - DRAIN_CLOCKS, 0)
        alone = self.siso_clocks + self.dec_clocks + 4
        self.alone_slot_stop_age = max(GATE_CLOCKS[lanes] - alone - STOP_MARGIN, 0)
        self.alone_entry_stop_age = max(self.alone_slot_stop_age - DRAIN_CLOCKS, 0)
        self.slots = Pool(SLOTS)
        self.entries = Pool(ENTRIES)
        self.contexts = Pool(CONTEXTS)
        self.rises = [s["start"] for s in self.sectors]
        self.inputs = []
        for sector in self.sectors:
            sector.update(iterations=0, exit_reason=EXIT_CLEAN, budget_hit=0, unsatisfied=0,
                          complete=None, stored=False, code=SC_OK, notes=[], phases=[],
                          arrived=None, entry_free=None, released=None)
            self.inputs.append((sector["start"], 0, sector))
        self.waiting = []
        self.active = []
        self.held = None
        self.read_free = 0
        self.decode_free = 0
        self.stream_free = 0
        self.next_release = 0

    # Inputs

    def advance(self, clock):
        """Apply every gate rise, arrival and entry free before clock, in time order."""
        while True:
            due = [item for item in self.inputs if item[0] < clock]
            if not due:
                return
            item = min(due, key=lambda i: (i[0], i[1], i[2]["tag"]))
            self.inputs.remove(item)
            when, kind, sector = item
            if kind == 0:
                self.gate(sector, when)
            elif kind == 1:
                self.arrive(sector, when)
            elif kind == 3:
                continue
            else:
                self.entries.set(sector["entry"], when, None)
                self.rs_result(sector, when)

    def gate(self, sector, clock):
        slots = self.slots.free(clock)
        entries = self.entries.free(clock)
        if not slots or not entries:
            sector.update(stored=False, code=SC_OVERRUN)
            self.complete(sector, clock)
            return
        sector.update(stored=True, slot=slots[0], entry=entries[0])
        self.slots.set(slots[0], clock, sector["tag"])
        self.entries.set(entries[0], clock, sector["tag"])
        self.inputs.append((sector["arrival"], 1, sector))
        if sector.get("combine"):
            self.join(sector, clock)

    def arrive(self, sector, clock):
        sector["arrived"] = clock

        # A read with no mark has no origin, so it is never merged
        if sector["sync_missed"]:
            self.slots.set(sector["slot"], clock, None)
            self.entries.set(sector["entry"], clock, None)
            sector.update(stored=False, code=SC_SYNC_MISSED)
            self.unjoin(sector)
            self.complete(sector, clock)
            return
        if sector.get("join"):
            self.merge(sector, clock)
        release = sector.get("release_clock")
        if sector.get("aborted"):
            if not sector.get("merged"):
                self.slots.set(sector["slot"], clock if release is None else max(clock, release),
                               None)
            elif sector["reads"] >= READS_MAX:
                self.release_held(clock)
            self.entries.set(sector["entry"], clock, None)
            sector.update(stored=False, code=SC_ABORTED)
            self.unjoin(sector)
            self.complete(sector, clock)
        elif sector["clean"]:
            self.complete(sector, clock)
            self.leave_slot(sector, clock)
        else:
            # A combined sector waits for its merge, which the clock must reach
            if sector.get("merged"):
                sector["arrived"] = max(clock, merge_end(sector, self.lanes, self.held))
                self.inputs.append((sector["arrived"], 3, sector))

            # A retry that lost lock runs from its own slot once the held slot is released
            elif release is not None:
                sector["arrived"] = max(clock, release)
                self.inputs.append((sector["arrived"], 3, sector))
            self.waiting.append(sector)

    # Combining

    def join(self, sector, clock):
        """The join rule at a combining read's gate rise."""
        held = self.held
        if held is None or held["owner"] is None:
            return
        result = held["owner"].get("stream_start")
        if result is None or result + FORMATTER_CLOCKS >= clock:
            if result is not None and clock - result - FORMATTER_CLOCKS > -JOIN_MARGIN:
                sector["notes"].append("gate rise near the held read's formatter result")
            return
        if clock - result - FORMATTER_CLOCKS < JOIN_MARGIN:
            sector["notes"].append("gate rise near the held read's formatter result")

        # A retry counts as in flight until its formatter result, which follows its RS result
        idle = held["busy"] is None and held["pending"] is None
        if idle and sector["lba"] != held["lba"]:
            # A read of another sector releases the slot by the path of RELEASE_HELD, the
            # request one clock after the rise, and is then a first read
            self.release_held(clock + 1)
            return
        pset, own = sector["pset"], held["pset"]
        same = (target_of(pset) == target_of(own)
                and list(pset["fir_init"]) == list(own["fir_init"]))
        if same and sector["lba"] == held["lba"] and held["reads"] < READS_MAX and idle:
            sector["join"] = True
            held["busy"] = sector
        else:
            sector["never_hold"] = True

    def unjoin(self, sector):
        if self.held is not None and self.held["busy"] is sector:
            self.held["busy"] = None

    def merge(self, sector, clock):
        """Add the retry's placed, unflagged samples into the held slot."""
        held = self.held
        if held is None or held["busy"] is not sector:
            return

        # A retry that lost lock releases the held slot at the later of its judgement and its
        # merge end, and is decoded alone with reads = 0, as after RELEASE_HELD during a merge
        if sector.get("timing_lost"):
            release = merge_end(sector, self.lanes, held)
            if sector.get("lost_clock") is not None:
                release = max(release, sector["lost_clock"])
            sector["release_clock"] = release
            self.release_held(release)
            return
        size = held["frame"][0].size
        loop = sector["loop"]
        source = loop.own if loop is not None else sector["detection"].frame_sources(np.arange(size))
        sample, count, hard, flags = merge_frame(held["frame"], source)
        held["frame"] = (sample, count, hard, flags)
        if loop is not None:
            loop.frame_from(sample, count, hard, flags)

        # The read's own slot is given back once its samples are merged
        self.slots.set(sector["slot"], clock, None)
        held["reads"] += 1
        sector.update(merged=True, slot=held["slot"], reads=held["reads"])

    def release_held(self, clock):
        self.slots.set(self.held["slot"], clock, None)
        self.held = None

    def leave_slot(self, sector, clock):
        """Free the slot of a leaving sector, or hold it until its RS result."""
        finish = sector.get("finish", {})
        rs_failed = finish.get("cause", CAUSE_NONE) == CAUSE_RS
        if sector.get("merged"):
            self.unjoin(sector)

            # The fourth read, or a split read with a fragment that found no mark, lets it go
            if sector["reads"] >= READS_MAX or sector.get("unmarked_fragment"):
                self.release_held(clock)
                return
            self.held["frame"] = (self.held["frame"][0], self.held["frame"][1],
                                  sector["loop"].hard if sector["loop"] is not None
                                  else self.held["frame"][2], self.held["frame"][3])
            self.held["pending"] = sector
            sector["held"] = int(rs_failed)
            return
        if (sector.get("combine") and sector["loop"] is not None and self.held is None
                and not sector.get("never_hold") and not sector.get("timing_lost")
                and not sector.get("unmarked_fragment")):
            detection = sector["detection"]
            self.held = {"slot": sector["slot"], "pset": sector["pset"], "lba": sector["lba"],
                         "reads": 0,
                         "frame": sector["loop"].frame(), "owner": None, "busy": None,
                         "pending": sector, "base": detection.origin - detection.mark_len,
                         "layout": slot_layout(detection, self.lanes)}
            sector["held"] = int(rs_failed)
            return
        self.slots.set(sector["slot"], clock, None)

    def rs_result(self, sector, clock):
        """The RS result of the read that left the slot held keeps it or frees it."""
        held = self.held
        if held is None or held["pending"] is not sector:
            return
        held["pending"] = None
        if sector.get("held"):
            held["owner"] = sector
        else:
            self.release_held(clock)

    # Release to the RS decoder in tag order

    def complete(self, sector, clock):
        sector["complete"] = clock
        if sector["stored"]:
            sector["finish"] = self.finisher(sector)
        ordered = sorted(self.sectors, key=lambda s: s["tag"])
        while self.next_release < len(ordered) and ordered[self.next_release]["complete"] is not None:
            self.release(ordered[self.next_release])
            self.next_release += 1

    def release(self, sector):
        accept = max(sector["complete"] + 1, self.read_free)
        sector["released"] = accept
        if not sector["stored"]:
            stream = max(accept + 1, self.stream_free)
            self.read_free = accept + 1
        else:
            parity = effective_parity(sector["pset"])
            read_end = accept + rs_read_clocks(parity)
            decode_start = max(read_end, self.decode_free)
            roots = sector["finish"]["roots"]
            decode_end = decode_start + (rs_decode_clocks(parity, roots) if roots else 0)
            stream = max(decode_end, self.stream_free)
            self.read_free = decode_start
            self.decode_free = stream
            sector["entry_free"] = decode_end
            self.inputs.append((decode_end, 2, sector))
        sector["stream_start"] = stream
        self.stream_free = stream_end(stream, self.holds)

    # Loop controller

    def run(self, finisher):
        self.finisher = finisher
        clock = 0
        for guard in range(1000000):
            self.advance(clock)
            if all(s["complete"] is not None for s in self.sectors) and not self.inputs:
                return
            if len(self.active) < 2 and any(s["arrived"] < clock for s in self.waiting):
                self.waiting.sort(key=lambda s: s["tag"])
                sector = next(s for s in self.waiting if s["arrived"] < clock)
                self.waiting.remove(sector)
                context = self.contexts.free(clock)[0]
                self.contexts.set(context, clock, sector["tag"])
                sector.update(context=context, next="siso")
                self.active.append(sector)
                self.active.sort(key=lambda s: s["tag"])
            issued = []
            if self.active:
                issued.append(self.active[0])
                if (len(self.active) > 1 and self.active[1]["next"] != self.active[0]["next"]
                        and not (self.active[0]["next"] == "dec"
                                 and self.hold_younger(clock))):
                    issued.append(self.active[1])
            if not issued:
                upcoming = [item[0] for item in self.inputs if item[0] >= clock]
                if not upcoming:
                    clock += 1
                    continue
                clock = min(upcoming) + 1
                continue
            start = clock + 1
            siso = any(s["next"] == "siso" for s in issued)
            close = start + (self.siso_clocks if siso else self.dec_clocks)
            self.advance(close)
            older = self.active[0]
            for sector in issued:
                self.close(sector, sector is older, start, close)
            self.active = [s for s in self.active if s["complete"] is None]
            clock = close + 1
        raise AssertionError("scheduler model does not progress")

    def budget_at(self, sector, clock):
        rows = [s for s in self.sectors if s["start"] < clock and
                (s["released"] is None or s["released"] >= clock)]
        if sector.get("extended") and len(rows) == 1:
            return EXTENDED_BUDGET
        return max(int(sector["pset"]["max_iterations"]), 1)

    def hold_younger(self, clock):
        """Whether the older sector runs its decoder pass alone at this open cycle, keeping the
        younger sector's SISO pass out, by the rule of the scheduler document."""
        older, younger = self.active[0], self.active[1]
        budget = self.budget_at(older, clock)
        if older["iterations"] >= budget:
            return False
        free_slots = len(self.slots.free(clock))
        free_entries = len(self.entries.free(clock))
        rises = [r for r in self.rises if r < clock]
        age = min(clock - rises[-1], AGE_MAX) if rises else AGE_MAX
        gate = GATE_CLOCKS[self.lanes]
        if free_entries <= free_slots:
            deadline = (free_entries + 1) * gate - DRAIN_CLOCKS - STOP_MARGIN
        else:
            deadline = (free_slots + 1) * gate - STOP_MARGIN
        siso, dec = self.siso_clocks + 2, self.dec_clocks + 2

        # Last passes of a long sector
        if older["iterations"] + 1 >= SOLO_FROM and age + siso > deadline:
            return True

        # Budget of the older sector that only a run alone reaches
        if younger["iterations"] < PROBE_ITERATIONS:
            return False
        # Need of the younger sector with the older one taken as the sector of 12
        index = self.sectors.index(younger)
        if index - self.sectors.index(older) > 2:
            need = WINDOW_LOAD - sum(s["iterations"] for s in self.sectors[index - 2:index])
        else:
            index -= 1
            if index >= 0 and self.sectors[index] is older:
                index -= 1
            need = BESIDE_HEAVY - (self.sectors[index]["iterations"] if index >= 0 else 0)
        left = budget - older["iterations"] - 1
        alone = age + dec + left * (siso + dec)
        paired = age + siso + left * 2 * siso
        bound = age + max(need - younger["iterations"], 0) * 2 * siso
        return alone <= deadline < paired and bound > deadline

    def close(self, sector, older, start, close):
        if sector["next"] == "siso":
            sector["next"] = "dec"
            sector["phases"].append(("siso", start, close))
            return
        sector["next"] = "siso"
        sector["phases"].append(("dec", start, close))
        n = sector["iterations"] + 1
        sector["iterations"] = n
        loop = sector["loop"]
        checkpoint = loop.upto(n)
        sector["unsatisfied"] = checkpoint["unsatisfied"]
        slots_free = len(self.slots.free(close))
        entries_free = len(self.entries.free(close))
        maximum = max(int(sector["pset"]["max_iterations"]), 1)
        rows = [s for s in self.sectors if s["start"] < close and
                (s["released"] is None or s["released"] >= close)]
        if sector.get("extended") and len(rows) == 1:
            budget = EXTENDED_BUDGET
        else:
            budget = maximum
        if n >= SOLO_FROM:
            slot_stop_age, entry_stop_age = self.alone_slot_stop_age, self.alone_entry_stop_age
        else:
            slot_stop_age, entry_stop_age = self.slot_stop_age, self.entry_stop_age
        before = [r for r in self.rises if r < close]
        age = min(close - before[-1], AGE_MAX) if before else AGE_MAX
        leave = None
        if checkpoint["converged"]:
            leave = (EXIT_CONVERGED, 0)
        elif stalled(loop.checkpoints, n, int(sector["pset"]["stall_iterations"])):
            leave = (EXIT_STALLED, 0)
        elif n >= budget:
            leave = (EXIT_STOPPED, 1)
        elif older and ((slots_free == 0 and age > slot_stop_age)
                        or (entries_free == 0 and age > entry_stop_age)):
            leave = (EXIT_STOPPED, 0)
            sector["forced_stop"] = True
        sector["budget"] = budget

        # Flag a decision that one resource more or less, a few clocks earlier or later, would change
        if not checkpoint["converged"] and leave != (EXIT_STALLED, 0):
            slot_exposed = ((not older and slots_free in (1, 2) and slots_free <= entries_free)
                            or (older and slots_free in (0, 1)
                                and age > slot_stop_age - TIMING_MARGIN))
            entry_exposed = ((not older and entries_free in (1, 2) and entries_free <= slots_free)
                             or (older and entries_free in (0, 1)
                                 and age > entry_stop_age - TIMING_MARGIN))
            near = min([abs(close - r) for r in self.rises] +
                       [abs(close - s["arrival"]) for s in self.sectors if s["stored"]])
            if (slot_exposed or entry_exposed) and near < TIMING_MARGIN:
                sector["notes"].append(f"pass {n} closes {near} clocks from a gate or arrival")
            frees = [abs(close - s["entry_free"]) for s in self.sectors
                     if s["entry_free"] is not None]
            if entry_exposed and frees and min(frees) < RS_MARGIN:
                sector["notes"].append(f"pass {n} closes near an entry free with "
                                       f"{entries_free} entries free")
            if older and slots_free == 0 and abs(age - slot_stop_age) < TIMING_MARGIN:
                sector["notes"].append(f"pass {n} age {age} near the slot stop age")
            if older and entries_free == 0 and abs(age - entry_stop_age) < TIMING_MARGIN:
                sector["notes"].append(f"pass {n} age {age} near the entry stop age")
        if leave is not None:
            sector["exit_reason"], sector["budget_hit"] = leave
            self.contexts.set(sector["context"], close, None)
            self.complete(sector, close)
            self.leave_slot(sector, close)


def sync_result_clock(front):
    """Clock of a fragment's sync result, None when the next read start cut it off.

    A gate that falls before its window opens gives its missed result three clocks after its last
    equalized block.
    """
    if front.sync_clock is None and front.window_clock is None:
        return (front.eq_clocks[-1] if front.eq_clocks else front.gate_end) + MISSED_EARLY_DELAY
    return front.sync_clock


def model_reads(wave, reads, lanes, gain=1, shift=8):
    """Expected results of every read of a scenario.

    reads are dicts with tag, lba, pset (a parameter-set dict), pset_id, rise,
    gate and optionally extended, combine, and split with rise2 and gate2 for the
    second fragment, in time order. Returns (PI codes per clock, list of result
    dicts, scheduler).
    """
    code = jh_ldpc_code.tables()
    reads = [dict(read, pset=jh_pset.committed(read["pset"])) for read in reads]
    windows = []
    for read in reads:
        if read.get("split"):
            first, second = fragment_psets(read["pset"], read["split"])
            windows.append({"rise": read["rise"], "gate": read["gate"], "pset": first})
            windows.append({"rise": read["rise2"], "gate": read["gate2"], "pset": second,
                            "fragment": True})
        else:
            windows.append(read)
    codes, fronts = run_front(wave, windows, lanes, gain, shift)
    starts = [front.start for front in fronts[1:]] + [None]
    fronts = iter(zip(fronts, starts))
    sectors = []
    for read in reads:
        front, next_start = next(fronts)

        # Check the gate length only once a mark is found, as a missed mark ranks above an abort
        if read.get("split"):
            second_front, next_start = next(fronts)
            detection = SplitDetection([front, second_front], code, read["split"])
            front = JoinedFront(detection.fronts)

            # Judge only the second fragment, and only when its own search found a mark. A second
            # gate that falls before its window opens aborts a sector with a mark in the first.
            second = detection.parts[1]
            needed = gate_clocks_placed(second.front.pset, lanes, second.positions[-1])
            if second.front.window_clock is None:
                aborted = detection.kind != "missed"
            else:
                aborted = second.kind != "missed" and read["gate2"] < needed
            last = second.front
        else:
            detection = Detection(front, code)
            needed = gate_clocks_placed(read["pset"], lanes, detection.positions[-1])
            aborted = detection.kind != "missed" and read["gate"] < needed
            last = front

        # A sync result after the next read start is lost, so the read is aborted at that start
        result_clock = sync_result_clock(last)
        cut = next_start is not None and (result_clock is None or result_clock > next_start)
        if cut:
            aborted = True
        front.index = len(sectors)
        asperity = any(f.asperity for f in getattr(detection, "fronts", [front]))
        kinds = [part.kind for part in getattr(detection, "parts", [detection])]
        sector = {
            "tag": read["tag"], "lba": read["lba"], "pset": read["pset"],
            "pset_id": read["pset_id"], "start": front.start, "arrival": detection.arrival_clock,
            "extended": read.get("extended", 0),
            "combine": read.get("combine", 0),
            "front": front, "detection": detection, "asperity": asperity,
            "timing_lost": front.timing_lost, "lost_clock": front.lost_clock,
            "unmarked_fragment": len(kinds) > 1 and "missed" in kinds,
            "sync_missed": detection.kind == "missed" and not cut,
            "secondary": detection.kind == "secondary",
            "clean": detection.clean, "aborted": aborted, "loop": None,
        }
        if not detection.clean and detection.kind != "missed" and not aborted:
            sector["loop"] = SectorLoop(detection, code, lanes)
        sectors.append(sector)

    # Entry contents at loop exit go through RS when the sector completes
    def finish(sector):
        if sector["clean"]:
            info = sector["detection"].info
            flags = None
        else:
            checkpoint = sector["loop"].checkpoints[sector["iterations"] - 1]
            info = checkpoint["hard"][:jh_write.INFO_BITS]
            flags = jh_decoder.erasure_map(code, checkpoint["syndrome"], sector["pset"],
                                           sector["loop"].bit_asperity)
        result = rs_finish(info, sector["lba"], sector["pset"], flags, sector["exit_reason"])
        result["info"] = info
        result["flags"] = flags
        return result

    # Host holds on the read stream delay every packet behind them, and so the entry frees
    holds = [tuple(read["read_hold"]) for read in reads if read.get("read_hold")]
    scheduler = Scheduler(sectors, lanes, holds)
    scheduler.run(finish)

    results = []
    for sector in sorted(sectors, key=lambda s: s["tag"]):
        status = {
            "tag": sector["tag"], "lba": sector["lba"], "pset": sector["pset_id"],
            "code": sector["code"], "cause": CAUSE_NONE, "exit_reason": sector["exit_reason"],
            "budget_hit": sector["budget_hit"],
            "secondary_sync": int(sector["secondary"] and "slot" in sector),
            "asperity": int(sector["asperity"] and "slot" in sector),
            "timing_lost": int(sector["timing_lost"] and "slot" in sector),
            "memory_corrected": 0, "reads": sector.get("reads", 0),
            "iterations": sector["iterations"], "rs_errors": 0, "rs_erasures": 0,
            "unsatisfied": min(sector["unsatisfied"], UNSATISFIED_MAX),
        }
        data = bytes(jh_write.DATA_BYTES)
        if sector["stored"]:
            finish_fields = sector["finish"]
            data = finish_fields["data"]
            status.update(code=finish_fields["code"], cause=finish_fields["cause"],
                          rs_errors=finish_fields["rs_errors"],
                          rs_erasures=finish_fields["rs_erasures"])
        results.append({"status": status, "data": data, "sector": sector,
                        "held": sector.get("held", 0)})
    return codes, results, scheduler


STATUS_FIELDS = [
    ("timing_lost", 1), ("tag", 8), ("lba", 48), ("pset", 2), ("code", 4), ("cause", 2),
    ("exit_reason", 2), ("budget_hit", 1), ("secondary_sync", 1), ("asperity", 1),
    ("memory_corrected", 1), ("reads", 2), ("iterations", 4), ("rs_errors", 6),
    ("rs_erasures", 7), ("unsatisfied", 11),
]
STATUS_BITS = sum(width for _, width in STATUS_FIELDS)
STATUS_DIGITS = -(-STATUS_BITS // 4)


def pack_status(status):
    """jh_status_t as an integer, first field in the top bits."""
    value = 0
    for name, width in STATUS_FIELDS:
        value = (value << width) | (int(status[name]) & ((1 << width) - 1))
    return value


def unpack_status(value):
    fields = {}
    for name, width in reversed(STATUS_FIELDS):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


# Sectors in lock-step

class AdcBatch:
    """Adc over a batch of waveforms of equal length, one row a sector."""

    def __init__(self, waves, lanes, gain=1, shift=8, rises=()):
        waves = np.asarray(waves)
        self.size = waves.shape[1]
        self.points = np.concatenate([waves, np.zeros((waves.shape[0], 1), dtype=waves.dtype)],
                                     axis=1)
        self.rows = np.arange(waves.shape[0])[:, None]
        self.rises = set(rises)
        self.lanes = lanes
        self.gain = gain
        self.shift = shift
        self.codes = []
        self.phase = np.zeros(waves.shape[0], dtype=np.int64)
        self.effective = np.zeros(waves.shape[0], dtype=np.int64)
        self.stride = np.arange(lanes, dtype=np.int64) * (PI_STEPS // 2)

    def clock(self, n):
        assert n == len(self.codes)
        effective = self.codes[n - PI_LATENCY] if n >= PI_LATENCY else np.zeros_like(self.phase)
        self.phase = self.phase + ((effective - self.effective + 64) % 128) - 64
        self.effective = effective
        if n in self.rises:
            self.phase = ((effective + 64) % 128) - 64
        index = ((n * self.lanes * PI_STEPS + self.phase) >> 1)[:, None] + self.stride
        odd = (self.phase & 1)[:, None]
        safe = np.where((index >= 0) & (index < self.size), index, self.size)
        after = np.where((index >= -1) & (index + 1 < self.size), index + 1, self.size)
        point = self.points[self.rows, safe].astype(np.int64)
        twice = np.where(odd == 1, point + self.points[self.rows, after], 2 * point)
        return np.clip((twice * self.gain + (1 << self.shift)) >> (self.shift + 1), ADC_MIN,
                       ADC_MAX)


class EarlyDetectorBatch(EarlyDetector):
    """EarlyDetector over a batch of window streams that grow together."""

    def __init__(self, pset, lanes, batch):
        super().__init__(pset, lanes)
        self.buffer = np.zeros((batch, SLOT_CAPACITY), dtype=np.int64)

    @property
    def samples(self):
        return self.buffer[:, :self.count]

    def push(self, block):
        block = np.asarray(block, dtype=np.int64)
        width = block.shape[1]
        if self.count + width > self.buffer.shape[1]:
            self.buffer = np.concatenate([self.buffer, np.zeros_like(self.buffer)], axis=1)
        self.buffer[:, self.count:self.count + width] = block
        self.count += width

    def _ready(self, window):
        last = window * self.lanes + self.lanes + EARLY_TAIL - 1 + METRIC_REACH
        return self.ended or last < self.count

    def _run(self, first):
        assert self._ready(first), f"early window {first} decided before its samples arrived"
        blocks = -(-self.count // self.lanes)
        last = first
        while last + 1 < blocks and self._ready(last + 1):
            last += 1
        lanes = self.lanes
        low = max(0, first * lanes - EARLY_WARMUP)
        stop = last * lanes + lanes + EARLY_TAIL
        metric = jh_viterbi.metric_range(self.buffer, low, stop, self.target, self.a, self.b,
                                         count=self.count)

        # Windows that start at position 0 run alone, every sector's together
        batch = []
        for n in range(first, last + 1):
            start = n * lanes - EARLY_WARMUP
            if start < 0:
                length = n * lanes + lanes + EARLY_TAIL
                bits = jh_viterbi.decide_windows(metric[:, -low:length - low], self.corr)
                self.decided[n] = bits[:, n * lanes:n * lanes + lanes].astype(np.int64)
            else:
                batch.append(n)
        if batch:
            starts = np.array(batch) * lanes - EARLY_WARMUP - low
            positions = starts[:, None] + np.arange(EARLY_WARMUP + lanes + EARLY_TAIL)[None, :]
            bits = jh_viterbi.decide_windows(metric[:, positions], self.corr)
            for row, n in enumerate(batch):
                self.decided[n] = bits[:, row, EARLY_WARMUP:EARLY_WARMUP + lanes].astype(np.int64)


def run_front_batch(waves, reads, lanes, gain=1, shift=8, tail_clocks=200):
    """run_front over a batch of sectors, each with one read of its own waveform.

    waves holds one waveform a row and reads one read a row. Every read must have the same
    rise, gate and parameter set. Returns (PI codes as a (B, clocks) array, list of ReadFront),
    equal row by row to run_front(waves[b], [reads[b]], lanes).
    """
    waves = np.asarray(waves)
    batch = waves.shape[0]
    read = reads[0]
    assert len(reads) == batch
    assert all((r["rise"], r["gate"], r["pset"]) == (read["rise"], read["gate"], read["pset"])
               for r in reads), "the reads of a batch differ in gate or parameter set"
    fronts = [ReadFront(0, r, lanes) for r in reads]
    for front in fronts:
        front.detector = None
    pset = read["pset"]
    start, gate_end = read["rise"] + GATE_DELAY, read["rise"] + read["gate"]
    adc = AdcBatch(waves, lanes, gain, shift, rises=[read["rise"]])
    latency = jh_frontend.EARLY_LATENCY[lanes]
    fe = jh_frontend.FrontEndBatch(pset, lanes, batch)
    tr = jh_frontend.TimingRecoveryBatch(pset, lanes, batch)
    detector = EarlyDetectorBatch(pset, lanes, batch)
    pending = {}
    current = False
    asperity = np.zeros(batch, dtype=bool)
    lost_clock = np.full(batch, -1, dtype=np.int64)
    blocks, block_clocks, block_flags = [], [], []
    early, early_clocks, eq, eq_clocks = [], [], [], []
    window_clock = end_clock = loops_end = None
    sync_kind = np.zeros(batch, dtype=np.int64)
    sync_origin = np.zeros(batch, dtype=np.int64)
    sync_clock = np.full(batch, -1, dtype=np.int64)
    for n in range(gate_end + tail_clocks):
        samples = adc.clock(n)
        rd_start = n == start
        current = current or rd_start
        gate = current and read["rise"] <= n < gate_end

        # Early decisions due in this clock
        window = pending.pop(n, None)
        early_bits = None
        if window is not None:
            early_bits = detector.bits(window)
            early.append(early_bits)
            early_clocks.append(n)

        y = fe.clock(rd_start=rd_start, gate=gate, adc=samples, early_valid=window is not None,
                     early_bits=early_bits, hold=tr.hold(n))
        if y is not None and current:
            eq.append(y)
            eq_clocks.append(n)
        if current and not rd_start:
            asperity |= fe.asperity
            lost = np.asarray(getattr(tr, "timing_lost", False), dtype=bool)
            lost_clock[(lost_clock < 0) & lost] = n
        ended_before = tr.ended
        code, window_start, window_active, sync = tr.clock(
            rd_start=rd_start, eq_valid=y is not None, eq=y, early_valid=window is not None,
            early_bits=early_bits, asperity=fe.asperity)
        adc.codes.append(code)

        # Window stream into the detector
        if window_start:
            window_clock = n
        if window_active:
            pending[n + latency] = len(blocks)
            blocks.append(y)
            block_clocks.append(n)
            block_flags.append(fe.asperity)
            detector.push(y)
        if current and tr.ended and not ended_before and end_clock is None:
            end_clock = n
            detector.end()
            loops_end = (fe.taps >> jh_frontend.TAP_FRACTION, fe.gain, fe.base, tr.freq, tr.phi)
        if sync is not None and current:
            mask, kinds, origins = sync
            new = mask & (sync_clock < 0)
            sync_kind[new] = kinds[new]
            sync_origin[new] = origins[new]
            sync_clock[new] = n

    # One ReadFront a sector, with the lists that run_front gives
    codes = np.stack(adc.codes, axis=1)
    eq_all = np.concatenate(eq, axis=1) if eq else np.zeros((batch, 0), dtype=np.int64)
    blocks_all = np.stack(blocks, axis=1) if blocks else np.zeros((batch, 0, lanes), np.int64)
    flags_all = np.stack(block_flags, axis=1) if block_flags else np.zeros((batch, 0), bool)
    early_all = np.concatenate(early, axis=1) if early else np.zeros((batch, 0), dtype=np.int64)
    for row, front in enumerate(fronts):
        front.eq = eq_all[row].tolist()
        front.eq_clocks = list(eq_clocks)
        front.blocks = blocks_all[row].tolist()
        front.block_clocks = list(block_clocks)
        front.block_flags = [bool(flag) for flag in flags_all[row]]
        front.early = early_all[row].tolist()
        front.early_clocks = list(early_clocks)
        front.asperity = bool(asperity[row])
        front.timing_lost = bool(lost_clock[row] >= 0)
        front.lost_clock = int(lost_clock[row]) if lost_clock[row] >= 0 else None
        front.window_clock = window_clock
        front.end_clock = end_clock
        if sync_clock[row] >= 0:
            front.sync = (jh_frontend.MARK_KINDS[int(sync_kind[row])], int(sync_origin[row]))
            front.sync_clock = int(sync_clock[row])
        if loops_end is not None:
            taps, fe_gain, base, freq, phi = loops_end
            front.loops_end = {"taps": taps[row].tolist(), "gain": int(fe_gain[row]),
                               "base": int(base[row]), "freq": int(freq[row]),
                               "phi": int(phi[row])}
    if window_clock is None:
        assert gate_end - start <= window_opens(pset, lanes), "the window never opened"
    else:
        assert end_clock is not None, "the stream never ended"
        assert len(early) == len(blocks)
    return codes, fronts
