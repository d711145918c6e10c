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

The specification is `doc/interface.rst`. The arithmetic of each datapath unit is given in `doc/front_end.rst`, `doc/detector.rst` (Viterbi and SISO), `doc/decoder.rst`, `doc/scheduler.rst` (iteration schedule and sector buffer) and `doc/rs_decoder.rst`. `doc/design_review.rst` lists the faults found in the plan and the test that covers each. The test plan, with the tests and cover points of every feature, corner case, error, reset and register rule, is `doc/verification.rst`.

## Features

| Unit | What is built |
| --- | --- |
| jh_wenc | CRC-32 seeded from the LBA, mask modulation code (rate 0.9954), RS encoder with 2t from 0 to 64, QC-LDPC encoder by rotated accumulation and a parity-inverse multiply-accumulate, parity-pair placement, framing with two sync marks, split sectors, two codeword buffers, underrun and write-error handling, a descriptor taken in the first cycle after reset, the write output idle from the cycle after a soft reset |
| jh_fe | baseline and gain loops, 16-tap FIR with LMS adaptation to the programmable target on early decisions, thermal-asperity detection with programmable threshold, run and tail, loop hold during a burst, the second fragment of a split read with the loops kept |
| jh_tr | zero-phase start, acquisition and tracking PI loop with a plant model that cancels the loop delay, restarted from zero frequency at every read start with the phase held until the zero-phase jump, so that the jump adds to the code at which its measured blocks were sampled, a frequency register with five fraction bits, a second fragment started from zero phase with the frequency the first fragment ended with unless the read lost lock, parked at 0 when the loop stops after the gate fall, so that a read whose gate rises at least 9 clocks after a read that lost lock starts as after reset, a programmable frequency limit in every mode, a lock monitor (frequency at its limit, or mean tracking error of eight bits over a threshold) whose judgement holds for the whole read and reaches the status record, blocks of the previous read dropped when a gate rises within `FE_LATENCY` clocks of the last fall, coasting on the frequency register under asperity flags, sync-mark search with error tolerance and secondary-mark recovery, one sync result per fragment of a split read |
| jh_vit | 16-state radix-4 Viterbi with the matched-filter metric and whitening integers a and b, block-parallel engines over overlapped windows, early decisions released exactly `EARLY_LATENCY` clocks after their block, a window that drains across the next read start, the two fragments of a split read joined into one codeword and syndrome, flags on the first hard block and first info word of each sector, info gathering and the LDPC syndrome on the fly |
| jh_sbuf | six sample slots, two LLR contexts, eight decision entries banked by word parity behind a 256-bit decoder port, SECDED on every RAM word with each corrected slot or context word reported against the sector that reads it, no L_d read on a sector's first pass, asperity flags carried to the decoder, decisions written to the sector they belong to while the next one fills, read counts up to four per bit, each fragment of a split read stored at its written-bit index (a seam in the first two blocks of a pass fetched at the pass start) and a fragment with no mark read as erased, the pipelined merge of a combining retry into the held slot that catches up with the stream and ends at a stated clock, split reads merged piece by piece with each fragment at its own origin, L_d banks sized to the macros and arrays of up to eight words in flops, SISO and decoder ports |
| jh_isched | sector table in tag order with each sector's sync result, abort, asperity and lock flag, a failed read that lost lock or has a fragment with no mark never held, and a merged retry that lost lock releasing the held slot whatever its code, single ownership of slots, contexts and entries (held and merge owners included), decision targets that follow the detector output, ping-pong of the active pair with fixed pass lengths, the full budget for both sectors of the pair, extended mode, deadline-based forced stop, overrun, the completion of a gate whose search window never opened, in-order release |
| jh_siso | error-event SISO with eight events at 32 (16) positions a clock, context bias, prior cost, L_s = LLR - L_d, known mark and pad bits, erased asperity bits, read-count weighting |
| jh_ldpc | layered offset min-sum at one circulant a clock, known pad bits entered at full confidence at every first touch, compressed check messages for two contexts, exact L_d sums, one posterior copy behind a one-read one-write wrapper, info bits written at each column's last touch, stall detection on the whole unsatisfied set, the ranked and capped erasure map with asperity symbols, convergence only on a zero syndrome of the released decisions |
| jh_rsdec | syndromes at 128 bits a clock, inversionless Berlekamp-Massey with erasures and errors-only fallback, Chien search and Forney values alongside the read stream, gap-free back-to-back sectors, mask decoder, CRC and LBA check, read stream and status records with `memory_corrected` and `timing_lost`, packet close on a soft reset |
| jh_regs | APB4 registers, four shadowed parameter sets committed only when no sector uses them, statistics and interrupts raised from the status records and formatter results (`STAT_TIMING_LOST` and `EV_TIMING_LOST` among them), C header `sw/jh_rdc_regs.h` |
| jh_recov | descriptor FIFO, sequence tags, gate pairing per op with the paired descriptor handed to the datapath at the gate rise (its combine flag a clock later), a read gate judged against the codeword that its sync result places, also when the next gate rises before that result, arming and re-arming, flush range report, re-read combining control (join rule, merge command, read count up to four, `held` in the formatter result), formatter status |

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | the design, one module per file, with the file list `rtl/jh_rdc.f` and the lint waivers `rtl/lint.vlt` |
| dv/ | testbenches (`dv/tb/`), the Python reference model (`dv/model/`), the pytest suite (`dv/tests/`), the mutant table `dv/mutants.tsv` and the coverage exclusions `dv/coverage_exclusions.tsv` |
| doc/ | the specification, the unit arithmetic and the design review table |
| formal/ | SymbiYosys proofs of the LDPC encoder, the decoder and the scheduler |
| syn/ | elaboration checks, the synthesis and layout set-up |
| scripts/ | the LDPC code generator (`gen_code.py`), the RS table generator, the mutation script, the coverage report and the model-only recovery-rate, lock-loss and fixed-point runs |
| sw/ | the C register header |

