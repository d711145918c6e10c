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
    input logic sync_valid_i,
    input logic sync_missed_i,
    input logic sync_secondary_i,
    input logic asperity_i,
    input logic aborted_i,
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
  localparam int unsigned PASS_MAX = 6;
  localparam int unsigned ARRIVE_MAX = 4;
  localparam int unsigned PROOF_ITERATIONS = 2;
  localparam int unsigned RELEASE_BOUND = 80;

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
  logic arrival_valid;
  logic fe_store;
  jh_slot_t fe_slot;
  jh_entry_t fe_entry;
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
      .sync_valid_i      (sync_valid_i),
      .sync_missed_i     (sync_missed_i),
      .sync_secondary_i  (sync_secondary_i),
      .asperity_i        (asperity_i),
      .aborted_i         (aborted_i),
      .arrival_valid_i   (arrival_valid),
      .arrival_clean_i   (arrive_clean_i),
      .fe_store_o        (fe_store),
      .fe_slot_o         (fe_slot),
      .fe_entry_o        (fe_entry),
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
      .events_o          (events)
  );

  // Sector bookkeeping
  logic [2:0] outstanding_q;
  jh_tag_t issue_tag_q;
  jh_tag_t release_tag_q;
  logic [1:0] arrivals_q;
  logic [2:0] arrival_age_q;
  logic [7:0] stuck_q;

  assign rd_start = start_i && (outstanding_q < 3'(ROWS)) && !flush_i;
  always_comb begin
    rd_sector         = '0;
    rd_sector.tag     = issue_tag_q;
    rd_sector.combine = combine_i;
  end
  assign arrival_valid = (arrivals_q != 2'd0) && !flush_i &&
      (arrive_i || arrival_age_q == 3'(ARRIVE_MAX));

  // SISO and decoder stand-ins, each bounded in wait and pass time
  logic [1:0] siso_wait_q;
  logic siso_busy_q;
  logic [2:0] siso_time_q;
  logic [1:0] dec_wait_q;
  logic dec_busy_q;
  logic [2:0] dec_time_q;

  assign siso_cmd_ready = siso_ready_i || siso_wait_q == 2'(MAX_WAIT);
  assign siso_done = siso_busy_q && !flush_i && (siso_finish_i || siso_time_q == 3'(PASS_MAX));
  assign dec_cmd_ready = dec_ready_i || dec_wait_q == 2'(MAX_WAIT);
  assign dec_done = dec_busy_q && !flush_i && (dec_finish_i || dec_time_q == 3'(PASS_MAX));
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
      if (rd_start && arrival_valid) begin
        arrival_age_q <= '0;
      end else if (rd_start) begin
        arrivals_q <= (arrivals_q == 2'd2) ? 2'd2 : arrivals_q + 1'b1;
        if (arrivals_q == 2'd2) arrival_age_q <= '0;
      end else if (arrival_valid) begin
        arrivals_q <= arrivals_q - 1'b1;
        arrival_age_q <= '0;
      end else if (arrivals_q != 2'd0) begin
        arrival_age_q <= arrival_age_q + 1'b1;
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
  // once the previous combined read has left, and finishes after 2 to PASS_MAX clocks
  logic merge_q;
  logic merge_rise_q;
  logic [2:0] merge_time_q;
  logic last_combine_q;
  logic combined_q;
  logic merge_start;

  assign merge_start = merge_i && !merge_q && !combined_q && held_valid && fe_store &&
      last_combine_q && !rd_start && !arrival_valid && !flush_i;
  assign combine_valid = merge_q;
  assign combine_done = merge_q && !merge_rise_q && !flush_i &&
      (merge_finish_i || merge_time_q == 3'(PASS_MAX));

  // Keep the held slot in place from the request until the merge starts
  assign release_held = release_held_i && !merge_start && !merge_rise_q;
  assign rs_success = rs_success_i && !merge_start && !merge_rise_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || flush_i) begin
      merge_q <= 1'b0;
      merge_rise_q <= 1'b0;
      merge_time_q <= '0;
      last_combine_q <= 1'b0;
      combined_q <= 1'b0;
    end else begin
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

  // Order, status and progress
`ifndef OWNERSHIP_ONLY
  always_ff @(posedge clk_i) begin
    if (rst_n && !flush_i) begin
      if (release_valid) begin
        release_order : assert (release_sector.tag == release_tag_q);
        release_status :
        assert (release_sector.stored == (release_sector.code == SC_OK) &&
                                 (release_sector.code == SC_OK ||
                                  release_sector.code == SC_OVERRUN ||
                                  release_sector.code == SC_SYNC_MISSED ||
                                  release_sector.code == SC_ABORTED));
      end
      release_exists : assert (outstanding_q != '0 || !release_valid);
      progress_bound : assert (stuck_q < 8'(RELEASE_BOUND));
      iteration_limit :
      assert (!release_valid || release_sector.iterations <= jh_iter_t'(PROOF_ITERATIONS));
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
  `JH_ASSERT(ReleaseExists_A, clk_i, live, release_valid |-> outstanding_q != '0)
  `JH_ASSERT(ProgressBound_A, clk_i, live, stuck_q < 8'(RELEASE_BOUND))
  `JH_ASSERT(IterationLimit_A, clk_i, live,
             release_valid |-> release_sector.iterations <= jh_iter_t'(PROOF_ITERATIONS))

endmodule
