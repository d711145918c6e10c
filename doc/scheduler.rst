Iteration scheduler
===================

The iteration scheduler (``jh_isched``) owns the three buffer pools of the
sector buffer and decides, at fixed phase boundaries, which sector the SISO and
the decoder work on. It keeps a sector table in tag order and hands sectors to
the RS decoder in that order. Every rule below is exact to the clock, so you can
reproduce the scheduler's timeline, iteration counts and exit reasons from the
port activity alone.

Clock numbering in this document is the cycle index of the rising edge at
which a signal is sampled. An input pulse at cycle ``x`` is seen by a decision
made at cycle ``d`` only when ``x < d``. An output decided at cycle ``d`` is
asserted from cycle ``d + 1``.

Build constants
---------------

.. list-table::
   :header-rows: 1

   * - Constant
     - Large
     - Small
     - Proof
     - Meaning
   * - ``SISO_CLOCKS``
     - 1,150
     - 2,300
     - 6
     - padded length of a SISO pass
   * - ``DEC_CLOCKS``
     - 660
     - 1,320
     - 4
     - padded length of a decoder pass, entry write included
   * - ``GATE_CLOCKS``
     - 4,480
     - 8,960
     - 24
     - shortest time from one read gate rise to the next
   * - ``DRAIN_CLOCKS``
     - 960
     - 960
     - 4
     - time the RS decoder needs to release a decision entry
   * - ``ITER_SPAN``
     - 2,304
     - 4,604
     - 16
     - ``2 * (SISO_CLOCKS + 2)``, the longest time between two iteration ends
   * - ``SLOT_STOP_AGE``
     - 2,168
     - 4,348
     - 0
     - ``GATE_CLOCKS - ITER_SPAN - 8``, floored at zero
   * - ``ENTRY_STOP_AGE``
     - 1,208
     - 3,388
     - 0
     - ``SLOT_STOP_AGE - DRAIN_CLOCKS``, floored at zero
   * - ``ALONE_SLOT_STOP_AGE``
     - 2,658
     - 5,328
     - 2
     - ``GATE_CLOCKS - (SISO_CLOCKS + 2) - (DEC_CLOCKS + 2) - 8``, floored at zero
   * - ``ALONE_ENTRY_STOP_AGE``
     - 1,698
     - 4,368
     - 0
     - ``ALONE_SLOT_STOP_AGE - DRAIN_CLOCKS``, floored at zero
   * - slots, LLR contexts, entries
     - 6, 2, 8
     - 6, 2, 8
     - 2, 2, 2
     -
   * - sector table rows
     - 16
     - 16
     - 4
     -

``GATE_CLOCKS`` is the 4,416 (8,832) clocks of the written codeword plus 64
(128) clocks for the shortest preamble, marks and postamble that a parameter
set may program.

Owners
------

Every sample slot, LLR context and decision entry has exactly one owner code
(``jh_owner_e``) at every clock.

.. list-table::
   :header-rows: 1

   * - Resource
     - Owner sequence
   * - Slot
     - ``OWN_FREE``, ``OWN_FE`` at the read gate, ``OWN_SISO`` once the
       sector has arrived and waits for or runs in the loop, ``OWN_FREE`` when
       it leaves the loop or arrives clean. A combining read's slot can pass
       to ``OWN_HELD`` instead, and a merge source is ``OWN_MERGE`` from its
       arrival to the end of the merge (see Held slot)
   * - Entry
     - ``OWN_FREE``, ``OWN_FE`` at the read gate, ``OWN_DEC`` while the sector
       waits for or runs in the loop, ``OWN_RS`` when it leaves the loop or
       arrives clean, ``OWN_FREE`` at ``entry_free_valid_i``
   * - LLR context
     - ``OWN_FREE``, then the unit that runs the sector's next pass
       (``OWN_SISO`` or ``OWN_DEC``), ``OWN_FREE`` when the sector leaves the
       loop

Arrival
-------

At ``rd_start_i`` the scheduler appends a row to the sector table with the
fields of ``rd_sector_i``, except ``combine``, which it takes from
``rd_sector_i`` in the next cycle because ``jh_recov`` decides the join in the
gate's rise cycle and registers it. The lowest-numbered free slot and the
lowest-numbered free entry are granted, as seen at that cycle. If both exist,
``fe_store_o`` is asserted with ``fe_slot_o`` and ``fe_entry_o`` from the next
cycle until the sector's arrival or the next ``rd_start_i``, whichever comes
first. If either is missing, ``fe_store_o`` is
low, the row is complete at once with ``SC_OVERRUN`` and ``stored = 0``, and
``EV_OVERRUN`` pulses.

The detector's last hard blocks and info words of a sector come up to 78 (75)
clocks after its last sample, later by the wait given in the detector document
when its window opens soon after the previous stream ends, so at full rate they
still arrive after the next ``rd_start_i``. The decisions therefore have targets of their own, which follow
the detector output instead of the gate. Each moves to the sample target
(``fe_store_o``, ``fe_slot_o`` and ``fe_entry_o`` as registered) at the first
hard block or first info word of a sector, and that block or word is already
written to the new target. A second fragment of a split sector raises neither
marker unless its first fragment gave no hard block or no info word, and
either way its decisions go on into the same slot and entry.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Take the sample target at
     - Low from the clock after
   * - ``hard_store_o``, ``hard_slot_o``
     - ``hard_first_i``
     - the arrival of their sector, a third ``rd_start_i`` that closes it, a
       flush
   * - ``info_store_o``, ``info_entry_o``
     - ``info_first_i``
     - the same events

The slot and entry of the sector that drains stay ``OWN_FE`` until its
arrival, so the arrival pulse is still the one event that hands them on. A
sector with no slot or entry gives no decision target, and its decisions are
dropped.

Every read gate must be followed by exactly one ``arrival_valid_i`` pulse,
which belongs to the oldest read gate still without one, unless its last
fragment opens no search window (see Gates without a window below). Two
sectors can be in
arrival at once because the Viterbi latency overlaps the next gate. A third
``rd_start_i`` closes the oldest of them as aborted. Because the store ends
at the arrival, the front end must have written its last sample and hard bit
of the sector, the SISO tail included, by the arrival pulse. A sector that is
not clean can start its first SISO pass, which reads the slot, two cycles
after the pulse.