`rtl/jh_code_main_pkg.sv`, `rtl/jh_code_proof_pkg.sv` and `rtl/jh_rsdec_table_pkg.sv` are generated by the scripts named in their first lines. Everything else under rtl/ is hand-written.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices, bitwuzla and abc, and Python 3.11 with NumPy, SciPy, reedsolo, galois, pytest and pytest-xdist.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, with the waivers of `rtl/lint.vlt`, and a check that every mutant row still finds its line |
| `make elab` | Yosys reads the design with its hierarchy kept and checks every module for latches, combinational loops, undriven and multiply driven nets, then checks the combinational paths between module ports in one flattened remainder; slang rejects an instance input left open |
| `make test` | every unit test, the model cross-checks, the `base`, `lock_range` and `offset_gap_window` top-level scenarios and the `reset_outputs` and `gate_error_tuser` directed checks in both builds, and the `fullrate`, `combine` and `split` scenarios in the large build, with the register scoreboard (pytest, in parallel) |
| `make formal` | the SymbiYosys proofs, each with the Verilator run of the same properties as concurrent SVA |
| `make test COVERAGE=1`, then `make coverage` | the same tests with Verilator line, branch and user coverage, then the RTL line and branch figures per unit against the 90 % target and the hits of every `JH_COVER` cover point, those of the test plan included. A unit or a total under 90 %, or a cover point never hit, fails the step (and CI), and so does a cover point of the test plan missing from the data |
| `make test-top-long` | every top-level scenario against the read model, outside CI (`TOP_JOBS` workers, 2 by default) |
| `make throughput` | the throughput run: chunks of 21 sectors at full rate in both builds, each repeating needs of 4, 3, 3, 5, 5, 0, 10, 0, 0, 2, 4, 4 or a random triple so that every window of three needs exactly 10 outer iterations, with one sector of 12 and data and written-bit flips of its own searched with the read model, then the totals over the chunks of the present commit, which fail under 200 sectors a build or on any overrun (outside CI, `THROUGHPUT_CHUNKS`, `THROUGHPUT_FIRST` and `THROUGHPUT_JOBS`) |
| `make throughput-model` | the scheduler timeline of `test_isched.py` alone over 100,000 sectors a build at the edge of the load condition (the five families of `make throughput`, a sector of 12 every 32 to 40 sectors) and 20,000 of the design review's patterns, in seeded chunks of 500 on `THROUGHPUT_JOBS` jobs with a row each in `build/throughput_model.jsonl`. It fails on any overrun, forced stop, budget stop or sector that leaves short of its need (outside CI, `THROUGHPUT_MODEL_ARGS` passes `--sectors`, `--review-sectors` and `--seed`) |
| `make overload` | the overload run: noisy chunks of 21 sectors at full rate beyond the load condition (17.3 to 17.7 dB, written-bit flips, a data and noise seed per chunk) in both builds, each delivered sector with `SC_OK` compared with the data written and every code and packet with the model, then the totals over the chunks of the present commit, which fail on a good status with wrong data, on a difference from the model or under 5,000 sectors a build. Chunks from 256 on mix sectors at 24 dB with two bursts past the load condition and a host hold of the read stream, so that gates overrun and most sectors end `SC_OK` (outside CI, `OVERLOAD_CHUNKS`, `OVERLOAD_FIRST` and `OVERLOAD_JOBS` as for `make throughput`) |
| `make recovery-rate` | the model-only recovery-rate run: a scan of 17.2 to 17.5 dB for the SNR at which one first read in ten fails, then chunks of 10 sectors on `MODEL_JOBS` (3) jobs until 100 first reads fail, each retried with combining up to four reads and erasure RS by the retry procedure of `doc/interface.rst` (`CTRL.RELEASE_HELD` after a failed read with more than 400 unsatisfied checks). Finished chunks go to `build/recovery_rate.jsonl` and resume on the same commit and procedure, and `RECOVERY_ARGS` passes `--snr`, `--lanes`, `--release-above` and `--plain`, the merge rule without releases (outside CI) |
| `make lock-loss` | the model-only lock-loss run: first reads of seeded chunks at each pair of tracking gains (`--gains 4,9 5,11` by default, small build at 17.6 dB), with `--ppm` reads at a bit-rate offset, counting reads whose frequency register ends above 400. Rows go to `build/lock_loss.jsonl`, and `LOCK_LOSS_ARGS` passes the options (outside CI) |
| `make fixed-point-loss` | the model-only fixed-point loss run: the loop and its floating-point twin read the same sectors at a few SNRs (17.3 to 17.7 dB by default) in seeded chunks on `MODEL_JOBS` jobs, with a record file `build/fixed_point_loss.jsonl`, and the SNRs at which each fails one sector in a hundred are compared. The front ends of 20 sectors run at once (`--batch`), which does not change the results (outside CI, `FIXED_POINT_ARGS` sets the sectors and SNRs) |
| `make gate UNIT=<unit>` | the `jh_regs` (default), `jh_isched`, `jh_tr`, `jh_recov`, `jh_vit_engine` or `jh_ldpc_slice` netlist in Icarus with the ASAP7 cell models, started from X, taking the routed netlist of `make pnr` when there is one and the synthesized one otherwise: every control output known in and after reset, then a directed test of the unit's own function (APB accesses, an interrupt and the error responses for the registers, five sectors through the loop and in-order release for the scheduler, four reads and a split sector of the large build for timing recovery, compared in every clock with a model of `doc/front_end.rst` in the testbench, and for the recovery unit a full descriptor FIFO, tags, gate pairing, aborted reads and writes, a split read and write, and three retries merged into a held slot with the `held` bit of each formatter result, compared in every clock with a model of the interface and scheduler rules, two windows of the Viterbi engine against a radix-4 trellis of `doc/detector.rst`, and twelve layers of the decoder slice against the min-sum rules of `doc/decoder.rst`) with expected values from the specification (outside CI). `test_tr.py::test_tr_gate_sequence_on_rtl`, `test_recov.py::test_recov_gate_sequence_on_rtl`, `test_vit.py::test_engine_gate_sequence_on_rtl` and `test_ldpc.py::test_ldpc_slice_gate_sequence_on_rtl` run the `jh_tr`, `jh_recov`, `jh_vit_engine` and `jh_ldpc_slice` sequences on the RTL in `make test` |
| `make macros` | the RAM macros of every unit as the wrappers map them for ASAP7, from the slang elaboration, with the bits stored against the macro bits; it fails while the block is over 400 macros or under 60 % fill (outside CI) |
| `make mutants` | every row of the mutant table (deliberate test bugs): each test row applied to a copy and run against its test, each proof row proved in both builds, then one line of counts (rows, killed, proven equivalent, waived, not settled); it fails when any row is not settled |
| `python3 scripts/mutants.py prove [ID ...]` | the proof rows (every enabled one, or those named) proved equivalent in both builds by Yosys `equiv_simple` and `equiv_induct` on the module of the row's file, with its submodules turned into ports, and the prover controls, killed rows that must fail the same flow |
| `make synth-unit UNIT=<unit>`, `make synth` | hierarchical synthesis and post-synthesis timing of one unit, or of the whole design, on ASAP7 through the OpenROAD flow (outside CI, `FLOW_HOME` names the flow, `FLOW_BUILD=large` or `small` the build, large by default). `UNIT` can also name a layout leaf of `syn/leaf` (`jh_ldpc_slice`) or `jh_vit_engine`, which have no build parameter and are taken in the large build only |
| `make pnr UNIT=<unit>` | floorplan, placement, clock tree, routing and post-route timing of one unit, then a report of DRC, open nets, cells, macros, die, utilization, and setup slack, hold slack and power at both corners, which fails on any open net, router DRC violation or negative setup or hold slack at either corner, and when a section is missing (outside CI, `FLOW_BUILD` as for synthesis) |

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
| Merge of a combining retry, request to done (limit `GATE_CLOCKS`), every merge equal to the rule of `doc/scheduler.rst` | 4,419 to 4,424 clocks (4,480) | 8,839 to 8,840 clocks (8,960) | `test_sbuf.py` |
| Merge of a retry placed by its secondary mark, request to done and last sample to done | 2,224 and 338 clocks | 4,434 and 3,599 clocks | `test_sbuf.py::test_sbuf_merge_secondary_origin` |
| RS release to last beat, clean, 2t = 64 | 790 clocks | 790 clocks | `test_rsdec.py::test_latency` |
| RS release to last beat, 32 errors, 2t = 64 | 898 clocks | 899 clocks | `test_rsdec.py::test_latency` |
| Idle clocks between back-to-back sectors on the read stream | 0 | 0 | `test_rsdec.py::test_back_to_back` |
| Timing loop, phase error while tracking at 400 ppm, worst and rms | 4.8 and 2.8 PI steps | 4.4 and 2.6 PI steps | `test_tr.py` |
| Timing loop with `jh_fe`, second fragment of a split read on the exact target at 0 and +/-400 ppm, worst and rms | 9.7 and 3.8 PI steps | 10.0 and 3.1 PI steps | `test_tr.py::test_tr_front_split_tracks` |
| Timing loop, worst phase error under asperity flags and 200 clocks after | 6.2 and 8.2 PI steps | 3.0 and 5.7 PI steps | `test_tr.py::test_tr_asperity_coast` |
| FIR/LMS mean squared error, last 1,000 samples | 14.3 | 13.9 | `test_fe.py` |
| Mean squared error after an asperity tail, with the hold (without) | 58.3 (13,400) | 125.8 (2,969) | `test_fe.py::test_fe_asperity_flags_and_hold` |
| Erasures in the map per policy (off, checks, asperity, both), one failing sector | 0, 3, 40, 62 | 0, 3, 40, 62 | `test_erase_policy.py` |
| Decoder memory | 749,056 bits (plan about 710 kbit) | 749,056 bits | `make macros` (bits stored in `u_ldpc`), equal to the sum of the RAM sizes in `doc/decoder.rst` |
| RAM macros of the block (at most 400, at least 60 % of macro bits used) | 340 macros, 61.6 % (6,506,496 of 10,563,584 bits), 525,536 um2 of macros, 27,648 bits in flops. `u_sbuf` 186 macros at 64.3 % (430,441 um2), `u_ldpc` 139 at 44.4 % (85,997 um2), `u_wenc` 13 at 100 % (3,511 um2), `u_rsdec` 2 at 77.3 % (5,586 um2) | 278 macros, 65.4 % (6,567,936 of 10,039,296 bits), 441,426 um2 of macros | `make macros` (head be1438d), with macro areas from the ASAP7 fakeram LEF files |
| Decoder, noisy sectors with `rs_parity` 16 (ten seeded sectors, mean channel LLR 14, up to 12 passes) | 10 of 10 converge in 4 or 5 passes with the known pad bits pinned, 0 of 10 without (all stall) | | `test_ldpc.py::test_pad_convergence` (model) |
| Decoder model, `rs_parity` 16 against 64 at the same noise (20 sectors, sigma 0.415) | 14 of 20 against 11 of 20 converge | | `test_model_decoder.py -k short_parity` |
| Recovery rate with the plain retry procedure of `doc/interface.rst` (retries with `combine` = 1 up to four reads, no host release), reads that lost lock kept out of the held slot by the block: first reads failing, and of those recovered by combining with erasure RS (target 90 %), with the reset `erase_cap` of 24 | at 17.37 dB, 101 of 720 first reads failed (14.0 %), 5 of them not held because they lost lock, and 100 of 101 recovered (99.0 %): 98 with two reads and 2 with three. At 17.33 dB, 102 of 530 failed (19.2 %) and 102 of 102 were recovered | at 17.60 dB, 100 of 870 first reads failed (11.5 %), 21 of them not held because they lost lock, and 99 of 100 recovered (99.0 %): 97 with two reads, 1 with three and 1 with four | `scripts/recovery_rate.py` as `make recovery-rate` runs it, model only, head a952ec0, whose timing model has the earlier loop (F in whole units, no tracking phase step, no phase hold at a read start and the earlier zero-phase span), so these figures are not of the present timing loop: `--lanes 8 --snr 17.37 --seed 400` on two jobs (seeds 400 to 471, 1,207 s), `--lanes 8 --snr 17.33 --seed 300` on one job (seeds 300 to 352, 1,958 s) and `--lanes 4 --snr 17.6 --seed 300` on two jobs (seeds 300 to 386, 1,803 s) |
| Throughput at the edge of the load condition: chunks of 21 sectors at full rate, every window of three at exactly 10 outer iterations away from one sector of 12 (needs 4, 3, 3 in chunk 0 and 5, 5, 0 in chunk 1), each sector with data of its own | 42 sectors, no overrun, 42 of 42 released once and in order, equal to the model, mean window load 3.33 | same, 42 sectors, 42 of 42 in order | `make throughput` chunks 0 and 1, each run alone by the target's test command (heads 61eab89, 1990326 and e2067c9), 16 to 20 minutes a chunk on the loaded machine, about 11 of them in the search for the sectors. The 200-sector figure has not been run |
| Throughput, scheduler timeline alone: 100,000 sectors a build at the edge of the load condition and 20,000 of the design review's patterns | No overrun, no budget stop and no forced stop | No overrun, no budget stop and no forced stop | `make throughput-model THROUGHPUT_JOBS=2` (seed 1, head 83361f2, whose scheduling rule and timeline are the present ones; seeds 2 to 5 with up to 600,000 edge sectors a build gave the same) |
| Lock judgement against lost lock (written bits wrong above 4,000, or the frequency register above 400 at a missed mark), first reads of the lock-loss run, threshold 128 (a mean of 16 PI steps) | small build, 17.6 dB, seeds 1 to 5, reset gains 4 and 9: 2 of 50 reads lost lock, both flagged, no locked read flagged (largest lock mean 108, largest F 329); none of 8 reads at +-400 ppm lost lock or was flagged (lock mean up to 96); all 8 at +-5,000 ppm, beyond the limit, flagged (7 lost lock, 1 decoded with F at its limit). At gains 5 and 11: 5 of 50 lost lock and 3 of them were flagged (the other two settled at 110 and 111, see the known issues), no locked read flagged (largest 90), and all 8 at +-5,000 ppm lost lock and were flagged. Large build, 17.33 dB, seeds 16 to 19: none of 40 lost lock or was flagged (largest lock mean 97), none of 8 at +-400 ppm (up to 96), and all 8 at +-3,000 ppm lost lock and were flagged. Large build, 16.0 dB, seeds 1 to 6: none of 60 lost lock, and one locked read was flagged (seed 2, sector 7, 1,349 written bits wrong, lock mean 130) | | `make lock-loss MODEL_JOBS=2 LOCK_LOSS_ARGS="--lanes 4 --snr 17.6 --gains 4,9 5,11 --seed 1 --chunks 5 --ppm 400 -400 5000 -5000 --ppm-snr 17.6 --ppm-sectors 4"`, `LOCK_LOSS_ARGS="--lanes 8 --snr 17.33 --gains 4,9 --seed 16 --chunks 4 --ppm 400 -400 3000 -3000 --ppm-snr 17.33 --ppm-sectors 4"` and `LOCK_LOSS_ARGS="--lanes 8 --snr 16.0 --gains 4,9 --seed 1 --chunks 6"` (model only, head bf0576a, whose timing model is the present one), reduced runs |
| Latency, last sample of a clean sector to its last data beat (limit 1,500) | 872 clocks | 869 clocks | `latency` scenario of `make test-top-long` (`JH_TOP_SCENARIOS=latency`, head 5a3688e) |
| CI, `.ci/run` from a clean clone with an empty HOME (aim 5,400 s on two cores, limit 7,200 s) | two cores (`taskset -c 0,1`) beside a four-core run of the same head: passed in 3,917 s, lint 47 s, elab 214 s, test 3,070 s (816 passed, 5 expected failures, 6,018 s of processor time), formal 47 s (9 passed), coverage 5 s (98.9 % of lines and 98.6 % of branches, 132 of 132 cover points) and mutants 533 s (31 killed, 3 proven equivalent). Four cores (`taskset -c 2-5`): passed in 2,648 s, test 1,991 s with 6,992 s of processor time (2,203 of them in `test_top.py` and 1,131 in `test_sbuf.py`) | | head 85f39e2, both runs |
| RTL coverage, Verilator line and branch points, both builds together (target 90 %), and the test plan's cover points | 98.9 % of 7,616 lines, 98.6 % of 9,145 branches, 130 of 130 cover points hit, every unit over 90 % | | `make test COVERAGE=1` with `make formal COVERAGE=1`, then `make coverage`, in the `.ci/run` of head 8507eb4 (lowest unit: jh_vit 96.8 % and 96.4 %) |

