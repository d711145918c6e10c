# Jinghu-RDC

Jinghu-RDC is the digital back end of an iterative-detection hard-disk read channel, written in SystemVerilog. It serves 4 KiB sectors under a rate-0.957 quasi-cyclic LDPC code (35,328, 33,792) nested inside a Reed-Solomon code over GF(2^12). One RTL source gives two builds: the large build takes eight ADC samples a clock and the small build four, both at about 320 MHz.

```
                 APB4 --> jh_regs --> parameter sets, statistics, irq
  descriptors, gates --> jh_recov --> status to the formatter
    AXI-S write data --> jh_wenc --> NRZ write bits
                 ADC --> jh_fe --> jh_vit --> early decisions --> jh_tr --> PI code
                           |          |  decisions, LDPC syndrome     | sync, bit index
                           v          v                               v
                         jh_sbuf  (slots, LLR contexts, entries) <-- jh_isched (owners, budget, order)
                           ^   ^                ^
                      jh_siso  jh_ldpc       jh_rsdec --> AXI-S read data, status record
```

The specification is `doc/interface.rst`. The arithmetic of each datapath unit is given in `doc/front_end.rst`, `doc/detector.rst` (Viterbi and SISO), `doc/decoder.rst`, `doc/scheduler.rst` (iteration schedule and sector buffer) and `doc/rs_decoder.rst`. `doc/design_review.rst` lists the faults found in the plan and the test that covers each.

## Features

| Unit | What is built |
| --- | --- |
| jh_wenc | CRC-32 seeded from the LBA, mask modulation code (rate 0.9954), RS encoder with 2t from 0 to 64, QC-LDPC encoder by rotated accumulation and a parity-inverse multiply-accumulate, parity-pair placement, framing with two sync marks, split sectors, two codeword buffers, underrun and write-error handling, a descriptor taken in the first cycle after reset, the write output idle from the cycle after a soft reset |
| jh_fe | baseline and gain loops, 16-tap FIR with LMS adaptation to the programmable target on early decisions, thermal-asperity detection with programmable threshold, run and tail, loop hold during a burst, the second fragment of a split read with the loops kept |
| jh_tr | zero-phase start, acquisition and tracking PI loop with a plant model that cancels the loop delay, coasting on the frequency register under asperity flags, sync-mark search with error tolerance and secondary-mark recovery, one sync result per fragment of a split read |
| jh_vit | 16-state radix-4 Viterbi with the matched-filter metric and whitening integers a and b, block-parallel engines over overlapped windows, early decisions released exactly `EARLY_LATENCY` clocks after their block, a window that drains across the next read start, info gathering and the LDPC syndrome on the fly |
| jh_sbuf | six sample slots, two LLR contexts, eight decision entries banked by word parity behind a 256-bit decoder port, SECDED on every RAM word, no L_d read on a sector's first pass, asperity flags carried to the decoder, the pipelined merge of a combining retry into the held slot, SISO and decoder ports |
| jh_isched | sector table in tag order with each sector's sync result, abort and asperity, single ownership of slots, contexts and entries (held and merge owners included), ping-pong of the active pair with fixed pass lengths, dynamic budget, extended mode, deadline-based forced stop, overrun, in-order release |
| jh_siso | error-event SISO with eight events at 32 (16) positions a clock, context bias, prior cost, L_s = LLR - L_d, known mark and pad bits, erased asperity bits, read-count weighting |
| jh_ldpc | layered offset min-sum at one circulant a clock, compressed check messages for two contexts, exact L_d sums, one posterior copy behind a one-read one-write wrapper, info bits written at each column's last touch, stall detection on the whole unsatisfied set, the ranked and capped erasure map with asperity symbols, convergence only on a zero syndrome of the released decisions |
| jh_rsdec | syndromes at 128 bits a clock, inversionless Berlekamp-Massey with erasures and errors-only fallback, Chien search and Forney values alongside the read stream, gap-free back-to-back sectors, mask decoder, CRC and LBA check, read stream and status records with `memory_corrected`, packet close on a soft reset |
| jh_regs | APB4 registers, four shadowed parameter sets committed only when no sector uses them, statistics and interrupts raised from the status records and formatter results, C header `sw/jh_rdc_regs.h` |
| jh_recov | descriptor FIFO, sequence tags, gate pairing per op with the paired descriptor handed to the datapath at the gate rise, gate-length abort detection, arming and re-arming, flush range report, re-read combining control (join rule, merge command, read count up to four, `held` in the formatter result), formatter status |

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | the design, one module per file, with the file list `rtl/jh_rdc.f` and the lint waivers `rtl/lint.vlt` |
| dv/ | testbenches (`dv/tb/`), the Python reference model (`dv/model/`), the pytest suite (`dv/tests/`), the mutant table `dv/mutants.tsv` and the coverage exclusions `dv/coverage_exclusions.tsv` |
| doc/ | the specification, the unit arithmetic and the design review table |
| formal/ | SymbiYosys proofs of the LDPC encoder, the decoder and the scheduler |
| syn/ | elaboration checks, the synthesis and layout set-up |
| scripts/ | the LDPC code generator (`gen_code.py`), the RS table generator, the mutation script and the coverage report |
| sw/ | the C register header |