While a sector is in its gate, four kinds of report arrive about it, and each
report is kept in the row of the sector whose gate rose last.
A report in the clock of a ``rd_start_i`` still belongs to the sector before,
and a report in the clock of the sector's own arrival counts for it.

.. list-table::
   :header-rows: 1

   * - Input
     - Kept in the row
   * - ``sync_valid_i`` with ``sync_missed_i``, ``sync_secondary_i``
     - a mark found (primary or secondary) or a search that found neither.
       ``sync_secondary_i`` with a found mark sets the secondary flag. A
       split sector has one result per fragment, and both are kept
   * - ``asperity_i``
     - the asperity flag, set by any clock with it high
   * - ``aborted_i``
     - the abort flag
   * - ``timing_lost_i``
     - the lock-loss flag, set by any clock with it high

At the top level ``aborted_i`` comes from ``jh_recov`` as a one-clock pulse,
in the clock after the later of two events: the fall of the sector's last gate
(other than at a split) and the sync result of its last fragment. It is raised
when that gate fell before the codeword's last bit as its sync result places
it, by the rule of the Errors table in the interface specification, and never
for a fragment whose own search found no mark. For a whole sector at its
nominal origin with the reset values, the gate must stay high for 4,460 clocks
in the large build. The pulse comes before the sector's arrival pulse, because
the sync result leads the final decisions.

``timing_lost_i`` is a level from ``jh_tr``. It is high from the clock after
the timing loop judges the read out of lock until the clock after the next
``rd_start_i`` or ``flush_i``, so its value in the clock of ``rd_start_i``
still belongs to the read before. The judgement covers both fragments of a
split read, and it is final by the read's arrival. The flag is carried to
``release_o`` whatever the completion code.

At ``arrival_valid_i`` of a stored sector the first matching rule applies:

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - a search found no mark and no result found one
     - slot and entry freed, row complete with ``SC_SYNC_MISSED`` and
       ``stored = 0``
   * - the abort flag
     - slot and entry freed, row complete with ``SC_ABORTED`` and ``stored = 0``
   * - ``arrival_clean_i``
     - slot freed, entry to ``OWN_RS``, row complete with ``EXIT_CLEAN`` and
       zero iterations
   * - otherwise
     - the sector waits for the loop

A missed mark ranks above an abort, because without a mark the sector has no
codeword position to measure the gate against. A split sector is therefore
``SC_SYNC_MISSED`` only when neither fragment found a mark, and its secondary
flag is set when either fragment was placed by its secondary mark. The
secondary and asperity flags are passed on in the release. For a sector that
was not stored the reports and the arrival pulse are consumed and ignored.

Gates without a window
~~~~~~~~~~~~~~~~~~~~~~

A read gate that falls before its search window opens leaves no stream, so
the detector gives no syndrome pulse for it. The timing loop still gives a
missed sync result three clocks after the last equalized block, and the
scheduler closes the sector at that result. It follows the fragments and
windows of the sector whose gate rose last with two more inputs:

.. list-table::
   :header-rows: 1

   * - Input
     - Meaning
   * - ``window_start_i``
     - the search window of the fragment in its gate opens
   * - ``rd_fragment_i``
     - the second fragment of a split sector starts, and its window is not
       yet open

A sync result of the sector's last fragment (the only one, or the second of a
split sector) in a clock in which no window has opened since that fragment
started closes the sector at once. It leaves the arrival queue, and no
arrival pulse is expected for it. The row is complete with ``stored = 0``,
``SC_SYNC_MISSED`` when no fragment found a mark and ``SC_ABORTED``
otherwise, and its slot and entry are freed as for an arrival with that
result. A sector ahead of it that is still in arrival keeps its own pulse,
and an arrival of that sector in the same clock is taken first. After the
close the sector takes no more reports, so a report before the next read gate
is dropped. The missed result of a first fragment with no window only marks
the row, and the sector goes on with its second fragment.

The loop
--------

The loop runs in phases. A phase contains at most one SISO pass and at most one
decoder pass. The two oldest sectors that have arrived and not yet left are
the active pair, and each holds one LLR context for as long as it stays in the
loop. Each active sector's next pass alternates between SISO and decoder,
starting with the SISO. An outer iteration is one SISO pass followed by one
decoder pass, and the iteration count is the number of decoder passes.

The loop controller has three states.

Open
   At an open cycle ``o``, if fewer than two sectors are active and a sector is
   waiting, the oldest waiting sector joins and takes the lower-numbered free
   LLR context. Then the older active sector gets its next pass. The younger
   active sector gets its next pass too if that pass is on the other unit and
   is not held out (see Running alone), and otherwise it sits out the phase.
   If no pass is issued, the controller stays
   in open, so the first cycle at which a newly arrived sector can join is one
   cycle after its ``arrival_valid_i``.

Run
   The commands are asserted from ``s = o + 1`` and held until their
   ``*_ready_i``. The phase length ``P`` is ``SISO_CLOCKS`` when a SISO pass was
   issued and ``DEC_CLOCKS`` otherwise. A unit must pulse ``*_done_i`` no later
   than cycle ``s + P - 1``. The close cycle is ``c = s + P``, or one cycle after
   the last done pulse if that is later.

Close
   At the close cycle the results are applied (below). The next open cycle is
   ``c + 1``, so consecutive phases start ``P + 2`` clocks apart.

A unit that finishes early changes nothing, because the phase waits for its
padded length. This makes the timeline independent of the actual pass times.

Commands
--------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``siso_cmd_o.slot``, ``llr_context``, ``pset``
     - the sector's slot, context and parameter set
   * - ``siso_cmd_o.iteration``
     - decoder passes completed so far. At 0 the SISO must take its prior as
       zero, because the context still holds the previous sector's values.
   * - ``dec_cmd_o.llr_context``, ``entry``, ``pset``
     - the sector's context, entry and parameter set
   * - ``dec_cmd_o.iteration``
     - decoder passes completed before this one
   * - ``dec_cmd_o.first``
     - 1 when ``iteration`` is 0
   * - ``dec_cmd_o.final_pass``
     - always 1

