Front end and timing recovery
=============================

The read front end (``jh_fe``) turns the ADC samples of a read into equalized
samples for the Viterbi detector. It removes the baseline, applies a gain and
filters with a 16-tap FIR that adapts to the target of the parameter set.
Timing recovery (``jh_tr``) drives the phase-interpolator code from the same
equalized samples, opens the sync search window and finds the sync marks on
the early decisions of ``jh_vit``.

Every operation below is on integers and is exact, so you can reproduce the
equalized samples and the PI code of a read clock by clock. ``>>>`` is an
arithmetic right shift (floor division by a power of two), ``sat(v, lo, hi)``
clamps v to [lo, hi], and ``sgn(v)`` is +1 for v >= 0 and -1 otherwise. L is
8 in the large build and 4 in the other builds. A decision bit d maps to the
symbol s(d) = 2d - 1. Target taps g[0..4] are ``pset.target`` as 7-bit signed
values.

Build constants
---------------

.. list-table::
   :header-rows: 1

   * - Constant
     - Large
     - Small, proof
     - Meaning
   * - ``FE_LATENCY``
     - 4
     - 4
     - Clocks from ``adc_sample_i`` to ``eq_sample_o``
   * - ``EARLY_LATENCY``
     - 23
     - 20
     - Clocks from an equalized block to its early decisions in ``jh_vit``
   * - ``PI_LATENCY``
     - 4
     - 4
     - Clocks from a PI code to the ADC samples taken at it
   * - ``ZPS_FIRST``, ``ZPS_LAST``
     - 32, 55
     - 16, 47
     - Gate positions that the zero-phase start measures
   * - ``ZPS_CLOCKS``
     - 11
     - 11
     - Clocks from the last measured block to the PI code jump
   * - ``PREAMBLE_GUARD``
     - 4
     - 4
     - Preamble bits next to the mark that acquisition does not use

Front end
---------

Sector state
~~~~~~~~~~~~

``rd_start_i`` loads the loop state and clears the sample history at the end
of its clock. A block that arrives in the same clock, as it does when the gate
rises with ``rd_start_i``, takes B = 0 in its baseline step and the loaded
values in the later steps.

Loop updates of the previous read that are still in the adaptation pipeline
at ``rd_start_i`` are dropped. An update due at the end of the
``rd_start_i`` clock is overwritten by the load, and every later one is
discarded, together with the delay line and the early decisions of that clock.
A read therefore starts from exactly the loaded values and adapts only on the
early decisions of its own blocks. Blocks of the previous read that are still
in the sample path finish their steps and leave in the three clocks after
``rd_start_i``, but they change no state of the new read. They stay out of its
FIR history and delay line and leave P and C as the start cleared them, so the
FIR and LMS terms of the new read see zeros before its block 0. ``jh_tr`` drops
these blocks, and no early decision may arrive for them.

``flush_i`` also acts at the end of its clock, but it drops the blocks in the
sample path too. The blocks that arrived in the flush clock and in the three
clocks before it never leave. Every delay-line entry, early decision and loop
update in flight is discarded, including an update due at the end of the
flush clock and the early decisions of that clock. The FIR history, the
decision history, P and C are cleared, while B, G and W keep their values
until the next ``rd_start_i`` loads them. A gate that is still high after the
flush clock gives blocks again from the next clock, which start from the
cleared histories and the kept loops.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Value at ``rd_start_i``
     - Meaning
   * - B
     - 16 bits signed
     - 0
     - Baseline estimate, 1/256 ADC step
   * - G
     - 16 bits unsigned
     - 16,384
     - Gain, 1.0 = 16,384
   * - W[i], i = 0..15
     - 22 bits signed
     - ``fir_init[i]`` x 4,096
     - FIR tap i with 12 fraction bits
   * - FIR history
     - 15 samples
     - 0
     - The last 15 gain outputs x
   * - Decision history
     - 4 bits
     - 0
     - The last 4 early decisions
   * - P
     - 1 bit
     - 0
     - The last block through the final step was a burst block
   * - C
     - 8 bits unsigned
     - 0
     - Asperity tail count, in blocks

Sample path
~~~~~~~~~~~

Let a be a sample of the block on ``adc_sample_i`` in clock n, taken while
``rd_gate_i`` is high. The block passes three steps, each with the register
values of the clock in which it runs:

#. Baseline, in clock n: z = a - (B >>> 8), 9 bits signed.
#. Gain, in clock n + 1: x = sat((z * (G >>> 6)) >>> 6, -128, 127).
#. FIR, in clock n + 2: f = sum over i = 0..15 of (W[i] >>> 12) * x[p - i],
   where x[p] is the gain output of the sample itself and x[p - i] the one i
   positions earlier. The equalized sample is
   y = sat(f >>> 7, -128, 127).

Tap 0 multiplies the newest sample, so a coefficient of 128 on tap i alone
delays the samples by i positions at a gain of 1.0, and an equalized step is
four ADC steps. The samples of clock n leave on ``eq_sample_o`` in clock
n + 4 with ``eq_valid_o`` high. Clocks with ``rd_gate_i`` low give no output
and do not move the history.

Thermal asperity
~~~~~~~~~~~~~~~~

A thermal asperity shows as a large, slowly decaying shift of the baseline,
far beyond the data signal. The detector works on whole blocks, and
``asperity_o`` carries one flag for the L samples on ``eq_sample_o``.

#. Gain step, clock n + 1: the block sum is S = sum over k of z[k], using the
   baseline-corrected samples of the block. The block is over the threshold
   when abs(S) > L x ``ta_threshold``, that is, when the mean excursion
   exceeds ``ta_threshold`` ADC steps in either direction.
#. Final step, clock n + 3: the block is a burst block when it is over the
   threshold and either P = 1 or the rest of its run is over the threshold.
   With R = ``ta_run``, the rest of the run is empty for R = 0 and R = 1.
   For R = 2 it is the block in the FIR step of the same clock, and for
   R = 3 it is the blocks in the FIR step and in the gain step of that clock.
   A step without a block is not over the threshold. The flag of the block is
   a = burst or (C != 0), with the C of that clock.