`rtl/jh_code_main_pkg.sv`, `rtl/jh_code_proof_pkg.sv` and `rtl/jh_rsdec_table_pkg.sv` are generated by the scripts named in their first lines. Everything else under rtl/ is hand-written.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices, bitwuzla and abc, eqy, and Python 3.11 with NumPy, SciPy, reedsolo, galois, pytest and pytest-xdist.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, with the waivers of `rtl/lint.vlt`, and a check that every mutant row still finds its line |
| `make elab` | Yosys reads the whole design and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | every unit test, the model cross-checks and the base top-level scenario in both builds, with the register scoreboard (pytest, in parallel) |
| `make formal` | the SymbiYosys proofs, each with the Verilator run of the same properties as concurrent SVA |
| `make test COVERAGE=1`, then `make coverage` (lowest units: jh_ldpc 87.8 % and 87.8 %, jh_regs 89.0 % and 90.1 %) | the same tests with Verilator line and branch coverage, then the RTL figures per unit against the 90 % target |
| `make test-top-long` | every top-level scenario against the read model, outside CI |
| `make mutants` | the enabled rows of the mutant table (deliberate test bugs), each applied to a copy and run against its test |
| `python3 scripts/mutants.py prove ID` | eqy on the module of a surviving row against its mutated copy |
| `make synth-unit UNIT=<unit>`, `make synth` | synthesis and post-synthesis timing of one unit, or of the whole design, on ASAP7 through the OpenROAD flow (outside CI, `FLOW_HOME` names the flow) |
| `make pnr UNIT=<unit>` | floorplan, placement, clock tree, routing and post-route timing of one unit (outside CI) |

The test command is `make lint elab test formal`. CI runs `bash .ci/run`, which installs the Python packages and runs the same targets with `COVERAGE=1`, then `make coverage` and the enabled mutants, and prints the time of each step.

## Measured results

Every figure below was printed by the test named beside it, which `make test` runs unless the row says otherwise.