Convergence is only known at the end of a decoder pass, and a forced stop is
decided there too, so the decoder writes the hard decisions (and later the
erasure map) into the entry after every pass, and ``DEC_CLOCKS`` includes that
write. A sector that leaves the loop therefore finds its final info bits in its
entry with no extra command. In a ping-pong phase the SISO pass is the longer
one, so the write costs nothing there. The decoder writes the info bits of each
column at its last touch through the 256-bit entry port, so a pass with its
write ends within 599 (1,082) clocks.

Close rules
-----------

At a close cycle ``c`` the sector that ran a SISO pass moves its context to
``OWN_DEC``. The sector that ran a decoder pass increments its iteration count
to ``n`` and the first matching rule applies:

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition
     - Exit
   * - converged
     - ``dec_result_i.converged``
     - ``EXIT_CONVERGED``
   * - stalled
     - ``dec_result_i.stalled``
     - ``EXIT_STALLED``, ``EV_STALLED``
   * - budget
     - ``n >= budget``
     - ``EXIT_STOPPED`` with ``budget_hit = 1``
   * - forced stop
     - the sector is the older active one, and either no slot is free and
       ``age > SLOT_STOP_AGE``, or no entry is free and
       ``age > ENTRY_STOP_AGE``. From ``n = 8`` on, ``ALONE_SLOT_STOP_AGE``
       and ``ALONE_ENTRY_STOP_AGE`` apply instead
     - ``EXIT_STOPPED``, ``EV_FORCED_STOP``
   * - none
     - otherwise
     - the sector stays, context to ``OWN_SISO``

The free counts are taken at cycle ``c`` before this close frees anything.
``age`` is ``c - r``, where ``r`` is the cycle of the latest ``rd_start_i``
before ``c``. It saturates at 32,767 and starts there after a reset or flush.

A sector that leaves frees its slot and its LLR context and passes its entry to
``OWN_RS``, and its row is complete with ``SC_OK`` and ``stored = 1``.

Budget
------

The budget of a sector is ``m``, the parameter set's ``max_iterations`` (taken
as 1 when it is 0), for the older and the younger active sector alike. A sector
that has ``extended`` set and is the only row in the table gets 15 instead.

Forced stop
-----------

The next read gate can rise ``GATE_CLOCKS`` after the last one. If no slot is
free at that time, the sector that arrives then overruns. The scheduler
therefore stops the older active sector at the last of its iteration ends that
lies before that time. At each of its iteration ends it checks whether one more
iteration, which ends at most ``ITER_SPAN`` later, would still end before the
next possible gate. If not, and no slot is free, it leaves now. A shortage that
clears before the iteration end (a slot or entry freed by a clean arrival, a
leaving sector or the RS decoder) cancels the stop, so the stop is a mark that
is only acted on at an iteration end.

When entries are short the stop comes ``DRAIN_CLOCKS`` earlier, so that the RS
decoder can release the stopped sector's entry before the gate. The decision
write is already part of the decoder pass.

From its eighth decoder pass on, the older sector is checked against one more
iteration run alone (``SISO_CLOCKS + 2`` and ``DEC_CLOCKS + 2``), because the
rule below keeps the younger sector's SISO pass out of that iteration's decoder
phase whenever a paired phase would end past the deadline.

The younger active sector is never forced to stop, and it keeps its full
budget. Its row is released after the older one, so stopping it early would
free no entry sooner, and the older sector's stop already leaves a slot for
the next gate. When the older sector leaves, the younger one becomes the older
sector and the stop applies to it from its next iteration end.

Running alone
~~~~~~~~~~~~~

In an open cycle in which the older sector's next pass is its decoder pass and
the younger sector's next pass is a SISO pass, the younger pass is held out, so
the phase lasts ``DEC_CLOCKS`` and the older sector frees its slot sooner. The
scheduler cannot know a sector's need, so the rule bounds it by the load
condition. Let ``n_o`` and ``n_y`` be the iteration counts of the older and the
younger sector, ``b`` the older sector's budget, ``S = SISO_CLOCKS + 2`` and
``D = DEC_CLOCKS + 2``. The deadline ``T`` is counted from the latest
``rd_start_i`` and is the earliest gate that can find a pool empty, taken from
the free counts ``f_s`` and ``f_e`` of this cycle:
``T = (f_e + 1) GATE_CLOCKS - DRAIN_CLOCKS - 8`` when ``f_e <= f_s``, and
``T = (f_s + 1) GATE_CLOCKS - 8`` otherwise. The younger pass is held out when
``n_o < b`` and either of these holds:

* ``n_o >= 7`` and ``age + S > T``, so the older sector's last iteration ends
  before the deadline;
* ``n_y >= 2``, ``age + D + k (S + D) <= T < age + S + 2 k S`` with
  ``k = b - n_o - 1``, so only a run alone brings the older sector to its budget
  in time, and ``age + 2 S max(v - n_y, 0) > T``, where ``v`` bounds the
  younger sector's need (below).

The second rule waits for two passes of the younger sector, because sectors of
1 or 2 would otherwise hold their slots behind it. The bound ``v`` is the
largest need that the load condition allows the younger sector when the older
one is the sector of 12. When the older sector is one of the two rows ahead of
the younger one in tag order, they share a window and ``v = 7 - a``, where
``a`` is the iteration count of the row ahead of the younger one, passing over
the older one (0 before the first release after a reset or flush). Otherwise
the younger sector's window holds no sector of 12 and ``v = 10 - a_1 - a_2``,
from the iteration counts of the two rows ahead of it. Both bounds are floored
at zero.

Release
-------

