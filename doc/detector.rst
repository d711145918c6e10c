Detector
========

Viterbi detector
----------------

jh_vit turns the equalized samples of a read into NRZ decisions as they
arrive. It has a 16-state trellis over the five-tap target of the parameter
set, with the matched-filter metric and the two integer whitening parameters
``vit_a`` and ``vit_b``, after Section IV (Fig. 6) of "Architecture and
Implementation of a First-Generation Iterative Detection Read Channel". Two
detectors share one matched-filter front: a short-window pipeline gives early
decisions to the timing loop and the LMS, and block-parallel radix-4 engines
over overlapped 128-bit windows give the final decisions. From the final decisions the unit gathers the info bits of
the codeword and accumulates its LDPC syndrome, so a sector whose Viterbi
decisions satisfy every check is known to be clean one clock after its last
bit.

Every number below is exact. The decisions are a deterministic function of
the samples and of the parameter set, so you can reproduce them bit for bit
in a model. L is 8 in the large build and 4 in the small one.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``rd_start_i``
     - in
     - Starts a read. Drops the early decisions still due and lets the final
       decisions of the previous window drain. Pulsed once per read before
       the window start
   * - ``rd_fragment_i``
     - in
     - Starts the second fragment of a split sector, in place of
       ``rd_start_i``
   * - ``rd_sector_i``
     - in
     - Sector of the read. Only ``split`` and ``split_bit`` are used, stable
       like ``pset_i``
   * - ``flush_i``
     - in
     - Returns the unit to idle and drops every decision in flight
   * - ``pset_i``
     - in
     - Parameter set of the read, stable from its ``rd_start_i`` to the next
       ``rd_start_i``
   * - ``eq_valid_i``, ``eq_sample_i``
     - in
     - L equalized samples a clock, lane 0 earliest
   * - ``window_start_i``
     - in
     - Marks the block that holds stream position 0 (lane 0)
   * - ``window_active_i``
     - in
     - High while the samples belong to the window
   * - ``sync_valid_i``, ``sync_i``
     - in
     - Sync search result with the origin of written codeword bit 0
   * - ``early_valid_o``, ``early_bits_o``
     - out
     - Early decisions, L a clock, lane 0 earliest
   * - ``hard_valid_o``, ``hard_bits_o``
     - out
     - Final decisions in stream order from position 0, L a clock
   * - ``hard_first_o``
     - out
     - High with the first ``hard_valid_o`` pulse of a sector. The second
       fragment of a split sector does not raise it
   * - ``info_valid_o``, ``info_index_o``, ``info_word_o``
     - out
     - 64 info bits in codeword order, bit j is info bit 64 x index + j
   * - ``info_first_o``
     - out
     - High with the first ``info_valid_o`` pulse of a sector
   * - ``syndrome_valid_o``, ``syndrome_zero_o``
     - out
     - One pulse per sector, zero when all 1,536 checks are satisfied

Sample stream
~~~~~~~~~~~~~

A block is a clock with ``eq_valid_i`` high and either ``window_start_i`` or
``window_active_i`` high. The block with ``window_start_i`` holds stream
positions 0 to L-1, and each later block holds the next L positions, lane 0
first. Blocks without ``eq_valid_i`` are simply absent, so gaps in the valid
signal delay the outputs but never change them. The stream ends at the first
clock after the window start in which ``window_active_i`` is low. If it holds
N blocks, the sample y[q] is the received sample for 0 <= q < N x L and zero
for q < 0 and for q >= N x L. At the end of the stream the unit goes on
deciding with zero samples of its own until every received position is
decided. How a window that is still draining meets the next read is given
under `Reads at full rate`_.

Both ``hard_valid_o`` and ``early_valid_o`` pulse exactly N times per window,
and the decision for position p is bit p mod L of pulse p / L. A decision bit
1 means a positive written bit (x = +1) and 0 means x = -1.

Matched-filter input
~~~~~~~~~~~~~~~~~~~~

