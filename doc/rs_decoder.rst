Reed-Solomon decoder and read stream
====================================

jh_rsdec takes released sectors in tag order, reads each sector's decision
entry once, corrects it with the Reed-Solomon code over GF(2^12), removes the
modulation masks, checks the CRC and sends 512 data beats and one status
record per sector. The Chien search and the Forney values of a sector run
alongside its own stream, so a sector with errors leaves almost as soon as a
clean one, and the next sector is read and decoded while the current one
streams.

Entry read port
---------------

You read a decision entry through ``rs_read_o``, ``rs_entry_o`` and
``rs_read_index_o``. The buffer answers exactly 2 clocks later with
``rs_read_valid_i`` and the data, and it must accept one read every clock.
Every index of the entry is 128 bits wide, and the index selects which of the
two result buses carries the answer.

.. list-table::
   :header-rows: 1

   * - Index
     - Bus
     - Contents
   * - 0 to 263
     - ``rs_read_data_i``
     - info bits 128i to 128i+127, info bit 128i+j at bit j
   * - 264 to 285
     - ``rs_read_erase_i``
     - erasure flags of RS symbols 128(i-264) to 128(i-264)+127, the flag of
       symbol 128(i-264)+j at bit j

RS symbol 0 is the first symbol of the codeword (the highest-degree
coefficient, info bits 0 to 11). The bus that the table does not name is
ignored for that index, and flags of symbols at or past the codeword length
n = 2,747 + 2t are ignored. ``rs_read_error_i`` is sampled with
``rs_read_valid_i`` on every read and reports an uncorrectable SECDED error in
the words that were read. ``rs_read_corrected_i`` is sampled the same way and
reports a corrected single error.

For a sector with 2t parity symbols the decoder reads info words 0 to W-1,
where W = ceil(12n/128). It reads erasure words 264 to 264 + ceil(n/128) - 1
only when the sector may use erasures (see below), and it stops reading them
once the flag count passes the cap. The two kinds of read are interleaved, so
the buffer must not assume any order between them. Info bits past the end of
the codeword are ignored.

The decoder takes ``rs_parity`` of the sector's parameter set, which the
commit has already made even and at most 64.

Decoding procedure
------------------

A sector passes through four steps. Each step holds one sector at a time, and
the stream holds up to two.

1. Read. The entry words are read at one per clock and copied into one of
   three banks of the codeword buffer. Every three words give chunks of 10, 11
   and 11 symbols, and each chunk is added into the 2t syndromes by a Horner
   step. Symbols past the end of the codeword count as zero. Erasure flags are
   counted as they arrive and their locators are listed one per clock.
2. Locate. A sector whose syndromes are all zero skips this step and the
   next. Otherwise the erasure locator is built one erasure per clock,
   inversionless Berlekamp-Massey runs the remaining 2t - f iterations at one
   clock each, and the L terms of the error evaluator follow at one per clock,
   where L is the final locator length.
3. Search. Chien search evaluates the locator at 16 positions per clock (8 in
   the small build) in stream order. Each root is taken in turn, and its
   Forney value comes out of an 8-stage pipeline (four Horner chains of the
   evaluator and an inverse of the derivative). Corrections to data symbols
   go to a list in stream order, and a marker closes each sector's list. The
   search stops early once it has found L roots.
4. Stream. The buffer lines are read back, and each line is corrected once
   the search has passed it. Each superblock's mask word is removed
   (d = w ^ m), and 512 data beats leave on ``m_rd_*`` with TLAST on beat 511
   and the tag in TUSER. The CRC is run over the data as it leaves and
   compared with the stored CRC that follows it.

A sector decoded without erasures enters the stream when its search starts.
The search runs 16 (8) positions a clock against the 5.3 symbols a clock that
the stream takes, so it stays ahead after the first few lines. A sector
decoded with erasures enters the stream only after its search has passed,
because a failed erasure decode must fall back to errors-only decoding first.
Its errors-only retry waits for its search in the same way.

The stream is fed without a gap from one sector to the next. With no
back-pressure the first beat of a sector follows the last beat of the sector
before it in the next clock, as long as the next sector has finished its read
and Berlekamp-Massey by then.

Erasures are used only when all of these hold:

