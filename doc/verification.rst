Verification
============

The block is verified at three levels. Each hard unit has its own testbench
under ``dv/tb/``, run by a pytest file under ``dv/tests/`` that builds it with
Verilator and compares its results with the Python reference model in
``dv/model/`` or with an independent implementation (reedsolo, galois and a
NumPy parity check for the codes). The top-level testbench ``tb_top`` runs
``jh_rdc`` with bus-functional models of APB, the streams and the formatter,
and an ADC model that samples the channel waveform at the phase the block
commands. Every read is compared with the closed-loop read model: the
sector's data and status record, the formatter results, the decisions, and a
probe trace of PI codes, samples, sync results, passes and releases. The
scheduler, the LDPC encoder and the decoder's convergence rule are also proved
with SymbiYosys, and each proved property runs as concurrent SVA in the
simulations. The mutant table ``dv/mutants.tsv`` checks that the tests catch
one-line faults in the RTL, and a fault that no test can catch is proved
equivalent with Yosys.

Testbench structure
-------------------

The bus-functional models are modules of their own under ``dv/tb/bfm/``, one
model a file. A testbench places a model next to the DUT, connects the bus
variables to its ``ref`` ports and calls its tasks hierarchically (for example
``u_apb.access``). The variables stay in the testbench, so a test can still
drive a directed cycle on the same bus, as ``tb_top_score.svh`` does for its
back-to-back APB accesses. You add a model to a testbench with
``simrun.bfm_sources()`` in its source list.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Model
     - Function
     - Used by
   * - ``tb_apb_master``
     - APB4 transfers, one at a time across processes (``in_use``)
     - ``tb_top``, ``tb_regs``, ``tb_pset_traffic``
   * - ``tb_axis_source``
     - Write stream beats after random idle clocks (``gap_percent``)
     - ``tb_top``
   * - ``tb_formatter``
     - Descriptors, idle gates and the queue of formatter results
     - ``tb_top``
   * - ``tb_axis_sink``
     - Read stream packets with their tags and framing errors, ready at
       random (``ready_percent``) or held by the test (``hold``)
     - ``tb_top``
   * - ``tb_status_sink``
     - Status records, ready at random, held or forced by the test
     - ``tb_top``

Every model drives on the falling edge and samples on the rising edge. A task
reports a handshake that ran out of time (``ready``, ``accepted`` or
``found``) and leaves the check to the testbench.

The sinks keep their packet and record queues inside the model, and
``tb_top`` and ``tb_top_score.svh`` read and pop them by hierarchical name
(``u_read_sink.packet_tag``). Verilator copies a queue passed through a
``ref`` port, so a queue handed to the testbench that way would lose those
pops. ``tb_recov``, ``tb_recov_abort`` and
``tb_pset_traffic`` keep their own descriptor tasks, because they offer
descriptors from the rising edge, back to back or with a random LBA drawn in
the offering clock, which the formatter model cannot reproduce.

Set-up that a unit family shares is kept in an include file:
``regs/tb_regs_dut.svh`` (``tb_regs`` and ``tb_regs_trace``),
``recov/tb_recov_dut.svh`` (``tb_recov`` and ``tb_recov_abort``) and
``sbuf/tb_sbuf_dut.svh`` (``tb_sbuf_merge``, and ``tb_sbuf_slot`` and
``tb_sbuf_asperity`` through ``sbuf/tb_sbuf_siso_port.svh``). Each holds the
DUT, its port signals and, where the family has them in common, the check
task, the reset and the watchdog.

Running the tests
-----------------

You run the unit tests, the model tests and the top-level scenarios of CI
with ``make test``. It collects every ``dv/tests/test_*.py`` except the
``*_formal.py`` files, which ``make formal`` runs, so every unit and model
test named in this document runs in CI unless its row says otherwise. The
top-level scenarios of ``make test`` are those of the Makefile's
``TOP_SCENARIOS``: the ``base`` scenario and the ``reset_outputs`` and
``gate_error_tuser`` directed checks in both builds, and the ``fullrate``,
``combine`` and ``split`` scenarios in the large build. ``test_adc_model``,
``test_top_secded`` and ``test_top_saturation`` run on the ``base`` case
folder of each build.

``make test-top-long`` runs every top-level scenario outside CI, and
``JH_TOP_SCENARIOS`` picks some of them for ``dv/tests/test_top.py`` (for
example ``JH_TOP_SCENARIOS=secondary,asperity``). A name with a build in front
of it (``large-fullrate``) runs in that build alone, and a name that is not a
scenario stops the collection. ``test_zone_fields_matter`` (about six minutes
a build, model only) runs only when the ``zones`` scenario is selected. The
throughput, overload, recovery-rate, lock-loss, fixed-point and gate-level
runs below are long runs outside CI as well.

The scenarios are defined in ``dv/model/jh_model.py`` and
``dv/model/jh_scenarios.py`` (``NAMES``). A test named below as
``file::test`` is a pytest test under ``dv/tests/``, and a scenario name
stands for the runs of ``test_top.py`` with that scenario in both builds. A
directed check (``DIRECTED_NAMES`` in ``dv/model/jh_scenarios.py``) is named
the same way, but ``tb_top`` runs it alone with ``+directed=<name>`` on a case
folder that holds only its parameter sets and write sectors
(``directed.txt``), and only ``test_top.py::test_top`` judges it, by the
testbench's own checks. The read-limit checks also have their reads in
``limit.txt``, with a noise-free sector under each read in ``wave.bin`` and
its written data in ``r<k>_beats.hex``, and no read model case.

A test that fails stays in the suite, marked xfail with its reason. The README
lists those cases among its known issues.

Directed checks and defect scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The directed checks hold cases that the read model does not describe, and the
testbench judges them by the rules of ``interface.rst``. The defect scenarios
are read model cases like the others, each at the edge of one rule of the
interface, and every ``test_top.py`` test of a scenario judges them against
the model. ``test_model_scenarios.py::test_defect_scenarios`` and
``test_rule_defect_scenarios`` check in CI that each defect scenario's case
holds the situation it is named for.

The model follows the same rules as the design, so it can break a rule in the
same way. ``offset_gap`` and ``split_phase`` therefore also have a test of
their own, ``test_top_offset_gap`` and ``test_top_split_phase``, which judges
the DUT's status records, delivered data and logged PI codes by the rule alone.
The written phase of the testbench channel is PI code
128 (``CHANNEL_PHASE`` + 0.5) modulo 128, which is 0, because every written
transition lies half a bit period after a sample of code 0. The effective code
of a clock is the ``pi_code_o`` of ``PI_LATENCY`` clocks earlier, which is the
phase that samples that clock's block.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Name
     - What it checks
     - Run
   * - ``reset_outputs``
     - Every output of ``jh_rdc`` is 0 in the 8 clocks of power-up reset
       (directed)
     - CI, both builds
   * - ``gate_error_tuser``
     - A write descriptor discarded by a gate error while its packet, with a
       wrong TUSER at beat 500, is still arriving gives no formatter result,
       raises ``EV_GATE_ERROR`` and no ``EV_WRITE_ERROR`` (directed)
     - CI, both builds
   * - ``split_short``
     - Two split writes whose second fragment holds one written bit, then two
       whole writes, each whole sector's NRZ compared with the write model
       (directed)
     - ``make test-top-long``
   * - ``gate_error_write``
     - Three write descriptors, each with its packet sent, discarded by a gate
       error. Each disarms the block with no formatter result, and after the
       rearm a write is written with its tags restarted at 0 (directed)
     - ``make test-top-long``
   * - ``desc_fifo``
     - Ten write descriptors with no gate: the FIFO takes exactly 8, and
       ``desc_ready_o`` is the same for either op on ``desc_i`` (directed)
     - ``make test-top-long``
   * - ``odd_parity``
     - A sector written and read back with ``rs_parity`` 41, which commits
       as 40, beside a fresh sector of that set
     - ``make test-top-long``
   * - ``fullrate_gap``
     - Three reads at full rate with their gates low 12 clocks and the search
       window at block 0
     - ``make test-top-long``
   * - ``held_other_sector``
     - A held sector left after four reads, then another sector's combining
       read, which releases the slot and is decoded from its own samples
     - ``make test-top-long``
   * - ``lost_lock_held``
     - The ``held`` bit of a merged retry that loses lock while another
       sector's failed read takes the released slot before its result
     - ``make test-top-long``
   * - ``split_tiny``
     - A split read with 4 bits in its first fragment and its gate low 9
       clocks between the fragments, behind a full-rate sector. Strict xfail
       in ``test_top``, the trace and the statistics (Open cases)
     - ``make test-top-long``
   * - ``read_limit_owed``
     - Two noise-free reads whose packets transfer while their status records
       wait, a soft reset, a rearm after ``EV_FLUSHED``, and two new reads at
       ``GATE_CLOCKS`` with the read stream held. The status stream then runs
       until the two old records have transferred, and 15 more reads follow
       with both streams held. At every new rise the testbench counts the read
       sectors in flight (the old records still owed and the new reads taken
       whose records have not transferred) and expects ``EV_GATE_ERROR`` and
       ``STATUS.ARMED`` = 0 exactly when 16 are in flight, which is at the 17th
       new read, with ``FLUSH_RANGE`` naming its tag. No read may be taken
       with 16 in flight. After the gate error both streams run, and every
       read taken leaves in order as ``SC_OK`` with its written data or as
       ``SC_OVERRUN`` with zero data (directed)
     - ``make test-top-long``
   * - ``read_limit_drained``
     - The same, with the two old records transferred before the first new
       read, so the gate error comes at the 17th new read and not earlier
       (directed)
     - ``make test-top-long``
   * - ``offset_gap``
     - Five reads at -300 ppm with the exact target whose gates stay high
       until 1, 2, 4, 6 and 9 clocks before the next rise, each followed
       ``GATE_CLOCKS`` after its rise by a noise-free read at 0 ppm.
       ``test_top_offset_gap`` checks that each offset read ends at least 32
       PI steps from code 0 and that each read at 0 ppm gives ``SC_OK`` with
       ``timing_lost`` = 0 and its written data
     - ``make test-top-long``
   * - ``split_phase``
     - Two noise-free split reads at 0 ppm with the exact target and otherwise
       reset values (split bits 15,000 and 26,000 in the large build, 19,000
       and 8,000 in the small one, the gate low 40 and 100 clocks between the
       fragments), then the first sector read whole. ``test_top_split_phase``
       compares the effective code of every clock of each fragment, from its
       block b_J + ``plant_delay`` + 4 to its gate fall, with the written
       phase against 20 PI steps worst and 8 rms, and checks ``SC_OK`` and the
       written data. It prints each fragment's distance from the whole read at
       the same written bits as well
     - ``make test-top-long``
   * - ``offset_gap_window``
     - Four pairs of reads with the exact target, a 320-bit preamble and a
       640-bit search window, so that the windows open at block 0: a read at
       +200 or -200 ppm whose gate stays high until 1 or 2 clocks before a
       noise-free read at 0 ppm rises. ``test_top_offset_gap_window`` compares
       the clean read's PI code with the model in every clock of its gate and
       checks ``SC_OK``, ``timing_lost`` = 0 and the written data. The ADC
       model leaves the 64 bits before every rise silent, so in the large
       build the first read ends with all 15 gain outputs at 0 and the case
       cannot show a read start that keeps them. The front-end unit test
       ``test_fe_start_soon_after_fall`` covers that rule in both builds
     - CI, both builds
   * - ``lock_range``
     - Four noise-free reads with the exact target, ``max_iterations`` = 2,
       stall detection off and ``combine`` = 1, each of its own sector at a
       bit-rate offset beyond the reset frequency limit (+/-3,000 and
       +/-4,000 ppm in the large build, +/-5,000 and +/-6,000 ppm in the small
       one), every gate rising 2.5 gate periods after the previous fall, then
       noise-free retries at 0 ppm of the last and the first sector.
       ``test_top_lock_range`` requires every failed offset read to carry
       ``timing_lost`` = 1 in its status record and formatter result with
       ``held`` = 0, no offset read to hold the slot, both retries to decode
       alone (``reads`` = 0) and ``STAT_TIMING_LOST`` to count the flagged
       records, on the DUT and on the model.
       ``test_model_scenarios.py::test_lock_range`` checks the rule on the
       model alone
     - CI, both builds