| Quantity | Large | Small | Test |
| --- | --- | --- | --- |
| Write encode, packet start to sector ready | about 2,043 clocks | | `test_wenc.py` |
| Viterbi early decisions after their block, every block | 23 clocks | 20 clocks | `test_vit.py` |
| Viterbi final decisions after the samples, also while the next window fills | 78 clocks | 75 clocks | `test_vit.py::test_full_rate_drain` |
| SISO pass, command to done (mark length 24) | 1,134 clocks (limit 1,150) | 2,240 clocks (limit 2,300) | `test_siso.py` |
| Decoder pass, result known | 507 clocks | 990 clocks | `test_ldpc.py` |
| Decoder pass with its info bits and erasure map written | 599 clocks (`DEC_CLOCKS` 660) | 1,082 clocks (`DEC_CLOCKS` 1,320) | `test_ldpc.py` |
| Merge of a combining retry, request to done (limit `GATE_CLOCKS`) | 4,427 to 4,430 clocks (4,480) | 8,846 clocks (8,960) | `test_sbuf.py` |
| RS release to last beat, clean, 2t = 64 | 790 clocks | 790 clocks | `test_rsdec.py::test_latency` |
| RS release to last beat, 32 errors, 2t = 64 | 898 clocks | 899 clocks | `test_rsdec.py::test_latency` |
| Idle clocks between back-to-back sectors on the read stream | 0 | 0 | `test_rsdec.py::test_back_to_back` |
| Timing loop, phase error while tracking at 400 ppm, worst and rms | 9.4 and 5.5 PI steps | 10.2 and 5.2 PI steps | `test_tr.py` |
| Timing loop, worst phase error under asperity flags and 200 clocks after | 10.5 and 11.6 PI steps | 8.1 and 8.7 PI steps | `test_tr.py::test_tr_asperity_coast` |
| FIR/LMS mean squared error, last 1,000 samples | 14.3 | 13.9 | `test_fe.py` |
| Mean squared error after an asperity tail, with the hold (without) | 58.3 (13,400) | 125.8 (2,969) | `test_fe.py::test_fe_asperity_flags_and_hold` |
| Erasures in the map per policy (off, checks, asperity, both), one failing sector | 0, 3, 40, 62 | 0, 3, 40, 62 | `test_erase_policy.py` |
| Decoder memory | 961,024 bits (plan about 710 kbit) | | sum of the RAM sizes in `doc/decoder.rst` |
| Latency, last sample of a clean sector to its last data beat (limit 1,500) | 872 clocks | 869 clocks | `latency` scenario of `make test-top-long` |
| RTL coverage, Verilator line and branch points, both builds together (target 90 %) | 96.8 % of 6,620 lines, 96.5 % of 7,780 branches | | `make test COVERAGE=1` with `make formal COVERAGE=1`, then `make coverage` (lowest units: jh_ldpc 87.8 % and 87.8 %, jh_regs 89.0 % and 90.1 %) |

Front-end and timing figures for asperity runs and split reads are in `doc/front_end.rst`.

At the top level, `test_top.py` writes each scenario with the closed-loop read model (`dv/model/jh_read.py`), runs it through `tb_top` and compares every read against the model. The testbench checks the data beats, every status-record field, the formatter results, the decisions and the latency. `jh_trace.py` then compares the probe trace: PI codes, equalized samples, sync results, decisions, pass boundaries, soft values and releases. A register scoreboard (`tb_top_score.svh`, `dv/model/jh_scoreboard.py`) predicts every statistics counter and interrupt bit from the records and results seen, drives clears and W1C writes beside the events they race, checks each parameter-set commit against the sectors that hold its set, and places SECDED errors in the buffer RAMs. `make test` runs the base scenario in both builds: a noise-free sector that needs one outer iteration, a clean sector, a sync-missed empty gate, soft and hardware resets in mid-traffic and accesses in the first cycle after each reset.

The scenarios of `make test-top-long` and their last results, in both builds unless named. These runs were made on earlier heads, before the last changes to the buffer, the combining control and the timing loop's plant model, and `make test-top-long` was not re-run on the final head.

| Scenario | What it holds | Result |
| --- | --- | --- |
| noisy, backpressure, latency | reads at SNR 20 to 24 dB, host and status back-pressure, a clean sector behind iterated ones | pass |
| recovery, overload | stalls, budget stops with erasures, wrong LBA, corrupted written bits | pass, marked xfail until re-run on the present RS decoder |
| secondary | a damaged primary mark recovered through the secondary | pass |
| asperity | a baseline burst in the middle of a sector | pass |
| write_abort | a write gate that falls before the sector's last bit | pass |
| read_abort | read gates that fall in the preamble and inside the codeword | xfail, see the known issues |
| fullrate, bursty, slot_fill | reads `GATE_CLOCKS` apart, bursts averaging 3.5 iterations with one sector of 12, the oldest sector at its limit as the last slot fills | xfail (the small `fullrate` run passes `test_top`) |
| split, combine | split reads, re-read combining | xfail, the testbench does not drive them yet |