Front-end and timing figures for asperity runs and split reads are in `doc/front_end.rst`.

At the top level, `test_top.py` writes each scenario with the closed-loop read model (`dv/model/jh_read.py`), runs it through `tb_top` and compares every read against the model. The testbench checks the data beats, every status-record field, the formatter results, the decisions and the latency. `jh_trace.py` then compares the probe trace: PI codes, equalized samples, sync results, decisions, pass boundaries, soft values and releases. A register scoreboard (`tb_top_score.svh`, `dv/model/jh_scoreboard.py`) predicts every statistics counter and interrupt bit from the records and results seen, drives clears and W1C writes beside the events they race, checks each parameter-set commit against the sectors that hold its set, places SECDED errors in the buffer RAMs, and preloads every statistics counter two below all-ones from the testbench (`+saturate`) to check that it holds there. `make test` runs the base scenario in both builds: a noise-free sector that needs one outer iteration, a clean sector, in the small build a sector with 20 flipped written bits that needs three (the small build reads both written sectors clean, and the SECDED runs need a read that iterates), a sync-missed empty gate, soft and hardware resets in mid-traffic and accesses in the first cycle after each reset, then its SECDED and saturation runs, which end after the read phase (`+stop_after_reads`). It also runs the `lock_range` and `offset_gap_window` scenarios and the `reset_outputs` and `gate_error_tuser` directed checks of both builds and the `fullrate`, `combine` and `split` scenarios of the large build (`TOP_SCENARIOS` sets the list).