Testbench length
----------------

The ADC model of ``tb_top`` (``dv/tb/top/tb_adc_model.sv``) reads the
scenario waveform ``wave.bin`` from the case folder as the simulation
advances. It keeps a window of 2^22 points in a ring and refills it in blocks
of 2^18 points with ``$fseek`` and ``$fread`` whenever the sampled point passes
the newest one held. A retry or a second fragment is a later span of the
waveform, so the sampled point only moves back by the phase restart at a gate
rise, which is far less than the window. A point that has already left the
window stops the run with an error. The expected results of each read (its
data beats and its Viterbi decisions) are loaded into one of 16 slots when the
read is first checked.

The length of a scenario is therefore limited only by the read count, which
is at most 256 because the read tag has 8 bits. At full rate that is about
1.15 million clocks in the large build. The model takes 10 to 20 s of one
core for a sector.

SECDED and saturation runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_top_secded`` and ``test_top_saturation`` run the case folder of their
build's ``base`` run again with ``+secded`` (and ``+secded_place=``) or
``+saturate``, and with ``+stop_after_reads``. Such a run makes the power-on
reset, the register phase, the writes and the reads with their counter and
interrupt checks, and then closes its scoreboard. It leaves out the soft reset
during a read packet, the soft and hardware resets during writes and the
directed register checks, because the base run makes them on the same traffic
and no SECDED or saturation check depends on them. The test still requires a
pass of every check that the shortened run makes, not only of its own group.

The slot, hard and context placements need a read that iterates, because only
the loop reads those words. The large build's base scenario has one, and the
small build's has a third read for it, a sector with 20 flipped written bits
that needs 3 outer iterations. A placement that finds no such read fails.
Each placement keeps a run of its own, so that a read with ``memory_corrected``
set names the word kind that set it. The write phase is kept, because the
block numbers the read tags after the five write descriptors and the case
gives every expected tag in that numbering.

Throughput run
~~~~~~~~~~~~~~

``make throughput`` runs the throughput target at the edge of the load
condition outside CI. Each chunk is a scenario of its own (``throughput_<n>``
in ``dv/model/jh_scenarios.py``) with 21 sectors at full rate on a noise-free
channel. Chunk n repeats the needs 4, 3, 3 (n mod 5 = 0), 5, 5, 0 (1),
10, 0, 0 (2), 2, 4, 4 (3) or a random triple that sums to 10 (4), at a phase
drawn from its seed (2^21 + n). Every window of three sectors then needs
exactly 10 outer iterations. One sector of 12 takes the place of a sector whose
neighbour pairs, in the three windows that hold it, sum to 7 or less.

Every sector has data and flipped written bits of its own, drawn from the
chunk's seed. The case writer reads each sector alone with the read model until
it needs exactly its target. For a need of 0 it draws new data until a sector
with no flips is clean. For other needs it brackets the flip count between a
need below and a need above the target. Past about 38 flips one flip more can
add several passes or keep the sector from converging, so a need of 6 or more
is then sought with one more flip at a random place. A sector that is not found
in 300 reads stops the case. A sector of 12 is rarer (none in the 120 reads of
the four chunks below), so after 6 reads the heavy sector of the ``bursty``
scenario (the third data draw of seed 1 at LBA 0x832) takes its place. The
channel is noise-free, so the chunk's noise seed has no effect.

A chunk fails when the needs that the model measures in the stream differ from
the targets, break the load condition or give a mean window load under 3.3
outer iterations a sector away from the windows that hold the heavy sector.
It then passes when the model ends every read with ``SC_OK`` at its needed
iteration count, the testbench passes every check, ``STAT_OVERRUNS`` reads 0
and the TUSER tags on the read stream are the read tags in order, once each.
The test prints the mean and largest window load beside the result. Each
passing chunk writes ``result.json`` with the commit it ran on. The target then
totals, for each build, the chunks of the present commit, which must reach 200
sectors with no overrun. ``THROUGHPUT_CHUNKS`` (10) and ``THROUGHPUT_FIRST``
(0) pick the chunks, and two run at a time. A chunk keeps its model case while
``dv/model`` is unchanged, so a rerun only simulates.

Chunks 0 (4, 3, 3) and 1 (5, 5, 0) ran in each build, each alone with the
target's test command. Every chunk passed, with the needs in the stream equal
to the targets, a mean window load of 3.33 away from the heavy sector and 21 of
21 sectors released once and in order. No sector of 12 was found in the 30
reads that each chunk then allowed, so all four carry the heavy sector of
``bursty``, and only their other 20 sectors have data of their own. A chunk
took 16 to 20 minutes on the loaded machine, about 11 of them in the search.
The chunks with 2, 4, 4, 10, 0, 0 and random triples have not run.

.. list-table::
   :header-rows: 1
   :widths: 16 14 20 16 16 18

   * - Build
     - Chunk
     - Head
     - Overruns
     - In order
     - Checks passed
   * - Large
     - 0
     - 61eab89
     - 0
     - 21
     - 1,272
   * - Large
     - 1
     - 1990326
     - 0
     - 21
     - 1,272
   * - Small
     - 0
     - 1990326
     - 0
     - 21
     - 1,272
   * - Small
     - 1
     - e2067c9
     - 0
     - 21
     - 1,272

Scheduler timeline run
~~~~~~~~~~~~~~~~~~~~~~

``make throughput-model`` (``scripts/throughput_model.py``) runs the scheduler
timeline of ``test_isched.py`` over far longer streams than the testbench can
hold. ``test_isched.py`` compares the events of the same timeline with
``jh_isched``. The run takes the sectors of a build in chunks of 500 at full
rate, with a budget of 12, an entry release ``DRAIN_CLOCKS`` after each
release and a clean sector for a need of 0. Each chunk draws its stream from
the seed, the build and its number, runs on one of ``THROUGHPUT_JOBS`` jobs and
appends a row to ``build/throughput_model.jsonl``.

The edge streams (100,000 sectors a build) are the five families of the
throughput chunks, with a sector of 12 every 32 to 40 sectors. The review
streams (20,000 sectors a build) are the patterns of the design review: 4, 1
and 6, 3, 1 repeated, a sector of 12 among neighbours at 3.5 (4, 3, 3 with the
heavy sector in place of a 3, so that every pair beside it sums to 7) and 1, 1,
12, 1 with a 12 every 32 to 40 sectors. A chunk fails when its stream breaks
the load condition, when an edge stream averages under 3.3, or when a sector
overruns, is forced to stop, hits its budget or leaves with another iteration
count than it needs. The timeline jumps over clocks at which it can only count
the age. The first chunk of every family also runs its first 40 sectors clock
by clock, and the two must give the same events, as they must on a random
stream with forced stops in ``test_isched.py::test_timeline_skip_idle``. ``THROUGHPUT_MODEL_ARGS``
passes ``--sectors``, ``--review-sectors`` and ``--seed``.

