Design Review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below is a fault they showed with a
concrete case, the fix now in the design, and the test or run that covers it.
Rows DR-16 to DR-20 come from a second pass over the fixed plan, and rows
DR-21 to DR-29 from a review of the recovery path: the timing lock, the held
slot, split reads and the gate judgement. Test names are pytest tests under
``dv/tests``.

The Result column gives the state of each row's tests. "Passes in CI" means
that every test named runs under ``make test`` or ``make formal`` with no
xfail mark. ``make test`` runs the ``base`` scenario and the
``reset_outputs`` and ``gate_error_tuser`` directed checks in both builds, and
the ``fullrate``, ``combine`` and ``split`` scenarios in the large build (the
Makefile's ``TOP_SCENARIOS``). Every other top-level scenario, and those three
in the small build, run only under ``make test-top-long``, outside CI, and
their result is the last run listed in the README. The RTL has changed under
several of those scenarios since their last run, and the whole list has not
been run on one head. The ``bursty`` scenario was retuned for the known pad
bits after its last run.

.. list-table::
   :header-rows: 1
   :widths: 6 27 8 23 20 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - DR-01
     - Small build, iteration needs 4, 1 repeating. The third gate takes the
       last slot and the oldest sector is stopped after 3 of its 4 iterations,
       although two slots would have freed before the next gate could rise.
     - serious
     - A forced stop only happens when no slot or entry will be free when the
       next gate can rise, at the last iteration end before then, and the
       stop is dropped if a slot frees first.
     - ``test_isched.py::test_small_patterns_no_forced_stop`` (patterns 4,1
       and 6,3,1), and the top-level ``slot_fill`` scenario of
       ``make test-top-long`` (the oldest sector at its limit as the last
       slot fills, both builds).
     - Passes in CI. ``slot_fill`` is timed for the present scheduling rule
       (``test_model_scenarios.py::test_slot_fill``, both builds) and its
       top-level run passed in both builds
   * - DR-02
     - One sector needing 12 iterations among neighbours at about 3.5 needs
       five to six slots. In the small build 1, 1, 12, 1, .. fills six
       entries and the ninth sector overruns. Four (three) combined slots
       cannot meet the throughput target.
     - serious
     - Three pools in both builds: six sample slots, two LLR contexts and
       eight decision entries. Entry shortage also triggers the forced stop.
       The load condition is stated for any window of three sectors.
     - ``test_isched.py::test_one_sector_of_twelve`` (both builds) and
       ``test_model_scenarios.py::test_bursty_load``, and the top-level
       ``bursty`` scenario of ``make test-top-long`` (both builds).
     - Passes in CI. ``bursty`` last run passed in both builds
   * - DR-03
     - A column holds three check messages of +18. A stored L_d saturated at
       +31 and a new L_s of -20 give Q = -7 where the true value is +16.
     - serious
     - L_d is stored at the full width of a sum of three messages, and the
       SISO reads a saturated copy.
     - ``test_model_decoder.py::test_dr03_column_keeps_full_sum`` and
       ``test_ldpc.py::test_decoder_passes``
     - Passes in CI
   * - DR-04
     - With a channel term of -4 and a prior of +6, the SISO output +2 is a
       posterior. The decoder adds L_d again and feeds each check its own
       message.
     - serious
     - The SISO writes L_s = LLR - L_d and takes the hard decision from the
       sign of the LLR.
     - ``test_siso.py::test_mixed_sector`` (a region where the prior opposes
       the channel, both builds) and ``test_siso_model_xcheck.py``
     - Passes in CI
   * - DR-05
     - The first codeword bit after the secondary mark carries the mark's ISI,
       but a slot holding codeword bits only gives the SISO a wrong expected
       signal there on every pass.
     - moderate
     - Slots hold samples and hard decisions in written order from the start
       of the sync search window, marks included, and the SISO treats mark
       and pad bits as known.
     - ``test_siso.py::test_mixed_sector`` (wrong mark and pad bits kept
       known), ``test_sbuf.py`` (frame positions with both marks), and the
       ``mark_edges`` scenario of ``make test-top-long`` with
       ``test_model_scenarios.py::test_mark_edges`` (written bits flipped
       beside both marks, on a clean and a noisy channel)
     - Passes in CI. ``mark_edges`` last run passed in both builds
   * - DR-06
     - The plan counted 456 excluded mask candidates per superblock. A data
       word excludes at most one candidate, so the bound is 228.
     - minor
     - 256 candidates behind a fixed 8-bit prefix.
     - ``test_model_write.py::test_mask_superblock_excluding_228_candidates``
       and ``test_wenc.py::test_superblock_excludes_228_candidates``
     - Passes in CI
   * - DR-07
     - Read 1 of a sector fails, its slot is freed when it leaves the loop,
       the next sector overwrites it, and the combining retry adds read 2 to
       nothing.
     - serious
     - A failed combining read's slot passes to the held owner. At most one
       slot is held, and RS success, the fourth read, firmware or a reset
       releases it.
     - ``test_isched.py::test_held_slot_merge_and_release``,
       ``test_held_second_failure_freed``, ``test_held_fourth_read_releases``,
       ``test_held_release_request`` and ``test_held_flush``, and
       ``test_recov.py::test_recov`` (join rule, release races), and the
       top-level ``combine`` (sectors recovered by two and three reads) and
       ``combine_cycle`` (every free slot taken by other sectors while one is
       held, ``STATUS.HELD`` after the reads and after a soft reset) scenarios
       of ``test_top.py``
     - Passes in CI, ``combine`` in the large build among them.
       ``combine_cycle`` and the small build's ``combine`` last run passed
   * - DR-08
     - A combining retry that is aborted at bit 20,000, misses its primary
       mark or meets an asperity adds partial or unplaced samples into the
       stored sums, which cannot be undone.
     - serious
     - A combining read lands in a free slot and is merged after its data
       origin is known, skipping unplaced and flagged samples. Each bit keeps
       a read count. A retry with a different target or FIR start is decoded
       alone.
     - ``test_sbuf.py::test_sbuf_merge_three_reads`` and
       ``test_sbuf_merge_partial_read`` (an aborted retry, unplaced and flagged
       samples skipped), ``test_recov.py::test_recov`` (a retry with a
       different target or FIR start decoded alone),
       ``test_model_combine.py`` (the merge table in the model), and the
       top-level ``combine_retry`` (aborted, secondary-placed and asperity
       retries, the fourth read) and ``combine_pset`` (another FIR start
       decoded alone, another set with the same target joined) scenarios of
       ``make test-top-long``, which pass in both builds
     - Passes in CI. ``combine_retry`` and ``combine_pset`` last run passed in
       both builds
   * - DR-09
     - Soft reset while the host holds TREADY low at beat 200 of a sector.
       TVALID falls without a handshake, the packet has no TLAST, and the
       younger sectors and queued descriptors vanish without status.
     - serious
     - The read stream closes the packet with zero fill, TLAST and a flushed
       status. Everything else is discarded and its tag range is reported in
       ``FLUSH_RANGE`` with an interrupt.
     - ``test_isched.py::test_flush_mid_traffic`` and
       ``test_regs.py::test_regs`` (flush range, access after reset), and
       the soft reset at beat 200 under back-pressure in the base scenario
       of ``test_top.py::test_top``
     - Passes in CI
   * - DR-10
     - A write underruns, its packet arrives late and is written at the next
       gate with the next sector's LBA seeding the CRC, and every later
       sector is one off.
     - serious
     - Each packet carries LBA[15:0] in TUSER, each write descriptor consumes
       exactly one packet, and a mismatch is a write error.
     - ``test_wenc.py::test_underrun_and_late_packet``,
       ``test_wenc.py::test_bad_packet``
     - Passes in CI
   * - DR-11
     - One unsatisfied check touches about 66 symbols, so every failure gives
       more erasures than 2t. A 1,000-bit asperity erases 84 symbols and fails
       a sector that had converged.
     - serious
     - Erase symbols with a bit in at least two unsatisfied checks, then
       asperity symbols, capped below 2t. A converged sector is decoded
       errors-only, and a failed erasure decode falls back to errors-only.
     - ``test_ldpc.py`` (the ranked and capped map against the model),
       ``test_rsdec.py::test_erasure_fallback`` and the ``recovery`` scenario
       of ``make test-top-long``, ``test_erase_policy.py`` (every
       ``erase_policy`` value and its cap), and the ``asperity`` scenario of
       ``make test-top-long`` (a burst in the middle of a sector, both
       builds)
     - Passes in CI. ``recovery`` and ``asperity`` last run passed in both
       builds
   * - DR-12
     - A split at bit 10,000 drops the gate inside the codeword, which reads
       as an abort, and the second fragment takes a new slot and the next
       descriptor. A missed mark in the second fragment is placed back across
       the wedge.
     - moderate
     - A gate fall at the descriptor's split continues the same sector. A
       missed mark is placed back only within its fragment, and a fragment
       with no mark found is erased.
     - ``test_fe.py::test_fe_split_keeps_loops``,
       ``test_tr.py::test_tr_split_missed_first``,
       ``test_tr_split_secondary_in_first``,
       ``test_tr_split_secondary_in_second`` and ``test_tr_split_at_secondary``
       (a missed mark placed back only within its fragment), ``test_sbuf.py::test_sbuf_split_sector`` (fourteen
       placements of the second fragment against a model of the rule, both
       builds), ``test_isched.py::test_split_fragment_results`` (sync missed
       only when both fragments miss), ``test_recov.py::test_recov`` (the gate
       fall at the split is no abort, and a split read is held and merged after
       its second sync result),
       ``test_model_scenarios.py::test_split_placement`` (every fragment's
       frame against the written sector), and the ``split`` scenario
       (splits at bits 300, 10,000, 17,632, 17,664,
       17,674, 25,000 and 35,000, a primary missed in either fragment and
       placed by its secondary, a fragment with no mark at either end, both
       fragments missed, errors beside the marks), and
       ``test_sbuf.py::test_sbuf_split_in_first_block`` (a seam in block 0 or
       1 of a SISO pass)
     - Passes in CI, ``split`` in the large build among them. The small
       build's ``split`` last run passed
   * - DR-13
     - A clean sector behind a 3-iteration sector waits for it and leaves
       2,554 clocks after its last sample.
     - moderate
     - The latency target applies to a clean sector whose predecessors have
       left. The RS decoder overlaps the next sector's syndromes and
       Berlekamp-Massey with the current stream.
     - ``test_rsdec.py::test_back_to_back`` and ``test_rsdec.py::test_latency``,
       and the ``latency`` scenario of ``make test-top-long``
     - Passes in CI. ``latency`` last run passed in both builds
   * - DR-14
     - A whole-block proof at 8-bit circulants cannot hold a 4 KiB sector,
       and a progress proof through Viterbi, 12 iterations and RS is over
       1,000 cycles deep.
     - moderate
     - Zero syndrome is proved on the encoder core, convergence on the
       decoder core, and ownership, order and progress on the scheduler with
       bounded stand-ins, each with its depth.
     - ``make formal`` (``formal/ldpc_enc``, ``formal/ldpc_dec``,
       ``formal/isched``)
     - Passes in CI for the zero syndrome, convergence (unbounded, k-induction
       of depth 48) and the scheduler's ownership, order and release bound of
       66 clocks (unbounded, k-induction of depth 2)
   * - DR-15
     - Whether a forced stop cuts a sector at 5 iterations or lets it finish
       depends on a race of about 1,000 clocks, so variable pass lengths make
       iteration counts impossible to match in the model.
     - moderate
     - Pass lengths are padded to their maximum and the scheduler decides only
       at phase boundaries.
     - ``test_isched.py::test_forced_stop_exact`` (both builds)
     - Passes in CI
   * - DR-16
     - After a soft reset the formatter's next write gate pairs with a
       descriptor queued before the reset, because gates carry no identity,
       and every later write lands on the wrong LBA.
     - serious
     - After a soft reset or a gate error the block disarms. It ignores gates,
       holds ``desc_ready_o`` low and discards its queued descriptors into
       ``FLUSH_RANGE`` until firmware writes ``CTRL.REARM`` with the
       formatter stopped. ``STATUS.ARMED`` shows the state.
     - ``test_recov.py::test_recov`` (gate errors, flush range, gates ignored
       until rearm, tags restart) and ``test_regs.py::test_regs`` (arming and
       rearm rules)
     - Passes in CI
   * - DR-17
     - A soft reset during a write packet leaves the rest of that packet on
       the stream, and the write path takes it as the next descriptor's
       packet, so the stream stays one packet out of step.
     - serious
     - The write path keeps its packet position and a count of packets owed
       to discarded descriptors through a soft reset, and discards them
       without consuming a new descriptor.
     - ``test_wenc.py::test_flush_mid_packet``
     - Passes in CI
   * - DR-18
     - When entries are the shortage, a forced stop at the last iteration end
       before the next gate frees the entry too late, because the final
       decision write and the RS decoder's release of the entry still take
       about 1,100 clocks.
     - serious
     - With entries short the oldest sector stops ``DRAIN_CLOCKS`` earlier,
       with the decision write inside the decoder pass. Under read
       back-pressure an overrun can still happen, and it is reported.
     - ``test_isched.py::test_forced_stop_entry_shortage`` (both builds),
       and the ``overrun`` scenario of ``make test-top-long`` (read back-pressure
       fills every entry, and two sectors leave as ``SC_OVERRUN`` in order
       with ``STAT_OVERRUNS`` and ``EV_OVERRUN``, both builds)
     - Passes in CI. ``overrun`` last run passed in both builds
   * - DR-19
     - A flagged bit whose three checks each returned +8 has L_d = +24. If the
       SISO gives it an LLR of 0, it writes L_s = -24, the decoder forms
       P = 0 and its first layer sends -8 against the value all its checks
       agreed on.
     - moderate
     - For flagged samples the SISO writes L_s = 0 and takes the new hard
       decision from the sign of L_d.
     - ``test_siso.py::test_mixed_sector`` (asperity burst) and
       ``test_model_siso.py::test_asperity_and_known_bits``
     - Passes in CI
   * - DR-20
     - Four combined reads with independent noise leave a residual with
       twice the deviation of one read, but an event's energy term stays at
       one read's value, so its margin falls from 2 sigma to 1 sigma instead
       of rising to 4.
     - moderate
     - Each error event's energy and bias terms are weighted by the read
       counts of the bits it covers. Filter taps and prior costs are not
       scaled.
     - ``test_siso.py::test_mixed_sector`` (read counts 2 and 3 and missing
       reads), and the top-level ``combine`` scenario of
       ``make test`` (two and three reads, large build)
     - Passes in CI
   * - DR-21
     - Split at bit 25,000. Read 1 finds the first fragment's mark and misses
       the second's, enters the loop with 10,328 bits erased, fails and is
       held with one fragment origin. Retry 2 finds both marks, but its
       second fragment has nothing to land on, so reads 2 to 4 repeat the
       same erasures and the sector fails, although retry 2 alone held every
       bit.
     - serious
     - A split read with a fragment that found no mark is never held, so the
       next retry is decoded alone.
     - ``test_isched.py::test_split_read_held_unless_unmarked``, the
       ``split_combine`` scenario of ``make test-top-long``
     - Passes in CI. ``split_combine`` of ``make test-top-long`` passes in both builds (head be1438d)
   * - DR-22
     - Read 1 fails locked and is held. Retry 2 joins, loses lock near bit
       15,000 and its gate falls at bit 30,000, so it leaves as
       ``SC_ABORTED`` without entering the loop. A release tied to the loop
       exit never fires, and reads 3 and 4 join a sum with 15,000 bad
       samples.
     - serious
     - A merged retry that lost lock releases the held slot whatever its
       code, at the later of the lock judgement and the merge end, by the
       path of ``RELEASE_HELD`` during a merge.
     - ``test_isched.py::test_lost_aborted_retry_releases`` and
       ``test_lost_merged_retry_releases`` (judgement before, during and
       after the merge), the ``lock_retry`` scenario of
       ``make test-top-long``
     - Passes in CI. ``lock_retry`` of ``make test-top-long`` passes in both builds (head be1438d)
   * - DR-23
     - The first fragment runs away to the frequency limit, and the second
       fragment starts from that clamped value and loses lock too.
     - moderate
     - The second fragment keeps the first fragment's F only if the read was
       not judged out of lock, and starts from 0 otherwise.
     - ``test_tr.py::test_tr_split_lost_first_fragment`` (both builds)
     - Passes in CI
   * - DR-24
     - With the reset 64-bit split preamble the zero-phase jump lands after
       tracking starts, so the early tracking error is large on a locked
       fragment. A monitor that flags it keeps every such split read out of
       the held slot.
     - moderate
     - The monitor is judged on in-read values, and its reset threshold
       stays above the error of a locked 64-bit second fragment.
     - ``test_tr.py::test_tr_split_short_preamble_tracks`` (no flag in
       either build), ``make lock-loss``
     - Passes in CI in both builds. ``make lock-loss`` flagged every read that
       lost lock and no locked read (README)
   * - DR-25
     - Near the failure SNR the frequency register of a few reads runs away
       to 827 to 5,676 against at most 209 on a locked read, and 2,000 to
       17,000 written bits come out wrong, with nothing in the status to say
       so.
     - serious
     - ``timing_freq_limit`` clamps F in every mode, and a lock monitor
       judges the read out of lock at the limit or when its mean tracking
       error passes ``timing_lock_threshold``. The judgement is sticky for
       the read and reaches the status record, the formatter result,
       ``STAT_TIMING_LOST`` and ``EV_TIMING_LOST``.
     - ``test_tr.py::test_tr_freq_limit_clamps``,
       ``test_tr_lost_read_leaves_no_trace``, ``test_regs.py::test_regs``
       (counter and event), ``make lock-loss``, the ``lock_retry`` scenario
     - Passes in CI. ``lock_retry`` passes in both builds (head be1438d),
       and ``make lock-loss`` flagged every read that lost lock and no locked
       read in its reduced runs (README)
   * - DR-26
     - A failed first read that lost lock is held, so every retry merges
       into its bad samples and no third or fourth read recovers the sector.
     - serious
     - A failed read that lost lock is not held (``held`` = 0), so the next
       retry starts fresh.
     - ``test_isched.py::test_lost_first_read_not_held``, the
       ``lock_retry`` scenario
     - Passes in CI. ``lock_retry`` of ``make test-top-long`` passes in both builds (head be1438d)
   * - DR-27
     - The second fragment of a split read restarts F at 0, which leaves the
       large build 13.5 PI steps off after a 255-bit split preamble at
       300 ppm.
     - moderate
     - The second fragment keeps the F that the first fragment ended with.
       A read gate start and a flush load F = 0.
     - ``test_tr.py::test_tr_split_restarts_loop`` and
       ``test_tr_split_short_preamble_tracks``
     - Passes in CI in both builds
   * - DR-28
     - A split read is never combined, because the merge follows one origin
       a slot, so a split sector that fails is recovered only by plain
       re-reads.
     - serious
     - A split retry is merged after its second fragment's sync result,
       each fragment at its own origin, switching at ``split_bit``, with a
       stated end clock.
     - ``test_sbuf.py::test_sbuf_merge_split_reads`` (random split bits,
       seams in the first two blocks, origins and marks, against a model of
       the rule, both builds), ``test_recov.py::test_recov``, the
       ``split_combine`` scenario
     - Passes in CI. ``split_combine`` of ``make test-top-long`` passes in both builds (head be1438d)
   * - DR-29
     - A read start drops the abort judgement still owed to the previous
       read, so a short read whose next gate rises before its sync result is
       never reported as aborted, and ``jh_tr`` counts blocks of the previous
       read still in the front end as blocks of the new one.
     - moderate
     - A sync result in the clock of the next read start is judged in that
       clock, and a fallen read with no sync result by then is aborted
       there. ``jh_tr`` drops blocks that reach it within ``FE_LATENCY``
       clocks of a read start.
     - ``test_recov.py`` (gates 1, 4 and 9 clocks after a short read's fall,
       196 cases a build), ``test_tr.py::test_tr_previous_blocks_dropped``,
       the ``gate_gap``, ``gate_gap_wide`` and ``gate_gap_mark`` scenarios
     - Passes in CI. The three scenarios pass in both builds
