// Gate-level scheduler test

`timescale 1ns / 1ps

module tb_isched_gate;

  localparam int unsigned PSETS = 4;
  localparam int unsigned PSET_BITS = 457;
  localparam int unsigned MAX_ITERATIONS_LSB = 20;
  localparam int unsigned EVENTS = 17;
  localparam int unsigned SLOTS = 6;
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned SISO_CLOCKS = 1150;
  localparam int unsigned DEC_CLOCKS = 660;
  localparam logic [3:0] SC_OK = 4'd0;
  localparam logic [3:0] SC_SYNC_MISSED = 4'd3;
  localparam logic [3:0] SC_ABORTED = 4'd4;
  localparam logic [1:0] EXIT_CLEAN = 2'd0;
  localparam logic [1:0] EXIT_CONVERGED = 2'd1;

  // Sector kinds of the traffic
  localparam int CLEAN = 0;
  localparam int LOOP = 1;
  localparam int MISSED = 2;
  localparam int ABORTED = 3;

  // Traffic plan, in clocks after the first read gate
  localparam int SECTORS = 5;
  localparam int GATE_SPACING = 400;
  localparam int WINDOW_DELAY = 60;
  localparam int SYNC_DELAY = 120;
  localparam int ASPERITY_DELAY = 150;
  localparam int HARD_DELAY = 200;
  localparam int ABORT_DELAY = 250;
  localparam int INFO_DELAY = 260;
  localparam int ARRIVAL_DELAY = 300;
  localparam int LOOP_PASSES = 2;
  localparam int MAX_ITERATIONS = 4;
  localparam int COMMAND_WAIT = 2;
  localparam int DONE_DELAY = 40;
  localparam int RELEASE_WAIT = 2;
  localparam int DRAIN = 20;
  localparam int CORRECT_DELAY = 100;
  localparam longint LBA_BASE = 48'h1234_5600_0000;

  // Netlist ports
  logic                       clk;
  logic                       rst_n;
  logic                       flush;
  logic [PSETS*PSET_BITS-1:0] psets;
  logic                       rd_start;
  logic [               76:0] rd_sector;
  logic                       rd_fragment;
  logic                       window_start;
  logic                       sync_valid;
  logic                       sync_missed;
  logic                       sync_secondary;
  logic                       asperity;
  logic                       aborted;
  logic                       arrival_valid;
  logic                       arrival_clean;
  logic                       hard_first;
  logic                       info_first;
  logic                       fe_store;
  logic [                2:0] fe_slot;
  logic [                2:0] fe_entry;
  logic                       hard_store;
  logic [                2:0] hard_slot;
  logic                       info_store;
  logic [                2:0] info_entry;
  logic                       siso_cmd_valid;
  logic                       siso_cmd_ready;
  logic [                9:0] siso_cmd;
  logic                       siso_done;
  logic                       dec_cmd_valid;
  logic                       dec_cmd_ready;
  logic [               11:0] dec_cmd;
  logic                       dec_done;
  logic [               12:0] dec_result;
  logic                       release_valid;
  logic                       release_ready;
  logic [               89:0] release_word;
  logic                       entry_free_valid;
  logic [                2:0] entry_free;
  logic                       rs_success;
  logic                       release_held;
  logic                       held_valid;
  logic [                2:0] held_slot;
  logic                       combine_valid;
  logic                       combine_done;
  logic [         EVENTS-1:0] events;
  logic [          SLOTS-1:0] slot_corrected;
  logic [                1:0] context_corrected;

  // Command fields
  logic [                2:0] siso_slot;
  logic                       siso_context;
  logic [                1:0] siso_pset;
  logic [                3:0] siso_iteration;
  logic                       dec_context;
  logic [                2:0] dec_entry;
  logic [                1:0] dec_pset;
  logic [                3:0] dec_iteration;
  logic                       dec_first;
  logic                       dec_final;

  // Release fields
  logic                       release_corrected;
  logic [                7:0] release_tag;
  logic [               47:0] release_lba;
  logic [                1:0] release_pset;
  logic [                2:0] release_entry;
  logic                       release_stored;
  logic [                3:0] release_code;
  logic [                1:0] release_exit;
  logic                       release_budget_hit;
  logic [                3:0] release_iterations;
  logic [               10:0] release_unsatisfied;
  logic                       release_secondary;
  logic                       release_asperity;
  logic [                1:0] release_reads;
  logic                       release_timing_lost;

  assign {siso_slot, siso_context, siso_pset, siso_iteration} = siso_cmd;
  assign {dec_context, dec_entry, dec_pset, dec_iteration, dec_first, dec_final} = dec_cmd;
  assign {release_timing_lost, release_corrected, release_tag, release_lba, release_pset, release_entry, release_stored, release_code,
          release_exit, release_budget_hit, release_iterations, release_unsatisfied,
          release_secondary, release_asperity, release_reads} = release_word;

  jh_isched u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .psets_i           (psets),
      .rd_start_i        (rd_start),
      .rd_sector_i       (rd_sector),
      .rd_fragment_i     (rd_fragment),
      .window_start_i    (window_start),
      .sync_valid_i      (sync_valid),
      .sync_missed_i     (sync_missed),
      .sync_secondary_i  (sync_secondary),
      .asperity_i        (asperity),
      .aborted_i         (aborted),
      .arrival_valid_i   (arrival_valid),
      .arrival_clean_i   (arrival_clean),
      .timing_lost_i     (1'b0),
      .hard_first_i      (hard_first),
      .info_first_i      (info_first),
      .fe_store_o        (fe_store),
      .fe_slot_o         (fe_slot),
      .fe_entry_o        (fe_entry),
      .hard_store_o      (hard_store),
      .hard_slot_o       (hard_slot),
      .info_store_o      (info_store),
      .info_entry_o      (info_entry),
      .siso_cmd_valid_o  (siso_cmd_valid),
      .siso_cmd_ready_i  (siso_cmd_ready),
      .siso_cmd_o        (siso_cmd),
      .siso_done_i       (siso_done),
      .dec_cmd_valid_o   (dec_cmd_valid),
      .dec_cmd_ready_i   (dec_cmd_ready),
      .dec_cmd_o         (dec_cmd),
      .dec_done_i        (dec_done),
      .dec_result_i      (dec_result),
      .release_valid_o   (release_valid),
      .release_ready_i   (release_ready),
      .release_o         (release_word),
      .entry_free_valid_i(entry_free_valid),
      .entry_free_i      (entry_free),
      .rs_success_i      (rs_success),
      .release_held_i    (release_held),
      .held_valid_o      (held_valid),
      .held_slot_o       (held_slot),
      .combine_valid_i   (combine_valid),
      .combine_done_i    (combine_done),
      .slot_corrected_i  (slot_corrected),
      .context_corrected_i(context_corrected),
      .events_o          (events)
  );

  // Clock of 3.125 ns
  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  // Plan and expected state
  int          kind               [      SECTORS];
  int          gate_at            [      SECTORS];
  int          arrive_at          [      SECTORS];
  int          complete_at        [      SECTORS];
  int          grant_slot         [      SECTORS];
  int          grant_entry        [      SECTORS];
  int          sector_pset        [      SECTORS];
  logic        sector_secondary   [      SECTORS];
  logic        sector_asperity    [      SECTORS];
  logic        sector_corrected   [      SECTORS];
  logic        slot_busy          [        SLOTS];
  logic        entry_busy         [      ENTRIES];
  int          free_entry_at      [      ENTRIES];
  int          phase_start        [2*LOOP_PASSES];
  int          loop_sector;
  int          loop_close;
  int          start;
  int          now;
  int          errors;
  int          checks;

  // Loop and release progress
  int          siso_passes;
  int          dec_passes;
  int          siso_wait;
  int          dec_wait;
  int          siso_done_at;
  int          dec_done_at;
  int          unsatisfied_last;
  int          release_head;
  int          release_last;
  int          release_wait;
  logic [89:0] release_first_word;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("[gate] FAIL cycle %0d: %s", now, message);
  endtask

  task automatic check(input string name, input logic ok);
    checks++;
    if (ok !== 1'b1) fail(name);
    else $display("[gate] ok   %s", name);
  endtask

  // Reduce with XOR, because Icarus gives $isunknown of a concatenation as 1
  function automatic logic control_known();
    return (^{fe_store, fe_slot, fe_entry, hard_store, hard_slot, info_store, info_entry,
              siso_cmd_valid, dec_cmd_valid, release_valid, held_valid, held_slot, events})
        !== 1'bx;
  endfunction

  // Return the lowest free index of a pool, or -1
  function automatic int lowest_slot();
    for (int index = 0; index < SLOTS; index++) if (!slot_busy[index]) return index;
    return -1;
  endfunction

  function automatic int lowest_entry();
    for (int index = 0; index < ENTRIES; index++) if (!entry_busy[index]) return index;
    return -1;
  endfunction

  // Return the sector whose event at the given delay came last, or -1
  function automatic int latest(input int delay);
    int found;
    found = -1;
    for (int index = 0; index < SECTORS; index++) begin
      if (gate_at[index] + delay <= now) found = index;
    end
    return found;
  endfunction

  // Lay out the traffic and the loop timeline
  task automatic plan();
    for (int index = 0; index < SECTORS; index++) begin
      gate_at[index] = start + index * GATE_SPACING;
      arrive_at[index] = gate_at[index] + ARRIVAL_DELAY;
      complete_at[index] = arrive_at[index];
      sector_pset[index] = index % PSETS;
      sector_secondary[index] = 1'b0;
      sector_asperity[index] = 1'b0;
      grant_slot[index] = -1;
      grant_entry[index] = -1;
    end
    kind[0] = CLEAN;
    kind[1] = LOOP;
    kind[2] = MISSED;
    kind[3] = CLEAN;
    kind[4] = ABORTED;
    sector_secondary[1] = 1'b1;
    sector_asperity[1] = 1'b1;
    sector_asperity[3] = 1'b1;
    for (int index = 0; index < SECTORS; index++) sector_corrected[index] = 1'b0;
    sector_corrected[1] = 1'b1;
    sector_corrected[3] = 1'b1;
    loop_sector = 1;

    // Space the phases P + 2 apart from two clocks after the arrival
    phase_start[0] = arrive_at[loop_sector] + 2;
    for (int phase = 1; phase < 2 * LOOP_PASSES; phase++) begin
      phase_start[phase] = phase_start[phase-1] + 2 + ((phase % 2 == 1) ? SISO_CLOCKS : DEC_CLOCKS);
    end
    loop_close = phase_start[2*LOOP_PASSES-1] + DEC_CLOCKS;
    complete_at[loop_sector] = loop_close;
  endtask

  // Drive the front-end reports of this clock
  task automatic drive_front_end();
    rd_start = 1'b0;
    rd_sector = '0;
    window_start = 1'b0;
    sync_valid = 1'b0;
    sync_missed = 1'b0;
    sync_secondary = 1'b0;
    asperity = 1'b0;
    aborted = 1'b0;
    arrival_valid = 1'b0;
    arrival_clean = 1'b0;
    hard_first = 1'b0;
    info_first = 1'b0;
    for (int index = 0; index < SECTORS; index++) begin
      if (now == gate_at[index]) begin
        rd_start  = 1'b1;
        rd_sector = {8'(index), 48'(LBA_BASE + index), 2'(sector_pset[index]), 3'b000, 16'd0};
      end
      if (now == gate_at[index] + WINDOW_DELAY) window_start = 1'b1;
      if (now == gate_at[index] + SYNC_DELAY) begin
        sync_valid = 1'b1;
        sync_missed = (kind[index] == MISSED);
        sync_secondary = sector_secondary[index];
      end
      if (now == gate_at[index] + ASPERITY_DELAY) asperity = sector_asperity[index];
      if (now == gate_at[index] + HARD_DELAY) hard_first = 1'b1;
      if (now == gate_at[index] + ABORT_DELAY) aborted = (kind[index] == ABORTED);
      if (now == gate_at[index] + INFO_DELAY) info_first = 1'b1;
      if (now == arrive_at[index]) begin
        arrival_valid = 1'b1;
        arrival_clean = (kind[index] == CLEAN);
      end
    end
  endtask

  // Answer commands after a short wait, and finish each pass well inside its padded length
  task automatic drive_units();
    siso_cmd_ready = siso_cmd_valid === 1'b1 && siso_wait >= COMMAND_WAIT;
    dec_cmd_ready = dec_cmd_valid === 1'b1 && dec_wait >= COMMAND_WAIT;
    siso_done = (now == siso_done_at);
    dec_done = (now == dec_done_at);

    // Report corrected words of the loop's context, of a clean sector's slot while it fills,
    // and of a slot and a context that no sector owns
    slot_corrected = '0;
    context_corrected = '0;
    if (now == phase_start[1] + CORRECT_DELAY) context_corrected[0] = 1'b1;
    if (now == gate_at[3] + CORRECT_DELAY) slot_corrected[grant_slot[3]] = 1'b1;
    if (now == gate_at[2] + CORRECT_DELAY) begin
      slot_corrected[SLOTS-1] = 1'b1;
      context_corrected[1] = 1'b1;
    end
    if (now == dec_done_at) begin
      dec_result = {dec_passes >= LOOP_PASSES, 1'b0, 11'(unsatisfied_last)};
    end
  endtask

  // Take a release after a short wait and return its entry later
  task automatic drive_rs();
    release_ready = release_valid === 1'b1 && release_wait >= RELEASE_WAIT;
    entry_free_valid = 1'b0;
    entry_free = '0;
    rs_success = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (now == free_entry_at[index]) begin
        entry_free_valid = 1'b1;
        entry_free = 3'(index);
        rs_success = 1'b1;
      end
    end
  endtask

  // Compare the targets of the front end and the detector with the pool model
  task automatic check_targets();
    int   sector;
    logic store;

    sector = latest(0);
    store  = sector >= 0 && now > gate_at[sector] && now <= arrive_at[sector];
    if (fe_store !== store || (store && (fe_slot !== 3'(grant_slot[sector]) ||
                                         fe_entry !== 3'(grant_entry[sector]))))
      fail($sformatf(
           "fe_store %b slot %0d entry %0d, expected %b slot %0d entry %0d",
           fe_store,
           fe_slot,
           fe_entry,
           store,
           grant_slot[sector],
           grant_entry[sector]
           ));

    sector = latest(HARD_DELAY);
    store  = sector >= 0 && now <= arrive_at[sector];
    if (hard_store !== store || (store && hard_slot !== 3'(grant_slot[sector])))
      fail($sformatf(
           "hard_store %b slot %0d, expected %b slot %0d",
           hard_store,
           hard_slot,
           store,
           grant_slot[sector]
           ));

    sector = latest(INFO_DELAY);
    store  = sector >= 0 && now <= arrive_at[sector];
    if (info_store !== store || (store && info_entry !== 3'(grant_entry[sector])))
      fail($sformatf(
           "info_store %b entry %0d, expected %b entry %0d",
           info_store,
           info_entry,
           store,
           grant_entry[sector]
           ));
  endtask

  // Compare the commands with the loop timeline
  task automatic check_commands();
    logic siso_expected;
    logic dec_expected;
    int   phase;

    phase = 2 * siso_passes;
    siso_expected = siso_passes < LOOP_PASSES && now >= phase_start[phase];
    phase = 2 * dec_passes + 1;
    dec_expected = dec_passes < LOOP_PASSES && siso_passes > dec_passes &&
        siso_done_at < now && now >= phase_start[phase];
    if (siso_cmd_valid !== siso_expected)
      fail($sformatf("siso_cmd_valid %b, expected %b", siso_cmd_valid, siso_expected));
    if (dec_cmd_valid !== dec_expected)
      fail($sformatf("dec_cmd_valid %b, expected %b", dec_cmd_valid, dec_expected));

    if (siso_cmd_valid === 1'b1) begin
      if (siso_cmd !== {3'(grant_slot[loop_sector]), 1'b0, 2'(sector_pset[loop_sector]),
                        4'(dec_passes)})
        fail($sformatf(
             "siso command slot %0d context %0d pset %0d iteration %0d",
             siso_slot,
             siso_context,
             siso_pset,
             siso_iteration
             ));
    end
    if (dec_cmd_valid === 1'b1) begin
      if (dec_cmd !== {1'b0, 3'(grant_entry[loop_sector]), 2'(sector_pset[loop_sector]),
                       4'(dec_passes), 1'(dec_passes == 0), 1'b1})
        fail($sformatf(
             "decoder command context %0d entry %0d pset %0d iteration %0d first %b %s",
             dec_context,
             dec_entry,
             dec_pset,
             dec_iteration,
             dec_first,
             dec_final ? "final" : "not final"
             ));
    end
  endtask

  // Compare each release with the sector it should carry
  task automatic check_release();
    logic expected;
    int   sector;
    int   iterations;

    sector   = release_head;
    expected = sector < SECTORS && now > complete_at[sector] && now > release_last;
    if (release_valid !== expected)
      fail($sformatf("release_valid %b, expected %b for tag %0d", release_valid, expected, sector));
    if (release_valid !== 1'b1 || sector >= SECTORS) return;
    if (release_wait == 0) release_first_word = release_word;
    else if (release_word !== release_first_word)
      fail($sformatf("release of tag %0d changed while waiting", sector));
    if (release_ready !== 1'b1) return;

    $display("[gate] cycle %0d release tag %0d stored %b code %0d exit %0d iterations %0d", now,
             release_tag, release_stored, release_code, release_exit, release_iterations);
    iterations = (sector == loop_sector) ? LOOP_PASSES : 0;
    check($sformatf("tag %0d in order with its LBA and parameter set", sector),
          release_tag === 8'(sector) && release_lba === 48'(LBA_BASE + sector) &&
          release_pset === 2'(sector_pset[sector]));
    case (kind[sector])
      CLEAN:
      check($sformatf("tag %0d clean, stored in entry %0d", sector, grant_entry[sector]),
            release_stored === 1'b1 && release_code === SC_OK && release_exit === EXIT_CLEAN &&
            release_entry === 3'(grant_entry[sector]) && release_iterations === 4'd0);
      LOOP:
      check($sformatf(
            "tag %0d converged after %0d iterations, stored in entry %0d",
            sector,
            iterations,
            grant_entry[sector]
            ),
            release_stored === 1'b1 && release_code === SC_OK &&
            release_exit === EXIT_CONVERGED && release_entry === 3'(grant_entry[sector]) &&
            release_iterations === 4'(iterations) &&
            release_unsatisfied === 11'(unsatisfied_last));
      MISSED:
      check($sformatf("tag %0d not stored, sync missed", sector),
            release_stored === 1'b0 && release_code === SC_SYNC_MISSED);
      default:
      check($sformatf("tag %0d not stored, aborted", sector),
            release_stored === 1'b0 && release_code === SC_ABORTED);
    endcase
    check($sformatf(
          "tag %0d flags secondary %b asperity %b, no budget hit or merge",
          sector,
          sector_secondary[sector],
          sector_asperity[sector]
          ),
          release_secondary === sector_secondary[sector] &&
          release_asperity === sector_asperity[sector] && release_budget_hit === 1'b0 &&
          release_reads === 2'd0);
    check($sformatf("tag %0d memory_corrected %b", sector, sector_corrected[sector]),
          release_corrected === sector_corrected[sector]);
    check($sformatf("tag %0d timing_lost clear", sector), release_timing_lost === 1'b0);

    // Return the entry of a stored sector after its drain
    if (release_stored === 1'b1) free_entry_at[grant_entry[sector]] = now + DRAIN;
    release_last = now;
    release_head++;
  endtask

  // Advance the pool model, the loop and the waits by one clock
  task automatic step_model();
    int sector;

    // Grant the lowest free slot and entry at each gate
    for (sector = 0; sector < SECTORS; sector++) begin
      if (now == gate_at[sector]) begin
        grant_slot[sector] = lowest_slot();
        grant_entry[sector] = lowest_entry();
        slot_busy[grant_slot[sector]] = 1'b1;
        entry_busy[grant_entry[sector]] = 1'b1;
        $display("[gate] cycle %0d gate of tag %0d, slot %0d entry %0d expected", now, sector,
                 grant_slot[sector], grant_entry[sector]);
      end
    end

    // Free what each arrival, loop exit and entry return gives back
    for (sector = 0; sector < SECTORS; sector++) begin
      if (now == arrive_at[sector]) begin
        if (kind[sector] != LOOP) slot_busy[grant_slot[sector]] = 1'b0;
        if (kind[sector] == MISSED || kind[sector] == ABORTED)
          entry_busy[grant_entry[sector]] = 1'b0;
      end
    end
    if (now == loop_close) slot_busy[grant_slot[loop_sector]] = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (now == free_entry_at[index]) entry_busy[index] = 1'b0;
    end

    // Count the command handshakes and plan the done pulses
    if (siso_cmd_valid === 1'b1 && siso_cmd_ready) begin
      $display("[gate] cycle %0d SISO pass %0d issued", now, siso_passes);
      siso_done_at = now + DONE_DELAY;
      siso_passes++;
    end
    if (dec_cmd_valid === 1'b1 && dec_cmd_ready) begin
      $display("[gate] cycle %0d decoder pass %0d issued", now, dec_passes);
      dec_done_at = now + DONE_DELAY;
      unsatisfied_last = 100 - 40 * dec_passes;
      dec_passes++;
    end
    siso_wait = (siso_cmd_valid === 1'b1 && !siso_cmd_ready) ? siso_wait + 1 : 0;
    dec_wait = (dec_cmd_valid === 1'b1 && !dec_cmd_ready) ? dec_wait + 1 : 0;
    release_wait = (release_valid === 1'b1 && !release_ready) ? release_wait + 1 : 0;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    now = 0;
    siso_passes = 0;
    dec_passes = 0;
    siso_wait = 0;
    dec_wait = 0;
    siso_done_at = -1;
    dec_done_at = -1;
    unsatisfied_last = 0;
    release_head = 0;
    release_last = -1;
    release_wait = 0;
    for (int index = 0; index < SLOTS; index++) slot_busy[index] = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      entry_busy[index] = 1'b0;
      free_entry_at[index] = -1;
    end

    // Plan the traffic far away until reset has been run
    start = 1 << 30;
    plan();

    // Give every parameter set the same budget, because the order of the flattened array is unknown
    psets = '0;
    for (int index = 0; index < PSETS; index++) begin
      psets[index*PSET_BITS+MAX_ITERATIONS_LSB+:4] = 4'(MAX_ITERATIONS);
    end

    // Hold every input at 0 and run two clocks out of reset, so that the flip-flops stay X
    rst_n = 1'b1;
    flush = 1'b0;
    rd_fragment = 1'b0;
    release_held = 1'b0;
    combine_valid = 1'b0;
    combine_done = 1'b0;
    dec_result = '0;
    drive_front_end();
    drive_units();
    drive_rs();
    repeat (2) @(posedge clk);
    #0.1;
    check("control outputs unknown before the first reset", control_known() === 1'b0);

    // Enter reset
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1;
    check("control outputs known in reset", control_known());

    // Leave reset and start the traffic ten clocks later
    @(negedge clk);
    rst_n = 1'b1;
    start = 10;
    plan();
    $display("[gate] %0d sectors from cycle %0d, loop closes at cycle %0d", SECTORS, start,
             loop_close);

    // Drive each clock at the falling edge and check it just before the rising edge
    now = 0;
    while (release_head < SECTORS || now <= release_last + DRAIN) begin
      now++;
      drive_front_end();
      drive_units();
      drive_rs();
      #1;
      if (!control_known()) fail("control output unknown");
      if (siso_cmd_valid === 1'b1 && (^siso_cmd) === 1'bx) fail("SISO command unknown");
      if (dec_cmd_valid === 1'b1 && (^dec_cmd) === 1'bx) fail("decoder command unknown");
      if (release_valid === 1'b1 && (^release_word) === 1'bx) fail("release unknown");
      if (held_valid !== 1'b0) fail("held slot without a combining read");
      if (events !== '0) fail($sformatf("event pulse 0x%04x", events));
      check_targets();
      check_commands();
      check_release();
      step_model();
      if (now % 1000 == 0) $display("[gate] cycle %0d, %0d released", now, release_head);
      @(negedge clk);
    end

    // Check the end state
    check("every sector released", release_head == SECTORS);
    check("SISO and decoder passes as planned",
          siso_passes == LOOP_PASSES && dec_passes == LOOP_PASSES);
    check("loop closed on time", release_last > loop_close);
    check("no check failed in the traffic", errors == 0);

    if (errors != 0) $fatal(1, "[gate] FAIL with %0d errors", errors);
    $display("[gate] PASS, %0d checks over %0d clocks", checks, now);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #30000;
    $fatal(1, "[gate] FAIL watchdog");
  end

endmodule