The scenarios of `make test-top-long` and their last results. Each run covered `test_top`, the trace and the statistics, interrupt, race and commit checks of its scenario. The RTL changed under several rows after their run (module splits with behaviour unchanged, the split placement, the scheduler's gate completion, the merge pace, and since then the known pad bits, the timing-loop restart, the placed gate rule, the SECDED report of slot and context words, and the buffer's RAM layout, the hard path's write pairing module and the decoder's gather rewrite). With the RTL and testbench of head a8ff900, `fullrate`, `combine` and `split` passed in both builds (the large build in the two-core `.ci/run`, the small build by `JH_TOP_SCENARIOS`), and so did `late_gate` and `lock_loss` in the small build. The other rows ran on earlier heads, and the whole list has not been run on one head. `test_zone_fields_matter` (six minutes a build, model only) runs with the `zones` scenario alone and is not collected under `make test`. On head c1b279c, which registers the combine flag and bounds the younger sector from its own window, `combine` (small build), `combine_retry`, `combine_cycle`, `split_combine`, `held_other_sector`, `lost_lock_held` and `slot_fill` (both builds) and `fullrate` (small build) passed, 97 tests. On head e32ce73, with the cut checker bound into `tb_top`, `split` and `write_abort` passed in both builds, 37 tests.

| Scenario | What it holds | Result |
| --- | --- | --- |
| noisy, backpressure, latency, secondary, asperity | reads at SNR 20 to 24 dB, host and status back-pressure, a clean sector behind iterated ones, a damaged primary mark, a baseline burst in the middle of a sector | pass in both builds |
| recovery, overload | stalls, budget stops with erasures, wrong LBA, corrupted written bits | pass in both builds |
| overrun | the host holds the read stream while 13 sectors arrive at full rate, so two leave as `SC_OVERRUN` with zero data, in order, with `STAT_OVERRUNS` and `EV_OVERRUN` | pass in both builds |
| fullrate, bursty | reads `GATE_CLOCKS` apart, bursts averaging 3.5 iterations with one sector of 12 | pass in both builds, no overrun, every sector once and in order |
| slot_fill | the oldest sector at its limit as the last slot fills (five sectors that never converge at full rate, a sixth whose gate takes the last slot 24 clocks before the oldest's twelfth pass ends) | pass in both builds, heads f6e1d51 and c1b279c with this timing |
| write_abort, mark_edges, read_abort | a write gate that falls before the sector's last bit, errors next to both sync marks, read gates that fall in the preamble and inside the codeword | pass in both builds |
| short_gate | a read gate that falls before its search window opens, then a clean sector | pass in both builds |
| split | split reads at bits 300 to 35,000, a primary missed in either fragment and placed by its secondary, a fragment with no mark at either end, both fragments missed, errors beside the marks | pass in both builds |
| combine, combine_retry, combine_pressure, combine_cycle, combine_pset, extended, erasure, erasure_cap | two, three and four reads, aborted, secondary-placed and asperity retries, back-pressure during a merge, every free slot cycled while one is held and a soft reset with the slot held, retries with another FIR start or set, extended mode alone and with another sector, every erasure policy and a cap | pass in both builds, the merge end equal to the model's rule |
| zones | set commits while sectors that hold the set are in the loop, at the RS decoder and queued, every field a unit reads | pass in both builds |
| late_gate | data placed late by half a search window, one gate falling inside the placed codeword (`SC_ABORTED`) and one just long enough (decodes) | pass in both builds, on the present RTL |
| pad_parity | noisy reads under `rs_parity` 16 and 64 | pass in both builds, on the present RTL |
| lock_loss | a read at 15.5 dB on which the timing loop loses lock, then at once a clean read that must decode clean | pass in both builds, on the present RTL, the clean read decoding as it does alone |
| lock_retry | a first read at 4,000 ppm that loses lock and its retry (decoded alone), a held read followed by a retry that loses lock and is aborted (slot released, `reads` = 0), and a held read followed by a retry that loses lock and then a clean retry (slot released, the clean retry decoded alone), with the lock flag in every status record and formatter result, `STAT_TIMING_LOST` and `EV_TIMING_LOST` | pass in both builds, head be1438d with the test's expected failure removed, and again on head de109ae (the lock monitor of eight-bit errors) |
| split_combine | a held split read with its second fragment unmarked followed by a retry that finds both marks (decoded alone), and a failed split sector combined with split retries, one placed by its secondary mark in the fragment whose primary is damaged | pass in both builds, head be1438d, and with the present timing loop (with `split`, 24 tests) |
| gate_gap, gate_gap_wide, gate_gap_mark | reads cut short in the codeword or just past the primary mark, each followed by a gate 1, 4, 9, 12 or 40 clocks after its fall | all three pass in both builds |
| split_short, gate_error_write, gate_error_tuser, desc_fifo, reset_outputs, odd_parity, fullrate_gap, held_other_sector, lost_lock_held | a split write with a one-bit second fragment, write descriptors discarded by gate errors (with a bad packet), ten write descriptors with no gate, the outputs in reset, `rs_parity` 41 written and read back, gates low 12 clocks at full rate with the window at block 0, another sector's read after four reads left a slot held, and the held bit of a merged retry that lost lock | pass in both builds: `reset_outputs` and `gate_error_tuser` in the `.ci/run` of head 682854c, `fullrate_gap` on head 682854c (with `fullrate` and `split` of the small build), `split_short` on head 1015526 (with `write_abort`), `held_other_sector` and `lost_lock_held` on head 30ff9bb, and `gate_error_write`, `desc_fifo` and `odd_parity` on earlier heads, before the held, cut-fragment, rearm and engine mends |
| split_tiny | a split read with 4 bits in its first fragment and its gate low 9 clocks between the fragments, behind a full-rate sector | strict xfail (known issues) |
| read_limit_owed, read_limit_drained | two status records owed across a soft reset and rearm while new reads arrive with the streams held, the 17th new read a gate error at 16 in flight, with the old records drained after the second new read or before the first (directed) | both pass in both builds on head bedff08 with the read count's load at a soft reset |
| offset_gap | five reads at -300 ppm whose gates stay high until 1, 2, 4, 6 or 9 clocks before a noise-free read at 0 ppm at full rate, judged by `test_top_offset_gap` on the rule alone | every test of the scenario passes in both builds on head bedff08 |
| offset_gap_window | four pairs of reads with the search window at block 0: a read at +-200 ppm whose gate stays high until 1 or 2 clocks before a noise-free read at 0 ppm, whose PI code `test_top_offset_gap_window` compares with the model in every clock of its gate | every test of the scenario passes in both builds in the `.ci/run` of head 85f39e2 (in `make test`) |
| lock_range | four noise-free combining reads of their own sectors beyond the reset frequency limit (+-3,000 and +-4,000 ppm large, +-5,000 and +-6,000 ppm small), then retries at 0 ppm of the last and the first, judged by `test_top_lock_range` on the lock rule (`timing_lost` = 1 and `held` = 0 for every failed offset read, no held slot, both retries decoded alone) | every test of the scenario passes in both builds in the `.ci/run` of head 85f39e2 (in `make test`) |
| split_phase | two noise-free split reads with the exact target and a 64-bit split preamble, then the first sector read whole, each fragment's PI code judged by `test_top_split_phase` against the written phase | every test of the scenario passes in both builds on heads bedff08 and de109ae (the lock monitor of eight-bit errors), with the same figures: first fragments 4 to 8 PI steps worst and 1.4 to 2.6 rms, second fragments 7 to 14 worst and 2.3 to 3.3 rms, the whole reads 11 and 12 worst and 2.3 and 2.6 rms |

Post-synthesis timing on ASAP7 at the slow corner and a 3,125 ps clock, from `make synth-unit UNIT=<unit>` (synthesis and static timing only, no placement, so no net is buffered). Every unit was synthesized on its own with the one config and SDC of `syn/`, because the whole design has not finished synthesis on this machine (see the known issues). Every row but `jh_recov` was run hierarchically. The `jh_recov` row was run flat on an earlier head, before synthesis was made hierarchical, and `jh_sbuf` has no row. "On the present RTL" below means the RTL before the lock and split-combining change (head ba256a9), which has since changed `jh_tr` (frequency limit, lock monitor, dropped blocks), `jh_isched` (lock flag, held-slot rules, budget), `jh_regs` (a counter and a parameter-set word), `jh_rsdec` and `jh_wenc` (one status field), `jh_recov` (gate judgement, split combining) and `jh_sbuf` (split merge, L_d banks, flop arrays). The rows of those units are therefore from the earlier head. The defect mends since then have also changed `jh_vit` (stream tags, a ninth window engine, the serializer's stop at a stream's last block), `jh_vit_engine` (window owner ports), `jh_siso` and `jh_ldpc` (a few lines each) and the package, so only the `jh_ldpc_slice` row has its own RTL file unchanged. The `jh_fe` row was run again on the present RTL, in which blocks gated before a read start change no state of the new read.

| Unit | Cells | Worst setup slack |
| --- | --- | --- |
| jh_regs | 19,481 (hierarchical, on the present RTL) | +657.5 ps, hold +31.8 ps (fast corner +963.8 ps and +18.5 ps) |
| jh_recov | 42,900 | +622.9 ps |
| jh_wenc | 152,805 (hierarchical, 22,058.3 um2, 13 macros of 94,208 bits and 3,511 um2, on the present RTL) | +521.0 ps, hold +21.1 ps (fast corner +1,206.2 ps and +18.5 ps) |
| jh_fe | 179,983 (hierarchical, 22,701.3 um2, no macro, on the present RTL, head f964214, 23 min on two cores) | +559.9 ps, hold +11.9 ps (fast corner +1,374.7 ps and +10.8 ps) |
| jh_tr | 31,634 (hierarchical, 4,296.4 um2, on the present RTL, head 0e506dc, the synthesis step of its layout run, which gives no post-synthesis timing) | routed: +136.6 ps, hold +45.6 ps (fast corner +739.4 ps and +6.2 ps) |
| jh_isched | 20,056 (hierarchical, 2,267.7 um2, on the present RTL) | +1,083.0 ps, hold +47.5 ps (fast corner +1,201.1 ps and +18.5 ps) |
| jh_siso | 580,074 (hierarchical, 81,409.5 um2, no macro, on the present RTL) | +1,165.5 ps, hold +41.2 ps (fast corner +1,208.7 ps and +18.5 ps) |
| jh_rsdec | 234,130 (hierarchical, 37,718.4 um2, 2 macros of 131,072 bits and 5,586 um2, on the present RTL but for the count of status records owed at a soft reset) | +984.4 ps, hold +32.6 ps (fast corner +1,134.2 ps and +1.1 ps) |
| jh_ldpc | 162,106.8 um2 of standard cells, 139 macros (1,687,552 macro bits, 85,997 um2), hierarchical, 58 min on a loaded machine, on the present RTL | +669.2 ps, hold +30.5 ps (fast corner +1,153.6 ps and -1.5 ps before any hold repair). The run before the busy-flag decode was registered (head 06f4225) gave -437.1 ps |
| jh_vit | 1,580,641 (hierarchical, 187,972.0 um2, no macro, on the present RTL, 2 h 5 min at a peak of 6.0 GB) | +326.1 ps, hold +32.6 ps (fast corner +1,301.0 ps and +18.5 ps) |
| jh_vit_engine, one of the nine window engines of jh_vit | 76,114 (hierarchical, 9,093.0 um2, no macro, on the present RTL with its window owner ports, head cbec7b5) | +948.0 ps, hold +57.6 ps (fast corner +1,116.3 ps and +14.6 ps) |
| jh_ldpc_slice, the decoder's input rotator and check-node unit on 64 lanes | 31,620 (hierarchical, 4,267.5 um2, no macro, on the present RTL) | +834.3 ps, hold +22.6 ps (fast corner +890.2 ps and +18.5 ps), register to register +2,157.9 ps |

Two replicated leaves are prepared as hard blocks for layout. `jh_vit_engine` is taken as it is, with its default parameters (engine 0 of nine, large build). The decoder slice `jh_ldpc_slice` (`syn/leaf/jh_ldpc_slice.sv`) is the rotator that aligns a column to the check rows, feeding the check-node unit, as `jh_ldpc_core` instantiates them (`u_rotate_in` and the `u_cnu` of `jh_ldpc_check`). At the full Z of 256 lanes it is well over the 40,000 cells that a layout on this machine allows, because the same slice on 128 lanes synthesized to 68,153 cells (46,933 in the check-node unit and 21,220 in the rotator). The slice therefore has 64 lanes, and its rotator turns modulo 64 with two stages of three shift levels, where the product's has two stages of four. It leaves out the subtraction of the old messages and its register (the rotator's output register feeds the check-node unit directly, which keeps one register to register stage of the same depth), the layer buffer and its message update, the record packing and the return rotator. The wrapper is read by the flow only when `UNIT` names it (`syn/config.mk`), and `rtl/jh_rdc.f` does not list it.