#. At the end of clock n + 3, P takes the burst value of the block, and C
   becomes ``ta_hold`` for a burst block, C - 1 when C != 0, and 0 otherwise.
   Clocks without a block in the final step leave P and C unchanged.

The flag leaves on ``asperity_o`` with the block in clock n + 4, and
``asperity_o`` is low whenever ``eq_valid_o`` is low. A burst therefore needs
``ta_run`` consecutive blocks over the threshold (2 after reset), and a gap in
the read gate breaks a run that has not yet started a burst. The burst is
flagged from its first block on, and the ``ta_hold`` blocks after its last
burst block are flagged as its tail. With a run of 2 or 3, a shorter group of
blocks over the threshold is flagged only inside a tail. P and C are cleared
at the end of a clock with ``rd_start_i`` or ``flush_i``.

The run is at most 3 blocks because the test looks ahead only as far as the
gain step. A longer run would need the samples delayed until the run is
known, which adds latency to every read.

The detector compares the samples before the gain and the FIR, so that the
threshold stays in ADC steps whatever the loops do. The baseline updates of
flagged blocks are skipped (see below), so B does not chase the excursion. With the
reset value of 24, normal data stays well below the threshold at the ADC
scale of the testbench, where a transition peak is 16 ADC steps.

Adaptation
~~~~~~~~~~

The loops adapt only on early decisions. ``jh_vit`` returns the decisions of
the block that left ``eq_sample_o`` in clock t in clock t + ``EARLY_LATENCY``,
with ``early_valid_i`` high and bit k of ``early_bits_i`` deciding lane k.
The front end keeps each block's x and y values in a delay line of
``EARLY_LATENCY`` clocks, so the decisions meet their own samples. The
decisions of the blocks ahead of the search window never arrive, and those
blocks never adapt the loops.

For lane k of such a block, with decision d[k] and the decision history
before it (lane k-1, and the previous block for the first lanes):

* ideal sample: yi[k] = sum over i = 0..4 of g[i] * s(d[k - i])
* error: e[k] = y[k] - yi[k]

Over the L lanes of the block the front end forms

* LMS term for tap i: D[i] = sum over k of e[k] * x[p_k - i]
* gain term: Sg = sum over k of e[k] * sgn(yi[k])
* baseline term: Sb = sum over k of e[k]

and at the end of clock t + ``EARLY_LATENCY`` + 3 it updates

* W[i] = sat(W[i] - (D[i] >>> ``lms_shift``), -2,097,152, 2,097,151)
* G = sat(G - ((Sg * 16) >>> ``gain_shift``), 0, 65,535)
* B = sat(B + ((Sb * 8) >>> ``baseline_shift``), -32,768, 32,767)

so the new values are seen by the steps that run from clock
t + ``EARLY_LATENCY`` + 4 on. The update is skipped when ``hold_i`` is high in
the update clock. The decision history advances with every early decision
whether or not the update is skipped.

Loop hold
~~~~~~~~~

``jh_tr`` raises ``hold_o`` in the update clock of every flagged block, as
given under timing recovery. The baseline, gain and LMS loops then keep their
values through the burst and its tail, because every update that a flagged
block would make is skipped. Updates of the unflagged blocks on either side
are applied as usual, so adaptation resumes with the first block after the
tail. ``hold_o`` also skips the updates of a second fragment's window blocks
that were sampled before its zero-phase jump.

Timing recovery
---------------

Sector clock
~~~~~~~~~~~~

After ``rd_start_i``, block number b counts the clocks with ``eq_valid_i``
high, starting from 0 at the first. Its samples sit at gate positions
b L .. b L + L - 1, counted in bits from the rise of the read gate. The gate
rises in the clock R of ``rd_start_i``, so block b is sampled in clock R + b
and carries the PI code of clock R + b - ``PI_LATENCY``.

A block that arrives in one of the ``FE_LATENCY`` - 1 clocks after
``rd_start_i`` was gated before the start, so it belongs to the previous read.
Such blocks arrive only when the gate rises less than ``FE_LATENCY`` - 1
clocks after the previous gate fell. ``jh_tr`` drops them. They get no block
number, open no window, enter neither the zero-phase sums nor the detector,
raise no ``hold_o`` and make no loop update.

The PI code is the top 7 bits of a 15-bit phase register Phi, so
``pi_code_o`` = Phi >>> 8 and the code wraps. Phi is 0 after ``rst_ni``, and
a loop stop sets it to 0 unless a read starts in the same clock (see loop
start and stop).

Zero-phase start
~~~~~~~~~~~~~~~~

The 2T preamble is a sine wave of period 4T. With y[p] the equalized sample
at gate position p, the front of the preamble gives

* I = sum of y[p] for p mod 4 = 0, minus the sum for p mod 4 = 2
* Q = sum of y[p] for p mod 4 = 1, minus the sum for p mod 4 = 3

over ``ZPS_FIRST`` <= p <= ``ZPS_LAST``. The phase of the sine wave is the
angle of (Q, I). The zero-phase start moves it to the nearest odd multiple of
45 degrees, where the samples of the 2T pattern come in equal pairs.

The span starts at ``ZPS_FIRST`` = ``PI_LATENCY`` x L, the first position of
block ``PI_LATENCY``, which is the first block sampled at the code of the
start clock. Phi holds that code until the jump, so every measured sample
carries the same code and the jump moves the phase from where it was
measured. The span is 32 positions long, but it ends at position 55 at the
latest (``ZPS_LAST`` = min(``ZPS_FIRST`` + 31, 55)), 8 bits before the mark
of a 64-bit split preamble, so that the ISI of the mark stays out of the sums.
In the large build it holds 24 samples, six periods of the 2T pattern.

#. Fold into the first quadrant, with X = Q and Y = I:

   .. list-table::
      :header-rows: 1

      * - Case
        - New (X, Y)
      * - X > 0 and Y >= 0, or X = Y = 0
        - (X, Y)
      * - X <= 0 and Y > 0
        - (Y, -X)
      * - X < 0 and Y <= 0
        - (-X, -Y)
      * - X >= 0 and Y < 0
        - (-Y, X)