Post-synthesis timing on ASAP7 at the slow corner and a 3,125 ps clock, from `make synth-unit UNIT=<unit>` (synthesis and static timing only, no placement). Every unit was synthesized on its own with the one config and SDC of `syn/`, because the flattened whole design does not finish synthesis on this machine (see the known issues).

| Unit | Cells | Worst setup slack |
| --- | --- | --- |
| jh_regs | 19,008 | +641.7 ps |
| jh_recov | 42,900 | +622.9 ps |
| jh_wenc | 201,006 | +628.3 ps (run before its 64 x 64 RAMs were mapped to macros) |
| jh_fe | 179,184 | +723.7 ps (before the asperity detector) |
| jh_tr | 28,544 | +550.2 ps (before the loop hold and split reads) |
| jh_isched | 13,692 | +1,357.0 ps (before the held slot) |
| jh_siso | 478,685 | +1,153.6 ps |
| jh_rsdec | 223,061 | +985.7 ps |

`make pnr UNIT=jh_isched` (12,639 cells after synthesis) was started and reached detailed routing, where its first pass stood at 60 % with 1,808 violations to be repaired when the run ended. No routed figure is given.

The formal proofs and their depths: the LDPC encoder core gives a zero syndrome for every encoded word (abc pdr, unbounded), the decoder core claims convergence only on a zero syndrome (bounded, depth 46), and the scheduler's ownership, order and progress properties, the held slot included, hold to depth 12 (bounded). Each property also runs as concurrent SVA in Verilator.

## Known issues

A test that fails stays in the suite, marked xfail with its reason. The items below are open.

