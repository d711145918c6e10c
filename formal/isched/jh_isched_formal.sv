// Scheduler proof harness

module jh_isched_formal
  import jh_pkg::*;
  import jh_isched_pkg::*;
(
    input logic clk_i,
    input logic flush_i,
    input logic start_i,
    input logic arrive_i,
    input logic arrive_clean_i,
    input logic hard_first_i,
    input logic info_first_i,
    input logic split_i,
    input logic fragment_i,
    input logic window_i,
    input logic sync_valid_i,
    input logic sync_missed_i,
    input logic sync_secondary_i,
    input logic asperity_i,
    input logic aborted_i,
    input logic timing_lost_i,
    input logic siso_ready_i,
    input logic siso_finish_i,
    input logic dec_ready_i,
    input logic dec_finish_i,
    input logic converged_i,
    input logic stalled_i,
    input logic release_ready_i,
    input logic free_now_i,
    input logic combine_i,
    input logic merge_i,
    input logic merge_finish_i,
    input logic release_held_i,
    input logic rs_success_i
);

  localparam jh_build_e BUILD = BUILD_PROOF;
  localparam int unsigned ROWS = table_rows(BUILD);
  localparam int unsigned MAX_WAIT = 2;
  localparam int unsigned ARRIVE_MAX = 4;
  localparam int unsigned PROOF_ITERATIONS = 2;

  // Passes end inside the padded phase, so the phase timer alone sets the phase length
  localparam int unsigned PASS_MAX = 2;
  localparam int unsigned PASS_W = $clog2(PASS_MAX + 1);
  localparam int unsigned SISO_CLOCKS = siso_clocks(BUILD);
  localparam int unsigned PASS_SPAN = 2 + MAX_WAIT + PASS_MAX;
  localparam int unsigned PHASE_MAX = 2 + ((SISO_CLOCKS > PASS_SPAN) ? SISO_CLOCKS : PASS_SPAN);

  // Two arrivals, a merge, a phase to join, one lost phase, every pass, then the handshake
  localparam int unsigned RELEASE_BOUND = 2 * (ARRIVE_MAX + 1) + (PASS_MAX + 2) +
      (2 + 2 * PROOF_ITERATIONS) * PHASE_MAX + MAX_WAIT + 2;

  // Reset in the first cycle only
  logic reset_done_q = 1'b0;
  logic rst_n;
  always_ff @(posedge clk_i) reset_done_q <= 1'b1;
  assign rst_n = reset_done_q;

  jh_pset_t psets[PSETS];
  always_comb begin
    for (int index = 0; index < PSETS; index++) begin
      psets[index] = '0;
      psets[index].max_iterations = jh_iter_t'(PROOF_ITERATIONS);
    end
  end

  logic rd_start;
  jh_read_sector_t rd_sector;
  logic rd_fragment;
  logic window_start;
  logic gate_close;
  logic arrival_valid;
  logic fe_store;
  jh_slot_t fe_slot;
  jh_entry_t fe_entry;
  logic hard_first;
  logic info_first;
  logic hard_store;
  jh_slot_t hard_slot;
  logic info_store;
  jh_entry_t info_entry;
  logic siso_cmd_valid;
  logic siso_cmd_ready;
  jh_siso_cmd_t siso_cmd;
  logic siso_done;
  logic dec_cmd_valid;
  logic dec_cmd_ready;
  jh_dec_cmd_t dec_cmd;
  logic dec_done;
  jh_dec_result_t dec_result;
  logic release_valid;
  logic release_ready;
  jh_release_t release_sector;
  logic entry_free_valid;
  jh_entry_t entry_free;
  logic held_valid;
  jh_slot_t held_slot;
  logic combine_valid;
  logic combine_done;
  logic release_held;
  logic rs_success;
  logic [EVENTS-1:0] events;

  jh_isched #(
      .BUILD(BUILD)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .flush_i           (flush_i),
      .psets_i           (psets),
      .rd_start_i        (rd_start),
      .rd_sector_i       (rd_sector),
      .rd_fragment_i     (rd_fragment),
      .window_start_i    (window_start),
      .sync_valid_i      (sync_valid_i),
      .sync_missed_i     (sync_missed_i),
      .sync_secondary_i  (sync_secondary_i),
      .asperity_i        (asperity_i),
      .aborted_i         (aborted_i),
      .arrival_valid_i   (arrival_valid),
      .arrival_clean_i   (arrive_clean_i),
      .timing_lost_i     (timing_lost_i),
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
      .release_o         (release_sector),
      .entry_free_valid_i(entry_free_valid),
      .entry_free_i      (entry_free),
      .rs_success_i      (rs_success),
      .release_held_i    (release_held),
      .held_valid_o      (held_valid),
      .held_slot_o       (held_slot),
      .combine_valid_i   (combine_valid),
      .combine_done_i    (combine_done),
      .slot_corrected_i  ('0),
      .context_corrected_i('0),
      .events_o          (events)
  );

  // Sector bookkeeping
  logic [2:0] outstanding_q;
  jh_tag_t issue_tag_q;
  jh_tag_t release_tag_q;
  logic [1:0] arrivals_q;
  logic [2:0] arrival_age_q;
  logic [7:0] stuck_q;

  // The oldest sector in arrival arrives before its table row comes round again
  logic row_reused;
  assign row_reused = dut.u_arrive.arrival_pending_q[0] && dut.u_arrive.arrival_recorded_q[0] &&
      dut.head_q + $clog2(ROWS)'(dut.count_q) == dut.u_arrive.arrival_row_q[0];
  assign rd_start = start_i && (outstanding_q < 3'(ROWS)) && !row_reused && !flush_i;
  // Combine flag of the last gate rise, given from the clock after it as jh_recov does
  logic last_combine_q;
  logic started_q;
  always_comb begin
    rd_sector         = '0;
    rd_sector.tag     = issue_tag_q;
    rd_sector.combine = last_combine_q;
    rd_sector.split   = split_i;
  end

  // Second fragment of a split sector in its gate, and window starts at any time
  assign rd_fragment = fragment_i && dut.u_arrive.gate_open_q && dut.u_arrive.gate_split_q &&
      !dut.u_arrive.gate_second_q && (arrivals_q != 2'd0) && !rd_start && !flush_i;
  assign window_start = window_i && !flush_i;

  // A sync result of a last fragment that opened no window closes the newest sector,
  // which then gets no arrival pulse
  assign gate_close = sync_valid_i && dut.u_arrive.gate_open_q && (arrivals_q != 2'd0) &&
      !flush_i && !(dut.u_arrive.gate_window_q || window_start) &&
      (!dut.u_arrive.gate_split_q || dut.u_arrive.gate_second_q) &&
      (arrivals_q == 2'd2 || !arrival_valid);

  // First hard block and info word of the sector in its gate, before its arrival
  assign hard_first = hard_first_i && fe_store && !arrival_valid && !flush_i;
  assign info_first = info_first_i && fe_store && !arrival_valid && !flush_i;

  assign arrival_valid = (arrivals_q != 2'd0) && !flush_i &&
      (arrive_i || arrival_age_q == 3'(ARRIVE_MAX));

  // SISO and decoder stand-ins, each bounded in wait and pass time
  logic [1:0] siso_wait_q;
  logic siso_busy_q;
  logic [PASS_W-1:0] siso_time_q;
  logic [1:0] dec_wait_q;
  logic dec_busy_q;
  logic [PASS_W-1:0] dec_time_q;

  assign siso_cmd_ready = siso_ready_i || siso_wait_q == 2'(MAX_WAIT);
  assign siso_done = siso_busy_q && !flush_i && (siso_finish_i || siso_time_q == PASS_W'(PASS_MAX));
  assign dec_cmd_ready = dec_ready_i || dec_wait_q == 2'(MAX_WAIT);
  assign dec_done = dec_busy_q && !flush_i && (dec_finish_i || dec_time_q == PASS_W'(PASS_MAX));
  always_comb begin
    dec_result = '0;
    dec_result.converged = converged_i;
    dec_result.stalled = stalled_i;
  end

  // RS stand-in: takes releases and returns entries within bounded time
  logic [1:0] release_wait_q;
  logic [1:0] free_count_q;
  jh_entry_t free_entry_q[2];
  logic [1:0] free_wait_q;

  assign release_ready = release_ready_i || release_wait_q == 2'(MAX_WAIT);
  assign entry_free_valid = (free_count_q != 2'd0) && !flush_i &&
      (free_now_i || free_wait_q == 2'(MAX_WAIT));
  assign entry_free = free_entry_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      outstanding_q <= '0;
      release_tag_q <= issue_tag_q;
      arrivals_q <= '0;
      arrival_age_q <= '0;
      siso_wait_q <= '0;
      siso_busy_q <= 1'b0;
      siso_time_q <= '0;
      dec_wait_q <= '0;
      dec_busy_q <= 1'b0;
      dec_time_q <= '0;
      release_wait_q <= '0;
      free_count_q <= '0;
      free_wait_q <= '0;
      stuck_q <= '0;
      if (!rst_n) begin
        issue_tag_q   <= '0;
        release_tag_q <= '0;
      end
    end else begin
      // Table rows as the harness counts them
      outstanding_q <= outstanding_q + 3'(rd_start) - 3'(release_valid && release_ready);
      if (rd_start) issue_tag_q <= issue_tag_q + 1'b1;
      if (release_valid && release_ready) release_tag_q <= release_tag_q + 1'b1;

      // Sectors in arrival, the third gate aborts the oldest
      begin
        logic [1:0] remaining;
        remaining = arrivals_q - 2'(arrival_valid) - 2'(gate_close);
        if (rd_start) begin
          arrivals_q <= (remaining == 2'd2) ? 2'd2 : remaining + 1'b1;
        end else begin
          arrivals_q <= remaining;
        end
        if (arrival_valid || (gate_close && arrivals_q == 2'd1) ||
            (rd_start && remaining == 2'd2)) begin
          arrival_age_q <= '0;
        end else if (arrivals_q != 2'd0) begin
          arrival_age_q <= arrival_age_q + 1'b1;
        end
      end

      siso_wait_q <= (siso_cmd_valid && !siso_cmd_ready) ? siso_wait_q + 1'b1 : '0;
      if (siso_cmd_valid && siso_cmd_ready) begin
        siso_busy_q <= 1'b1;
        siso_time_q <= '0;
      end else if (siso_done) begin
        siso_busy_q <= 1'b0;
      end else if (siso_busy_q) begin
        siso_time_q <= siso_time_q + 1'b1;
      end

      dec_wait_q <= (dec_cmd_valid && !dec_cmd_ready) ? dec_wait_q + 1'b1 : '0;
      if (dec_cmd_valid && dec_cmd_ready) begin
        dec_busy_q <= 1'b1;
        dec_time_q <= '0;
      end else if (dec_done) begin
        dec_busy_q <= 1'b0;
      end else if (dec_busy_q) begin
        dec_time_q <= dec_time_q + 1'b1;
      end

      release_wait_q <= (release_valid && !release_ready) ? release_wait_q + 1'b1 : '0;

      // Entries waiting for their free pulse
      if (release_valid && release_ready && release_sector.stored) begin
        if (entry_free_valid) begin
          free_entry_q[0] <= (free_count_q == 2'd2) ? free_entry_q[1] : release_sector.entry;
          free_entry_q[1] <= release_sector.entry;
        end else begin
          free_entry_q[free_count_q[0]] <= release_sector.entry;
          free_count_q <= free_count_q + 1'b1;
        end
      end else if (entry_free_valid) begin
        free_entry_q[0] <= free_entry_q[1];
        free_count_q <= free_count_q - 1'b1;
      end
      free_wait_q <= (free_count_q != 2'd0 && !entry_free_valid) ? free_wait_q + 1'b1 : '0;

      stuck_q <= (outstanding_q == '0 || (release_valid && release_ready)) ? '0 : stuck_q + 1'b1;
    end
  end

  // Combining stand-in merges the stored combining read in its gate into the held slot,
  // once the previous combined read has left, and finishes within PASS_MAX clocks of the request
  logic merge_q;
  logic merge_rise_q;
  logic [PASS_W-1:0] merge_time_q;
  logic combined_q;
  logic merge_start;

  assign merge_start = merge_i && !merge_q && !combined_q && held_valid && fe_store &&
      last_combine_q && !started_q && !rd_start && !arrival_valid && !gate_close && !flush_i;
  assign combine_valid = merge_q;
  assign combine_done = merge_q && !merge_rise_q && !flush_i &&
      (merge_finish_i || merge_time_q == PASS_W'(PASS_MAX));

  // Keep the held slot in place from the request until the merge starts
  assign release_held = release_held_i && !merge_start && !merge_rise_q;
  assign rs_success = rs_success_i && !merge_start && !merge_rise_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      merge_q <= 1'b0;
      merge_rise_q <= 1'b0;
      merge_time_q <= '0;
      last_combine_q <= 1'b0;
      started_q <= 1'b0;
      combined_q <= 1'b0;
    end else begin
      started_q <= rd_start;
      merge_rise_q <= merge_start;
      if (merge_start) begin
        merge_q <= 1'b1;
        merge_time_q <= '0;
      end else if (combine_done) begin
        merge_q <= 1'b0;
        combined_q <= 1'b1;
      end else if (merge_q) begin
        merge_time_q <= merge_time_q + 1'b1;
      end
      if (rd_start) last_combine_q <= combine_i;
      if (!held_valid || (release_valid && release_ready && release_sector.reads != '0)) begin
        combined_q <= 1'b0;
      end
    end
  end

  // Release bound split by the state of the head sector
  localparam int unsigned LOOP_PHASES = 2 + 2 * PROOF_ITERATIONS;
  localparam int unsigned ARRIVE_SPAN = 2 * (ARRIVE_MAX + 1);
  localparam int unsigned EARLY_MAX = ARRIVE_SPAN + PASS_MAX + 2;
  localparam int unsigned LOOP_MAX = LOOP_PHASES * PHASE_MAX;

  jh_row_t head_sector;
  logic head_early;
  logic head_loop;
  logic head_done;
  logic head_first;
  logic head_second;
  logic second_running;
  logic head_running;
  logic [7:0] early_q;
  logic [7:0] loop_q;
  logic [7:0] done_q;
  logic [3:0] ends_q;
  logic [3:0] phase_time_q;
  logic [3:0] phases_left;

  assign head_sector = dut.rows_q[dut.head_q];
  assign head_early = (outstanding_q != '0) &&
      (head_sector.state inside {ROW_ARRIVING, ROW_MERGING});
  assign head_loop = (outstanding_q != '0) &&
      (head_sector.state inside {ROW_WAITING, ROW_ACTIVE});
  assign head_done = (outstanding_q != '0) && (head_sector.state == ROW_DONE);
  assign head_first = dut.active[0] && dut.active_row[0] == dut.head_q;
  assign head_second = dut.active[1] && dut.active_row[1] == dut.head_q;
  assign second_running = (dut.u_loop.siso_run_q && dut.u_loop.siso_position_q) ||
      (dut.u_loop.dec_run_q && dut.u_loop.dec_position_q);
  assign head_running = dut.u_loop.loop_state_q != LOOP_OPEN && second_running;

  // Count the phases the head sector may still need, the one under way included.
  // In the second place of the pair it can sit out one phase, never two in a row.
  always_comb begin
    jh_row_t first_sector;
    logic [3:0] passes_left;
    first_sector = dut.rows_q[dut.active_row[0]];
    passes_left = 4'(2 * PROOF_ITERATIONS) - 4'(2 * head_sector.iterations) -
        4'(head_sector.next_dec);
    if (head_first) begin
      phases_left = passes_left;
    end else if (head_second && dut.u_loop.loop_state_q == LOOP_OPEN) begin
      phases_left = passes_left + 4'(head_sector.next_dec == first_sector.next_dec);
    end else if (head_second) begin
      phases_left = passes_left + 4'(!head_running);
    end else begin
      phases_left = 4'(LOOP_PHASES - 1) + 4'(dut.u_loop.loop_state_q != LOOP_OPEN);
    end
  end

  // Count the clocks since the last release by the state of the head sector
  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      early_q <= '0;
      loop_q <= '0;
      done_q <= '0;
      ends_q <= '0;
      phase_time_q <= '0;
    end else begin
      if (outstanding_q == '0 || (release_valid && release_ready)) begin
        early_q <= '0;
        loop_q <= '0;
        done_q <= '0;
        ends_q <= '0;
      end else begin
        early_q <= early_q + 8'(head_early);
        loop_q <= loop_q + 8'(head_loop);
        done_q <= done_q + 8'(head_done);
        ends_q <= ends_q + 4'(head_loop && dut.u_loop.loop_state_q == LOOP_CLOSE);
      end
      phase_time_q <= (dut.u_loop.loop_state_d == LOOP_OPEN) ? '0 : phase_time_q + 1'b1;
    end
  end

  logic phase_ok;
  logic bound_ok;

  // Bound the phase length by the timer and the stand-ins
  always_comb begin
    phase_ok = (dut.u_loop.loop_state_q == LOOP_OPEN) == (phase_time_q == '0);
    if (dut.u_loop.loop_state_q == LOOP_RUN) begin
      if (phase_time_q > 4'(PHASE_MAX - 2)) phase_ok = 1'b0;
      if (dut.u_loop.timer_q != '0 && 32'(phase_time_q) + 32'(dut.u_loop.timer_q) !=
          (dut.u_loop.siso_run_q ? SISO_CLOCKS : dec_clocks(BUILD))) begin
        phase_ok = 1'b0;
      end
    end
    if (phase_time_q > 4'(PHASE_MAX - 1)) phase_ok = 1'b0;
    if (siso_cmd_valid && 32'(phase_time_q) != 32'(siso_wait_q) + 1) phase_ok = 1'b0;
    if (siso_busy_q && 32'(phase_time_q) > 32'(siso_time_q) + MAX_WAIT + 2) phase_ok = 1'b0;
    if (dec_cmd_valid && 32'(phase_time_q) != 32'(dec_wait_q) + 1) phase_ok = 1'b0;
    if (dec_busy_q && 32'(phase_time_q) > 32'(dec_time_q) + MAX_WAIT + 2) phase_ok = 1'b0;

    // Run the first place of the pair in every phase and the second whenever it can
    if (dut.u_loop.loop_state_q != LOOP_OPEN && dut.active[0] &&
        !((dut.u_loop.siso_run_q && !dut.u_loop.siso_position_q) ||
          (dut.u_loop.dec_run_q && !dut.u_loop.dec_position_q))) begin
      phase_ok = 1'b0;
    end
    if (dut.u_loop.loop_state_q != LOOP_OPEN && dut.active[1] && !second_running &&
        dut.rows_q[dut.active_row[1]].next_dec != dut.rows_q[dut.active_row[0]].next_dec) begin
      phase_ok = 1'b0;
    end
  end

  // Bound the wait by the progress of the head sector
  always_comb begin
    bound_ok = (stuck_q == early_q + loop_q + done_q) && (early_q <= 8'(EARLY_MAX)) &&
        (loop_q <= 8'(LOOP_MAX)) && (done_q <= 8'(MAX_WAIT));
    if (outstanding_q == '0 && (early_q != '0 || loop_q != '0 || done_q != '0)) bound_ok = 1'b0;
    if (!head_done && (done_q != '0 || release_wait_q != '0)) bound_ok = 1'b0;
    if (head_done && done_q != 8'(release_wait_q)) bound_ok = 1'b0;

    // Keep the pair empty while the head sector arrives or merges, because every younger
    // sector arrives after it
    if (head_early) begin
      if (loop_q != '0 || ends_q != '0) bound_ok = 1'b0;
      if (dut.active != '0) bound_ok = 1'b0;
    end

    // Allow for the arrival of a released overrun sector ahead of it
    if (head_early && head_sector.state == ROW_ARRIVING) begin
      if (dut.u_arrive.arrival_row_q[0] == dut.head_q &&
          early_q > 8'(arrival_age_q) + 8'(ARRIVE_MAX + 1)) begin
        bound_ok = 1'b0;
      end
      if (dut.u_arrive.arrival_row_q[0] != dut.head_q && early_q > 8'(arrival_age_q)) begin
        bound_ok = 1'b0;
      end
      for (int unsigned index = 0; index < ROWS; index++) begin
        if (dut.row_live[index] && !(dut.rows_q[index].state inside {ROW_ARRIVING, ROW_DONE})) begin
          bound_ok = 1'b0;
        end
      end
    end
    if (head_early && head_sector.state == ROW_MERGING &&
        early_q > 8'(ARRIVE_SPAN) + 8'(merge_time_q)) begin
      bound_ok = 1'b0;
    end

    // Join the head sector at the next open phase, as the pair is never full while it waits
    if (head_loop) begin
      if (32'(loop_q) > PHASE_MAX * 32'(ends_q) + 32'(phase_time_q)) bound_ok = 1'b0;
      if (32'(ends_q) + 32'(phases_left) > LOOP_PHASES) bound_ok = 1'b0;
      if (head_sector.state == ROW_WAITING && dut.active[1]) bound_ok = 1'b0;
    end
  end

  // Invariants that make the properties inductive
  localparam int unsigned SLOTS = slots(BUILD);
  localparam int unsigned ENTRIES = entries(BUILD);
  localparam int unsigned RIDX_W = $clog2(ROWS);

  logic rows_ok;
  logic arrivals_ok;
  logic store_ok;
  logic loop_ok;
  logic units_ok;
  logic frees_ok;
  logic held_ok;
  logic merge_ok;

  // Table rows in tag order
  always_comb begin
    logic [RIDX_W-1:0] offset;
    logic pending_match;
    jh_row_t sector;

    rows_ok = (dut.count_q <= 3'(ROWS)) && (outstanding_q == dut.count_q) &&
        (issue_tag_q == release_tag_q + jh_tag_t'(dut.count_q));
    for (int unsigned index = 0; index < ROWS; index++) begin
      sector = dut.rows_q[index];
      offset = RIDX_W'(index) - dut.head_q;
      pending_match = 1'b0;
      for (int unsigned position = 0; position < 2; position++) begin
        if (dut.u_arrive.arrival_pending_q[position] && dut.u_arrive.arrival_recorded_q[position] &&
            dut.u_arrive.arrival_row_q[position] == RIDX_W'(index)) begin
          pending_match = 1'b1;
        end
      end
      if (dut.row_live[index]) begin
        if (sector.tag != release_tag_q + jh_tag_t'(offset)) rows_ok = 1'b0;
        if (sector.state > ROW_MERGING || sector.extended) rows_ok = 1'b0;
        if (sector.iterations > jh_iter_t'(PROOF_ITERATIONS)) rows_ok = 1'b0;
        if (sector.state == ROW_ACTIVE && sector.iterations == jh_iter_t'(PROOF_ITERATIONS)) begin
          rows_ok = 1'b0;
        end
        if (sector.state inside {ROW_ARRIVING, ROW_WAITING, ROW_MERGING} &&
            sector.iterations != '0) begin
          rows_ok = 1'b0;
        end
        if (sector.state == ROW_DONE) begin
          if (sector.stored != (sector.code == SC_OK)) rows_ok = 1'b0;
          if (!(sector.code inside {SC_OK, SC_OVERRUN, SC_SYNC_MISSED, SC_ABORTED})) rows_ok = 1'b0;
        end else if (!sector.stored || sector.code != SC_OK) begin
          rows_ok = 1'b0;
        end
        if (sector.stored && (sector.slot >= jh_slot_t'(SLOTS) ||
                              sector.entry >= jh_entry_t'(ENTRIES))) begin
          rows_ok = 1'b0;
        end
        if ((sector.state == ROW_ARRIVING) != (sector.stored && pending_match)) rows_ok = 1'b0;
        if (sector.state == ROW_MERGING && (sector.combined || !(dut.merge_q && dut.merge_owed_q) ||
            dut.merge_row_q != RIDX_W'(index) || dut.merge_source_q != sector.slot)) begin
          rows_ok = 1'b0;
        end
        if (sector.combined == (sector.reads == '0)) rows_ok = 1'b0;
        if (sector.combined && sector.state == ROW_ARRIVING && !(dut.merge_owed_q && !dut.merge_q &&
            dut.merge_row_q == RIDX_W'(index))) begin
          rows_ok = 1'b0;
        end
        if ((sector.state == ROW_ACTIVE) !=
            ((dut.active[0] && dut.active_row[0] == RIDX_W'(index)) ||
             (dut.active[1] && dut.active_row[1] == RIDX_W'(index)))) begin
          rows_ok = 1'b0;
        end
      end else if (pending_match && (sector.stored || sector.state != ROW_DONE)) begin
        rows_ok = 1'b0;
      end
    end
  end

  // Arrivals in flight, oldest first
  always_comb begin
    logic [1:0] pending;
    logic [RIDX_W-1:0] newest;
    logic [RIDX_W-1:0] last;
    newest = dut.head_q + RIDX_W'(dut.count_q) - 1'b1;
    pending = 2'(dut.u_arrive.arrival_pending_q[0]) + 2'(dut.u_arrive.arrival_pending_q[1]);
    arrivals_ok = (arrivals_q == pending) &&
        (!dut.u_arrive.arrival_pending_q[1] || dut.u_arrive.arrival_pending_q[0]) &&
        (arrival_age_q <= 3'(ARRIVE_MAX)) &&
        ((dut.u_arrive.arrival_pending_q & ~dut.u_arrive.arrival_recorded_q) == '0);
    // A closed gate leaves its sector done behind the sector still in arrival
    if (dut.u_arrive.arrival_pending_q[0] && dut.u_arrive.gate_open_q &&
        dut.newest_row != newest) begin
      arrivals_ok = 1'b0;
    end
    if (dut.u_arrive.arrival_pending_q[1] && !dut.u_arrive.gate_open_q) arrivals_ok = 1'b0;
    if (dut.u_arrive.arrival_pending_q[0] && !dut.u_arrive.gate_open_q &&
        dut.newest_row == newest) begin
      arrivals_ok = 1'b0;
    end
    if (dut.rows_q[newest].combine != (started_q ? 1'b0 : last_combine_q)) arrivals_ok = 1'b0;
    if (dut.u_arrive.arrival_pending_q == 2'b11 && (&dut.u_arrive.arrival_recorded_q) &&
        dut.u_arrive.arrival_row_q[1] == dut.u_arrive.arrival_row_q[0]) begin
      arrivals_ok = 1'b0;
    end

    // Every row after the oldest sector in arrival that is not in arrival itself had its
    // gate closed, up to the newest pending row, or to the newest row when that gate closed
    last = dut.u_arrive.arrival_pending_q[1] ? dut.u_arrive.arrival_row_q[1] : newest + 1'b1;
    for (int unsigned offset = 1; offset < ROWS; offset++) begin
      logic [RIDX_W-1:0] between;
      between = dut.u_arrive.arrival_row_q[0] + RIDX_W'(offset);
      if (dut.u_arrive.arrival_pending_q[0] &&
          RIDX_W'(offset) < RIDX_W'(last - dut.u_arrive.arrival_row_q[0]) &&
          (dut.rows_q[between].state != ROW_DONE || dut.rows_q[between].stored)) begin
        arrivals_ok = 1'b0;
      end
    end
  end

  // Front-end store belongs to the newest sector
  always_comb begin
    jh_row_t sector;
    sector = dut.rows_q[dut.newest_row];
    store_ok = !dut.u_arrive.fe_store_q || (dut.newest_found && dut.row_live[dut.newest_row] &&
        sector.stored && sector.state == ROW_ARRIVING && dut.u_arrive.fe_slot_q == sector.slot &&
        dut.u_arrive.fe_entry_q == sector.entry);
  end

  // Loop phases
  always_comb begin
    jh_row_t siso_sector;
    jh_row_t dec_sector;
    siso_sector = dut.rows_q[dut.u_loop.active_row_q[dut.u_loop.siso_position_q]];
    dec_sector = dut.rows_q[dut.u_loop.active_row_q[dut.u_loop.dec_position_q]];
    loop_ok = (dut.u_loop.loop_state_q <= LOOP_CLOSE) &&
        (dut.u_loop.timer_q < TIMER_W'(SISO_CLOCKS));
    if (dut.u_loop.loop_state_q != LOOP_OPEN) begin
      if (!(dut.u_loop.siso_run_q || dut.u_loop.dec_run_q)) loop_ok = 1'b0;
      if (dut.u_loop.siso_run_q && (!dut.u_loop.active_q[dut.u_loop.siso_position_q] ||
                                    siso_sector.next_dec)) begin
        loop_ok = 1'b0;
      end
      if (dut.u_loop.dec_run_q && (!dut.u_loop.active_q[dut.u_loop.dec_position_q] ||
                                   !dec_sector.next_dec)) begin
        loop_ok = 1'b0;
      end
      if (dut.u_loop.siso_run_q && dut.u_loop.dec_run_q &&
          dut.u_loop.siso_position_q == dut.u_loop.dec_position_q) begin
        loop_ok = 1'b0;
      end
    end
    if (dut.u_loop.siso_pending_q &&
        !(dut.u_loop.siso_run_q && dut.u_loop.loop_state_q == LOOP_RUN)) begin
      loop_ok = 1'b0;
    end
    if (dut.u_loop.dec_pending_q &&
        !(dut.u_loop.dec_run_q && dut.u_loop.loop_state_q == LOOP_RUN)) begin
      loop_ok = 1'b0;
    end
  end

  // Stand-ins agree with the commands in flight
  assign units_ok = (dut.u_loop.siso_pending_q == (siso_cmd_valid || siso_busy_q)) &&
      !(siso_cmd_valid && siso_busy_q) && (siso_wait_q <= 2'(MAX_WAIT)) &&
      (siso_time_q <= PASS_W'(PASS_MAX)) &&
      (dut.u_loop.dec_pending_q == (dec_cmd_valid || dec_busy_q)) &&
      !(dec_cmd_valid && dec_busy_q) && (dec_wait_q <= 2'(MAX_WAIT)) &&
      (dec_time_q <= PASS_W'(PASS_MAX)) && (release_wait_q <= 2'(MAX_WAIT));

  // Entries awaiting their free pulse
  always_comb begin
    logic [1:0] released;
    released = 2'(dut.entry_released_q[0]) + 2'(dut.entry_released_q[1]);
    frees_ok = (free_count_q == released) && (free_wait_q <= 2'(MAX_WAIT));
    if (free_count_q != 2'd0 && (free_entry_q[0] >= jh_entry_t'(ENTRIES) ||
                                 !dut.entry_released_q[free_entry_q[0]])) begin
      frees_ok = 1'b0;
    end
    if (free_count_q == 2'd2 && (free_entry_q[1] >= jh_entry_t'(ENTRIES) ||
                                 !dut.entry_released_q[free_entry_q[1]] ||
                                 free_entry_q[1] == free_entry_q[0])) begin
      frees_ok = 1'b0;
    end
  end

  // Held slot and merge
  assign held_ok = (!dut.held_q || dut.held_slot_q < jh_slot_t'(SLOTS)) &&
      (!dut.held_wait_q || (dut.held_q && dut.held_entry_q < jh_entry_t'(ENTRIES) &&
                            dut.entry_owner_q[dut.held_entry_q] == OWN_RS)) &&
      (!dut.held_drop_q || dut.held_q) &&
      (!dut.held_loop_q || (!dut.merge_q && !dut.merge_owed_q)) &&
      (!dut.merge_q || dut.held_reads_q != 2'd3) && (!dut.merge_owed_q || dut.held_q) &&
      (!(dut.held_q && dut.held_reads_q == 2'd3) || dut.held_loop_q ||
       (dut.merge_owed_q && !dut.merge_q));
  assign merge_ok = (!merge_q || dut.combine_valid_q == !merge_rise_q) &&
      (!merge_rise_q || (merge_q && merge_time_q == '0)) &&
      (merge_time_q <= PASS_W'(PASS_MAX)) && (!dut.merge_q || (merge_q && !merge_rise_q)) &&
      (!dut.merge_q || dut.merge_source_q < jh_slot_t'(SLOTS)) &&
      (!dut.merge_owed_q || (dut.rows_q[dut.merge_row_q].stored &&
                             dut.rows_q[dut.merge_row_q].combine)) &&
      (!(dut.merge_q && dut.merge_owed_q) ||
       dut.merge_source_q == dut.rows_q[dut.merge_row_q].slot) &&
      (!dut.merge_owed_q || dut.merge_q || dut.rows_q[dut.merge_row_q].combined);

  // Single-expression forms for the solver
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      invariant_ownership : assert (dut.ownership_ok);
      invariant_budget : assert (dut.budget_ok);
      invariant_rows : assert (rows_ok);
      invariant_arrivals : assert (arrivals_ok);
      invariant_store : assert (store_ok);
      invariant_loop : assert (loop_ok);
      invariant_units : assert (units_ok);
      invariant_frees : assert (frees_ok);
      invariant_held : assert (held_ok);
      invariant_merge : assert (merge_ok);
      invariant_phase : assert (phase_ok);
      invariant_bound : assert (bound_ok);
    end
    if (rst_n && !flush_i) begin
      release_order : assert (!release_valid || release_sector.tag == release_tag_q);
      release_status :
      assert (!release_valid ||
              (release_sector.stored == (release_sector.code == SC_OK) &&
               release_sector.code inside {SC_OK, SC_OVERRUN, SC_SYNC_MISSED, SC_ABORTED}));
      release_exists : assert (outstanding_q != '0 || !release_valid);
      iteration_limit :
      assert (!release_valid || release_sector.iterations <= jh_iter_t'(PROOF_ITERATIONS));
      progress_bound : assert (stuck_q < 8'(RELEASE_BOUND));
    end
  end
`endif

  // The same properties as concurrent assertions for simulation
  `include "jh_assert.svh"
  logic live;
  assign live = rst_n && !flush_i;

  `JH_ASSERT(ReleaseOrder_A, clk_i, live, release_valid |-> release_sector.tag == release_tag_q)
  `JH_ASSERT(ReleaseStatus_A, clk_i, live,
             release_valid |-> release_sector.stored == (release_sector.code == SC_OK))
  `JH_ASSERT(
      ReleaseCode_A, clk_i, live,
      release_valid |-> release_sector.code inside {SC_OK, SC_OVERRUN, SC_SYNC_MISSED, SC_ABORTED})
  `JH_ASSERT(ReleaseExists_A, clk_i, live, release_valid |-> outstanding_q != '0)
  `JH_ASSERT(ProgressBound_A, clk_i, live, stuck_q < 8'(RELEASE_BOUND))
  `JH_ASSERT(IterationLimit_A, clk_i, live,
             release_valid |-> release_sector.iterations <= jh_iter_t'(PROOF_ITERATIONS))
  `JH_ASSERT(InvariantRows_A, clk_i, rst_n, rows_ok)
  `JH_ASSERT(InvariantArrivals_A, clk_i, rst_n, arrivals_ok)
  `JH_ASSERT(InvariantStore_A, clk_i, rst_n, store_ok)
  `JH_ASSERT(InvariantLoop_A, clk_i, rst_n, loop_ok)
  `JH_ASSERT(InvariantUnits_A, clk_i, rst_n, units_ok)
  `JH_ASSERT(InvariantFrees_A, clk_i, rst_n, frees_ok)
  `JH_ASSERT(InvariantHeld_A, clk_i, rst_n, held_ok)
  `JH_ASSERT(InvariantMerge_A, clk_i, rst_n, merge_ok)
  `JH_ASSERT(InvariantPhase_A, clk_i, rst_n, phase_ok)
  `JH_ASSERT(InvariantBound_A, clk_i, rst_n, bound_ok)

endmodule