When the oldest row of the table is complete, ``release_valid_o`` is asserted
with ``release_o`` from that row (tag, LBA, parameter set, entry, ``stored``,
code, exit reason, ``budget_hit``, iterations, the last ``unsatisfied`` count,
secondary, asperity and lock-loss flags, and ``reads``, the number of reads
merged into the sector's slot besides its own). It stays asserted with the same value until ``release_ready_i``,
and then the row is removed. A row that becomes complete at cycle ``d`` can be
released from ``d + 1``.

The scheduler's ``EV_OVERRUN``, ``EV_STALLED`` and ``EV_FORCED_STOP`` pulses
mark the clock of each decision. The registers raise the interrupt events and
count the statistics from the status records instead, so these pulses are not
counted twice.

For every release with ``stored = 1`` the RS decoder must pulse
``entry_free_valid_i`` with that entry exactly once, after its last read of
the entry. Releases with ``stored = 0`` have no entry and get no free pulse.

The table holds 16 rows (4 in the proof build). A read gate that finds it full
cannot be recorded, and it is counted as an overrun with no release. With eight
entries this needs eight or more unstored sectors waiting behind a read stream
that is held back, which you must avoid.

Held slot
---------

A read with ``combine`` = 1 in ``rd_sector_i`` keeps its samples for a retry.
When it leaves the loop and no slot is held, its slot passes to ``OWN_HELD``
instead of ``OWN_FREE``, and ``held_valid_o`` and ``held_slot_o`` show it from
the next cycle. At most one slot is held, so a combining read that leaves while
another slot is held frees its own slot. A combining read that arrives clean,
misses its mark or is aborted never holds its slot. Neither does a read with
the lock-loss flag, because its samples would spoil every later sum, nor a
split read in which either fragment found no mark. A failed split read whose
fragments both found a mark is held like any other read.

The RS result of the read decides whether the slot stays. At that read's
``entry_free_valid_i`` the held slot is freed when ``rs_success_i`` is high and
kept otherwise. ``held_valid_o`` is therefore high from the loop exit, a little
before the read's formatter result, and a read that succeeds drops it again.

Merging a retry
~~~~~~~~~~~~~~~

A retry with ``combine`` = 1 is granted a free slot like any read. Its merge
into the held slot is driven by the combining control in ``jh_recov``, which
raises ``combine_valid_i`` once the retry's data origin is known and holds it
until ``combine_done_i``. For a retry that is not split, the request rises in
the clock after its sync result, if that result found a mark. A split retry
waits through the servo wedge, because the origin of its second fragment and
that fragment's place in the slot are known only from the second fragment's
own sync result. Its request rises in the clock after that result, if either
fragment found a mark. When the second fragment missed its mark and the
retry's store has already ended in that clock (its gate fell before the
window opened, so the sector was closed), no request is raised. The scheduler
takes the merge in the first cycle of
``combine_valid_i`` when all of these hold, and otherwise ignores it:

* a slot is held and no other merge or combined read uses it,
* the sector whose gate rose last is stored and has ``combine`` = 1.

``jh_recov`` raises the request only while ``held_valid_o`` is high, and drops
a request that the scheduler ignored once ``held_valid_o`` falls. That retry is
then decoded alone from its own slot.

That sector's own slot is the merge source. At ``combine_done_i`` the held
slot's read count goes up by one, and the sector takes the held slot. If it is
already waiting (it arrived during the merge, and its source slot was
``OWN_MERGE`` meanwhile), it becomes a waiting sector at once. Otherwise it
takes the held slot at its arrival. Either way its own slot is freed at that
moment, and its release carries ``reads`` equal to the held slot's read count
minus one. The combined sector then runs the loop from the held slot, and when
it leaves, the slot returns to ``OWN_HELD`` and waits for its RS result as
above. A merged retry that arrives clean also waits for its RS result. A whole
retry that finds no mark is not merged and does not count. A merged retry that
is aborted, and a split retry with one fragment placed, still count, because
the merge added only the samples that they wrote.

Reads that lost lock
~~~~~~~~~~~~~~~~~~~~

A merged retry with the lock-loss flag releases the held slot, because its
samples are already in the sum. This follows the flag alone, so a retry that is
later aborted or misses its mark releases the slot too. The release takes the
path of ``release_held_i`` during a merge, at the later of the two events:

* At ``combine_done_i``, when the flag was set before or during the merge. The
  retry then runs from its own slot with ``reads`` = 0, and a retry closed
  during the merge frees its source slot at the same time.
* In the first clock of ``timing_lost_i``, when the merge has ended and the
  retry has not yet arrived. The retry gives up the held slot's count and
  runs from its own slot with ``reads`` = 0 from its arrival.

``held_valid_o`` is therefore low from the clock after
max(first clock of ``timing_lost_i`` for the retry, clock of
``combine_done_i``). The retry is never held afterwards, so if it fails the
next combining read starts a new sum.

``release_held_i`` acts on whichever slot is held in its clock. After a retry
has released a slot and another sector's failed read has taken the hold, a
late request frees that new slot by the rules of the table below.

.. list-table:: Release of the held slot
   :header-rows: 1

   * - Event
     - Held slot
   * - RS success of the read that left it held
     - freed at its ``entry_free_valid_i``
   * - RS failure of that read
     - kept
   * - The fourth read leaves the loop, arrives or is closed
     - freed at once, or at the end of its merge if that is later
   * - A merged retry with the lock-loss flag
     - freed as stated above
   * - A combined read with a fragment that found no mark leaves the loop
     - freed at once
   * - ``release_held_i`` (``CTRL.RELEASE_HELD``, or ``jh_recov`` for a
       combining read of another sector) while no merge or combined read uses it
     - freed on the next cycle
   * - ``release_held_i`` during a merge
     - freed at ``combine_done_i``, and the retry runs from its own slot with
       ``reads`` = 0
   * - ``release_held_i`` while the combined read waits or runs in the loop
     - freed when it leaves the loop
   * - ``flush_i`` or reset
     - freed

An RS success or release request that comes while the slot is in use is kept
and acted on in the same way when the use ends. A request and an RS success in
one cycle free the slot once.

Flush
-----

``flush_i`` discards the sector table and returns every slot, context and entry
to ``OWN_FREE`` on the next cycle. Pending commands are dropped, because the
SISO, the decoder and the RS decoder take the same flush and close their own
work. ``age`` returns to its saturated value.

Properties
----------

The scheduler carries these properties as concurrent assertions, and the proof
build checks their single-expression forms with SymbiYosys
(``formal/isched``):