- the release reports an exit reason other than clean or converged,
- the sector has at least one flag,
- the flag count f is no more than min(pset.erase_cap, 2t - 2).

A sector with more flags than that cap is decoded errors-only. The decoder
corrects any pattern of e errors and f erasures with 2e + f <= 2t. If erasure
decoding fails, its corrections are dropped and the sector is decoded again
errors-only before failure is reported. A decode fails when 2L - f > 2t, when
the number of Chien roots differs from L, when a root falls outside the
codeword, or when a root is repeated.

A failed decode applies no correction, and the data leaves as it was read,
with one exception. When the errors-only decode of a sector without erasures
fails in the search, the sector has already begun to stream, so every
correction that the search found is still applied. That is the Forney value at
each root of the locator that falls on a data symbol and is not repeated. The
status reports the failure in every case, so you must not use the data of a
failed sector.

The erasure policy is applied when the map is written, and the decoder applies
only the cap.

Status record
-------------

The decoder fills these fields of ``jh_status_t``. The other fields (tag, LBA,
parameter set, exit reason, budget flag, sync and asperity flags, read count,
iterations, unsatisfied checks) are copied from the release.
``memory_corrected`` is 1 when a read of the sector's decision entry corrected
a SECDED single error, or when the release reports a correction in the
sector's slot or LLR context words.

.. list-table::
   :header-rows: 1

   * - Case
     - code
     - cause
     - rs_errors, rs_erasures
   * - RS decoded and CRC matches
     - SC_OK
     - CAUSE_NONE
     - L - f and f of the decode that succeeded
   * - RS decode failed
     - SC_FAILED
     - CAUSE_RS
     - 0 and 0
   * - RS decoded, CRC mismatch of the LBA kind
     - SC_FAILED
     - CAUSE_LBA
     - as for SC_OK
   * - RS decoded, any other CRC mismatch
     - SC_FAILED
     - CAUSE_CRC
     - as for SC_OK
   * - Uncorrectable SECDED error on any entry read
     - SC_MEM_ERROR
     - CAUSE_NONE
     - as for the other rows, from the entry as read
   * - Sector not stored
     - code of the release
     - CAUSE_NONE
     - 0 and 0
   * - Packet closed by a flush
     - SC_FLUSHED
     - CAUSE_NONE
     - as queued

Here L is the final locator length and f the number of erasures that the
decode which succeeded started from, so ``rs_errors`` = L - f counts the
errors located outside the erasures, and an erased symbol that was right still
counts in ``rs_erasures``. A decode that fell back to errors-only reports
f = 0. A sector whose syndromes are all zero reports zero errors and zero
erasures. With 2t = 0 the RS step corrects nothing and only the CRC decides.
For an ``SC_MEM_ERROR`` sector the two counts come from the same rules applied
to the entry as it was read, including the uncorrectable word, so a checker
must not compare them with a reference.

The CRC is linear, so when the data is right the difference between the stored
and the computed CRC is A^32768 (P_w ^ P_e), where A is the CRC step over one
zero bit and P_w and P_e are the presets of the written and expected LBA. The
decoder multiplies the difference by A^-32768 (a generated constant matrix)
and reports CAUSE_LBA when the result D is nonzero and D[31:16] is zero, which
is exactly the mismatch of a written LBA that differs from the expected one in
bits 15 to 0 only. Any other mismatch, including an LBA difference in bits 47
to 16, is reported as CAUSE_CRC. Random data errors give CAUSE_LBA with
probability 2^-16.

Unstored sectors and handshakes
-------------------------------

A release is taken in a clock in which ``release_valid_i`` and
``release_ready_o`` are both high. ``release_ready_o`` is high when the read
step holds no sector, no flushed packet is being closed, ``flush_i`` is low,
and, for a stored release, one of the three codeword banks is free. The read
step is empty from the clock after it hands its sector to the locate step. The
locate step takes a sector only when it holds none, and it holds a sector
decoded with erasures until that sector's search has passed and it has entered
the stream. A bank is free from the clock after the stream fetches the last
line of the bank's sector. Back-pressure on ``m_rd_tready_i`` therefore stops
the takes only through the banks and the steps, so with the stream held the
decoder goes on taking stored releases until all three banks are busy. An
unstored release needs no bank and is taken whenever the read step is empty.