Every port of a unit keeps 30 % of the period outside it, except the parameter sets. They leave the register unit straight from its active-set flops, so a unit's `psets_i` has 15 % outside it (the register unit's clock tree, clock-to-Q and the wire) and the register unit's `psets_o` leaves 85 % to the unit that takes them. The routed `jh_tr` layout below was checked with 30 % on its inputs, and timing recovery takes the selected set from `jh_recov` rather than `psets_i`. The slice has its own budget in `syn/constraint.sdc`, selected by its design name. Its inputs are driven straight from the core's pipeline flops (the formed column, the edge fields and the pass offset), so 10 % is left outside them for clock-to-Q and the wire across the decoder. Its outputs leave from the check-node flops and feed the layer update and the record write in the core, so 70 % is left outside them. `flush_i` and `rst_ni` keep 30 %. The Viterbi engine keeps 30 % on every port, because `jh_vit` selects the window owners and the block count by stream before they reach it, and the serializer picks its decisions out of the nine engines' outputs. The earliest arrival on every input of either leaf is the common 40 ps plus 160 ps for the clock tree of the driving flops in the unit, because those flops sit behind a tree like the leaf's own (four buffer levels in the slice).

`make gate` passes on both synthesized netlists, started from X: 14 checks over 144 clocks for `jh_vit_engine` (the netlist of head cbec7b5) and 41 checks for `jh_ldpc_slice`, whose twelve layers (2 to 69 edges, offsets 0 to 7, one layer of equal magnitudes) are compared in every lane.

Layout with `make pnr UNIT=<unit>` on the stock flow with the one config and SDC, at both corners, in the large build. The SDC has 62 ps of setup and 20 ps of hold uncertainty, a BUFx2 driving every input and 4 fF on every output, each with its reason in `syn/constraint.sdc`, and `make pnr` fails on any router DRC violation or negative slack. The `jh_regs`, `jh_tr`, `jh_isched` and `jh_ldpc_slice` rows are of the present RTL and SDC.

| Unit | Die | Core utilization | Cells | Macros | Setup slack, slow and fast corner | Hold slack, slow and fast corner | Router DRC, open nets | Power, slow and fast corner |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| jh_regs | 8,328.8 um2 | 46.2 % (3,674.2 um2 of cells) | 26,054 | 0 | +10.3 ps, +200.9 ps | +71.7 ps, +19.2 ps | 0, 0 of 29,927 | 2.810 mW, 4.460 mW |
| jh_tr | 11,159.4 um2 | 41.6 % (4,457.9 um2 of cells) | 32,658 | 0 | +136.6 ps, +739.4 ps | +45.6 ps, +6.2 ps | 0, 0 of 35,913 | 3.510 mW, 5.650 mW |
| jh_isched | 6,480.9 um2 | 39.1 % (2,404.6 um2 of cells) | 20,446 | 0 | +83.0 ps, +1,012.3 ps | +60.8 ps, +17.3 ps | 0, 0 of 22,360 | 3.610 mW, 5.800 mW |
| jh_ldpc_slice | 11,085.8 um2 | 41.4 % (4,407.5 um2 of cells) | 32,006 | 0 | +501.3 ps, +668.6 ps | +64.9 ps, +28.5 ps | 0, 0 of 32,394 | 6.920 mW, 11.100 mW |