* every slot, context and entry that is not free is named by exactly one live
  sector (or, for an entry, by one released sector awaiting its free pulse,
  and for a slot, by the held slot or a merge source whose sector has left),
  its owner code matches that sector's state, and every free one is named by
  none;
* the held slot runs in the loop exactly while one combined sector names it;
* releases leave in tag order, once each, with ``stored = 1`` exactly when the
  code is ``SC_OK`` and the code is one of ``SC_OK``, ``SC_OVERRUN``,
  ``SC_SYNC_MISSED`` or ``SC_ABORTED``;
* no sector runs more decoder passes than ``max(max_iterations, 1)`` unless it
  has ``extended`` set;
* with the harness below, a sector is released at most 66 clocks after the
  previous release while any sector is in the table.

The proof harness gives every parameter set a budget of 2 iterations, answers
commands within 2 clocks, ends every SISO and decoder pass within 3 clocks of
its command handshake and every merge within 2 clocks of its request, sends
each arrival within 4 clocks unless a sync result has closed the gate, and
returns each entry within 2 clocks of its release. It holds back a read gate
whose table row is still that of the oldest sector in arrival. That cannot
happen at the top level, because read gates are at least ``GATE_CLOCKS`` apart
and a sector arrives well within one such period. It merges a stored combining
read in its gate into the held slot when no earlier combined read is still in
the table, and raises the detector's first-block flags only while a stored
sector is in its gate. The results are free inputs, and so are the read gates,
the combine and split flags, the window starts, the sync results, aborts,
asperities and lock-loss flags, the arrival codes, the RS results, the release requests and flush.
A second fragment starts only in the gate of a split sector. The same harness
runs 200,000 random clocks in Verilator with the properties as concurrent
assertions.

Because every pass ends inside its padded length, a loop phase takes at most
``SISO_CLOCKS + 2`` = 8 clocks. The release bound is the worst case of the
oldest sector: 10 clocks for two arrivals (its own and that of an overrun
sector released before it), 4 for a merge,
six phases (one to join the pair, one lost to a younger sector that joined
first, and four passes) and 4 for the release handshake.

.. list-table:: Proof results
   :header-rows: 1

   * - Properties
     - Task
     - Result
   * - Ownership and the held slot (``ownership_exact``)
     - ``prove``
     - proven, unbounded
   * - Iteration and table bounds (``iteration_bound``, ``table_bound``)
     - ``prove``
     - proven, unbounded
   * - Release order, status, existence and iteration limit
     - ``prove``
     - proven, unbounded
   * - Release bound (``progress_bound``)
     - ``prove``
     - proven, unbounded

The ``prove`` task of ``formal/isched/isched.sby`` is k-induction of depth 2
(smtbmc with bitwuzla) and takes about half a minute. It closes because the
harness also asserts twelve invariants that tie the sector table to the
arrival queue and the closed gates behind it, the front-end store, the loop
phase and pair, the stand-ins, the entries awaiting their free pulse, the held
slot and the merge, the phase length and the wait since the last release. They
are proven in the same run, and none is assumed.
When you add state to the scheduler, extend these invariants, or the induction
will fail with a trace that starts in an unreachable state.

The release bound is proven by splitting the clocks since the last release by
the state of the oldest sector (``invariant_bound``):

.. list-table:: Release bound split
   :header-rows: 1

   * - Oldest sector
     - Counter
     - Bound (clocks)
     - Tied to
   * - In arrival or merging
     - ``early_q``
     - 14
     - ``arrival_age_q`` and ``merge_time_q``
   * - Waiting or in the pair
     - ``loop_q``
     - 48
     - phase ends (``ends_q``), ``phase_time_q`` and the phases still needed
   * - Done
     - ``done_q``
     - 2
     - ``release_wait_q``

The loop part counts the phase ends while the oldest sector waits or is in the
pair, which are at most 8 clocks apart (``invariant_phase``). The phases it
may still need are its passes left in the first place of the pair, one more in
the second place when it sits out the phase, and 5 or 6 while it waits, so the
ends and the phases still needed never exceed 6. While the oldest sector
arrives or merges, the pair is empty because every younger sector arrives
after it, and while it waits the pair is never full. The three bounds add up
to 64 clocks, two under the release bound. The random run
(``test_properties_in_simulation``) gives a longest wait of 37 clocks with its
seed 5, and 37 to 38 clocks over seeds 1 to 8.

Sector buffer
-------------

The sector buffer (``jh_sbuf``) holds the pools that the scheduler grants:
six sample slots (two in the proof build), two LLR contexts and eight decision
entries (two in the proof build). Every RAM word carries SECDED over each 64
data bits (``secded_check`` and ``secded_decode`` of the shared package). A
single error is corrected and pulses ``EV_SECDED_SINGLE``. A double error
pulses ``EV_SECDED_DOUBLE`` and is handled as the table below says. Only one
owner touches a slot, context or entry at a time, which the buffer asserts
but does not arbitrate.

Sample slots
~~~~~~~~~~~~

A slot holds, for every stream position from the window start on, a 10-bit
sample sum, a 3-bit read count, an asperity flag and the hard path bit. While
``fe_store_i`` is high, the front end writes L equalized samples a clock into
slot ``fe_slot_i``. Each is stored sign-extended with a count of 1 and the
clock's ``asperity_i``. The Viterbi hard bits arrive later on ``hard_valid_i``,
also L a clock in stream order, and go to slot ``hard_slot_i`` while
``hard_store_i`` is high. ``window_start_i`` marks stream position 0 of the
samples and ``hard_first_i`` that of the hard bits. The next sector's window
can start before the last hard block of the sector before, which then still
lands in its own slot.

A slot holds 40,960 positions. That covers a search window of 4,095 bits,
both marks, the 35,328 codeword bits and the SISO's tail and block rounding.
Positions past the capacity are dropped, and a SISO read that reaches past it
fires an assertion. Positions that the front end never wrote read as zero
(sample, count and hard bit), so the SISO sees them as erased.