Let g[0..4] be ``pset_i.target`` (7-bit signed, g[i] = 0 outside 0..4) and let
a and b be ``vit_a`` and ``vit_b`` (4-bit signed). The whitening filter is
w = (16, a, b). All arithmetic is on unbounded integers unless a saturation is
named, and ``>>>`` is an arithmetic right shift (floor division by a power of
two).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Range
   * - Whitened sample
     - u[q] = 16 y[q] + a y[q-1] + b y[q-2]
     - 14 bits signed
   * - Detector target
     - h[i] = 16 g[i] + a g[i-1] + b g[i-2], i = 0..6
     - 13 bits signed
   * - Matched filter
     - m[p] = sum over i = 0..6 of h[i] u[p+i]
     - 27 bits signed
   * - Metric input
     - M[p] = m[p] >>> 8, saturated to [-131072, 131071]
     - 18 bits signed
   * - Correlation
     - R[d] = sum over i of h[i] h[i+d], d = 1..4
     - 26 bits signed
   * - Correlation term
     - C[d] = R[d] >>> 8
     - 18 bits signed

The trellis state before position p is s = 8 b[p-1] + 4 b[p-2] + 2 b[p-3] +
b[p-4], where b is the decision bit and x = 2b - 1. For each state the unit
forms Q[s] = C[1] x[p-1] + C[2] x[p-2] + C[3] x[p-3] + C[4] x[p-4]. The branch
metric of bit p is

  lambda[p] = x[p] (M[p] - Q[s])

and the detector looks for the path with the largest sum. This is the
matched-filter (Ungerboeck) form of the Euclidean metric on the whitened
samples, with the constant R[0] term dropped. Its correlation stops at lag 4,
which is what keeps the trellis at 16 states. With a = b = 0 it is exactly the
maximum-likelihood metric for white noise on target g. With whitening, the
lag 5 and 6 correlation terms of h are ignored, so a setting with large a or
b on a target with large g[3] or g[4] can miss even on clean samples. Check a
new setting on clean data before you use it.

Radix-4 step
~~~~~~~~~~~~

Every step decides two positions, p and p+1, with p even. The new state s' =
8 b[p+1] + 4 b[p] + 2 b[p-1] + b[p-2] has the four predecessors s = 4 (s' mod
4) + j for j = 0..3, and the state after bit p is s_mid = 8 b[p] + 2 (s' mod
4) + (j >>> 1). The candidate metric of predecessor j is

  P[s] + x[p] (M[p] - Q[s]) + x[p+1] (M[p+1] - Q[s_mid])