#. Run eight CORDIC steps i = 0..7 from z = 0. If Y >= 0, then
   X, Y, z = X + (Y >>> i), Y - (X >>> i), z + A[i], otherwise
   X, Y, z = X - (Y >>> i), Y + (X >>> i), z - A[i], each step using the old
   X and Y. A = (1024, 605, 319, 162, 81, 41, 20, 10) is
   round(16 x 256 / pi x atan(2^-i)).
#. The jump is J = (1024 - z + 8) >>> 4 in PI steps, and Phi = Phi + 256 J
   modulo 2^15.

X, Y and z are held in 16 bits signed, which never overflows. The jump shows
on ``pi_code_o`` in clock ``ZPS_CLOCKS`` after the block that holds gate
position ``ZPS_LAST``, which is in block b_J = (``ZPS_LAST`` + 1) / L + 10
(17 in the large build, 22 in the small build).

Timing error
~~~~~~~~~~~~

The loop uses a Mueller-Muller detector over pairs of adjacent samples. With
y[k] the equalized sample and yh[k] its ideal value,

    m[k] = y[k-1] * yh[k] - y[k] * yh[k-1]

which is positive when the samples are late. A block gives
Z = sum over its L lanes of m[k], where lane 0 pairs with the last lane of
the previous block of the same mode. At the first block of each mode the
previous sample and its ideal value are both taken as 0. The phase error is
e = (16 Z) >>> log2 L, in 1/256 PI step. On the 2T preamble e is about 1.2
times the true phase error, and on random data with the reset target about
0.8 times.

.. list-table::
   :header-rows: 1

   * - Mode
     - Blocks used
     - y and yh
     - Shifts kp, ki
   * - Acquisition
     - Every block b with b >= b_J + ``plant_delay`` + 4 and
       b L + L + 4 <= ``preamble_bits``, in the clock it arrives
     - yh[k] = 32 sgn(y[k])
     - ``timing_kp_acq``, ``timing_ki_acq``
   * - Tracking
     - Every block with early decisions, in the clock they arrive
     - y from the block ``EARLY_LATENCY`` clocks earlier, and
       yh[k] = sum over i = 0..4 of g[i] s(d[k - i]) as in the front end
     - ``timing_kp_track``, ``timing_ki_track``

The acquisition window starts where the samples already carry the jump, and
it ends ``PREAMBLE_GUARD`` bits before the mark so that no mark bit enters
the slicer. Between the end of acquisition and the first early decision the
loop coasts on its frequency register.

Loop filter and plant model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block that enters the detector in clock t gives its error e in clock t + 3.
The loop state is the phase Phi, the frequency F in 1/256 PI step a clock,
the plant model, and the lock monitor given further below. F is held with five
fraction bits as Fx = 32 F (21 bits signed, within +/- 32
``timing_freq_limit``). The plant model is an accumulator M of the corrections
(24 bits, wrapping, in 1/256 PI step) and a delay line of its past values.

The plant model replicates the latency and integration of the real loop, in
which a PI code change reaches the error D clocks later:

* D = ``plant_delay`` + 7 in acquisition,
* D = ``plant_delay`` + 7 + ``EARLY_LATENCY`` in tracking.

``plant_delay`` is the latency of the external interpolator and ADC (4 for the
testbench ADC model). In a clock with an error e, with kp and ki the shifts of
the mode,

* S = M - M_(D), 24 bits wrapping, where M_(D) is the value that M held D
  clocks earlier, so S is the sum of the last D corrections
* c = e + S, the compensated error
* s = (32 c) >>> ki, the frequency step in units of Fx
* u = -(c >>> kp) in acquisition and u = -(c >>> kp) - (s >>> 2) in tracking
* Phi = Phi + (Fx >>> 5) + u, modulo 2^15
* Fx = sat(Fx - s, -32 ``timing_freq_limit``, 32 ``timing_freq_limit``),
  using the Fx before the update in the line above
* M = M + u

The proportional path sees every correction at once through S, so its own
latency drops out. The integral path takes the compensated error too, because
with the tracking delay of about 30 clocks a delayed integral rings at any
useful gain. F itself stays out of M, since a steady frequency offset moves
the written bits at the same rate and would otherwise bias the error.

The fraction bits of F let every error reach the integral. With F in whole
units, a compensated error from 0 to 2^ki - 1 (up to 2 PI steps in tracking
with the reset gains) leaves F unchanged and stays in the loop. The LMS loop of
the front end adapts on the same decisions and takes such a standing error up
as a delay in W, which the timing loop then follows, so the sampling phase
drifts away from the written bits while both errors stay small. On a clean
channel at 400 ppm the drift reaches 25 to 60 PI steps within a sector.

A frequency step also gathers phase over the tracking delay before its first
error comes back, and S does not hold that phase, which takes damping out of
the tracking loop. The term s >>> 2, which equals (8 c) >>> ki, steps Phi at
once by 8 times the frequency step and returns part of that damping. Note that
a larger term, up to the full delay, damps the loop further but lets a read
whose decisions slip a bit cell settle on the wrong cells with F short of its
limit, and the lock monitor then misses that read.

In a clock without an error, u = 0 and Phi = Phi + (Fx >>> 5) once the loop
runs. In
the clock that applies the zero-phase jump, the jump adds to the loop update,
and at a read start M = M + 256 J with J signed as computed. Errors of blocks
sampled before the jump then see it in S and do not correct it a second time,
which matters when tracking starts before the jump (a short preamble). With a
preamble long enough for acquisition, the first error comes D clocks after the
jump, so the term has left S by then and changes nothing. The jump of a second
fragment stays out of M, because that fragment uses no error of a block
sampled before its jump (see split sectors). The loop runs from the first
error of a read, and from the clock after the start of a second fragment,
until it stops.

Loop start and stop
~~~~~~~~~~~~~~~~~~~