The first ``sync_valid_i`` of the window whose ``missed`` bit is low fixes the
slot's layout: the origin, and ``mark_len`` and ``secondary_offset`` of the
parameter set ``fe_pset_i``. Frame position q of the SISO port is stream
position ``origin - mark_len + q``, so frame position 0 is the first bit of
the primary mark.

The second fragment of a split sector is announced by ``rd_fragment_i``, and
its window start does not restart the slot. Its samples are stored from the
first multiple of 64 at or after the larger of two stream positions: the end of
the first fragment's samples, and the first fragment's stream position of frame
position B (its ``origin - mark_len + B``, or B when it has no origin yet). Its
hard bits, which carry on without ``hard_first_i``, follow them to the same
place. The second bound keeps room for the hard path of a first fragment whose
samples end before B. Each fragment keeps its own origin, from the first sync
of its own window whose ``missed`` bit is low. The frame is joined at the
boundary B given in the detector document (``split_bit_i`` is the sector's
``split_bit``): frame positions below B come from the first fragment and the
rest from the second. A fragment in which no mark was found is erased. Its positions read
with sample, count and hard bit 0 on the sector's first pass.

The SISO's hard path is written back at every frame position, an erased
fragment's included. From the end of a sector's first pass, every position
reads the hard path written back, also where the front end wrote nothing.

SISO port
~~~~~~~~~

The SISO reads S frame positions a clock at ``siso_read_position_i`` (a
multiple of S) and gets them exactly 2 clocks later. Each lane returns the
sample sum, count, asperity flag and hard bit of its position, and, at a
codeword position, the decoder's L_d of that codeword bit saturated to -31 ..
+31. Mark and tail lanes return a prior of 0.

On the first pass of a sector every lane returns a prior of 0. The buffer
does not read the L_d banks then, because they still hold the previous
sector's values or power-up contents, so those reads raise no SECDED event.
It takes the pass start and its first-pass flag from the SISO command
handshake (``siso_start_i`` and ``siso_first_i``, the latter set when
``iteration`` is 0).

A pass must read its blocks in increasing order from frame position 0 without
a gap, as jh_siso does, because the hard path and the words of a split
sector's second fragment are fetched ahead (see below). When the boundary B of
a split lies in block 0 or 1, there is no earlier block to fetch ahead in. The
buffer then fetches the second fragment's first sample words and hard path
words in the clock after ``siso_start_i``, from slot ``siso_slot_i``. That slot
must already be the pass's slot in that clock, and the first read must come at
least 2 clocks after ``siso_start_i``. jh_siso meets both (its slot is
registered with the command, and it reads 9 clocks after the handshake), so the
pass keeps its length.

Writes carry S new hard bits and S L_s values at ``siso_write_position_i``,
for the slot and context of the latest read. They can run at any distance
behind the reads of the same pass, but each block must be written once, in
increasing order from frame position 0.

The frame maps to codeword indexes as described for the detector. With ML =
``mark_len`` and SO = ``secondary_offset``, frame position q holds written
bit q - ML for ML <= q < ML + SO and written bit q - 2 ML for 2 ML + SO <= q <
2 ML + 35,328. The written order maps to codeword order through the pair
offsets of the code package.

.. list-table::
   :header-rows: 1

   * - Array
     - Word
     - Access
   * - Samples
     - S positions of 13 bits, two banks by word parity
     - the front end writes its word every clock, a read fetches two
       neighbouring words and shifts them by the layout. The block that
       straddles a split's boundary takes its first lanes from the first
       fragment and the rest from the second. The block before it reuses the
       word it shares with the block before that, so one bank is free to
       fetch a word of the second fragment, and the straddling block reuses
       the word it shares with the block before it, so the other bank fetches
       the second fragment's other word. A straddling block 0 or 1 takes both
       words of the second fragment from the fetch at the pass start
   * - Hard path
     - 64 positions, two banks by word parity, words w and w + 2 of a bank
       in one RAM line
     - a read of a block whose index is a multiple of 64 / S fetches the
       two words that hold the next 64 / S blocks, and the later blocks come
       from that copy. The second fragment's words of a straddling block are
       fetched in its own clock, or in the clock before when it starts a word,
       or at the pass start when it is block 0.
       Written blocks are combined into whole words, queued and written in
       the clocks without a fetch. A line is always written whole, so the
       first word of a line is held until its partner is written with it,
       and the last word of a pass closes the open line of both banks. The
       front end keeps the first word of each line for the same reason. A
       straddling block closes the first fragment's word and starts a word
       of the second
   * - L_d
     - one column. Info column c is held in bank c mod 4 at address
       floor(c / 4) in the large build, and in bank c mod 2 at address
       floor(c / 2) in the small one. Parity column p, counted from the
       first, is held in one of two more banks by p mod 2, at address
       floor(p / 2)
     - a SISO read fetches up to two neighbouring info columns and two parity
       columns at once, each from its own bank
   * - L_s
     - one column, one RAM per context with the info columns first
     - written blocks fill an info column and a parity column in codeword
       order, and each is written when its last row arrives. When both
       complete in the same clock, the parity column is written a clock later

The L_s combining relies on the codeword order of the written bits. Info bits
arrive in increasing info index, and parity pair j carries parity bits 2j and
2j+1, so both columns fill row after row. The hard path word that holds the
last block of a pass (block B - 1 of the detector's pass, from the slot's
``mark_len``) is written right after that block. The first word of a pass also
clears the positions before frame position 0, which are never read again.

Decoder port
~~~~~~~~~~~~

The decoder reads and writes one column of R rows a clock in codeword order.
Column c holds codeword bits cR to cR + R - 1, so parity block i starts at
column 132 + i in the large build and at column 264 + 2i in the small one. A read returns the L_s written by the last SISO
pass (``dec_extrinsic_o``) and the stored L_d (``dec_message_sum_o``) exactly
2 clocks later. ``dec_asperity_o`` carries an asperity flag per row with the
answer. It is set where the stored L_s holds the reserved code -32, which the
buffer writes for a zero L_s of a bit whose sample carried the asperity flag,
and such a value reads as 0. On a pass with
``first`` set (``dec_start_i`` and ``dec_first_i`` from the command handshake)
the L_d banks are not read and ``dec_message_sum_o`` is 0, for the same reason
as the SISO's first pass.