and P[s'] is the largest candidate. On equal candidates the lowest j wins.
The survivor of s' is the survivor of the winning s followed by b[p] and
b[p+1]. Path metrics are kept modulo 2^25 and compared through the sign of
their difference, which gives the exact integer result because the spread of
the metrics stays below 2^23. A model can use plain integers.

A window starts with every path metric at zero and ends by taking the state
with the largest metric, the lowest state number on ties. The decisions of
the window are that state's survivor.

Final decisions
~~~~~~~~~~~~~~~

Window k (k = 0, 1, 2, ...) decides positions 64k to 64k+63. It runs radix-4
steps from position max(0, 64k-32) up to position 64k+95 (the last step
decides 64k+94 and 64k+95), so it has a warm-up of 32 positions (none for
window 0) and a tail of 32 positions. Only the 64 middle decisions leave the
window. Windows go to L + 1 engines in turn, and the turn carries on from one
stream to the next, so the first window of a stream goes to the engine after
the one that took the last window of the previous stream. Each engine takes
one radix-4 step a clock.

The overlap makes the windows almost invisible. With noise that gives a
full-length Viterbi about one error in 100 bits, the final decisions differ
from the full-length decisions in fewer than one bit in 1,000, and the
testbench holds them to that limit.

Early decisions
~~~~~~~~~~~~~~~

Early window n decides positions nL to nL+L-1. It runs radix-4 steps from
position max(0, nL-16) up to position nL+L+7, so it has a warm-up of 16
positions and a tail of 8, and otherwise follows the same rules as a final
window. The early windows flow through a pipeline of (L+24)/2 radix-4 stages
that advances one stage a block. A shorter warm-up or tail gives wrong early
decisions on clean samples for some targets (a warm-up of 8 fails on
(16, 32, 16, 0, 0), a tail of 4 on (6, 20, 24, 12, 2)).

Written bits
~~~~~~~~~~~~

The origin o is ``sync_i.origin`` of the first ``sync_valid_i`` of the window
whose ``missed`` bit is low. Written codeword bit w sits at stream position
o + w, plus ``mark_len`` when w >= ``secondary_offset``. Stream positions
outside the codeword (preamble, marks, postamble) are decided and sent on
``hard_bits_o`` like any other, and only codeword positions go to the info
gatherer and the syndrome.

The written order maps to codeword order through the pair offsets of the
code package. Group gr holds the first six (gr < 78) or five (gr >= 78)
offsets of ``PAIR_OFFSET``. The position at a pair offset carries parity bit
2j and the next position parity bit 2j+1, where j counts pairs in written
order. Every other position carries the next info bit.

Info words
~~~~~~~~~~

Info bits are packed in codeword order, 64 to a word, and word i leaves with
``info_index_o`` = i as soon as its last bit is decided. A complete codeword
gives 528 words.

Syndrome
~~~~~~~~

Info bit k belongs to block column k / 256 at row k mod 256, and parity bit i
to block column 132 + i / 256 at row i mod 256. With c the 256 bits of a block
column and s the shift of its circulant in block row r, check t of block row
r takes bit c[(t + s) mod 256]. The unit XORs every column into its three
block rows as the column completes, and ``syndrome_zero_o`` is high when all
1,536 checks are zero.

``syndrome_valid_o`` pulses once per sector, which is once per window except
for a split sector. For a complete codeword it
pulses one clock after the ``hard_valid_o`` pulse that carries written bit
35,327. If the stream ends first, it pulses after the last decision with
``syndrome_zero_o`` low.

The detector cannot go back to bits it has already released, so the origin
is used only if ``sync_valid_i`` arrives before the final decision of
position o enters the info gatherer. The gatherer sees a decision 7 clocks
before it shows on ``hard_valid_o``, which is about 70 clocks after its
sample arrived. That holds for a primary mark found by the
early decisions, so the read gate needs no time past a fragment's primary
mark for its info words to be gathered. Even when the gate falls one clock
after the last mark bit reaches the ADC input, the sync result comes at least
16 clocks before the final decision of position o. A sector found only on its secondary mark (or a missed sync)
gives no info words and a syndrome pulse with ``syndrome_zero_o`` low at the
end of the stream, which sends it to the iterative loop. Only the first
``sync_valid_i`` of a window with ``missed`` low is taken, and only a primary
origin is used. A fragment of a split sector placed by its secondary mark
therefore gives no info words even when its origin comes in time, so that a
sector is clean only when both fragments find their primary marks.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Latency after the block that carries the position
   * - Early decisions
     - 23 clocks (large), 20 clocks (small)
   * - Final decisions
     - at most 78 clocks (large), 75 clocks (small)
   * - Syndrome
     - one clock after the last codeword bit on ``hard_valid_o``

The latencies are counted from the clock in which the block is presented to
the clock in which its decisions are on the output, and they hold when
``eq_valid_i`` is high every clock. A stream that starts soon after the
previous one can have its final decisions later, as given under
`Reads at full rate`_. Gaps in ``eq_valid_i`` hold the early
pipeline, so its latency then grows by the gaps. The unit accepts a block
every clock and has no back-pressure.

Reads at full rate
~~~~~~~~~~~~~~~~~~

The last final decisions of a window leave up to 78 (75) clocks after its
last block, so at full rate they are still in flight when the next read
starts. Every stream carries its own tag through the matched filter, the
engines and the decision path, so a window start never drops the work of an
earlier stream, whatever the gap to it. Up to three streams can be in
flight: a read that still drains and both fragments of a split read whose
first fragment is short. Each stream ends as it would with no read after it,
and its final decisions, info words and syndrome pulse keep their values.

``rd_start_i`` drops the early decisions that are not yet out. An early
decision due in the clock of ``rd_start_i`` still leaves, and none of the
previous window leaves after it. The window start of a second fragment drops
the early decisions of the first fragment in the same way. The unit keeps its
own copy of the sample filter and of the detector terms of the parameter set
for the streams in flight, and the framing (``mark_len`` and
``secondary_offset``) of every window is taken at its window start, so
``pset_i`` can change with ``rd_start_i``. This holds also when
``rd_start_i`` comes with the last block of the previous stream.

A window can start in any clock after the previous stream ended. The zero
blocks that finish the previous stream in the matched filter go through in
the clocks that the new stream leaves free, so the early decisions of the new
window still leave exactly ``EARLY_LATENCY`` clocks after each block. The
streams never interleave on the outputs. The first final decision and the
first info word of a stream follow the last ones of the previous stream, and
the previous stream's syndrome pulse comes no later than the first
``hard_valid_o`` pulse of the next one.

An engine needs 64 clocks for a window, and at full rate the windows of one
stream keep L engines busy. The unit has L + 1 engines (9 large, 5 small), so
every engine is free again at least 64 / L clocks before its next window
arrives, also when that window belongs to the next stream. The outputs stop
the last window of a stream at the stream's last block, so they keep up as
well. No window waits, and the final decisions of every read leave within the
latency of the timing table for any gap and any window setting, however many
reads follow one another at full rate.

Split sectors
~~~~~~~~~~~~~

A split sector arrives as two windows. The first follows ``rd_start_i`` and
the second follows ``rd_fragment_i``. Each window is its own stream for the
trellis, so its final and early decisions are exactly those of a window read
alone, and both leave on ``hard_valid_o`` in stream order. The codeword, the
info words and the syndrome run on across the gap.

The first window holds written bits 0 to ``split_bit`` - 1 and ends without a
syndrome pulse. In the second, the origin o is the stream position of written
bit ``split_bit``, as the timing loop gives it, and written bit w >=
``split_bit`` sits at stream position o + w - ``split_bit``, plus
``mark_len`` when ``secondary_offset`` >= ``split_bit`` and w >=
``secondary_offset``. Info and parity bits are numbered from the split, so
the word that holds the split is completed by the second window, and the
single syndrome pulse follows the second window's last codeword bit.

In the sector buffer the same rule places the second fragment. With B =
``mark_len`` + ``split_bit``, plus ``mark_len`` again when
``secondary_offset`` < ``split_bit`` because the second mark then lies in
the first fragment, frame position q >= B holds stream position o + q - B of
the second fragment. Frame positions below B come from the first fragment
and its own origin, o - ``mark_len`` + q. A fragment in which no mark was
found is erased, so its positions hold sample 0, read count 0 and hard bit 0
and the SISO gives them L_s = 0.

A fragment without a usable origin gives no codeword bits. The sector then
closes with ``syndrome_zero_o`` low, the info words of the other fragment
still leave, and a word across the split holds zeros for the bits of a
missing first fragment. ``info_first_o`` goes with the first info word that
leaves, whichever fragment gives it.

Short streams
~~~~~~~~~~~~~

A read gate that falls just after the search window opens leaves a stream of
a few blocks. Its decisions, zero padded as for any stream, and its syndrome
pulse with ``syndrome_zero_o`` low leave as usual. An engine whose window
starts past the end of such a stream is freed without a step.

SISO detector
-------------

jh_siso runs one soft-output pass over a sector held in a sample slot. It
reads the samples, the current hard path and the decoder's prior through the
SISO port of the sector buffer, S positions a clock, and writes back a new
hard path and the SISO extrinsic L_s at the same positions. It follows the
error-event design of "Architecture and Implementation of a First-Generation
Iterative Detection Read Channel", Section V. The residual between the
samples and the expected signal of the hard path feeds a bank of error-event
filters, each filter gives the cost of changing the hard path by its event,
and the LLR of a bit is the best cost of a path that keeps the bit less the
best cost of a path that flips it. S is 32 in the large build and 16 in the
small one.

Every number below is exact, so you can reproduce every L_s and hard bit in a
model. All arithmetic is on integers. The widths given are wide enough that
no intermediate value wraps, and only the saturations that are named take
effect. ``floor(v / 64)`` is an arithmetic right shift by 6.

The SISO uses the equalizer target ``target`` of the parameter set as its own
target, because the LMS loop of the front end already shapes the samples to
that target, so the residual of the hard path is the equalizer error that the
event filters are matched to. The auxiliary density filter of Section IV of the
same paper is therefore not built, and the parameter set has no field for it.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in, out, in
     - One pass command (slot, LLR context, parameter set, iteration).
       ``cmd_ready_o`` is high only while the unit is idle
   * - ``done_o``
     - out
     - One pulse per accepted command, one clock after the last write
   * - ``flush_i``
     - in
     - Abandons the pass. The unit is idle on the next clock and gives no
       ``done_o`` for it
   * - ``psets_i``
     - in
     - Parameter sets. The named set is copied when the command is accepted
   * - ``read_o``, ``slot_o``, ``context_o``, ``read_position_o``
     - out
     - Block read at frame position ``read_position_o`` (a multiple of S)
   * - ``read_valid_i`` and the read data
     - in
     - The block, exactly 2 clocks after ``read_o``. Lane i is frame
       position ``read_position_o`` + i
   * - ``write_o``, ``write_position_o``, ``write_hard_o``,
       ``write_extrinsic_o``
     - out
     - New hard bits and L_s for the S positions from ``write_position_o``

Frame positions
~~~~~~~~~~~~~~~

The SISO addresses a sector by frame position. Frame position 0 is the first
bit of the primary mark in the slot, and the frame follows the written order
of the sector with both marks in place. With ML = ``mark_len`` and SO =
``secondary_offset``, frame position q holds:

.. list-table::
   :header-rows: 1

   * - Frame positions
     - Contents
   * - 0 to ML-1
     - primary mark bit ML-1-q of ``mark_primary``
   * - ML to ML+SO-1
     - written codeword bit w = q - ML
   * - ML+SO to 2 ML+SO-1
     - secondary mark bit 2 ML+SO-1-q of ``mark_secondary``
   * - 2 ML+SO to 2 ML+35,327
     - written codeword bit w = q - 2 ML
   * - from 2 ML+35,328
     - tail (postamble)

A pass covers F = 2 ML + 35,332 frame positions (the codeword, both marks and
four tail positions) in B = ceil(F / S) blocks. Block k is read and written at
frame position k S, in increasing order, each exactly once, so the last block
can reach a few positions past the frame, which are tail. The buffer maps a
frame position to its place in the slot and, for codeword bits, to the
codeword index of the LLR context. The prior that it returns at mark and tail
positions is never used, and the L_s written there is 0.

Bit classes
~~~~~~~~~~~

Each position of a block gets one class, in this order of precedence:

#. Known. A mark bit, or a pad bit of the info field. A written codeword bit
   is a pad bit when it is an info bit with info index k >= 12 (2,747 +
   ``rs_parity``), and its known value is k mod 2.
#. Tail. Any position from 2 ML + 35,328 on.
#. Erased. A codeword bit with ``asperity_i`` set or ``count_i`` = 0.
#. Free. Every other codeword bit.

Only free bits are ever flipped by an event.

Input values
~~~~~~~~~~~~

For a frame position q, r[q] is ``sample_i`` (10 bits signed), c[q] is
``count_i`` (0 to 4), L[q] is ``prior_i`` (6 bits signed), and b[q] is
``hard_i``. L[q] is taken as 0 at every position when ``cmd_i.iteration`` is
0, because the LLR context still holds another sector's values then.

The working path is x[q] = 2 v - 1, where v is the known value at a known
position and b[q] everywhere else (x = +1 is bit 1). Let g[0..4] be
``target`` (7 bits signed).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Range
   * - Expected signal
     - y[q] = sum over i = 0..4 of g[i] x[q-i]
     - 10 bits signed
   * - Residual
     - n[q] = 0 when ``asperity_i`` is set or c[q] = 0, otherwise
       r[q] - c[q] y[q]
     - 12 bits signed
   * - Matched residual
     - m[p] = sum over i = 0..4 of g[i] n[p+i]
     - 21 bits signed

Positions before frame position 0 and after the last block never reach a
result, because every event that is evaluated lies inside the codeword. A
model can take x = -1 and n = 0 there.

Events
~~~~~~

An event e of length len changes the hard path at the positions where e is
not zero. The SISO has EVENT_FILTERS = 8 events in two banks:

.. list-table::
   :header-rows: 1

   * - Index
     - Bank
     - Event e[0..len-1]
   * - 0
     - short
     - +1
   * - 1
     - short
     - +1 -1
   * - 2
     - short
     - +1 -1 +1
   * - 3
     - short
     - +1 0 +1
   * - 4
     - long
     - +1 -1 +1 -1
   * - 5
     - long
     - +1 -1 +1 -1 +1
   * - 6
     - long
     - +1 -1 +1 -1 +1 -1
   * - 7
     - long
     - +1 -1 0 +1 -1

Event index ε is enabled when bit ε of ``event_enable`` is set, and for the
long bank (ε >= 4) only while ``cmd_i.iteration`` < ``long_filter_off``.

An event ε placed at start j flips positions j+k for every k with e[k] != 0.
It is valid when it is enabled, every flipped position is free, and
x[j+k] = x[j] e[k] for every flipped k. So the event's sign follows the hard
path at its first bit, and the rest of the hard path must match the pattern.

Event cost
~~~~~~~~~~

For a valid event ε at start j:

.. list-table::
   :header-rows: 1

   * - Term
     - Definition
   * - Filter output
     - F = sum over k of e[k] m[j+k]
   * - Event energy
     - G = sum over t = 0..len+3 of (sum over k of e[k] g[t-k])^2, with
       g[i] = 0 outside 0..4. It depends only on the target
   * - Read weight
     - w = the smallest c over the flipped positions (1 to 4)
   * - Transition change
     - D = T' - T, where T counts the positions p = j..j+len with
       x[p-1] != x[p], and T' counts the same after the flip
   * - Bias
     - β = ``event_bias[ε]`` (0 to 15)
   * - Prior cost
     - P = - sum over flipped k of x[j+k] L[j+k]

The cost is

  cost = floor((w G + x[j] F) / 64) + P + (-w β if D > 0, +w β if D < 0, 0 if
  D = 0)

It is the change of the path metric, in LLR units, when the hard path is
replaced by the flipped one: positive is worse. The bias favours a path with
more transitions, because a detection error tends to lose transitions. The
channel term comes from the squared distance (w G + x[j] F)·4 scaled by 1/256,
which suits a target whose taps sum to about 64. Read counts scale the energy
and the bias, and the filter and the prior are not scaled, because the
samples of a combined read are sums of its reads. The cost needs 20 bits
signed.

Bit LLR
~~~~~~~

An event ε at start j covers bit q when j <= q <= j+len-1. For a free bit q:

* the flip set holds every valid event that covers q with e[q-j] != 0;
* the retain set holds every other valid event whose start j lies in
  q-6 <= j <= q+5, so it contains every event that does not flip q but flips
  a bit that some event of the flip set also flips.

The retain set is this wide because an error next to q lowers the cost of the
events that flip q together with it. Those events only compare fairly against
the event that corrects the neighbour alone.

Fmin is the smallest cost in the flip set, and Rmin is the smaller of 0 and
the smallest cost in the retain set (the 0 stands for the hard path itself).
Then λ = Fmin - Rmin, or λ = 127 when the flip set is empty, and λ is
saturated to -127 .. +127.

.. list-table::
   :header-rows: 1

   * - Output
     - Free bit
     - Erased bit
     - Known bit
     - Tail
   * - New hard bit
     - b[q] when λ >= 0, the complement of b[q] when λ < 0
     - 1 when L[q] < 0, 0 when L[q] > 0, b[q] when L[q] = 0
     - the known value
     - b[q]
   * - L_s
     - sat(LLR - L[q]), with LLR = λ when b[q] = 0 and -λ when b[q] = 1
     - 0
     - 0
     - 0

sat() saturates symmetrically to -31 .. +31. A positive LLR means bit 0, as in
the decoder, and the LLR is a posterior: its sign gives the new hard bit
(ties keep the old one), and only L_s = LLR - L_d goes to the decoder.

Pass timing
~~~~~~~~~~~

The unit reads one block a clock without a gap and needs no back-pressure on
the read port. Each block is written once the block after it has been read,
so the unit runs one block of zeros past the frame through its pipeline
without a read. With the command accepted in cycle a, block k is read in cycle
a + 9 + k and written in cycle a + 28 + k, and ``done_o`` is high in cycle
a + 28 + B. The first read waits eight clocks after acceptance, while the unit
derives the frame layout and starts on the event energies.

.. list-table::
   :header-rows: 1

   * - Build
     - B at ``mark_len`` = 24
     - ``done_o`` after acceptance
     - ``SISO_CLOCKS``
   * - Large
     - 1,106
     - 1,134 clocks
     - 1,150
   * - Small
     - 2,212
     - 2,240 clocks
     - 2,300

A flush abandons the pass at once. Reads that are still in flight in the
buffer are ignored, nothing more is written, and the unit can take a new
command in the next cycle. ``cmd_ready_o`` is low in reset and while
``flush_i`` is high.