The run of seed 1 (``make throughput-model THROUGHPUT_JOBS=2``, head
83361f2) gave the results below with the rules of ``doc/scheduler.rst``, in
which the younger sector of the active pair keeps the full budget and the
older sector runs its decoder pass alone when the pools are about to run out
(Running alone). No sector overran, hit its budget or was forced to stop in
either build, and seeds 2 to 5 (up to 600,000 edge sectors a build) gave the
same.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 16 18 18

   * - Build
     - Sectors (edge)
     - Sectors of 12
     - Overruns
     - Budget stops
     - Forced stops
   * - Large
     - 120,000 (100,000)
     - 2,992
     - 0
     - 0
     - 0
   * - Small
     - 120,000 (100,000)
     - 2,992
     - 0
     - 0
     - 0

``test_isched.py::test_edge_of_load`` runs on ``jh_isched`` the shortest
streams that a halved budget for the younger sector would cut short: 0, 3, 7
repeated with a 12 in place of the second 3 in both builds, and nine 10, 0, 0 ahead of a 12 in the large build.
The RTL gives the same events as the timeline, and every sector reaches its
need.
``test_isched.py::test_heavy_behind_seven`` runs 10, 0, 0, 7, V, 0, 7, 2, 1,
7, 2 at full rate (V is 12 in the large build and 11 in the small one), the
stream that the running-alone rule was made for. Every sector must leave in
order with ``SC_OK`` at exactly its need, with no forced stop, budget stop or
overrun, and ``jh_isched`` must give the timeline's events.
``test_isched.py::test_heavy_clear_of_seven`` checks the same in both builds on
sectors 196 to 245 of large-build edge chunk 144, in which a 12 runs beside a
7 three rows behind it.

Overload run
~~~~~~~~~~~~

``make overload`` runs noisy streams at full rate beyond the load condition
outside CI, and checks that the block never reports a sector good when its
data differ from the data written. Each chunk is a scenario of its own
(``overload_chunk_<n>`` in ``dv/model/jh_scenarios.py``) with 21 sectors at
full rate. The chunk's seed (2^20 + n) draws one SNR for all its sectors,
uniform in 17.3 to 17.7 dB, and a count of flipped written bits for each
sector from 0, 0, 0, 4, 10 and 20. The same seed draws the sector data and the
channel noise, so no two chunks carry the same data. ``build_case`` in
``dv/model/jh_model.py`` takes the two seeds from the scenario's ``data_seed`` and ``noise_seed``
settings, and every other scenario still draws both from the case seed. The
``latency`` and ``throughput_0`` cases of the large build were written with
the model before and after this change and are identical file by file.

The SNR alone takes the chunks past the load condition. In the run below the
model needed at least 3 outer iterations for every sector and more than the
budget of 12 for 38 of the 189 large-build sectors, so every window of three
needed more than 10.5. The scheduler therefore stops older sectors early, and
many sectors end ``SC_FAILED``. Overruns, budget stops and
forced stops (``exit_reason`` 3 with ``budget_hit`` 0) are counted and are not
failures.

A chunk runs the testbench and keeps its result whether its checks pass or
not. It then reads the delivered packets from the testbench's packet files
(``r<k>_dut_beats.hex``, in delivery order), their tags from the ``B`` lines
of ``dut_trace.txt`` and their status records from its ``T`` lines. Every
packet with ``SC_OK`` is compared with the user data written for its tag,
which the chunk keeps in ``model.json`` next to the model's results, and a
difference is a sector reported good with wrong data. The model's own codes
and data are counted in the same way. ``test_overload_check_finds_wrong_data``
feeds the same check made-up packets, so you can see it fail without a
simulation.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - A chunk fails when
   * - Testbench
     - any of its checks or a design assertion fails, or it gives no result
   * - RTL against the model
     - a packet's code or data differ from the model's, or a read delivers no
       packet
   * - Good status on wrong data
     - a packet with ``SC_OK`` differs from the written data
   * - Load
     - no window of three needs more than 10.5 outer iterations in the model
       (a need over the budget of 12 counts as 12)

The total test of each build adds up the chunks of the present commit. It
lists every sector reported good with wrong data by the RTL and by the model
(LBA, chunk, read and wrong bytes), and it fails when the RTL reports one, when
a chunk failed or differs from the model, or when fewer than 5,000 sectors
ran. ``OVERLOAD_CHUNKS`` (10), ``OVERLOAD_FIRST`` (0) and ``OVERLOAD_JOBS``
(2) pick the chunks and the jobs. A chunk keeps its model case while
``dv/model`` is unchanged, so a rerun only simulates. A chunk took 3 to 11
minutes with two jobs on the shared machine, about half of it in the model.

Chunks 0 to 8 of each build ran on commit 35266d6 (17.32 to 17.70 dB) with
the target's test commands, the last two chunks and the totals through
``make overload OVERLOAD_FIRST=7 OVERLOAD_CHUNKS=2``. Every chunk passed, and
the RTL and the model gave the same code and data for every sector. The total
test fails in both builds on the sector count alone (189 against 5,000).

.. list-table::
   :header-rows: 1
   :widths: 12 10 14 14 18 10 11 11

   * - Build
     - Chunks
     - Sectors, RTL and model
     - ``SC_OK``, RTL and model
     - Good with wrong data, RTL and model
     - Overruns
     - Budget stops
     - Forced stops
   * - Large
     - 9
     - 189, 189
     - 86, 86
     - 0, 0
     - 0
     - 17
     - 113
   * - Small
     - 9
     - 189, 189
     - 50, 50
     - 0, 0
     - 0
     - 26
     - 123

No overrun occurred, because the forced stops freed a slot before every gate,
so this mix does not reach the overrun path. The model left 21 (large) and 13
(small) timing notes, each marking a decision close to a timing boundary, and
the RTL matched the model on those reads too.

Chunks from 256 on (``make overload OVERLOAD_FIRST=256``) load the block in
bursts instead. Their sectors are read at 24 dB, where most need at most one
outer iteration. Two bursts of 3 or 4 sectors with 36 or 40 flipped written
bits take windows of three far past the load condition, and the host holds the
read stream for 7 to 10 gate periods from a gate drawn from the chunk's seed.
Gates that rise while every entry waits behind the hold overrun, and the
sectors away from the bursts still reach the check of good data. The total test
counts these chunks with the others. Chunk 256 gave the results below, the RTL
equal to the model in every code and packet.

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 18 18 18

   * - Build
     - ``SC_OK`` of 21
     - Overruns
     - Budget stops
     - Forced stops
     - Good with wrong data
   * - Large
     - 13
     - 5
     - 2
     - 1
     - 0
   * - Small
     - 13
     - 5
     - 2
     - 1
     - 0

Coverage
--------

Run ``make test COVERAGE=1`` and ``make formal COVERAGE=1``, and then
``make coverage``, as ``.ci/run`` does. The tests are built with Verilator
line, branch and user coverage, and every run writes its counts under the
build folder. ``scripts/coverage.py`` merges them, applies the exclusions of
``dv/coverage_exclusions.tsv`` (each with its reason) and prints the line and
branch figures of every unit against the 90 % target, which each unit must
meet as well as the totals. It then prints the hit count of every cover point
of the RTL, summed over all runs and over every instance of its module. The ``tb_top`` sources and the
bus-functional models are placed between ``coverage_off`` and ``coverage_on``
metacomments, because only the RTL is reported and every counted testbench
statement slows the longest runs.

A cover point is a ``JH_COVER`` property (``rtl/jh_assert.svh``) and is named
here as ``module.label``. The report fails as follows:

* It exits with 2 (cannot run) when a cover point named in this document is
  missing from the coverage data, for example after a rename.
* It exits with 1 (target missed) when the line or branch figure of any unit,
  or either total, is under 90 %, or when a cover point of the RTL was never
  hit. A cover point of a module that no run built counts as never hit.

``.ci/run`` runs ``make coverage`` as a step of its own, so either exit status
fails CI.

Mutants
-------

Each row of ``dv/mutants.tsv`` is a one-line fault in the RTL. Rows are drawn
at random from a unit's lines by ``scripts/mutants.py draw`` with a fixed
operator list and seed. M035 is placed by hand on the first fragment's boundary
in ``rtl/jh_recov_abort.sv``, with an operator of the list, and is killed by
the testbench checker ``tb_wenc_cut_check`` (``cut_verdicts_agree_a``). A row
is settled in one of two ways:

* A test row is applied to a copy of the tree and its test file is run. The
  row is killed when the test fails. A row that does not build, a test that
  cannot run and a run over 3,600 s leave the row not settled.
* A proof row (test column ``proof``) is proved equivalent to the original
  RTL in both builds by the flow below.