At a column's last touch the decoder reads its L_s a second time with
``dec_ls_read_i``, at ``dec_read_column_i`` of the same context. This read
takes the context's L_s RAM alone and answers on ``dec_extrinsic_o`` exactly 2
clocks later, with ``dec_read_valid_o`` low and ``dec_message_sum_o`` and
``dec_asperity_o`` unchanged. It must never fall in the same clock as
``dec_read_i``, because each context has one L_s RAM. Its SECDED outcome is
reported like that of any decoder read, so a word with a single error raises
``EV_SECDED_SINGLE`` in the clocks of both answers.

The decoder's read and write can meet in one L_d bank in the same clock. The
read goes first and the write waits in a queue of four. The queue drains in
any clock in which its bank is not read, and it never needs to forward data,
because the decoder reads a column only at its first touch in a pass and
writes it at its last.

Decision entries
~~~~~~~~~~~~~~~~

Each decision entry is two RAMs of 143 words of 144 bits, one for the even
and one for the odd words, so the two writers and the RS reader of different
entries never meet. Index i of the RS port (128 bits) is word i of the entry,
held at address floor(i / 2) of RAM i mod 2. Info words 0 to 263 and erasure
words 264 to 285 follow the RS decoder's address map. The Viterbi writer
delivers 64-bit words into entry ``info_entry_i`` while ``info_store_i`` is
high, and two of them (even index first, then the odd one) make one RAM word,
so it must write each even word before its odd partner.
The decoder writes one group of 256 bits a clock, and group g fills words 2g
and 2g + 1 at address g of both RAMs. Erasure words read as zero until the
decoder writes their group, counting from the first info word
(``info_first_i``) of the next sector in that entry. An RS read answers exactly 2 clocks later. A
corrected single error in the words read raises ``rs_read_corrected_o`` with
the answer.

Memory errors
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Array
     - Effect of a double error
   * - Samples
     - every field that touches the failed 64-bit code reads as sample 0,
       count 0 and asperity set, so the SISO treats those bits as erased
   * - Hard path
     - the 64 positions read their stored bits with the asperity flag set
   * - L_d, L_s
     - every value that touches the failed code reads as zero
   * - Decision entry
     - ``rs_read_error_o`` rises with that read

A sample word holds 13 S data bits, so its last code is shortened (zero data
bits are implied and not stored). L_s values are 6 bits wide and can straddle
two codes.

A corrected single error is also reported against the slot or context that was
read, so that the sector's status can show it. A SISO or decoder read reports
with its answer, and a merge reports the errors of both of its slots against
the source slot. A held word that starts past the held read's last sample was
never written, so the merge reports no correction for it.

.. list-table:: Correction reports
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``slot_corrected_o``
     - out
     - bit s is high for a clock when a SISO read of slot s, or a merge whose
       source is slot s, corrected a sample or hard path word
   * - ``context_corrected_o``
     - out
     - bit c is high for a clock when a SISO prior read or a decoder read of
       context c corrected an L_d or L_s word

The scheduler sets the sector's ``memory_corrected`` flag for a slot report
when the sector owns that slot and has not finished its passes, and for a
context report when the sector is in the active pair with that context. The
release carries the flag to the RS decoder, which also sets it for a corrected
read of the decision entry.

RAMs
~~~~

.. list-table::
   :header-rows: 1

   * - Pool
     - RAMs (words x bits), large build
     - RAMs (words x bits), small build
   * - Sample slot samples
     - per slot, two banks of 640 x 504
     - per slot, two banks of 1,280 x 256
   * - Sample slot hard path
     - per slot, two banks of 160 x 144
     - per slot, two banks of 160 x 144
   * - LLR context L_d
     - per context, four banks of 33 x 2,304 and two of 3 x 2,304
     - per context, two banks of 132 x 1,152 and two of 6 x 1,152
   * - LLR context L_s
     - per context, 138 x 1,728
     - per context, 276 x 864
   * - Decision entry
     - per entry, 256 x 144 and 64 x 144
     - per entry, 256 x 144 and 64 x 144

The buffer's RAMs sit behind the single-port wrapper ``jh_ram_sp``, and the
decoder's behind it or the one-read one-write wrapper ``jh_ram_1r1w``. With
the ASAP7 macros (``JH_ASAP7_MACROS``)
an array of at least 4,096 bits is tiled onto the macro shape of least cost.
A smaller array, or one of at most eight words, is built from flops, because a
macro row of 32 words or more would stay almost empty. Both forms answer a
read in the next clock and hold the word until the next read, and the flops
keep the SECDED check bits. The L_d parity banks are therefore flops in both
builds. You can count the macros, their area from the LEF files and the bits
in flops with ``make macros``.

Merge
~~~~~

The merge adds a retry's samples into the held slot position by position, at
the same frame position, so both reads meet at their own data origins. It runs
inside the slot pool as a pipelined stream over the held slot's frame, one word
of S positions every 2 clocks. Each step reads a held word in one clock,
decodes it in the next beside the source word read ahead for it, and writes the
merged word in the third, overlapped with the read of the next held word from
the other bank.

.. list-table:: Merge port
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``combine_valid_i``
     - in
     - request, held high from the first cycle until the cycle of
       ``combine_done_o``. It must drop in the next cycle
   * - ``combine_source_i``
     - in
     - slot of the retry, stable while the request is high
   * - ``combine_target_i``
     - in
     - held slot, stable while the request is high
   * - ``combine_done_o``
     - out
     - one-cycle pulse in the cycle after the last merged word is written

In a split slot the frame positions below B and those from B on come from
different fragments, each placed by its own origin and stored in its own part
of the slot. The merge therefore cuts the held frame into pieces at the
boundary of every slot that is split (B of the held slot, B of the source, or
both), and merges the pieces in frame order. Within a piece each slot takes all
its positions from one fragment, so the piece is merged like a whole frame,
with the origins of those two fragments. A piece in which either fragment found
no mark is skipped, because such a fragment holds no samples. A held read and
its retry normally share ``split`` and ``split_bit``, because a split
descriptor describes the sector format, and the frame then has two pieces. If
they differ, or only one of them is split, every position is still merged by
its frame position from the fragment that holds it in each slot, and the frame
has up to three pieces.