| Item | Reason |
| --- | --- |
| Full-rate reads | `jh_vit` now drains a window across the next read start, but `jh_isched` and `jh_sbuf` move the decision target (slot, entry and hard position) to the next sector at its `rd_start`, so the last 30 hard decisions and info words of the draining sector land in the next sector's slot and entry. The `fullrate` (large), `bursty` and `slot_fill` scenarios are xfail. The testbench and `jh_trace.py` also assign hard pulses to reads by window start, where they must count them |
| Throughput target | Not met at the top level because of the fault above. The scheduler's own timeline test (`test_isched.py`) holds the load patterns of the design review, and the model shows the bursty load condition met with no overrun |
| Gate in the preamble | A read gate that falls just after the search window opens gives a syndrome pulse with `syndrome_zero_o` high and fires `jh_vit`'s `a_engine_owner` assertion (`read_abort`, xfail). The sector still leaves as `SC_SYNC_MISSED`. A gate that falls before the window opens gives no window and no arrival, which the specification does not cover |
| Gate-abort rule | A read gate is judged against the nominal sector length from its rise. A sector whose data arrives up to half a search window late and whose gate falls in that margin is not flagged and decodes as `SC_FAILED` |
| Split sectors on read | The front end and timing loop read the second fragment (`doc/front_end.rst`). `jh_vit` takes the second window start as a new stream, and `jh_isched` and `jh_sbuf` do not yet join the fragments or erase a fragment with no mark. The testbench drives no second fragment (`split`, xfail) |
| Re-read combining at the top level | The held slot, the merge and the combining control are built and tested in their units. The testbench sets no combine bit, so combining has not run end to end (`combine`, xfail). The read model and the RTL differ on when a hold starts and whether flagged retry samples are added |
| Fourth read | The read count is 2 bits wide, so a position that holds three reads skips the fourth (`test_sbuf.py::test_sbuf_merge_four_reads_exact`, xfail) |
| SECDED outside the entries | `memory_corrected` is set for a corrected decision-entry word only. Whether a corrected slot or context word counts as the sector's data is not stated in the specification. `test_top_statistics` and `test_top_secded` are still marked xfail for the spurious events and the missing flag, which the buffer and RS decoder now fix, until a top-level run confirms them |
| Decoder memory | 961 kbit against about 710 kbit in the plan. The L_s store (212 kbit) could go if the buffer gave a second L_s read at each column's last touch |
| Pad bits and low SNR | Known pad bits reach the decoder with L_s = 0, so with `rs_parity` = 16 about 450 checks never resolve and such sectors stall (RS still recovers them). At 15 to 16.5 dB the timing loop loses lock and the slip carries into the next reads |
| Specification points | The wrong-LBA cause, the meaning of `rs_errors` (also for an `SC_MEM_ERROR` sector), the timing-loop reset gains, the clock of `EV_FLUSHED` after a packet close, and whether `secondary_sync` and `asperity` are reported for aborted sectors differ between documents or are not stated |
| Fixed-point loss, recovery rate, 5,000-sector overload | The long runs are not written |
| Statistics saturation | Counters cannot be preloaded, so saturation is not checked at the top level |
| Viterbi whitening | The lag-5 and lag-6 terms are left out to stay at 16 states |
| Whole-design synthesis | `make synth` now passes the flow's canonicalize step (8 min 38 s, 2.09 GB) with the proc passes of `make elab`, but the flattened whole did not finish: it was stopped after 21.5 minutes in the first `OPT_EXPR` after flatten. `jh_sbuf` alone took 3 h 18 min and 1,070,243 cells in an earlier unit run. The units are synthesized one by one |
| Timing of units | `jh_vit`, `jh_ldpc` and `jh_sbuf` have no timing result. `jh_vit` ran out of memory at 6.73 GB in TECHMAP, mainly from the lane-indexed buffer write in `jh_vit_engine.sv`, which becomes 64 full-buffer multiplexers. `jh_ldpc` was still in ABC after 90 minutes, from variable-index selects inside unrolled loops in `jh_ldpc_form.sv`, `jh_ldpc_finish.sv` and `jh_ldpc_erase.sv`. `jh_sbuf`'s lane multiplexer of the L_d read in `jh_sbuf_llr.sv` takes about a third of its cells. The units changed since their runs (asperity, hold, split reads, held slot) are not re-timed |
| RAM macros per unit | The macro area and bits per unit against the plan's memory table are not given, because the units that hold most RAM (`jh_sbuf`, `jh_ldpc`) have no finished synthesis on the present RTL. An earlier `jh_sbuf` run mapped 1,194 macros (720 fakeregfile_128x64, 280 fakeregfile_32x46, 180 fakeram7_64x25 and 14 fakeram7_256x256) |
| Layout | `make pnr` is written but has not completed on any unit. The gate-level run of the synthesized netlist in Icarus (one top-level test, and every control output known after reset from X) is not written |
| Module size | `jh_isched.sv` (815 lines), `jh_vit.sv` (709) and `jh_ldpc_core.sv` (698) are still past the split size, after `jh_isched_loop`, `jh_isched_check`, `jh_ldpc_pass` and `jh_ldpc_entry` were split out |
| Proof depth | The scheduler proof reaches depth 12, short of the progress bound, and abc pdr did not converge |
| LDPC code | The parity inverse has 50 circulant terms against a floor of 18. The in-row proximity cycles that in-order filling creates are not reduced |
| Mutants | Of the 30 rows in `dv/mutants.tsv` (16 in control logic), 27 are killed and run in CI, and M016 and M027 are waived as equivalent. M025 survives. The default it changes is overwritten on every path that reads it, and `mutants.py prove M025` (eqy, sat strategy) proved every partition it reached but had not finished the `info_column_d` partition after 30 minutes, so the row is not claimed equivalent. M011's line was removed by the Viterbi drain rework and M032 was drawn in its place. `mutants.py check --follow` takes the nearest line with the old text, which can be the wrong one where a line repeats (`if (!rst_ni) begin`), so a followed row must be checked by eye |
| CI time | A full `.ci/run` took 2,653 s on eight cores (lint 80 s, elab 415 s, test with coverage 1,414 s, formal 205 s, coverage 2 s, mutants 533 s), against the aim of half an hour. On two cores it will take about four times as long |
| Testbench repetition | `dv/tb/sbuf/tb_sbuf_asperity.sv` repeats about 110 lines of the set-up of `tb_sbuf_slot.sv`, and `tb_sbuf_merge.sv` and `dv/tb/regs/tb_regs_trace.sv` repeat smaller blocks of the other buffer and register testbenches instead of sharing them |
| Cover points | The coverage report counts Verilator line and branch points only. The test plan's cover points are not written |