You run every row with ``make mutants``, which CI runs whenever a row is
enabled. It prints one line of counts, for example
``mutants: 34 rows, 31 killed, 3 proven equivalent, 0 waived, 0 not settled``,
and it fails when any row is not settled. ``mutants.py run --id ID`` runs
named rows and ``mutants.py prove`` runs the proofs alone. ``make lint`` runs
``mutants.py check``, which fails when a row no longer finds its line, when
the new text of a row is not its operator applied to the old text, or when
more than two rows are waived.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Contents
   * - ``id``
     - row name, never given to another fault
   * - ``unit``, ``file``, ``line``
     - the unit, the RTL file and the line that holds the fault
   * - ``kind``
     - ``control`` or ``data``
   * - ``operator``
     - the operator of the fixed list, or a name of its own for a fault that
       is given as exact text (M025)
   * - ``old``, ``new``
     - the line before and after the fault, without indentation
   * - ``test``
     - the pytest files or test functions that must fail (the function that
       killed the row when it was first run, so that a row runs no longer than
       it needs), or ``proof``
   * - ``enabled``
     - ``yes`` (settled on every run), ``waived`` or ``no`` (not yet
       settled)
   * - ``note``
     - the result and the row's history

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A proof row is proved on the module of its file, once per build. Yosys
elaborates ``jh_rdc`` with ``read_slang --keep-hierarchy`` and the build's
``BUILD`` parameter, so the module gets the parameters that its parents give
it, and every module off the path from ``jh_rdc`` down to it is black-boxed.
This is done for the original file and for the faulty copy. In each, the
instances below the module are turned into ports (``expose -evert``), so the
inputs of a submodule must match and its outputs are shared.
``equiv_make`` then pairs the registers and named nets of the two sides by
name, leaving out the net that the faulty line drives unless it is a port,
because that net may differ where nothing reads it. ``equiv_simple -seq 2``,
``equiv_induct -seq 2`` and ``equiv_status -assert`` must prove every pair,
and every output is among them. Resets are made synchronous first, so the
induction also covers reset, and because both sides reset to the same values
the proof holds in every state reachable from reset. An unproven pair, a
Yosys error or a step over 1,200 s leaves the row not settled. A proof took
20 s to 2 minutes a build on one core of a loaded machine.

The prover is checked on every run with a prover control. For each file that holds a proof row,
the lowest-numbered enabled test row of that file, or of its unit when the
file has none, goes through the same flow in the large build and must come
out not proven. Today these are M032 for ``rtl/jh_vit_gather.sv`` and M007
(``rtl/jh_rsdec_decode.sv``) for ``rtl/jh_rsdec.sv``. When a control is
proved, no proof row counts as settled and ``make mutants`` fails.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - Fault
     - Settled by
   * - M016
     - ``release_parity >= 2`` becomes ``>`` in the erasure limit of
       ``rtl/jh_rsdec.sv``. Both give a limit of 0 at a parity of 2.
     - proof in both builds, waived before
   * - M025
     - the column side taken when no info column completes becomes 1 in
       ``rtl/jh_vit_gather.sv``. The side is read only when a column
       completes.
     - proof in both builds, argued equivalent and disabled before
   * - M027
     - ``<`` becomes ``<=`` in the erasure cap of ``rtl/jh_rsdec.sv``. On
       equal values both sides of the minimum are the same.
     - proof in both builds, waived before

M005, M007, M015 and M026 survived the first run and are killed by tests
written since. No row is waived today.

Changes to the table
~~~~~~~~~~~~~~~~~~~~