The `jh_tr` run (`make pnr UNIT=jh_tr SYNTH_CORES=4 HOLD_SLACK_MARGIN=10`, head 0e506dc, whose timing-recovery RTL is the present one, with the lock monitor of eight-bit errors) ran on four cores beside the model runs and the tests, in 44 min from synthesis to the final report. Synthesis gave 31,634 cells (4,296.4 um2), clock tree synthesis inserted 1,824 hold buffers and the repair after global routing 15 more, and detailed routing took five iterations (6,931, 572, 304, 8 and 0 violations) in 25 min with a peak of 11.1 GB. `make gate UNIT=jh_tr` passes on its routed netlist, 32 checks over 734 clocks (large build), started from X. The `jh_regs` run (`make pnr UNIT=jh_regs SYNTH_CORES=2`, head cbec7b5, whose register RTL is the present one) shared the machine with two other layouts, the tests and CI. Clock tree synthesis inserted 920 hold buffers, and detailed routing took five iterations (4,745, 561, 408, 8 and 0 violations) in 1 h 36 min with a peak of 9.1 GB. Its worst setup path at the slow corner is a parameter-set output, the active-set flop behind 198 ps of clock tree with an inverter and the output buffer, against the 85 % left outside `psets_o`. `make gate UNIT=jh_regs` passes on its routed netlist with 15 checks, started from X, every bit of the four 457-bit parameter sets included. The `jh_isched` run (`make pnr UNIT=jh_isched`, head 545f20c, whose scheduler RTL is the present one, with the younger sector's window bound and the late combine write) shared the machine with two other layouts and CI, on two cores up to global routing and four in detailed routing. Clock tree synthesis inserted 804 hold buffers, timing repair after global routing brought the loop's `siso_cmd_o` flops from -107.9 ps to +3.5 ps, and detailed routing took five iterations (4,254, 564, 408, 16 and 0 violations) in 47 min with a peak of 7.9 GB. `make gate UNIT=jh_isched` passes on its routed netlist, 31 checks over 4,371 clocks, started from X, the two SECDED report inputs and each sector's `memory_corrected` flag included. The `jh_ldpc_slice` run (`make pnr UNIT=jh_ldpc_slice SYNTH_CORES=2`, head 075e74f, whose slice RTL is the present one) ran on two cores beside the tests. Clock tree synthesis inserted 658 hold buffers, and detailed routing took five iterations (9,069, 947, 502, 10 and 0 violations) in 1 h 7 min with a peak of 10.3 GB. `make gate UNIT=jh_ldpc_slice` passes on its routed netlist (41 checks, started from X). No other unit has been routed. The synthesized `jh_recov` netlist of head 545f20c, whose recovery RTL is the present one, passes `make gate UNIT=jh_recov` with 18 checks over 33,438 clocks from X, equal to the testbench's model in every clock.

The formal proofs and their depths: the LDPC encoder core gives a zero syndrome for every encoded word (abc pdr, unbounded), the decoder core claims convergence only on a zero syndrome (unbounded, k-induction of depth 48 with two invariants of the core proven in the same run, the decision bits cut free so that the proof holds for any datapath values), and the scheduler's ownership (the held slot and the decision targets included), release order, status, iteration properties and release bound of 66 clocks hold without a bound (k-induction of depth 2 with twelve invariants proven in the same run, none assumed, about 35 s on one core in `make formal`). The random simulation of the same harness gives a longest wait of 37 to 38 clocks over seeds 1 to 8. Each property also runs as concurrent SVA in Verilator.

## Known issues

A test that fails stays in the suite, marked xfail with its reason. The items below are open.

| Item | Reason |
| --- | --- |
| Split merge | A split retry is merged only after its second fragment's sync result, so its merge can end up to 2,065 clocks after its last sample in the large build and 3,628 in the small one, and a combined split sector reaches the loop later than a whole one. The buffer takes both slots' layout at the request and relies on `jh_recov` raising it after the second sync. The 7-clock hold before each merge piece matched the rule on 72 split merges of `test_sbuf.py::test_sbuf_merge_split_reads` but is not proven for every stream phase |
| Split behind a full-rate sector | The `split_tiny` scenario of `test_top.py` (a split read with 4 bits in its first fragment, its second gate rising 32 clocks after its first, behind a whole sector at full rate) fails and is strict xfail: the split sector ends `SC_FAILED` with the lock flag set, and the early decisions differ from the model. This gate rise leaves the gate low for 9 clocks between the fragments, below the 32 clocks that the interface requires, so the scenario is outside the formatter's rule and the model's expectation there is not established. With the gate low 32 clocks the same reads pass in both builds, and `test_vit.py::test_short_fragment_after_full_rate` checks the detector side |
| Gate judgement at the next read | `jh_recov_abort` judges a sync result that comes in the clock of the next read start in that clock, and aborts a fallen read with no sync result by then (`test_recov.py`, gaps of 1, 4 and 9 clocks), and `jh_tr` drops the blocks that reach it within `FE_LATENCY` clocks of a read start (`test_tr.py::test_tr_previous_blocks_dropped`). The read model follows both rules, and the `gate_gap`, `gate_gap_wide` and `gate_gap_mark` scenarios pass in both builds. `rd_aborted_o` has a combinational path (an add and a compare) from the sync result into the scheduler's row update in the rise clock, which has been through synthesis and global routing in the `jh_recov` layout of head 545f20c (the Layout row). A read whose gate falls before its search window opens, with the next gate 1 to 3 clocks later, is now `SC_ABORTED` rather than `SC_SYNC_MISSED`, and no top-level scenario has that case |
| Event clocks | The register scoreboard clears every status record's events with a W1C in the clock after its transfer and checks them there, except the first record and the `SC_FLUSHED` record. The specification states no earliest clock for the per-record events, and no clock for `EV_WRITE_DONE`, `EV_UNDERRUN` and `EV_WRITE_ERROR` against `fmt_status_valid_o`, `EV_GATE_ERROR` against the gate rise or the `EV_SECDED_*` events |
| Decoder memory | 749 kbit against about 710 kbit in the plan, after the decoder's own L_s store (212 kbit) was replaced by a second L_s read of the buffer at each column's last touch. A first-touch read that would meet such a read waits and counts as a stall, but the generated schedule never brings the two together, so no test reaches that wait |
| RAM macros | The block meets at most 400 macros at 60 % fill in both builds (Measured results), after arrays of up to eight words were built from flops (the L_d parity banks, 27,648 bits) and the large build's L_d info columns were spread over four banks of 33 words. Neither change has been through synthesis, so the area and timing of the flop arrays and the wider bank select are not measured. The decoder's own macros are still 44.4 % full |
| Fixed-point loss | The full run (3,000 sectors at each of 17.3 to 17.7 dB) was not made. A reduced run of 20 sectors at each of 17.2, 17.4 and 17.6 dB (`make fixed-point-loss MODEL_JOBS=1 FIXED_POINT_ARGS="--sectors 20 --chunk-sectors 10 --snr 17.2 17.4 17.6"`, head 827b0c7, seeds 1 and 2) gave failure rates of 60, 10 and 0 % in fixed point against 55, 5 and 0 % in floating point. These points do not resolve the 1 % failure rate of the target, so the target is not measured |
| Recovery rate | The SNR of each build was set from earlier scans rather than found by the run's own scan, so the failure rates are 14.0 % (large, 17.37 dB) and 11.5 % (small, 17.6 dB) against one in ten. One sector of each build's 100 was not recovered (large seed 409 sector 1, small seed 351 sector 6). The read model takes about 2.6 s of processor time a sector at 17.4 dB with the front ends of 20 sectors read at once (`scripts/fixed_point_loss.py --batch`), and the loop and the re-reads still read one sector at a time |
| Scenario stimuli and the present timing loop | The frequency register's fraction bits, the tracking phase step and the phase hold at a read start moved the outcome of five read-model cases whose noise, flips or SNR were chosen on the earlier loop, and they are strict xfails in `test_model_scenarios.py`: the heavy sector of `bursty` needs 7 passes in the large build and 14 in the small one where its flips were chosen for 12, a read of `combine` that its noise was chosen to fail and hold is not held, the read after the lost read of `lock_loss` decodes but not on its first pass, and the split reads 2 to 4 of `split_combine` are held 1, 0, 1 in the large build where 1, 1, 0 was chosen. Their stimuli must be chosen again, and the top-level runs of these scenarios and the recovery-rate figures (Measured results) are of the earlier loop |
| Lock threshold margins | The reset `timing_lock_threshold` of 128 is chosen for the reset tracking gains (4 and 9) at the SNR of the recovery target, where locked reads of the read model stay at 97 (large) and 108 (small). Below that SNR the margin goes: at 16.0 dB one locked large-build read of 60 reached 130 and was flagged, so it would be kept out of combining. At gains 5 and 11, a read that slips settles at a lower mean error: in the small-build lock-loss run at 17.6 dB, 2 of the 5 reads that lost lock settled at 110 and 111 and were not flagged, while locked reads at those gains stayed at 90 or below. A parameter set with slower gains therefore needs a lower threshold, and no test covers the choice |
| Top-level case of a read start 1 or 2 clocks after a fall | The ADC model leaves the 64 bits before every gate rise silent, so in the large build the read before the clean read of `offset_gap_window` ends with its last 15 gain outputs at 0, and the scenario cannot show a read start that keeps them (the small build can, and failed there before the front end's mend). The front-end unit tests cover the rule in both builds, but of their cases only the 0-clock gap and the burst case can fail on a read start that lets the previous read's blocks move the FIR history, P or C |
| Trace replay of split and flagged reads | `replay()` of `dv/model/jh_trace.py`, which runs only after a trace comparison has failed and prints where the front end or the loop first left the model, starts every read from its gate rise alone: it does not start a second fragment, pass the loop's hold to the front end or the asperity flag to the loop. On a split read it stops with a KeyError and on an asperity read it reports false divergences. It judges no test, because the trace comparison itself takes the model's own fronts |
| Front-end details seen in split reads | Found while tracing the second-fragment drift in the read model, and not mended: the baseline step of `jh_fe` rounds B to whole ADC steps, so a B of -3 (about 0.01 of a step) offsets every equalized sample by a full step until B rises past 0, and the last early decision of a first fragment is made without its tail and can be wrong (large build, split at 15,000, decision 15,079). The present loop tracks through both (the `split_phase` figures above). In a large-build lock-loss run at 16 dB with the present zero-phase span and the earlier loop (`scripts/lock_loss.py --lanes 8 --snr 16.0 --gains 4,9`, seeds 1 to 54, 540 first reads), one of the 18 reads that lost lock (seed 7, sector 9) slipped a bit cell without being judged, with F ending at -3 and a lock mean of at most 69 |
| Lock monitor | In every model run so far the frequency limit judged the reads that lost lock, and the mean-error rule never fired first. The rule has been checked on the unit-test split reads but not on split reads of the read model at the failure SNR, and the lock-loss figures come from reduced runs (Measured results). A reset limit of 768 left reads that slip a bit cell unflagged at F of 635 to 702, so the limit stays at 512. The judgement therefore relies on a lost read running F to its limit, which limits how much damping the tracking loop can get back from its delay: with the full 32 frequency steps in place of 8 (`doc/front_end.rst`, loop filter), the lost reads of `test_tr.py` reach F of 340 to 394 and a mean error of 75 to 88 against 512 and 128 and are not judged |
| Throughput at the edge of the load condition | The scheduler runs the older sector's decoder pass alone when that brings it to its need before the deadline (`doc/scheduler.rst`, Running alone). It bounds the younger sector's need with the older one taken as the sector of 12, as 7 less the row ahead when both share a window and 10 less the two rows ahead otherwise. `make throughput-model` gives no forced stop in either build (Measured results), and `test_isched.py::test_heavy_behind_seven` and `test_heavy_clear_of_seven` check such streams on `jh_isched`. The thresholds (from the eighth decoder pass, after two passes of the younger sector) were found with the timeline model, not derived. The bound of 10 less the two rows ahead is too low when a sector of 12 has already left as the younger sector while an older one still runs, and no model run reached that case. The hold decision puts small constant multiplies, adds and compares in series in one clock, and the bound adds a 5-bit add, compare and subtract in front of it (the `jh_isched` layout row). `make throughput` has run chunks 0 and 1 of each build (42 sectors) on earlier heads against the 200 a build of the target |
| 5,000-sector overload | `make overload` is built (`doc/verification.rst`), but 9 chunks of 21 sectors a build ran on head 35266d6, 189 sectors in each build against 5,000, so its total test fails on the sector count. In those chunks (17.32 to 17.70 dB, every window of three over the load condition) every chunk passed, the RTL and the model gave the same code and data for every sector, 86 (large) and 50 (small) sectors ended `SC_OK`, and none of them was delivered with data that differ from the data written, in the RTL or in the model. The 4,811 sectors a build that are left are about 230 chunks, which took 3 to 11 minutes each with two jobs on the shared machine. Most sectors end `SC_FAILED` under this load, because the scheduler halves budgets and stops older sectors early (113 and 123 forced stops), so fewer than half the sectors reach the check of good data. No overrun occurred, so those chunks do not cover the overrun path. The mixed chunks from 256 on do: chunk 256 ended 13 of 21 sectors `SC_OK` with 5 overruns in the large build, the RTL equal to the model (head 1990326) |
| Testbench length | The ADC model (`dv/tb/top/tb_adc_model.sv`) streams `wave.bin` through a 2^22-point ring and the expected results are loaded one read at a time, so a scenario is limited to 256 reads (the 8-bit tag), about 1.15 M clocks at full rate in the large build, and `wave.bin` must stay under 2 GB for the seek offset. `test_model_scenarios.py` and `test_model_overrun.py` still check the former 2^25-point waveform limit |
| Viterbi whitening | The lag-5 and lag-6 terms are left out to stay at 16 states |
| Whole-design synthesis | `make synth` passes the flow's canonicalize step, but the whole design has not finished synthesis on this machine, flat or hierarchical |
| Timing of units | `jh_vit` now has a figure (above), from its fourth attempt, which ran with the machine's memory free; the early-decision stage takes 86,800 um2 of its 187,972 um2 and each window engine about 9,200 um2 (eight engines in that run, nine in the present RTL). `jh_siso`, `jh_rsdec` and `jh_wenc` were synthesized on head ba256a9, one after the other on two cores, in 11 to 24 min each, and `jh_fe` on head f964214, and each meets setup and hold at both corners. `jh_sbuf` has not been synthesized on the present RTL (its run on the same head was still in synthesis after 1 h 12 min and was stopped to leave the machine to the CI check), and `jh_recov`'s figure is from a flat run of an earlier head, so the table above is not yet one head's for every unit, and no whole-block timing table exists. `jh_ldpc` on head 06f4225, with its L_s store gone, has one failing path group: the stored column's index (`post_write_column`) drives an unbuffered inverter with a fanout of 78 (2,340 ps) into the decode that clears each column's busy flag, so every busy flag misses by up to 437.1 ps. The decode is now registered a clock ahead of the store (`jh_ldpc_pass.sv`, checked against the old form by an assertion in every decoder test), and the decoder meets the clock with +669.2 ps (above). Its worst path now ends at the posterior store's register-file macros. The fast corner's -1.5 ps hold is before any hold repair, which synthesis does not do. The record-RAM address copies brought the former -3,290 ps path within the clock |
| Logic not yet synthesized | Some of the present defect mends have not been through synthesis: the 2-bit stream tag, the held stream and the sample-filter mux in front of the matched filter's multiplier, the ninth window engine of the large build (about 9,200 um2) and the fifth of the small one, and the owner turn that names each window's engine, in `jh_vit`, with the stop at the stream's last block in `jh_vit_serial` (the engine on its own, with its window owner ports, is synthesized and passes `make gate`, above); the write queue of eight descriptors and the frame's look-ahead to the split in `jh_wenc`, whose queue also copies what the descriptor FIFO of `jh_recov` holds (about 57 bits by 8, a saving left for later). The count of status records owed at a soft reset (`status_owed_o` of `jh_rsdec_stream`) has not been synthesized either. Its load into the read count of `jh_recov` has: `make synth-unit UNIT=jh_recov` on head bb2f753 gives +1,607.5 ps on its worst register-to-register path (the worst paths of that run start at the unbuffered `rst_ni`, with a fanout of 2,143, which layout buffers), and `make gate UNIT=jh_recov` passes on that netlist, 18 checks over 33,438 clocks from X. The present `jh_tr` RTL is routed (the Layout row below). The scheduler's hold decision with the younger sector's window bound and the late combine write are in the `jh_isched` layout, and the registered combine flag, the LBA and tag stores and compares of `jh_recov_combine` and the first fragment's span in `jh_recov_abort` are in the `jh_recov` layout (the Layout row below) |
| Window start inside the pad | No test starts a Viterbi window while the previous stream's matched-filter pad is still being computed (the first few clocks after a stream ends), so that case of the drain has no cover point and is not exercised |
| Second fragment under an asperity | The second fragment now tracks within 4.3 to 6.9 PI steps at 64 to 255 preamble bits and up to 400 ppm (`test_tr.py::test_tr_split_tracks_offsets`). Under asperity flags the loop coasts on a frequency register that ripples about its mean (26 to 66 where 39 is needed, small build, 300 ppm), so a coast of 125 clocks drifts up to 9.8 PI steps in that test, for first fragments and whole reads alike. The model test of a split sector with an asperity in its second fragment reads at 300 ppm, because at 400 ppm the small build's split read ends 25 PI steps off the whole read. A 400-bit asperity of 41 ADC steps 8,400 bits into the second fragment of a sector split at 19,000 fails the sector, but the whole sector with the asperity on the same written bits fails the same way, so that loss is of the burst and not of the split |
| First fragment cut short | `jh_wenc` judges a split write's first fragment as cut from the framer's position, and `jh_recov_abort` from the gate's clock count. The testbench checker `dv/tb/wenc/tb_wenc_cut_check.sv`, built into `tb_wenc_recov` and bound into `jh_rdc` in `tb_top`, asserts for every split write sector that the two verdicts agree, and mutant M035 (a boundary moved by one) is killed by it. It reads internal names of both units and is a simulation check with no proof |
| Read tag order | `jh_rsdec` checks every read record against an assertion-only FIFO of 16 read-start tags (`rd_start_i`, `rd_start_tag_i`), so writes between reads and rearms need no rule of their own, and the closed packet's `SC_FLUSHED` record must carry the tag at the head when the soft reset came. No test reaches its overflow assertion (a 17th open read), because the unit testbench holds 16 sectors. `rearm_taken_o` of `jh_recov` feeds only a cover point of `jh_rsdec` |
| Layout | `jh_regs` and `jh_tr` are routed on the present RTL and SDC with no DRC and setup and hold met at both corners (above). `jh_isched` is routed on the present RTL and SDC as well, with its loop's `siso_cmd_o` flops the closest to the clock after global routing (+3.5 ps before detailed routing, +83.0 ps after). `jh_recov` (61,735 cells after global routing, above the 40,000 that a layout here allows) was laid out on head 545f20c, whose recovery RTL is the present one but for the load of the read count at a soft reset. Clock tree synthesis inserted 2,722 hold buffers, because the unit's clock tree is about 250 ps deep at the fast corner against the 40 ps minimum on its inputs, and left -74.9 ps of hold at the `rd_pset_q` flops, which the repair after global routing brought to +0.3 ps. Setup was met after clock tree synthesis, and after global routing and its repair one endpoint stayed at -0.008 ps (`u_abort/wr_span_q[12]`, the span of a split write's first fragment). Its detailed routing was in its first iteration when this was written, so `jh_recov` has no routed figure after two attempts. The first, on head 1015526, missed setup by 46.0 ps on the path through the join decision to the combine flag, which is now registered. `jh_ldpc_slice` is routed on the present RTL and SDC (above). `jh_vit_engine` (76,114 cells) has no routed figure after two attempts: the first stopped in clock tree synthesis on hold repair, and the second (head 311e590) passed clock tree synthesis and global routing with +560.9 ps of setup slack and was stopped in its first detailed-routing iteration at 15.1 GB. The large units (`jh_siso`, `jh_ldpc`, `jh_sbuf`, `jh_vit`, `jh_rsdec`, `jh_fe`, `jh_wenc`) are not routed. Each detailed router needs 6 to 11 GB, so two routers and CI fill this machine |
| Module size | `jh_sbuf_slot.sv` is still past the split size at 683 lines with its comments, after the hard path's write-back and line pairing were moved to `jh_sbuf_pair.sv` (190 lines). The front end's write side (sample and hard writes and the framing of the stored read, about 220 lines) is the next boundary, but its ports would carry the layout of every slot. `jh_sbuf_llr.sv` (743), `jh_wenc.sv` (689), `jh_isched.sv` (682), `jh_tr.sv` (663), `jh_rsdec_stream.sv` (651), `jh_ldpc_erase.sv` (629) and `jh_vit.sv` (612) are near or just past it, counted with their comments |
| Proof harnesses | The formal harnesses of the scheduler and the decoder read internal registers by name, and the decoder's hard-codes the proof core's pipeline depths. The scheduler's release-bound invariants are written for the proof build's budget of 2 iterations and its stand-in timing, so a change to the loop's phase timing or to the harness must update them |
| LDPC code | The parity inverse has 50 circulant terms against a floor of 18, and the in-row proximity cycles that in-order filling creates are not reduced. A second search was tried and not taken: its best parity part had 48 terms, and its shifts lowered the proximity 4-cycles from 3,272,542 to 3,271,986 but raised the 6-cycles from 116,736 to 122,880 and the cross-row proximity cycles from 1,053 to 1,315. The in-row cycles come from in-order filling and cannot be removed by shifts, only by interleaving the written order inside each group |
| Mutants | `dv/mutants.tsv` has 34 rows: 31 test rows and 3 proof rows (M016, M025, M027), and none is waived. The whole table ran in the two-core `.ci/run` of head 85f39e2 in 533 s, with the result `mutants: 34 rows, 31 killed, 3 proven equivalent, 0 waived, 0 not settled`, and the prover controls M032 and M007 rejected. The prover control runs in the large build only, and it is a killed row near the proof row rather than a wrong variant of the proof row's own line. `mutants.py check --follow` takes the nearest line with the old text, which can be the wrong one where a line repeats (`if (!rst_ni) begin`), so a followed row must be checked by eye |
| Elaboration check | Yosys with slang reports no latch for an `always_comb` block with a missing default (only an `always @*` or `always_latch` block), and ties a variable with no driver to x instead of reporting it, so `make elab` misses both. Verilator's `-Wall` lint reports the first |
| Testbench structure | The APB master, the write stream source, the read and status stream sinks and the formatter model are modules of their own under `dv/tb/bfm/`, the ADC model is `dv/tb/top/tb_adc_model.sv`, and the unit families share their set-up through `tb_regs_dut.svh`, `tb_recov_dut.svh` and `tb_sbuf_dut.svh`. `tb_top` reads the sinks' packet and record queues by hierarchical name (`u_read_sink.packet_tag`), because Verilator 5.052 copies a queue passed through a `ref` port. `tb_recov.sv`, `tb_recov_abort.sv`, `tb_recov_limit.sv` and `tb_pset_traffic.sv` keep their own rising-edge descriptor tasks, and `tb_sbuf.sv` keeps its own `jh_sbuf` instance. The gate-level testbenches repeat the port lists of the unit testbenches, because Icarus does not read the packages they use. Run with `-n 2` and no `--dist loadfile`, the scoreboard tests of one build can read a scoreboard that another worker is still writing |
| Trace replay | The replay diagnostic of `jh_trace.py` reports front-end sample differences of a few codes "on the DUT's ADC samples" where the main comparison of PI codes and samples matches |