Every read starts the timing loop from the same frequency and loop state, so
a read on which the loop loses lock cannot shift or slow down the reads after
it. A second fragment starts from the same state except that it keeps F and
runs on it at once. At the end of a clock with ``rd_start_i``,
``rd_fragment_i`` or ``flush_i``, ``jh_tr`` loads the following state.

.. list-table::
   :header-rows: 1

   * - State
     - Value loaded
   * - Phi
     - Kept at ``rd_start_i``, also when the loop stops in the same clock. 0 at
       ``rd_fragment_i`` and ``flush_i``
   * - M
     - 0
   * - F
     - 0 at ``rd_start_i`` and ``flush_i``. At ``rd_fragment_i`` F keeps its
       value, or loads 0 when the read has been judged out of lock
   * - Lock monitor sum A
     - 0
   * - Lock judgement
     - Cleared at ``rd_start_i`` and ``flush_i``, kept at ``rd_fragment_i``
   * - Delay line of M
     - 0 in every stage
   * - Block number, window, zero-phase sums and CORDIC steps
     - 0, the zero-phase start runs again on the new preamble
   * - Mode, previous samples of the error detector, errors in the pipeline
     - Cleared
   * - Loop running (Phi = Phi + (Fx >>> 5) without an error)
     - Off at ``rd_start_i`` and ``flush_i``, so the loop waits for the first
       error of the new read. On at ``rd_fragment_i``
   * - Decision history, mark search and sync result
     - Cleared

No gain is loaded. Each loop update reads its shifts from ``pset_i`` in its
own clock, ``timing_kp_acq`` and ``timing_ki_acq`` for an acquisition error and
``timing_kp_track`` and ``timing_ki_track`` for a tracking error.

The loop stops at the end of the first clock after block 0 of the read in
which ``eq_valid_i`` is low. This holds whether or not the search window has
opened, so a gate that falls before its window opens stops the loop as well.
The loop makes no update in that clock, and at its end Phi loads 0. Errors and
a zero-phase jump that are still in the pipeline are dropped, and
``pi_code_o`` stays 0 until the loop moves it again in the next read or
fragment. The code is 0 from
``FE_LATENCY`` + 2 clocks after the last gated clock on, so a read gate that
rises at least 9 clocks after the previous one fell samples its preamble at
code 0 from its first block. With the ADC model of the interface
specification, which takes the phase back into one bit period at every rise of
the read gate, such a read sees its samples exactly as it would after reset.

Phi is kept at a read start because the first ``PI_LATENCY`` blocks of the
read were sampled at codes of clocks before the start, and block
``PI_LATENCY`` at the code of the start clock. A gate that rises fewer than 9
clocks after the previous one fell samples its first blocks at codes of the
previous read. If it rises fewer than ``FE_LATENCY`` clocks after the fall, the
previous loop has not stopped by the start, and Phi keeps the last code of the
previous read. With ``FE_LATENCY`` clocks the stop falls in the start clock,
and the start wins. In every case the code stays fixed from the start clock to
the jump, so all the samples that the zero-phase start measures carry that
code and the jump adds to it. Such a read acquires the phase of its preamble
as one that starts at code 0 does, but its phase starts from the kept code
rather than from 0, so it can settle one bit period before or after the bit
cells of the same read started at code 0. The sync mark places its data as
usual.

Loop hold
~~~~~~~~~

A block with ``asperity_i`` high gives no error. The block is still taken in
its mode (tracking starts with the first block that has early decisions,
flagged or not), but its error is dropped before the loop filter. In the
clock of a dropped error the loop coasts as in a clock without an error, so
Phi = Phi + (Fx >>> 5) once the loop runs, and F and M keep their values. The next
block of the same mode pairs its lane 0 with a zero sample and a zero ideal
value, as the first block of a mode does. In acquisition the flag is the one
that arrives with the block, and in tracking it is the flag of the block from
``EARLY_LATENCY`` clocks earlier, whose samples the error uses.

Because F is kept, the phase follows the frequency offset through the burst
and its tail. Tracking then resumes with the first unflagged block without a
phase step, since no term pairs a clean sample with a flagged one and the
plant model has seen no correction during the hold.

``hold_o`` is high in clock t + ``EARLY_LATENCY`` + 3 when ``asperity_i`` and
``eq_valid_i`` were high in clock t for a block that is not dropped as the
previous read's, which is the update clock of that block in the front end.
It is high in the same clock for the window blocks of a second fragment that
were sampled before its jump (see split sectors). The pending flags are
cleared at the end of a clock with
``rd_start_i`` or ``flush_i``, so a flag taken in clock t is lost when one of
them is high in clocks t to t + ``EARLY_LATENCY`` + 2. The zero-phase start,
the sync search and the early decisions use flagged blocks like any other.
A burst over the primary mark is covered by ``mark_tolerance`` and by the
secondary mark.

Loop gains
~~~~~~~~~~

With the detector gain near 1, the loop has a proportional gain of
2^-kp and an integral gain of 2^-ki a clock. A damping factor near 1 needs
ki between 2 kp + 1 and 2 kp + 3, less the damping that the tracking delay
takes from the integral path (see the loop filter). The reset values of the parameter set
(``timing_kp_acq`` = 2, ``timing_ki_acq`` = 7, ``timing_kp_track`` = 4 and
``timing_ki_track`` = 9) meet this and follow a frequency offset of 400 ppm in
the unit tests. Slower gains, such as 4, 8, 6 and 10, cannot follow an offset
of a few hundred ppm.

Frequency limit and lock monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

F is clamped to +/- ``timing_freq_limit`` in acquisition and in tracking. A
bit-rate offset of one ppm needs L x 128 x 256 / 10^6 units of F, which is
0.262 in the large build and 0.131 in the small build. The same offset
therefore takes twice the frequency value in the large build, and the reset
limit of 512 corresponds to about 1,950 ppm (large) and 3,900 ppm (small). An
offset of 400 ppm needs 105 and 52, and at the SNR where one first read in ten
fails, the noise of a locked read moves F by up to about 250 more.