The request can start while the front end still writes the source slot, but
for a split source it must come after the sync result of the second fragment,
because the merge takes the layout of both slots at the request. A reader
fetches source words up to four ahead of the merge step, one word a clock, the
lower word first, from a bank that the front end does not write in that clock.
It reads a word only once the front end has written all of it or its store has
ended. Words stored before the request are therefore merged at the full pace of
one word every 2 clocks, and once the merge reaches the stream it follows it,
taking each word 3 clocks after the front end writes the word's last position.
The first step of each piece waits 7 clocks after the request or after the last
step of the piece before, which covers the longest wait of the first two source
reads behind the front end, so the end of the merge does not depend on the
phase of the stream. No other owner may touch the source or the held slot
during the merge, which the buffer asserts.

The end of the merge is exact, in clocks as the buffer samples its inputs.
At the top level these clocks relate to the retry's own signals by three fixed
offsets. R is the clock after the retry's sync result (``sync_valid_i`` of its
last fragment, the second one of a split retry), because ``jh_recov``
registers the request. A block is written to the slot in the clock in which
the front end gives it (``eq_valid_o`` with ``window_active_o``), so w_n has no
offset. E is the clock after the retry's arrival pulse (``arrival_valid_i``),
because the scheduler's ``fe_store_o`` is a register that falls then.

Let R be the first clock of ``combine_valid_i`` and Q = ``last_block`` + S the
length of the held slot's frame. The frame of a slot is placed by the slot
position of its frame position 0, its frame origin. That is origin minus
``mark_len`` for a slot that is not split and for the first fragment of a split
slot, and P_2 + origin - B for the second fragment, where P_2 is the slot
position at which the second fragment's samples start (see Sample slots) and
origin is counted from the second fragment's window start. The pieces are the
intervals [l, h) between neighbouring cut points among 0, the held slot's B if
it is split, the source's B if it is split, and Q, less the skipped pieces.
For a piece, b_t and b_s are the frame origins of the fragments that hold
frame position l in the held slot and in the source. The piece covers held
words f_0 = floor((b_t + l) / S) to f_1 = floor((b_t + h - 1) / S), so
F = f_1 - f_0 + 1, and it takes the source words n = s_0 .. s_0 + F in order,
where s_0 = f_0 + floor((b_s - b_t) / S). A merge of slots that are not split
has one piece, l = 0 and h = Q, with F = 1,106 words in the large build and
2,212 in the small one for a 24-bit mark, one more when b_t is not a multiple
of S. Source word n is ready at

* R + 7 if n is negative,
* max(R + 7, w_n + 3) if the front end's writes reach the end of word n, where
  w_n is the first clock in which it writes position (n + 1) S - 1 or a later
  one of the source slot,
* max(R + 7, E + 2) otherwise, where E is the first clock in which the front
  end no longer stores the source slot.

Note that the words between a first fragment's last sample and P_2 are reached
by the second fragment's first write. The step of the first word of the first
piece is at its ready clock. The step of the first word of each later piece is
at max(u + 7, ready clock), where u is the step of the last word of the piece
before, and the step of every other word n at max(step of n - 1 + 2, ready
clock of n). ``combine_done_o`` is high 3 clocks after the step of the last
word of the last piece. If every piece is skipped, nothing is written and
``combine_done_o`` is high at R + 1.

For slots that are not split and a source that the front end writes without a
gap from its window start at clock W, w_n = W + (n + 1) S / L - 1. With
N = floor(E' / S) - 1 the last word that is written in full (E' the source's
written extent in positions) and m = min(N, s_0 + F), ``combine_done_o`` is
high in the largest of

* R + 2F + 10,
* w_m + 2 (s_0 + F - m) + 6, if m >= max(s_0, 0),
* E + 2 (s_0 + F - max(N + 1, s_0)) + 5, if N < s_0 + F.

The first term is a merge at the full pace, the second one that follows the
stream to its last full word, and the third one that waits for the store to
end. A merge at the full pace over k pieces ends at R + 2 (F_1 + .. + F_k) +
7 k + 3. For a split retry the first fragment's words are all written before
R, so its piece normally runs at the full pace, and the piece of the second
fragment then follows that fragment's stream, with w_n = W_2 + ((n + 1) S - P_2) / L - 1
for its words (W_2 the clock of the second fragment's window start).

.. list-table:: Merge times measured by ``test_sbuf.py``, each equal to the rule
   :header-rows: 1

   * - Retry, request to ``combine_done_o``
     - Large
     - Small
   * - Requested in the clock after its primary sync result
     - 4,419 to 4,424 clocks, at most 3 after its last sample
     - 8,839 to 8,840 clocks, at most 4 after its last sample
   * - Placed by its secondary mark, requested in the clock after that sync
       result
     - 2,224 clocks, 338 after its last sample (mark at written bit 20,247)
     - 4,434 clocks, 3,599 after its last sample (mark at written bit 31,993)
   * - Cut off near written bit 20,000
     - 3,457 clocks, 970 after its last sample
     -
   * - Requested 2 or 301 clocks after its last sample
     - 2,224 clocks
     -
   * - Split, each fragment placed by its primary or secondary mark or by
       none, requested in the clock after its second fragment's sync result
       (36 merges a build)
     - 16 to 4,424 clocks, at most 2,065 after its last sample
     - 16 to 8,841 clocks, at most 3,628 after its last sample

.. list-table:: Merge of one position
   :header-rows: 1

   * - Case
     - Held position
   * - The fragment that holds the position in either slot found no mark, the
       source position lies outside the samples of its fragment, or the held
       position lies outside the samples of its fragment
     - unchanged
   * - The source sample has its asperity flag set or a SECDED double error
     - unchanged
   * - The held position has its asperity flag set
     - takes the source sample alone, with count 1 and the flag cleared
   * - The held count is already 4
     - unchanged, because the sum holds at most four samples
   * - Otherwise
     - sample sum and count added

The hard path and the layout of the held slot are not changed.