A row keeps its fault when the RTL moves. When its line moves to another
file or changes form, the row is pointed at the line that does the same job,
with the same operator. When the job leaves the design the row leaves the
table, and when the job stays in the design on another line the row comes
back with its own id. These rows have changed since they were drawn:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Change
   * - M018, M030
     - moved from ``rtl/jh_isched.sv`` to ``rtl/jh_isched_loop.sv`` with the
       scheduler's loop, text unchanged
   * - M019
     - moved from ``rtl/jh_sbuf_slot.sv`` to ``rtl/jh_sbuf_lanes.sv`` with
       the read lanes, text unchanged
   * - M024
     - ``outstanding_d[next_tag_q] = 1'b1;`` in ``rtl/jh_recov.sv`` became
       ``outstanding_d[push_tag_i] = 1'b1;`` in ``rtl/jh_recov_flush.sv``
       when the flush range report moved there. ``push_tag_i`` is connected
       to ``next_tag_q``, so the line still marks the pushed tag outstanding,
       and the fault is still ``one_to_zero`` on it.
   * - M026
     - ``pending_q <= 1'b1;`` became ``pending_d = 1'b1;`` in
       ``rtl/jh_ldpc_msg.sv`` when the pending flag got its own next-state
       logic. The line still sets the flag for a held record write, and the
       fault is still ``one_to_zero`` on it.
   * - M011
     - left the table killed when the Viterbi drain rework changed its line in
       ``rtl/jh_vit_engine.sv``, and came back on that line. The first window
       is now started by the engine that owns the stream
       (``owner_now == ENGINE_W'(ENGINE)``) instead of engine 0
       (``ENGINE == 0``), and the fault is still ``eq_to_ne`` on that term.
   * - M020
     - left the table killed when the alignment count of
       ``rtl/jh_rsdec_syndrome.sv`` was removed, because the syndrome weights
       now fold in the search frame
   * - M025
     - left the table when the gather was made block-addressed, and came
       back on the line that now names the info column side
       (``assign info_column_side = sort_info_base_q[GROUP_W];``). The
       operator list cannot write the old fault there, so the row gives it as
       exact text, ``info_column_done ? sort_info_base_q[GROUP_W] : 1'b1``,
       and its operator is named ``default_side_to_one``.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Feature
     - Test
     - Cover points
   * - CRC, modulation code, RS and LDPC encoding, parity placement and framing
     - ``test_wenc.py::test_random_sectors``,
       ``test_parity_extremes_and_framing``,
       ``test_superblock_excludes_228_candidates``, ``test_model_write.py``
       (reedsolo, galois and H c = 0), ``test_ldpc_enc_formal.py``
     - none
   * - Write packets back to back under host back-pressure
     - ``test_wenc.py::test_back_to_back_backpressure``
     - none
   * - Front-end loops and the LMS FIR, bit-exact with the model
     - ``test_fe.py::test_fe_converges_bit_exact``,
       ``test_fe_model_xcheck.py::test_fe_converge``, ``test_fe_extremes``
     - none
   * - Loop hold and restart, blocks gated before a read start kept out of the
       new read's FIR history, P, C and adaptation line
     - ``test_fe.py::test_fe_hold_freezes_loops``,
       ``test_fe_restart_drops_updates``, ``test_fe_restart_leaves_no_tail``,
       ``test_fe_start_soon_after_fall`` (gates 0 to 8 clocks after the fall),
       ``test_fe_start_soon_after_burst``,
       ``test_model_batch.py::test_batch_start_with_blocks_in_flight`` (the
       batch model against the scalar one on the same starts),
       ``offset_gap_window`` scenario
     - ``jh_fe.fe_loops_held_c``, ``jh_fe.fe_restart_in_flight_c``,
       ``jh_fe.fe_restart_stale_block_c``
   * - Timing loop acquisition, tracking and mark search with tolerance
     - ``test_tr.py::test_tr_acquire_and_track``,
       ``test_tr_negative_phase_and_tolerance``, ``test_tr_zero_in_phase_sum``,
       ``test_fe_model_xcheck.py::test_tr_primary``
     - none
   * - Timing loop reset to F = M = 0 at every read start and flush, Phi kept
       at a read start and 0 at a flush, a fragment start that keeps F and
       runs on it, and stopped with Phi parked at 0 when the gate falls
     - ``test_tr.py::test_tr_lost_read_leaves_no_trace``,
       ``test_tr_start_soon_after_fall`` (gates 1 to 9 clocks after the fall
       of a read that ends far from code 0),
       ``test_tr_short_gate_parks_phase``, ``test_tr_split_restarts_loop``,
       ``test_tr_split_tracks_offsets``, ``test_tr_split_asperity_in_second``,
       ``test_tr_split_at_secondary``,
       ``test_tr_gate_sequence_on_rtl`` (read start, flush and gate fall),
       ``test_model_frontend.py::test_split_asperity_decodes_as_whole``,
       ``lock_loss`` scenario
     - ``jh_tr.tr_start_in_stop_clock_c``, ``jh_tr.tr_start_before_stop_c``
   * - Frequency limit in every mode and the lock monitor, whose judgement
       holds for the whole read
     - ``test_tr.py::test_tr_freq_limit_clamps`` (a limit 40 below the F that
       400 ppm needs, F held there and the read judged at the first tracking
       update), ``test_tr_split_lost_first_fragment`` (a first fragment that
       slips a bit is judged, the flag holds through the second fragment and
       that fragment starts from F = 0),
       ``test_tr_split_short_preamble_tracks`` (no judgement after the 64-bit
       split preamble at 300 ppm),
       ``test_tr_front_beyond_range_judged`` (whole reads through ``jh_fe``
       and ``jh_tr`` at offsets beyond the reset limit, judged before the gate
       falls),
       ``test_model_frontend.py::test_lock_judgement_batch_equals_scalar``,
       ``lock_loss``, ``lock_retry`` and ``lock_range`` scenarios,
       ``make lock-loss``
     - ``jh_tr.tr_lost_by_mean_c``
   * - Viterbi detector, early decisions, windows that drain across the next
       read start, syndrome on the fly
     - ``test_vit.py`` (every test, against the bit-exact model and a
       full-length Viterbi), among them ``test_drain_any_gap`` (gates low 1 to
       12 clocks, windows at blocks 0 and 2), ``test_full_rate_window_at_block_zero``
       (three sectors ``GATE_CLOCKS`` apart), ``test_short_fragment_after_full_rate``
       (a first fragment of 1 or 8 bits behind a draining sector) and
       ``test_gate_just_past_mark`` (a fragment that ends a few blocks past its
       primary mark keeps its bits), ``test_full_rate_long_run`` (17 sectors
       with the window at block 0, gates low 1 or 12 clocks and a spacing that
       is not a multiple of 64 / L, every final decision within the timing
       table), ``test_isched.py::test_decision_target_follows_stream``,
       ``test_model_viterbi.py``
     - ``jh_vit.c_clean_sector``, ``jh_vit.c_drain``,
       ``jh_vit.c_drain_read_start``, ``jh_vit.c_drain_two``,
       ``jh_vit.c_late_origin``
   * - SISO pass, long filters dropped in late iterations, read-count
       weighting
     - ``test_siso.py::test_clean_sector``, ``test_mixed_sector``,
       ``test_long_filters_off``, ``test_random_extremes``,
       ``test_siso_model_xcheck.py``
     - ``jh_siso.pass_done``, ``jh_siso.long_filters_off``,
       ``jh_siso.combined_bits``, ``jh_siso.four_read_bits``
   * - LDPC decoder pass, stall detection and erasure map
     - ``test_ldpc.py::test_decoder_passes``,
       ``test_message_store_posted_write``, ``test_erase_policy.py``,
       ``test_ldpc_formal.py`` (convergence only on a zero syndrome, unbounded
       by k-induction of depth 48 with two invariants)
     - ``jh_ldpc.c_early_stop``, ``jh_ldpc.c_stall``,
       ``jh_ldpc.c_stop_unconverged``
   * - Known pad bits set to +255 or -255 at the decoder's first touch
     - ``test_ldpc.py::test_known_bits`` (adversarial L_s and L_d on every
       pad bit with ``rs_parity`` 40, 17, 100 and 0), ``test_pad_convergence``
       (10 noisy sectors with ``rs_parity`` 16, decoded with and without the
       known bits), ``test_model_decoder.py::test_known_bits_match_scalar_reading``,
       ``test_pad_bits_hold_against_adversarial_inputs``,
       ``test_no_known_bits_without_parity_set``, ``pad_parity`` scenario
     - none
   * - Sector buffer round trips, first pass without L_d, SISO and decoder
       ports
     - ``test_sbuf.py::test_sbuf_round_trips_and_secded``,
       ``test_sbuf_first_pass_over_random_ram``, ``test_sbuf_slot_and_siso_port``
     - ``jh_sbuf_entry.ErasureWordRead_C``,
       ``jh_sbuf_entry.ErasureWordBlank_C``, ``jh_sbuf_llr.ExtrinsicHeld_C``
   * - Scheduler ping-pong, budget, stall exit, in-order release under
       back-pressure
     - ``test_isched.py::test_small_patterns_no_forced_stop``,
       ``test_budget_and_stall``, ``test_clean_shortcut``,
       ``test_release_backpressure``, ``test_reports_kept_per_sector`` (sync
       results and asperities of a sector that arrives while the one before
       still arrives), ``test_isched_formal.py`` (ownership,
       order, status, iteration properties and the release within 66 clocks,
       unbounded by k-induction of depth 2 with twelve invariants)
     - ``jh_isched_loop.PairBusy_C``
   * - Forced stop under slot and entry shortage
     - ``test_isched.py::test_forced_stop_exact``,
       ``test_forced_stop_entry_shortage``, ``overload`` scenario
     - ``jh_isched.ForcedStop_C``, ``jh_isched.ForcedStopSlots_C``,
       ``jh_isched.ForcedStopEntries_C``
   * - RS decoding with errors and erasures, back to back and with the stream
       held
     - ``test_rsdec.py::test_clean``, ``test_max_errors``, ``test_latency``,
       ``test_errors_and_erasures``, ``test_back_to_back``,
       ``test_back_pressure``, ``test_status_held``, ``test_model_rs.py``
     - ``jh_rsdec_decode.decode_erasures_corrected``,
       ``jh_rsdec_decode.decode_alongside_stream``,
       ``jh_rsdec_stream.rd_erasures_ok``, ``jh_rsdec_stream.rd_data_held``,
       ``jh_rsdec_stream.rd_status_held``
   * - Descriptors, tags, gate pairing and formatter status
     - ``test_recov.py::test_recov``, ``test_wenc.py::test_wenc_recov`` (the
       write path behind ``jh_recov``: a FIFO of 8 filled with writes and
       with a mix of ops, underruns that free FIFO places while their packets
       are owed, and gate errors and soft resets in every state of the write
       pipeline, judged by the interface rules), ``desc_fifo`` directed check
     - ``jh_wenc.discard_mid_packet_c``, ``jh_wenc.discard_encoding_c``,
       ``jh_wenc.discard_ready_c``, ``jh_wenc.discard_split_wait_c``
   * - Re-read combining, held slot and merge
     - ``test_recov.py::test_recov``,
       ``test_recov_combine.py::test_recov_combine_by_sector`` (join and
       release by sector, and the ``held`` bit of a retry whose slot was
       released, against the rules of ``interface.rst`` with a scheduler
       stand-in, and ``held`` = 0 for a read that arrived clean when a later
       sector is held in its former slot), ``test_isched.py::test_held_slot_merge_and_release`` and the
       other ``test_held_*`` tests, ``test_lost_first_read_not_held``,
       ``test_lost_merged_retry_releases``,
       ``test_lost_aborted_retry_releases``,
       ``test_split_read_held_unless_unmarked``,
       ``test_late_release_frees_new_hold``, ``test_sbuf.py::test_sbuf_merge_*``,
       ``test_model_combine.py`` (the merge table, the merge end and the lock
       and other-sector rules in the read model), ``combine``,
       ``combine_retry``, ``combine_cycle``, ``combine_pset``,
       ``split_combine``, ``lock_retry``, ``held_other_sector`` and
       ``lost_lock_held`` scenarios
     - ``jh_isched.HeldFreedByRs_C``, ``jh_isched.HeldFreedByFourthRead_C``,
       ``jh_isched.HeldFreedByRequest_C``, ``jh_isched.HeldReleasedBusy_C``,
       ``jh_isched.HeldFreedAfterMerge_C``,
       ``jh_isched.HeldFreedAfterLoop_C``,
       ``jh_recov_combine.aborted_retry_merged``,
       ``jh_recov_combine.release_during_merge``,
       ``jh_recov_combine.fourth_read_merged``,
       ``jh_recov_combine.retry_cannot_join``,
       ``jh_recov_combine.other_sector_releases``,
       ``jh_recov_combine.merged_retry_released``,
       ``jh_recov_combine.freed_slot_held_by_later_read``,
       ``jh_isched.HeldFreedByLostRetry_C``,
       ``jh_sbuf_merge.MergeCatchesStream_C``,
       ``jh_sbuf_merge.MergeNextPiece_C``,
       ``jh_sbuf_merge.MergePieceSkipped_C``, ``jh_siso.four_read_bits``
   * - Extended mode and erasure policies at the top level
     - ``extended``, ``erasure`` and ``erasure_cap`` scenarios
     - none
   * - Parameter sets committed only when no sector uses them
     - ``test_regs.py::test_regs``, ``test_pset_commit_traffic``,
       ``test_top.py::test_top_commit`` (every scenario),
       ``test_zone_fields_matter``, ``zones`` scenario
     - ``jh_regs.commit_waited``
   * - Statistics and interrupts from the status records
     - ``test_regs.py::test_regs``, ``test_top.py::test_top_statistics``,
       ``test_top_interrupts``
     - none
   * - Throughput at full rate and under bursts
     - ``fullrate``, ``bursty`` scenarios, ``make throughput``,
       ``make throughput-model``,
       ``test_isched.py::test_one_sector_of_twelve``, ``test_edge_of_load``,
       ``test_heavy_behind_seven``, ``test_heavy_clear_of_seven``
     - none
   * - Latency of a clean sector
     - ``test_top.py::test_top`` (``base`` and ``latency`` scenarios),
       ``test_rsdec.py::test_latency``
     - none

Corner cases
------------

These are the five corner cases of the requirements.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Case
     - Test
     - Cover points
   * - A sector split by a servo wedge
     - ``test_wenc.py::test_split_sector``, ``test_split_short_fragments``
       (a first fragment of 1 written bit or a second one of 1 to 8, with no
       underrun, and the whole writes after them against the write model),
       ``split_short`` directed check,
       ``test_fe.py::test_fe_split_keeps_loops``, the ``test_tr_split_*``
       tests of ``test_tr.py``, ``test_vit.py::test_split_sector``,
       ``test_split_fragment_missed``,
       ``test_isched.py::test_split_fragment_results``,
       ``test_sbuf.py::test_sbuf_split_sector`` (three of its cases end the
       first fragment 5, 700 and 3,000 positions before B),
       ``test_sbuf_split_in_first_block`` (split bits 3 and 30),
       ``test_sbuf_entry_split_without_first_fragment`` (a read whose first
       fragment gave no info word, so its first info word is odd, 77 or 141),
       ``test_model_scenarios.py::test_split_placement``, ``split`` scenario
     - ``jh_wenc.split_first_fragment_c``, ``jh_fe.fe_second_fragment_c``,
       ``jh_vit.c_split_second_window``, ``jh_sbuf_fetch.SeamFromHead_C``,
       ``jh_sbuf_slot.SeamStraddle_C``,
       ``jh_sbuf_slot.SeamInsideWord_C``, ``jh_sbuf_slot.SeamHardAhead_C``,
       ``jh_sbuf_slot.FragmentErased_C``,
       ``jh_isched_arrive.SplitOneFragmentMissed_C``
   * - A primary mark missed and recovered through the secondary
     - ``test_tr.py::test_tr_secondary_recovery``,
       ``test_tr_split_secondary_in_second``,
       ``test_tr_split_secondary_in_first``, ``test_tr_split_at_secondary``,
       ``test_rsdec.py::test_release_flags_and_unstored``,
       ``test_sbuf.py::test_sbuf_merge_secondary_origin``, ``secondary``
       scenario
     - ``jh_sbuf_slot.FragmentSecondary_C``,
       ``jh_rsdec_stream.rd_secondary_sync``
   * - An asperity burst in the middle of a sector
     - ``test_fe.py::test_fe_asperity_flags_and_hold``,
       ``test_fe_asperity_run_length``, ``test_tr.py::test_tr_asperity_coast``,
       ``test_siso.py::test_mixed_sector``,
       ``test_sbuf_asperity.py::test_sbuf_asperity_to_decoder``,
       ``asperity`` scenario
     - ``jh_fe.fe_burst_start_c``, ``jh_fe.fe_burst_tail_c``,
       ``jh_fe.fe_burst_run_three_c``, ``jh_siso.asperity_bits``,
       ``jh_sbuf_llr.AsperityToDecoder_C``, ``jh_rsdec_stream.rd_asperity``
   * - The oldest sector reaching its iteration limit as the last slot fills
     - ``test_isched.py::test_forced_stop_exact``, ``slot_fill`` scenario
     - ``jh_isched.LimitAsSlotsFill_C``, ``jh_isched.ForcedStopSlots_C``
   * - Host back-pressure during a combine
     - ``combine_pressure`` scenario
     - ``jh_rsdec_stream.rd_data_held``

The ``combine_pressure`` scenario drops the read stream's ready at random
while a retry merges, but no cover point or check shows the held stream and
the merge in the same clock, so the overlap in the last row is not shown.

Errors
------

The rows follow the Errors table of the specification.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Case
     - Test
     - Cover points
   * - Primary mark missed, secondary found
     - see Corner cases
     - ``jh_rsdec_stream.rd_secondary_sync``
   * - Neither mark found
     - ``test_tr.py::test_tr_missed``,
       ``test_isched.py::test_sync_missed_and_aborted``,
       ``test_rsdec.py::test_unstored_and_memory_error``, ``recovery``
       scenario
     - ``jh_rsdec_decode.decode_unstored``,
       ``jh_rsdec_stream.rd_sync_missed``
   * - Thermal asperity
     - see Corner cases
     - ``jh_siso.asperity_bits``, ``jh_rsdec_stream.rd_asperity``
   * - Decoder fails, stalls or is stopped, erasure map to RS
     - ``test_ldpc.py::test_decoder_passes``, ``test_erase_policy.py``,
       ``test_model_read.py``, ``recovery``, ``overload``, ``erasure`` and
       ``erasure_cap`` scenarios
     - ``jh_isched.ForcedStop_C``,
       ``jh_rsdec_decode.decode_erasures_corrected``
   * - Erasure decoding fails, errors-only retry
     - ``test_rsdec.py::test_erasure_fallback``
     - ``jh_rsdec_decode.decode_errors_only_retry``,
       ``jh_rsdec_decode.decode_retry_corrected``
   * - RS uncorrectable, or CRC mismatch (a wrong LBA included)
     - ``test_rsdec.py::test_too_many_errors``, ``test_search_failure``,
       ``test_locator_failure``, ``test_no_parity_and_checks``,
       ``test_model_read.py::test_crc_cause_tells_an_lba_mismatch_from_data_errors``,
       ``recovery`` scenario (wrong LBA)
     - ``jh_rsdec_decode.decode_locator_failed``,
       ``jh_rsdec_decode.decode_search_failed``,
       ``jh_rsdec_stream.rd_rs_failed``, ``jh_rsdec_stream.rd_crc_mismatch``,
       ``jh_rsdec_stream.rd_wrong_lba``
   * - SECDED single error, with ``memory_corrected`` set for a corrected
       decision-entry, sample-slot or LLR-context word
     - ``test_sbuf.py::test_sbuf_round_trips_and_secded`` (each word kind)
       and the ``test_sbuf_merge_*`` tests (slot words during a merge),
       ``test_isched.py::test_one_sector_of_twelve`` (the release flag),
       ``test_top.py::test_top_secded`` (mixed, entry, slot, hard and context
       placements)
     - ``jh_sbuf_llr.DecoderReadCorrected_C``,
       ``jh_sbuf_llr.ExtrinsicReadCorrected_C`` (the L_s-only read of a last
       touch), ``jh_sbuf_llr.PriorCorrected_C``,
       ``jh_sbuf_entry.EntryCorrected_C``,
       ``jh_rsdec_stream.rd_memory_corrected``
   * - SECDED double error in samples or LLRs
     - ``test_sbuf.py::test_sbuf_round_trips_and_secded``,
       ``test_top.py::test_top_secded``
     - ``jh_sbuf_llr.DecoderReadErased_C``, ``jh_sbuf_llr.PriorErased_C``
   * - SECDED double error in a decision entry
     - ``test_rsdec.py::test_unstored_and_memory_error``,
       ``test_top.py::test_top_secded``
     - ``jh_sbuf_entry.EntryUncorrectable_C``,
       ``jh_rsdec_stream.rd_memory_error``
   * - Read gate falls before the last codeword bit
     - ``test_recov.py::test_recov`` (read gate abort),
       ``test_recov_gate_abort`` (196 cases a build against the gate limit
       of ``interface.rst``: whole and split sectors placed early, on time and
       late, and reads cut short with the next gate 1, 4 or 9 clocks after
       their fall), ``test_rule_moves_with_the_data`` (the limit that the
       test computes moves one clock for every L bits of late data),
       ``test_tr.py::test_tr_previous_blocks_dropped``,
       ``test_rsdec.py::test_release_flags_and_unstored``,
       ``test_vit.py::test_restart_and_short_stream``, ``test_short_streams``,
       ``test_isched.py::test_sync_missed_and_aborted``,
       ``test_gate_without_window``,
       ``test_gate_without_window_first_fragment``,
       ``test_model_scenarios.py::test_gate_gap_judgement``,
       ``test_gate_gap_mark_judgement``, ``read_abort``, ``short_gate``,
       ``late_gate``, ``gate_gap``, ``gate_gap_wide`` and ``gate_gap_mark``
       scenarios
     - ``jh_recov_abort.abort_judged_at_sync``,
       ``jh_recov_abort.abort_judged_at_fall``,
       ``jh_recov_abort.abort_judged_at_start``,
       ``jh_recov_abort.abort_cut_at_start``, ``jh_rsdec_stream.rd_aborted``,
       ``jh_isched_arrive.GateWithoutWindow_C``
   * - No slot or entry free at a read gate rise
     - ``test_isched.py::test_overrun_when_no_slot``,
       ``test_overrun_when_no_entry``, ``test_decision_target_overrun``,
       ``overrun`` scenario (the host holds the read stream while sectors
       arrive at full rate)
     - ``jh_isched.Overrun_C``, ``jh_rsdec_stream.rd_overrun``
   * - Write data not ready at the write gate rise
     - ``test_wenc.py::test_underrun_and_late_packet``,
       ``test_underrun_during_encode``, ``test_split_second_underrun`` (a
       second fragment after a gate low for one clock, whose buffer is not
       yet primed), ``test_wenc_recov`` (underruns that free FIFO places)
     - ``jh_wenc.underrun_c``, ``jh_wenc.underrun_encoding_c``,
       ``jh_wenc.underrun_packet_owed_c``, ``jh_wenc.second_underrun_c``
   * - Write packet tag mismatch or TLAST not on beat 511
     - ``test_wenc.py::test_bad_packet``
     - ``jh_wenc.tag_mismatch_c``, ``jh_wenc.tlast_misplaced_c``,
       ``jh_wenc.pattern_gate_c``
   * - Write gate falls before the last postamble bit, or a first fragment's
       gate before codeword bit split_bit-1
     - ``test_recov.py::test_recov`` (write gate abort), ``write_abort``
       scenario, ``test_wenc.py::test_split_first_fragment_cut``,
       ``test_wenc_recov[split_cut]`` (also a split bit that ends a clock).
       In ``tb_wenc_recov`` and ``tb_top`` the checker ``tb_wenc_cut_check``
       asserts that ``jh_wenc`` and ``jh_recov_abort`` give every split
       write's first fragment the same verdict, paired by sector.
     - ``jh_wenc.split_first_cut_c``
   * - Gate without a descriptor, with its op disabled, during servo, against
       the other gate or past 16 reads in flight
     - ``test_recov.py::test_recov`` (gate error conditions, read limit),
       ``test_wenc.py::test_wenc_recov`` (queued, packet, encoding and ready
       writes discarded), ``gate_error_write`` and ``gate_error_tuser``
       directed checks, ``test_recov.py::test_recov_limit_after_soft_reset``
       (records owed from before a soft reset count as reads in flight, with
       records held, a packet open, and a TLAST or a record transfer in the
       pulse clock)
     - ``jh_regs.gate_error_disarms``, ``jh_recov.flush_records_owed``
   * - Datapath soft reset
     - see Resets
     - ``jh_rsdec_stream.rd_packet_closed``

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Case
     - Test
     - Cover points
   * - Hardware reset, every port idle while it is held and an APB access and
       a descriptor in the first cycle after it
     - ``test_top.py::test_top`` (``base``), ``test_regs.py::test_regs``,
       ``test_rsdec.py::test_outputs_zero_in_reset`` (every output of
       ``jh_rsdec`` 0 over 8 clocks of reset), ``reset_outputs`` directed
       check
     - ``jh_regs.apb_access_after_reset``
   * - Hardware reset in mid-access
     - ``test_regs.py::test_regs``
     - none
   * - Hardware reset in mid-packet, mid-encode and mid-gate
     - ``test_wenc.py::test_hard_reset_mid_traffic``,
       ``test_recov.py::test_recov``, ``test_top.py::test_top`` (``base``)
     - none
   * - Soft reset during a read packet held by the host
     - ``test_top.py::test_top`` (``base``), ``test_rsdec.py::test_flush``,
       ``test_rsdec.py::test_flush_record_start_mismatch`` (an ``SC_FLUSHED``
       record whose tag is not the oldest open read start fires
       ``rsdec_flushed_tag``), ``test_rsdec.py::test_flush_records_owed`` and
       ``test_flush_with_last_beat`` (records owed at the flush), and in every
       ``test_rsdec.py`` case the testbench compares ``status_owed_o`` with
       its own count in every clock, ``test_recov.py::test_recov`` (flush
       range and flush event)
     - ``jh_rsdec_stream.rd_flush_mid_packet``,
       ``jh_rsdec_stream.rd_packet_closed``,
       ``jh_rsdec_stream.rd_flush_three_owed``,
       ``jh_rsdec_stream.rd_flush_record_queued``
   * - Soft reset during a write packet and while the NRZ is going out
     - ``test_wenc.py::test_flush_mid_packet``, ``test_flush_during_write``,
       ``test_wenc_recov`` (a soft reset in every state of the write
       pipeline), ``test_top.py::test_top`` (``base``)
     - ``jh_wenc.flush_mid_packet_c``, ``jh_wenc.owed_beat_taken_c``,
       ``jh_wenc.flush_gate_high_c``
   * - Soft reset with sectors in the loop and a slot held
     - ``test_isched.py::test_flush_mid_traffic``, ``test_held_flush``,
       ``test_fe.py::test_fe_flush_in_flight``,
       ``test_siso.py::test_mixed_sector`` (a soft reset and a hardware reset
       in mid-pass), ``test_ldpc.py::test_flush_drops_reads_in_flight`` (a
       flush at 23 points of a first pass, each followed by a clean pass that
       must converge), ``combine_cycle`` scenario
     - ``jh_siso.pass_flushed``, ``jh_ldpc.c_flush_in_pass``,
       ``jh_fe.fe_flush_in_flight_c``, ``jh_isched.HeldFreedByFlush_C``
   * - ``SOFT_RESET`` written during a flush, ``REARM`` while armed, during a
       flush or with ``SOFT_RESET``
     - ``test_regs.py::test_regs`` (control pulses, arming and flushing),
       ``test_rsdec.py::test_rearm_restarts_tags`` (tags from 0 after a
       rearm, with older tags still ahead of them),
       ``test_rsdec.py::test_rearm_while_armed_keeps_order_check`` (a rearm
       written while armed restarts nothing, so a record that is not the next
       read start fires ``rsdec_tag_order``), ``test_rearm_order_legal`` (no,
       one or several reads open at a rearm, old tags near 255, 200 write tags
       before the first read) and ``test_rearm_order_illegal`` (a backward
       step after the restart, a restart before the old reads are done, a
       first tag that no read start carries, each firing ``rsdec_tag_order``),
       ``test_rearm_nested_legal`` and ``test_rearm_nested_illegal`` (a second
       rearm while reads of the first sequence are still open),
       ``test_tag_order_writes_between`` (127 or more write tags between two
       reads) and ``test_tag_order_start_mismatch`` (records that step forward
       but leave out of start order or skip a started read, firing
       ``rsdec_tag_order``)
     - ``jh_regs.soft_reset_while_flushing``, ``jh_regs.rearm_taken``,
       ``jh_regs.rearm_ignored``, ``jh_rsdec.rsdec_rearm_reads_open``

Register access rules
---------------------

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Rule
     - Test
     - Cover points
   * - Reset values, ``pslverr_o`` on an unmapped or misaligned address and on
       a write to a read-only register
     - ``test_regs.py::test_regs``, ``test_header_matches_map``,
       ``test_table_matches_word_count`` and ``test_fields_match_document``
       (the testbench's field table against the tables of ``interface.rst``)
     - ``jh_regs.apb_unaligned``, ``jh_regs.apb_unmapped``,
       ``jh_regs.apb_read_only_write``
   * - An odd or oversized ``rs_parity`` committed as the rule gives
     - ``test_regs.py::test_rs_parity_committed_by_the_rule`` (nine values
       from 0 to 127, each read back from ``psets_o`` and the active copy
       against ``legal_parity`` of the model), ``test_model_pset.py``,
       ``odd_parity`` scenario
     - none
   * - Byte strobes on every shadow word, ``pprot_i`` ignored
     - ``test_regs.py::test_regs``, ``test_access_against_events``
     - ``jh_regs.apb_partial_strobe``
   * - An event and a W1C of its ``IRQ_STATUS`` bit in one clock, and a W1C
       of a status record's own events in the clock after its transfer
     - ``test_regs.py::test_regs``, ``test_access_against_events``,
       ``test_top.py::test_top_races``, ``test_top_interrupts`` (every status
       record after the first of a run, except a flushed one)
     - ``jh_regs.irq_set_in_clear``
   * - A flush range report and a W1C of ``FLUSH_RANGE.VALID`` in one clock
     - ``test_regs.py::test_regs`` (flush range capture and W1C)
     - ``jh_regs.flush_range_in_clear``
   * - A commit held back by a sector in flight that uses its set
     - ``test_regs.py::test_pset_commit_traffic``,
       ``test_top.py::test_top_commit``
     - ``jh_regs.commit_waited``
   * - A commit copy beside a shadow write or a new request for its set
     - ``test_regs.py::test_regs`` (commit races)
     - ``jh_regs.commit_beside_shadow_write``,
       ``jh_regs.commit_beside_request``
   * - Counters saturate, and a clear beside an increment keeps the increment
     - ``test_regs.py::test_regs``, ``test_top.py::test_top_saturation``,
       ``test_top_statistics``
     - ``jh_regs.counter_saturated``,
       ``jh_regs.counter_clear_beside_increment``

Gate-level runs
---------------

``make gate UNIT=<unit>`` runs a unit's routed netlist from ``make pnr``, or
its synthesized netlist from ``make synth-unit`` when it has not been routed,
in Icarus with the ASAP7 cell models, starting from X. It runs outside CI, and
only the units below have a gate-level testbench. Every netlist below is of
the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Testbench
     - Last result
   * - ``jh_regs``
     - ``dv/tb/gate/tb_regs_gate.sv``
     - passes on the routed netlist, 15 checks
   * - ``jh_isched``
     - ``dv/tb/gate/tb_isched_gate.sv``
     - passes on the routed netlist, 31 checks over 4,371 clocks
   * - ``jh_tr``
     - ``dv/tb/gate/tb_tr_gate.sv``
     - passes on the synthesized and routed netlists of the large build, 32
       checks over 734 clocks
   * - ``jh_recov``
     - ``dv/tb/gate/tb_recov_gate.sv``
     - passes on the synthesized netlist of the large build, 18 checks over
       33,438 clocks
   * - ``jh_vit_engine``
     - ``dv/tb/gate/tb_vit_engine_gate.sv``
     - passes on the synthesized netlist, 14 checks over 144 clocks
   * - ``jh_ldpc_slice``
     - ``dv/tb/gate/tb_ldpc_slice_gate.sv``
     - passes on the synthesized and routed netlists, 41 checks

The timing-recovery testbench runs five reads of the large build. The first
has a 256-bit preamble, so it acquires and then tracks, and its primary mark
carries as many bit errors as ``mark_tolerance`` allows. The second has a
128-bit preamble and a primary mark with one error too many, and its secondary
mark gives the origin. The third holds no mark and is flushed after its missed
result with the gate still high, and the gate of the fourth read falls before
its search window opens. The fifth read is a split sector cut at written bit
100 with a 100-bit split preamble. Its first fragment has no secondary region
and misses its primary mark, and the second finds its secondary mark with the
origin shifted by ``split_bit``. Asperity flags are placed in acquisition, in
tracking and shortly before a read start and a flush that drop them. The
testbench works out ``pi_code_o``, ``hold_o``, the window outputs and the sync
result of every clock from the rules of ``front_end.rst`` and compares them
with the netlist, so you see a wrong PI code in the clock where it first
appears. ``events_o`` must stay 0, because timing recovery raises no event.

``test_tr.py::test_tr_gate_sequence_on_rtl`` runs the same testbench on the
RTL in Verilator under ``make test``, so a netlist failure can be told apart
from a wrong expected value. Verilator has no X, so that run skips the check
that the outputs are unknown before the first reset and says so, and it
passes 31 checks.

The recovery-unit testbench runs one sequence of the large build over 24,800
clocks. Eight descriptors fill the FIFO, and a ninth waits until the first
read gate takes one. That gate pairs with the read behind an older write, and
every gate rise is checked for the tag, descriptor and parameter set that it
hands out. A failed combining read holds its slot, and three retries are
merged into it, the last one being the slot's fourth read. A retry on a set
with another FIR tap is decoded alone. Two short read gates are aborted, while
two whole reads and the second fragment of a split read have gates exactly as
long as the rule of the Errors table requires, and are not. The writes are a
split write whose second gate is exactly as long as it must be, a split write
whose second gate is one clock short and a short whole write. Stand-ins for
the scheduler, the front end, the write path and the RS decoder give fixed
answers, and a model of the rules in ``interface.rst`` and ``scheduler.rst``
compares the outputs in every clock, the formatter results and their ``held``
bits included. The testbench notes each change of the
unknown data outputs, and fails a run only for a control output, or a data
output under its valid, that is unknown.

Where the specification gives no clock at the unit's ports, the model allows
a window. ``wr_start_o`` and ``wr_gate_o`` may follow the write gate by up to
2 clocks, a formatter result may come up to 2 clocks after ``done_valid_i`` or
``wr_done_valid_i``, and ``pset_busy_o`` is not compared in a clock with a
gate rise, a descriptor transfer or a result. The held slot's read count has
no output of its own. In a legal sequence the scheduler frees the held slot
when the fourth read leaves the loop, so ``held`` = 0 for that read also
follows from ``held_valid_i``. The sequence has no gate error, soft reset,
rearm, ``RELEASE_HELD`` or servo gate, and it runs the large build only. The
netlist takes ``psets_i`` as one 1,732-bit vector, and the testbench places
set 0 in its top bits, which is how a ``[0:3]`` unpacked array is laid out as
a packed vector. The RTL run maps the vector back to the array in the same
order, and the netlist showed the expected set on ``rd_pset_o`` at every read
start, so that order holds for the synthesized netlist.

``test_recov.py::test_recov_gate_sequence_on_rtl`` runs the same testbench on
the RTL in Verilator under ``make test``. That run starts in reset, because
Verilator's random start state trips the unit's queue assertions, so it skips
the check that the outputs are unknown before the first reset and says so, and
it passes 17 checks.

The Viterbi engine testbench runs engine 0 of the large build. It decides
window 0 of stream 0 (positions 0 to 95, no warm-up) and then window 8 of
stream 1 (positions 480 to 607) while stream 1 holds its parameter set, with
the live state terms inverted so that a wrong pick shows. Metrics and
correlation terms are drawn at random, K[s'][j] is formed from the correlation
terms by the Q[s] rule of ``detector.rst``, and a radix-4 trellis in the
testbench gives the 64 expected decisions of each window, which must leave
once with their window number and stream.

The decoder slice is ``syn/leaf/jh_ldpc_slice.sv``, the decoder's input
rotator feeding its check-node unit on 64 lanes, which is a layout leaf and
not product RTL. Its testbench streams twelve layers (69, 2 and 3 edges, then
random lengths, offsets 0 to 7), each column rotated by a random shift and its
edge fields given two clocks later, and compares min1, min2, the index and the
sign parity of every lane with steps 3 and 4 of the pass arithmetic in
``decoder.rst``. One layer has equal magnitudes in every edge to check the tie
rule, and a layer flushed at its last edge must give no record flag. Layers of
one edge are not run, because the document does not define m2 for them.

``test_vit.py::test_engine_gate_sequence_on_rtl`` and
``test_ldpc.py::test_ldpc_slice_gate_sequence_on_rtl`` run both testbenches
on the RTL in the same way, skipping the checks of unknown outputs.

Model tests
-----------

The reference model is itself checked, so that an expected value of a unit or
top-level test never rests on the model alone. Every file below runs under
``make test``, each against the reference named beside it.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - File
     - What it checks
     - Reference
   * - ``test_model_write.py``
     - CRC preset and detection, RS encoder, mask code and its 228-candidate
       bound, LDPC encoding, parity-pair placement, framing and split
       fragments
     - bitwise CRC, reedsolo, galois, H c = 0
   * - ``test_code_tables.py``
     - Sizes, weights, layer schedule, no 4-cycles, full rank, the parity
       inverse and the placement of the generated code packages
     - NumPy over GF(2)
   * - ``test_model_rs.py``
     - Errors and erasures within the bound, no silent miscorrection beyond
       it, the counts of located errors and erasures
     - reedsolo and galois decoders
   * - ``test_model_decoder.py``, ``test_model_erasure.py``
     - Layered min-sum passes, exact L_d sums, known pad bits, the stall rule
       and the ranked and capped erasure map
     - a scalar reading of ``decoder.rst``, a dense H
   * - ``test_model_viterbi.py``, ``test_model_siso.py``
     - Early and final decisions, event energies, known and asperity bits,
       the floating-point twin
     - a scalar reading of ``detector.rst``, a full-length Viterbi
   * - ``test_model_frontend.py``, ``test_model_asperity.py``,
       ``test_model_channel.py``
     - Equalizer, timing loop, mark search, lock judgement, asperity
       detector and hold, the channel waveform and the ADC
     - the rules of ``front_end.rst`` and of the channel
   * - ``test_model_read.py``, ``test_model_batch.py``,
       ``test_model_overrun.py``
     - The closed-loop read model's parts, its batched front end and its
       overrun path
     - independent readings of ``scheduler.rst`` and ``interface.rst``
   * - ``test_model_combine.py``
     - The merge of a combining retry by the position table, the merge end
       in closed form, reads that lost lock kept out of the held slot or
       releasing it, and another sector's read decoded from its own samples
       or holding its own failed read
     - the rules of ``scheduler.rst`` and ``interface.rst``
   * - ``test_model_pset.py``
     - The parameter-set layout, its reset words and the ``rs_parity`` rule
       at the commit
     - the register table of ``interface.rst``
   * - ``test_model_scenarios.py``
     - Every scenario's case holds what it is named for: gate lengths, marks,
       loads, splits, combining, lock loss, gate gaps and the defect
       scenarios
     - the scenario's own intent
   * - ``test_recovery_rate.py``
     - The host retry procedure of ``make recovery-rate``: releases, the held
       slot of a clean merged retry and reads that lost lock
     - the retry procedure of ``interface.rst``

Batched read model
------------------

The model-only runs read sectors in batches. ``run_front_batch`` in
``dv/model/jh_read.py`` runs the ADC, front end, timing loop and early
detector of many one-read sectors along a leading array axis, and it must give
every sector exactly what ``run_front`` gives that sector alone.
``test_model_batch.py`` checks this in each build with two seeds, on six
sectors a batch: noise-free, two noisy, one with an asperity, one with its
primary mark overwritten and one with both marks overwritten. It compares the
PI codes, every list of the front end, the final decisions and framing, and
the first two outer iterations of the loop.

The loop, the re-reads of ``scripts/recovery_rate.py`` and the scenario case
writers (throughput and overload chunks among them) still run one sector at a
time. A loop runs to its own iteration count, a re-read depends on the read
before it, and the reads of a scenario share one closed loop with gates and
parameter sets of their own.

Open cases
----------

The ``split_tiny`` scenario of ``test_top.py`` (a split read with 4 bits in
its first fragment and its gate low 9 clocks between the fragments, behind a
full-rate sector) still fails, and it is marked as a strict xfail in
``test_top``, the trace and the statistics.

Five cases of ``test_model_scenarios.py`` are strict xfails because their
stimuli were chosen on the timing loop before its frequency fraction, tracking
phase step and phase hold at a read start, and the outcome they were chosen for
has moved: ``test_bursty_load`` in both builds, ``test_combining``,
``test_lock_loss``, and ``test_split_combine`` in the large build. Each reason names what the model now gives. Their stimuli must
be chosen again.

One long run outside CI fails. The total test of ``make overload`` fails on
its sector count, because 189 sectors of each build have run on one commit
against the 5,000 it needs.

These cases have no test:

* the fixed-point loss target, which ``make fixed-point-loss`` measures
  outside CI and which no test checks,
* the recovery-rate target, which ``make recovery-rate`` measures outside CI
  with the host retry procedure, while ``test_recovery_rate.py`` checks only
  the procedure's release of the held slot, the merge of a clean retry and
  the reads that lost lock,
* a Viterbi window that starts while the previous stream's matched-filter
  pad is still being computed (the first few clocks after a stream ends),
  which no test reaches, so that case of the drain has no cover point,
* ``CTRL.READ_ENABLE`` cleared while a read sector is in flight,
* a descriptor transfer in the clock of a gate rise of its op,
* a combining read that is not merged, arrives clean and then fails its CRC
  while a later sector's failed read is held in a slot of its number,
* a W1C of the events of the first status record of a run, or of a flushed
  record, in the clock after its transfer,
* the gate-level run of the whole synthesized design, because only the
  ``jh_regs``, ``jh_isched``, ``jh_tr``, ``jh_recov``, ``jh_vit_engine`` and
  ``jh_ldpc_slice`` netlists run under ``make gate``,
* the routed netlists of ``jh_vit_engine`` and ``jh_recov``, which have not
  finished layout,
* timing recovery in the small build at gate level, because
  ``tb_tr_gate.sv`` has the port widths and latencies of the large build.