A release with ``stored`` low reads nothing and sends 512 zero beats and its
status record with the release's code. ``entry_free_valid_o`` pulses once for
every stored sector when its decode ends, which is after its last read of the
entry. ``rs_success_o`` pulses with it when the RS decode succeeded and no
memory error was seen (the CRC is not known yet). A sector without errors can
end its decode while an older sector's search still runs, so entries are not
always freed in tag order. ``done_valid_o`` pulses in the clock in which the
last beat of a sector is accepted, with the same code as the status record.
The status record is queued at that moment, so every record follows its data,
records are in tag order and there is exactly one per sector. A taken rearm
restarts the tags at 0, so the first record of the new sequence can carry a
lower tag than the record before it, while the records of older sectors still
in flight keep their order.
``done_o`` and ``m_st_tdata_o`` are 0 while their valid is low, and
``release_ready_o`` is low in reset.

The order check (``rsdec_tag_order``) keeps the tags of the reads that have
started and have no record yet in a FIFO of 16 entries, one for each read sector
that can be in flight. A read start (``rd_start_i``, which pulses when the
recovery unit takes a read gate) pushes the started sector's tag
(``rd_start_tag_i``), and every record that does not close a flushed packet
must carry the tag at the head and pops it. Writes take tags from the same
sequence, so the check holds for any gap between read tags. A taken rearm needs
no rule of its own, because the restarted tags queue behind the reads still
open. A flush empties the FIFO and keeps the head's tag, and the
``SC_FLUSHED`` record of the closed packet must carry it
(``rsdec_flushed_tag``). The records of sectors whose TLAST transferred before
the flush were checked when they left. ``rsdec_reads_open_overflow`` fires on a
seventeenth open read, and ``rsdec_start_in_flush`` on a read start in the flush
clock. ``rearm_taken_i`` pulses in the clock in which the recovery unit takes a
rearm and feeds only the cover point ``rsdec_rearm_reads_open`` (a rearm with
reads still open). ``rd_start_i``, ``rd_start_tag_i`` and ``rearm_taken_i`` are
used by nothing else.

The decoder raises the per-record events of each status record, and
``EV_FLUSHED`` for a closed packet, as the interface's event table gives them.

Flush
-----

When ``flush_i`` is asserted while a packet is open (a beat is presented or
some beats were accepted), the packet is completed with zero beats up to TLAST,
under back-pressure, and its status record carries SC_FLUSHED. Every other
sector in the decoder is dropped, without status. Status records of completed
sectors that are already queued are kept. ``release_ready_o`` stays low while
the packet closes and is high again in the clock after its last beat.

``status_owed_o`` gives, in every clock, the number of status records that
will still be delivered after a flush in that clock. It counts the queued
records and a record queued in that clock, leaves out a record that transfers
in that clock, and adds one for a packet that is open or closing. The value
is at most 3, two queued records and the closed packet's record. The recovery
unit loads its count of reads in flight from it at the flush.

Timing
------

The table gives the clocks of each step, where f_words is the number of
erasure words read and L the final locator length.

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
   * - Read and syndromes
     - W + f_words + 4
   * - Locate, errors present
     - 2t + L + 3 (99 for 32 errors at 2t = 64)
   * - Search
     - 2,816/16 (2,816/8 in the small build), plus a clock for every root
       after the first in a group, plus 9, and it stops at the last root
   * - Stream
     - 512 beats, the first about 8 clocks after the stream takes the sector

Release to last beat with no back-pressure, from ``test_rsdec.py::test_latency``:

.. list-table::
   :header-rows: 1

   * - Sector
     - Large build
     - Small build
   * - Clean, 2t = 64
     - 790
     - 790
   * - 32 errors, 2t = 64
     - 898
     - 899
   * - Clean, 2t = 16
     - 786
     - 786
   * - 8 errors, 2t = 16
     - 825
     - 829

The budget is 950 clocks. The stream leaves no idle clock between sectors
(``test_rsdec.py::test_back_to_back``). A sector that waits for erasure
decoding or its errors-only retry adds the search time and a second locate
and search before it streams.