While tracking, a lock monitor judges the read. It averages the phase error
of eight bits in either build, so that one threshold serves both. In the large
build that is e of each tracking block. In the small build the tracking errors
that reach the loop filter are taken in pairs from the read or fragment start,
and the second of each pair gives e8 = (16 (Z1 + Z2)) >>> 3 from the sums Z1
and Z2 of the two blocks. The monitor keeps a sum A (32 bits unsigned), which
is 0 at every read and fragment start. With w = ``timing_lock_window`` and
T = ``timing_lock_threshold``, every e8 (e in the large build) updates

* A = A - (A >> w) + min(abs(e8), 65,535)

in the clock of its loop update. A >> w is then the mean of abs(e8) over about
2^w errors of eight bits. The read is judged out of lock in the clock of a
tracking update when abs(Fx) = 32 ``timing_freq_limit`` after that update, or
when that update moved A and A >> (w + 5) >= T, so T is counted in 1/8 PI step
of mean error. Acquisition errors, dropped errors of flagged blocks and errors
dropped at the stop update neither A nor the judgement.

A read that the loop cannot follow, such as one at a bit-rate offset beyond
the frequency limit, slips bit cells. Its decisions are then wrong, F wanders
inside the limit rather than running to it, and its mean error stays above
that of a locked read, so the mean-error rule judges it. At the reset gains the
locked reads of the read model, at the SNR where one first read in ten fails,
stay below a mean of about 110, and reads that lost lock or read beyond the
limit pass 128 (the lock judgement row of the README's measured results).
Slower tracking gains lower the mean of a read that slips. At gains 5 and 11,
two small-build reads that lost lock at 17.6 dB settled at 110 and 111, so a
set with slower gains needs a lower threshold.

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
     - Meaning
   * - ``timing_freq_limit``
     - 512
     - Limit of abs(F), in 1/256 PI step a clock
   * - ``timing_lock_threshold``
     - 128
     - T, mean abs(e8) in 1/8 PI step that judges the read out of lock
   * - ``timing_lock_window``
     - 8
     - w, the averaging window as a power of two of errors of eight bits

The judgement holds for the rest of the read, through both fragments of a
split read. ``timing_lost_o`` is high from the clock after the judging clock
until the clock after the next ``rd_start_i`` or ``flush_i``. Its value in the
clock of ``rd_start_i`` still belongs to the previous read, and a fragment
start does not clear it.

A retry can name a parameter set with another limit. F of every read starts
from 0 whatever the limit, and a set is only changed by a commit, which takes
effect from the next read that uses the set. Note that the threshold must stay
above the error of a locked read at the start of tracking, where a false
judgement would drop a good read from combining. A second fragment gives no
tracking error before its jump has reached the samples, so its jump does not
reach A. With the reset lock fields, set the search window to open at or after
the zero-phase jump (b_W >= b_J), because a clean read whose window opens
earlier can be judged out of lock.

Search window
~~~~~~~~~~~~~

The search window starts at block b_W = max(``preamble_bits`` -
``search_window`` / 2, 0) >>> log2 L. ``window_start_o`` is high with the
``eq_valid_i`` of block b_W, and ``window_active_o`` is high with
``eq_valid_i`` from block b_W to the end of the read. Stream position 0 of
``jh_vit`` is lane 0 of block b_W, and the nominal start of the primary mark
is N0 = ``preamble_bits`` - b_W L.

Sync marks
~~~~~~~~~~

The mark search runs on the early decisions, at stream positions q counted
from the window start. With n = ``mark_len`` and the last n decisions
packed as R[j] = d[q - j], position q holds a mark when q >= n - 1 and
popcount((R xor mark) over bits 0..n-1) <= ``mark_tolerance``. The mark then
starts at s = q - n + 1. The first such position in stream order wins.

.. list-table::
   :header-rows: 1

   * - Search
     - Accepted starts
     - Result
   * - Primary, on ``mark_primary``
     - 0 <= s <= N0 + ``search_window`` / 2
     - ``found_primary``, origin = s + n
   * - Secondary, on ``mark_secondary``, once the primary region has passed
     - N2 - ``search_window`` / 2 <= s <= N2 + ``search_window`` / 2, with
       N2 = N0 + n + ``secondary_offset``
     - ``found_secondary``, origin = s - ``secondary_offset``
   * - Neither
     - No accepted start in either region
     - ``missed``, origin 0

``sync_valid_o`` pulses once a read, two clocks after the early decisions
that complete the mark. A missed result is given two clocks after the
decisions that pass the end of the secondary region, or three clocks after the
last early decision of a read that ends first. The origin is the stream
position of written codeword bit 0, in the numbering that ``jh_vit`` uses.
Note that a pattern with a shift that differs from the mark in
``mark_tolerance`` bits or fewer can win one position early, so a mark must be
chosen with enough distance from its own shifts and from the 2T preamble.

Preamble length
~~~~~~~~~~~~~~~

The zero-phase start and acquisition must finish inside the preamble. The
jump reaches the equalized samples at gate position
(b_J + ``plant_delay`` + 4) L, which is 200 in the large build and 120 in the
small build with ``plant_delay`` = 4. A preamble of 320 bits (large) or 256
bits (small) leaves about 120 bits of acquisition after the jump, and most
unit tests use 512. With a preamble of 128 bits the large build jumps inside
the mark and only the tracking loop adjusts the phase.

Split sectors
-------------

A split sector is read in two gate pulses around a servo wedge. The second
fragment continues the same sector, so the front-end loops and the frequency of
the timing loop carry over, while the timing phase, sync search and the sample
histories start again on the fragment's own preamble. The second fragment holds
``split_preamble_bits`` bits of 2T preamble, the primary mark and written
codeword bits ``split_bit`` onwards. The secondary mark is in the first
fragment when ``secondary_offset`` < ``split_bit`` and in the second otherwise.

The read gate must stay low for at least 32 clocks between the two fragments.
Every block, early decision, loop update and ``hold_o`` pulse of the first
fragment is then done before the second one starts, so nothing of the first
fragment is in flight at the fragment start. A servo wedge is far longer.

Fragment start
~~~~~~~~~~~~~~

The fragment start is the clock in which ``rd_fragment_i`` is high, which is
the clock of the second rise of the read gate. ``jh_tr`` takes it from
``rd_fragment_i``. ``jh_fe`` has no fragment input and takes it from a rise of
``rd_gate_i`` in a clock without ``rd_start_i``, which at the top level only
the second fragment gives. Both units act at the end of that clock, as for
``rd_start_i``. A block that arrives at ``jh_fe`` in the same clock is the
fragment's block 0. ``jh_tr`` counts its blocks from the clock after the start,
because its blocks come ``FE_LATENCY`` clocks later, and a block that reaches it
in the start clock itself is not counted. The 32-clock gap between the
fragments keeps every block of the first fragment out of that clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Kept from the first fragment
     - Cleared as at ``rd_start_i``
   * - ``jh_fe``
     - B, G and W[0..15]
     - FIR history, decision history, P and C
   * - ``jh_tr``
     - F (unless the read is judged out of lock) and the lock judgement
     - Every other state of the loop start table, A included, and Phi, which
       loads 0 here although a read start keeps it

Front end
~~~~~~~~~

Every step of the front end runs in the second fragment as in the first,
starting from the kept B, G and W. The baseline step of block 0 uses the
kept B (a read start uses 0 there). The FIR of the first 15 samples sees zeros
in place of earlier samples, the LMS terms of each block use exactly the
samples that its FIR step used, and the decision history before the first
early decision of the fragment is 0. The asperity detector starts with P = 0
and C = 0, so an asperity tail of the first fragment does not flag the second.

Timing loop
~~~~~~~~~~~

In the second fragment, b counts the blocks from the fragment start, and
every rule of timing recovery applies with ``split_preamble_bits`` in place
of ``preamble_bits``, with the three changes below. The zero-phase start
measures gate positions ``ZPS_FIRST`` to ``ZPS_LAST`` of the fragment and adds
its jump to Phi. The acquisition blocks are those with
b >= b_J + ``plant_delay`` + 4 and b L + L + 4 <= ``split_preamble_bits``,
with the acquisition gains, and tracking follows from the first block with
early decisions.

The loop starts from Phi = 0 and the F that the first fragment ended with,
because the spindle speed is the same on both sides of the wedge. If the first
fragment was judged out of lock, the loop starts from F = 0 as at a read start.
The first fragment's loop has stopped, with Phi = 0, well before the fragment
start, because the gate stays low for at least 32 clocks. The loop stops at the
end of the second fragment as it does at the end of a read.

The second fragment differs from a read start as follows:

* The loop runs from the clock after the fragment start, so Phi = Phi + (Fx >>> 5) in
  every clock without an error. The phase then follows the frequency offset
  from the first sample on, and the zero-phase start measures the phase step
  alone.
* A tracking block with b < b_J + ``plant_delay`` + 4 was sampled before the
  jump reached the samples, and its error is dropped as that of a flagged block
  is (no loop update, no update of A, and the next block pairs its lane 0 with
  zeros). Like a flagged block it raises ``hold_o`` in its update clock, so
  the front-end loops skip it too.
* The jump is not added to M.

The hold matters because the search window of a short split preamble opens
before the jump reaches the samples (from block 4 in the large build and
block 8 in the small build with the reset fields). The samples of those blocks
are off by the phase that the jump is about to remove, up to half a bit
period, and the LMS loop would learn that offset as a delay in W. After the
jump the timing loop would then settle that far from the written bits, and the
kept W carries no reference that brings it back.

With the reset ``split_preamble_bits`` of 64, the zero-phase jump lands in the
data after tracking has started, and no block is in acquisition. The loop
coasts on the kept F through the jump and takes its first tracking error from
block b_J + ``plant_delay`` + 4 (25 in the large build, 30 in the small build).
With the largest split preamble of 255 bits, 6 blocks (large build) or 32
blocks (small build) are in acquisition.

Sync results
~~~~~~~~~~~~

Each fragment has its own search window and gives exactly one sync result, so
``sync_valid_o`` pulses twice for a split sector. Stream position 0 of a
fragment is lane 0 of its block b_W, with b_W and N0 taken from its own
preamble length. The search table of the sync marks applies to each fragment
with these changes:

.. list-table::
   :header-rows: 1

   * - Fragment
     - Secondary region
     - Origin
   * - First
     - Searched only when ``secondary_offset`` < ``split_bit``
     - Stream position of written codeword bit 0
   * - Second
     - Searched only when ``secondary_offset`` >= ``split_bit``, with
       N2 = N0 + n + ``secondary_offset`` - ``split_bit``, and a hit at s
       gives origin s - (``secondary_offset`` - ``split_bit``)
     - First stream position after the primary mark, as given below

A primary hit gives origin s + n in both fragments. The origin is the first
stream position after the fragment's primary mark. Written bit j of the
fragment is at origin + j - f, where f is 0 in the first fragment and
``split_bit`` in the second, plus n when the fragment holds the secondary mark
and j >= ``secondary_offset``. When ``secondary_offset`` equals ``split_bit``,
the secondary mark follows the second primary mark directly, so the origin of
the second fragment is the first bit of its secondary mark and written bit
``split_bit`` is at origin + n, whichever mark is found.

In a fragment without a secondary region, the missed result is given two clocks after the early
decisions that contain the first position with s > N0 + ``search_window`` / 2,
or three clocks after the last early decision of a fragment that ends first.
A fragment whose gate falls before its search window opens gives its missed
result three clocks after its last equalized block.
A missed mark is therefore placed back only through the secondary mark of its
own fragment, and a fragment with neither mark found gives ``missed``, so that
the units downstream can erase its bits. The first result of a split sector
comes before its second fragment starts. ``jh_sync_t`` has no fragment field,
so the units downstream tell the two results apart by the ``rd_fragment_i``
pulse between them.

Unit tests
----------

``dv/tests/test_fe.py`` and ``dv/tests/test_tr.py`` drive each unit alone in
both builds and compare every equalized sample, asperity flag, PI code and
``hold_o`` value with an independent model of this document. The front-end
channel is random NRZ through the ISI response (0.08, 0.38, 0.62, 0.42, 0.16,
0.04) with a DC offset of 0.12 of the transition peak. The timing testbench
samples a target-shaped waveform through the ADC model of the interface
specification, with a front-end stand-in of gain four and latency
``FE_LATENCY``.

In the front-end asperity test the channel is scaled to 12 ADC steps a
transition peak, and a baseline bump of 4 peaks, which rises in about 4 bits
and decays over a third of its 600 bits, is added at bit 1,600. The testbench
drives ``hold_i`` from ``asperity_o`` as ``jh_tr`` does, with ``ta_hold`` =
40. The timing test flags 480 bits and a 24-block tail while a
bump of 40 ADC steps sits on the samples. The read-start test pulses
``rd_start_i`` a second time in clock 308 with the gate high and updates in
flight, and jh_vit is modelled as dropping the decisions of the earlier blocks.
A second read-start test puts the two blocks before the start 20 ADC steps past
a threshold of 12, with ``ta_hold`` = 40. The soon-start test drives two reads
clock by clock against the read model, with the target (12, 40, 12), windows
from block 0 and the second gate rising 0, 1, 2, 3 or 8 clocks after the first
one falls (at 0 the gate stays high through the start, which only the unit
testbench can drive), and compares every output, W, G and B in every clock. A
second soon-start test raises the last two blocks of the first read 24 ADC
steps past a threshold of 16, with ``ta_run`` = 1 and the next gate 1 clock
after the fall, and requires both blocks flagged and none of the new read's
first ``ta_hold`` blocks.
The run test holds the loops and adds groups of 1 to 4 blocks 20 ADC steps
past a threshold of 12 to a channel of 4 ADC steps a transition peak, with
``ta_hold`` = 3, and reads it once for every value of ``ta_run``. The flush
test pulses ``flush_i`` in clock 128 with the gate high, fast loops
(``lms_shift`` = 2, ``gain_shift`` = 4, ``baseline_shift`` = 3) and a bump of 6
peaks over the 10 blocks that start 18 blocks before it, so that blocks,
updates and an asperity tail are all in flight. The testbench returns no
early decision after the flush.

The timing tests place every read and fragment against its own gate, as the
ADC model does. The lost-read test feeds the first read decisions that are
one bit late after its primary mark, which pulls its loop more than half a bit
period off, and then starts a second read of another sector 40 clocks after
the first gate falls. The short-gate test lets the gate fall halfway between
the first acquisition block and the window start.

The split tests hold the gate low for 40 clocks between the fragments. The
front-end split test runs its stream on across the wedge from bit 2,400, with
a bump of 4 peaks over 170 bits that ends 10 bits before the split, so that
its tail would reach into the second fragment if it were kept. The timing
split tests cut the sector at written bit 1,000, which leaves the secondary
mark in the second fragment, at bit 1,500, where the secondary mark starts,
or at bit 2,000, which leaves it in the first.
The second fragment is written at its own phase, 0.35 T from the first in the
clean case. The offset tests write it 0.4 T from the first at the rated 400 ppm
of either sign and with longer split preambles, and the asperity split test
flags 400 bits and a 24-block tail from 800 bits into the second fragment
while a bump of 41 ADC steps sits on the samples.

The front-end split test places ``jh_fe`` between the ADC model and ``jh_tr``,
as at the top level, and replays the early decisions of the read model. It
reads sectors of random codeword bits split at bits 4,000 to 27,000, with the
reset parameter set except the target (12, 40, 12), through a noise-free
channel whose response is exactly that target, at 0 and +/-400 ppm. The gate
stays low 32 to 120 clocks between the fragments, and the second fragment is
written a whole number of bit periods after the first. Every PI code, hold and
lock flag is compared with the read model.

The timing tests run with the reset lock fields and compare ``timing_lost_o``
with the model in every clock. The lost-read test above must also be judged
out of lock inside its gate. The split lock test returns the first fragment's
decisions one bit late after its primary mark. The limit test reads at 400 ppm
with ``timing_freq_limit`` = 40. The short-gap tests gate a read of 42 blocks
(large) or 75 blocks (small), which ends before its window opens, and raise the
next read gate 1, 4 or 9 clocks after it falls. The soon-start tests read a
sector at +300 or -300 ppm whose gate falls with its code 41 to 64 steps from
0, then a noise-free sector at 0 ppm whose gate rises 1, 2, 4, 5, 6, 8 or 9
clocks after the fall. Both use a 320-bit preamble and a target of
(12, 40, 12), which the channel matches exactly, and the testbench drops the
early decisions still due at a read start, as ``jh_vit`` does. The second
read must find its primary mark on the bit cells that it settled on. Each split test also checks
that the second fragment starts from the F that the first one ended with, or
from 0 after a judgement. The range test reads a whole sector through
``jh_fe`` and ``jh_tr`` on a clean channel of the exact target at +/-3,000 and
+/-4,000 ppm (large) or +/-5,000 and +/-6,000 ppm (small), beyond the reset
limit. Its code must slip at least one bit cell against the written cells
while tracking, and the read must be judged out of lock before its gate falls.

.. list-table::
   :header-rows: 1

   * - Check
     - Bound
     - Large
     - Small
   * - Mean squared error over the last 1,000 samples (first 200 in brackets),
       ``lms_shift`` = 3
     - below 20 and below 1/8 of the start
     - 14.3 (377)
     - 13.9 (358)
   * - Blocks flagged for the asperity bump (from its first block)
     - flagged from the bump, one run
     - 201 to 265
     - 402 to 500
   * - Mean squared error over 500 samples after the tail, with the hold
       (without it in brackets)
     - below the value without the hold
     - 58.3 (13,400)
     - 125.8 (2,969)
   * - Blocks flagged for each ``ta_run`` value
     - as the asperity rule gives, 0 and 1 alike
     - pass
     - pass
   * - Second ``rd_start_i`` with updates in flight
     - bit-exact with the updates dropped
     - pass
     - pass
   * - Second ``rd_start_i`` after a burst of two blocks
     - bit-exact, the burst flagged and the new read not
     - pass
     - pass
   * - Read gate 0, 1, 2, 3 and 8 clocks after the previous gate fell
     - every output and loop register as the read model
     - pass
     - pass
   * - Phase error at the end of a 512-bit preamble, 0.3 T step and 400 ppm
     - 10 PI steps
     - 3.4
     - 2.7
   * - Phase error while tracking, worst and rms
     - 20 and 8 PI steps
     - 5.7 and 3.1
     - 4.4 and 2.6
   * - Phase error under the asperity flags and over 200 clocks after them,
       worst, 300 ppm
     - 20 PI steps
     - 6.2 and 8.2
     - 3.0 and 5.7
   * - Marks with 0 and 2 errors, a primary with 3 errors, both marks
       corrupted
     - primary, primary, secondary, missed
     - pass
     - pass
   * - Split read, mean squared error over the first 200 samples of the second
       fragment's window with the loops kept (reloaded in brackets)
     - below half the reloaded value
     - 34.6 (152.6)
     - 37.4 (131.4)
   * - Split read, flags of the second fragment with an asperity tail at the
       end of the first
     - bit-exact, no tail across the wedge
     - pass
     - pass
   * - Second fragment with the kept F, phase error at the end of a 255-bit
       split preamble, then worst and rms while tracking, 300 ppm
     - 10, then 20 and 8 PI steps
     - 4.5, then 6.9 and 3.7
     - 1.8, then 5.6 and 2.6
   * - Second fragment after a 64-bit split preamble, worst phase error while
       tracking (rms in brackets), 200 ppm
     - 20 PI steps, not judged out of lock
     - 2.2 (1.3)
     - 4.0 (3.4)
   * - Second fragment after a 64-bit split preamble, worst and rms phase error
       while tracking, 300 ppm
     - 20 and 8 PI steps, not judged out of lock
     - 5.6 and 2.9
     - 6.8 and 3.2
   * - Second fragment after 64 bits at +400 and -400 ppm, 128 bits at -300 ppm
       and 255 bits at -400 ppm, worst phase error while tracking, and the
       largest A >> (w + 6) of the read
     - 20 and 8 PI steps, A below T / 2, not judged out of lock
     - 4.3, 6.9, 4.4 and 6.1, A up to 4
     - 5.0, 5.3, 5.9 and 5.6, A up to 6
   * - Second fragment with an asperity 800 bits in, after a 64-bit split
       preamble at 300 ppm, worst phase error under the flags and over 200
       clocks after them
     - 20 PI steps, ``hold_o`` for every flagged block and every window block
       before the jump
     - 2.4 and 4.8
     - 9.8 and 11.7
   * - Split read through ``jh_fe`` and ``jh_tr`` on the exact target, split at
       15,000 and 19,000 (0 ppm), 4,000 (400 ppm) and 27,000 (-400 ppm), worst
       and rms phase error of the second fragment while tracking
     - 20 and 8 PI steps, not judged out of lock, bit-exact
     - 4.0 and 2.1, 5.0 and 2.3, 9.3 and 3.8, 10.3 and 4.5
     - 10.0 and 2.5, 10.0 and 2.7, 9.5 and 2.6, 9.0 and 3.1
   * - The same split reads, first fragment from 1,000 bits after its preamble
     - 20 and 8 PI steps
     - 1.0 and 1.0, 1.0 and 1.0, 13.6 and 5.6, 14.3 and 4.0
     - 1.0 and 1.0, 1.0 and 1.0, 8.8 and 4.3, 10.2 and 4.0
   * - Locked read at 400 ppm
     - never judged out of lock
     - pass
     - pass
   * - Read that slips a bit cell, then a new read
     - judged inside its gate, flag high until the clock after the next
       ``rd_start_i`` and low for the new read
     - clock 167, the loop stopping in clock 240
     - clock 225, the loop stopping in clock 456
   * - Split read whose first fragment slips a bit cell
     - judged in the first fragment, flag held through the second, which
       starts from F = 0
     - pass
     - pass
   * - ``timing_freq_limit`` = 40 at 400 ppm
     - abs(F) reaches exactly 40 in acquisition and in tracking, flag from the
       clock after the first tracking update at the limit
     - pass
     - pass
   * - Whole read through ``jh_fe`` and ``jh_tr`` beyond the reset limit
       (+/-3,000 and +/-4,000 ppm large, +/-5,000 and +/-6,000 ppm small),
       first clock judged out of lock after the rise
     - code slips at least one bit cell, judged before the gate falls
     - clocks 83 to 206
     - clocks 100 to 597
   * - Read gate 1, 4 and 9 clocks after the fall of a short read
     - bit-exact, one result for the new read, primary at the nominal origin
     - pass
     - pass
   * - Read gate 1 to 9 clocks after the fall of a read that ends far from
       code 0, phase error of the new read at the end of its preamble, then
       worst and rms while tracking, over both signs and every gap
     - 10, then 20 and 8 PI steps, not judged out of lock, primary on the
       settled bit cells
     - 3.4, then 3.4 and 3.4
     - 3.4, then 3.4 and 3.4
   * - Split results with both primaries, the second primary missed with the
       secondary in the second fragment, the first primary missed, and the
       second primary missed with the secondary in the first fragment
     - primary and primary, primary and secondary, missed and primary,
       primary and missed
     - pass
     - pass
   * - Split at the start of the secondary mark, second primary missed
     - secondary, origin at the first bit of the secondary mark
     - pass
     - pass
   * - Read after a read that slipped 1.65 (large) or 0.97 (small) bit periods
     - PI codes equal to the same read alone, settled on its own bit cells
     - pass
     - pass
   * - Gate that falls between the first acquisition block and the window
       start
     - bit-exact, Phi 0 from the stop, one missed result
     - pass
     - pass
   * - Flush with blocks, updates and an asperity tail in flight
     - bit-exact, four blocks dropped, no flag after the flush
     - pass
     - pass

Not yet covered
---------------

The event outputs are not implemented yet. The lock threshold has been checked
on first reads of the read model and on the split reads of the unit tests, but
not on split reads of the read model at the failure SNR.
