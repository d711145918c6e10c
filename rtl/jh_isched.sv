// Iteration scheduler

module jh_isched
  import jh_pkg::*;
  import jh_isched_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i[PSETS],

    // Arrivals
    input  logic            rd_start_i,
    input  jh_read_sector_t rd_sector_i,
    input  logic            rd_fragment_i,
    input  logic            window_start_i,
    input  logic            sync_valid_i,
    input  logic            sync_missed_i,
    input  logic            sync_secondary_i,
    input  logic            asperity_i,
    input  logic            aborted_i,
    input  logic            arrival_valid_i,
    input  logic            arrival_clean_i,
    input  logic            timing_lost_i,
    // Sector starts in the detector output
    input  logic            hard_first_i,
    input  logic            info_first_i,
    output logic            fe_store_o,
    output jh_slot_t        fe_slot_o,
    output jh_entry_t       fe_entry_o,

    // Decision targets, which follow the detector output
    output logic            hard_store_o,
    output jh_slot_t        hard_slot_o,
    output logic            info_store_o,
    output jh_entry_t       info_entry_o,

    // SISO passes
    output logic         siso_cmd_valid_o,
    input  logic         siso_cmd_ready_i,
    output jh_siso_cmd_t siso_cmd_o,
    input  logic         siso_done_i,

    // Decoder passes
    output logic           dec_cmd_valid_o,
    input  logic           dec_cmd_ready_i,
    output jh_dec_cmd_t    dec_cmd_o,
    input  logic           dec_done_i,
    input  jh_dec_result_t dec_result_i,

    // In-order release to the RS decoder
    output logic        release_valid_o,
    input  logic        release_ready_i,
    output jh_release_t release_o,
    input  logic        entry_free_valid_i,
    input  jh_entry_t   entry_free_i,
    input  logic        rs_success_i,

    // Combining
    input  logic     release_held_i,
    output logic     held_valid_o,
    output jh_slot_t held_slot_o,
    input  logic     combine_valid_i,
    input  logic     combine_done_i,

    // Single errors corrected in a slot or context word
    input logic [slots(BUILD)-1:0] slot_corrected_i,
    input logic [    CONTEXTS-1:0] context_corrected_i,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned SLOTS = slots(BUILD);
  localparam int unsigned ENTRIES = entries(BUILD);
  localparam int unsigned ROWS = table_rows(BUILD);
  localparam int unsigned RIDX_W = $clog2(ROWS);
  localparam int unsigned PAIR = 2;

  typedef logic [RIDX_W-1:0] row_index_t;
  typedef logic [RIDX_W:0] row_count_t;

  // Sector table
  jh_row_t                   rows_q             [    ROWS];
  jh_row_t                   rows_d             [    ROWS];
  row_index_t                head_q;
  row_index_t                head_d;
  row_count_t                count_q;
  row_count_t                count_d;
  logic       [    ROWS-1:0] row_live;
  logic                      release_taken;

  // Owners
  jh_owner_e                 slot_owner_q       [   SLOTS];
  jh_owner_e                 slot_owner_d       [   SLOTS];
  jh_owner_e                 entry_owner_q      [ ENTRIES];
  jh_owner_e                 entry_owner_d      [ ENTRIES];
  jh_owner_e                 context_owner      [CONTEXTS];
  logic       [ ENTRIES-1:0] entry_released_q;
  logic       [ ENTRIES-1:0] entry_released_d;

  // Active pair, older first
  logic       [    PAIR-1:0] active;
  row_index_t                active_row         [    PAIR];

  // Row updates from the loop
  logic                      join_valid;
  row_index_t                join_row;
  jh_ctx_t                   join_context;
  logic                      siso_close;
  row_index_t                siso_close_row;
  logic                      dec_close;
  row_index_t                dec_close_row;
  logic                      leave;
  jh_exit_e                  exit_reason;
  logic                      budget_hit;
  jh_iter_t                  iterations;
  logic       [        10:0] unsatisfied;
  logic                      stalled;
  logic                      forced_stop;

  // Slot held for combining
  logic                      held_q;
  logic                      held_d;
  jh_slot_t                  held_slot_q;
  jh_slot_t                  held_slot_d;
  logic       [         1:0] held_reads_q;
  logic       [         1:0] held_reads_d;
  logic                      held_wait_q;
  logic                      held_wait_d;
  jh_entry_t                 held_entry_q;
  jh_entry_t                 held_entry_d;
  logic                      held_drop_q;
  logic                      held_drop_d;
  logic                      held_loop_q;
  logic                      held_loop_d;
  logic                      held_busy;

  // Merge of a combining read into the held slot
  logic                      merge_q;
  logic                      merge_d;
  jh_slot_t                  merge_source_q;
  jh_slot_t                  merge_source_d;
  row_index_t                merge_row_q;
  row_index_t                merge_row_d;
  logic                      merge_owed_q;
  logic                      merge_owed_d;
  logic                      combine_valid_q;

  // Clocks since the latest read gate
  logic       [   AGE_W-1:0] age_q;
  logic       [   AGE_W-1:0] age_d;

  // Events held in a register
  logic       [  EVENTS-1:0] events_q;
  logic       [  EVENTS-1:0] events_d;

  // Free resources as registered
  logic       [    SLOT_W:0] free_slots;
  logic       [   ENTRY_W:0] free_entries;
  logic                      slot_found;
  jh_slot_t                  slot_pick;
  logic                      entry_found;
  jh_entry_t                 entry_pick;

  // Oldest waiting sector
  logic                      waiting_found;
  row_index_t                waiting_row;

  // Sector whose gate rose last, which takes the sync result, abort, asperity and lock loss
  logic                      newest_found;
  row_index_t                newest_row;

  // Lock loss of the read owed a merge, as registered or arriving in this clock
  logic                      merge_lost;

  jh_isched_pool #(
      .BUILD(BUILD)
  ) u_pool (
      .rows_i         (rows_q),
      .head_i         (head_q),
      .count_i        (count_q),
      .slot_owner_i   (slot_owner_q),
      .entry_owner_i  (entry_owner_q),
      .row_live_o     (row_live),
      .free_slots_o   (free_slots),
      .free_entries_o (free_entries),
      .slot_found_o   (slot_found),
      .slot_pick_o    (slot_pick),
      .entry_found_o  (entry_found),
      .entry_pick_o   (entry_pick),
      .waiting_found_o(waiting_found),
      .waiting_row_o  (waiting_row)
  );

  // RS returns, held slot releases and merge steps, which the steps below continue from
  jh_row_t                   rows_held          [    ROWS];
  jh_owner_e                 slot_owner_held    [   SLOTS];
  jh_owner_e                 entry_owner_held   [ ENTRIES];
  logic       [ ENTRIES-1:0] entry_released_held;
  logic                      held_next;
  logic       [         1:0] held_reads_next;
  logic                      held_wait_next;
  logic                      held_drop_next;
  logic                      held_loop_next;
  logic                      merge_next;
  jh_slot_t                  merge_source_next;
  row_index_t                merge_row_next;
  logic                      merge_owed_next;

  assign merge_lost = merge_owed_q && (rows_q[merge_row_q].timing_lost ||
      (timing_lost_i && newest_found && newest_row == merge_row_q));

  jh_isched_held #(
      .BUILD(BUILD)
  ) u_held (
      .rows_i            (rows_q),
      .slot_owner_i      (slot_owner_q),
      .entry_owner_i     (entry_owner_q),
      .entry_released_i  (entry_released_q),
      .entry_free_valid_i(entry_free_valid_i),
      .entry_free_i      (entry_free_i),
      .rs_success_i      (rs_success_i),
      .release_held_i    (release_held_i),
      .combine_valid_i   (combine_valid_i),
      .combine_seen_i    (combine_valid_q),
      .combine_done_i    (combine_done_i),
      .newest_found_i    (newest_found),
      .newest_row_i      (newest_row),
      .merge_lost_i      (merge_lost),
      .held_i            (held_q),
      .held_slot_i       (held_slot_q),
      .held_reads_i      (held_reads_q),
      .held_wait_i       (held_wait_q),
      .held_entry_i      (held_entry_q),
      .held_drop_i       (held_drop_q),
      .held_loop_i       (held_loop_q),
      .merge_i           (merge_q),
      .merge_source_i    (merge_source_q),
      .merge_row_i       (merge_row_q),
      .merge_owed_i      (merge_owed_q),
      .rows_o            (rows_held),
      .slot_owner_o      (slot_owner_held),
      .entry_owner_o     (entry_owner_held),
      .entry_released_o  (entry_released_held),
      .held_o            (held_next),
      .held_reads_o      (held_reads_next),
      .held_wait_o       (held_wait_next),
      .held_drop_o       (held_drop_next),
      .held_loop_o       (held_loop_next),
      .merge_o           (merge_next),
      .merge_source_o    (merge_source_next),
      .merge_row_o       (merge_row_next),
      .merge_owed_o      (merge_owed_next),
      .held_busy_o       (held_busy)
  );

  // Gate, report and arrival steps
  jh_row_t                   rows_arrived       [    ROWS];
  jh_owner_e                 slot_owner_arrived [   SLOTS];
  jh_owner_e                 entry_owner_arrived[ ENTRIES];
  logic                      admit;
  logic                      overrun;
  logic                      held_arrived;
  logic                      held_wait_arrived;
  logic                      held_drop_arrived;
  logic                      held_loop_arrived;
  logic                      merge_owed_arrived;
  logic                      arrival_leaves;
  logic                      arrival_reported;
  jh_entry_t                 arrival_entry;

  jh_isched_arrive #(
      .BUILD(BUILD)
  ) u_arrive (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .rd_start_i        (rd_start_i),
      .rd_sector_i       (rd_sector_i),
      .rd_fragment_i     (rd_fragment_i),
      .window_start_i    (window_start_i),
      .sync_valid_i      (sync_valid_i),
      .sync_missed_i     (sync_missed_i),
      .sync_secondary_i  (sync_secondary_i),
      .asperity_i        (asperity_i),
      .aborted_i         (aborted_i),
      .arrival_valid_i   (arrival_valid_i),
      .arrival_clean_i   (arrival_clean_i),
      .timing_lost_i     (timing_lost_i),
      .hard_first_i      (hard_first_i),
      .info_first_i      (info_first_i),
      .rows_q_i          (rows_q),
      .rows_i            (rows_held),
      .head_i            (head_q),
      .count_i           (count_q),
      .slot_owner_i      (slot_owner_held),
      .entry_owner_i     (entry_owner_held),
      .slot_found_i      (slot_found),
      .slot_pick_i       (slot_pick),
      .entry_found_i     (entry_found),
      .entry_pick_i      (entry_pick),
      .fe_store_o        (fe_store_o),
      .fe_slot_o         (fe_slot_o),
      .fe_entry_o        (fe_entry_o),
      .hard_store_o      (hard_store_o),
      .hard_slot_o       (hard_slot_o),
      .info_store_o      (info_store_o),
      .info_entry_o      (info_entry_o),
      .newest_found_o    (newest_found),
      .newest_row_o      (newest_row),
      .held_slot_q_i     (held_slot_q),
      .held_reads_q_i    (held_reads_q),
      .held_i            (held_next),
      .held_wait_i       (held_wait_next),
      .held_drop_i       (held_drop_next),
      .held_loop_i       (held_loop_next),
      .merge_i           (merge_next),
      .merge_row_i       (merge_row_next),
      .merge_owed_i      (merge_owed_next),
      .rows_o            (rows_arrived),
      .slot_owner_o      (slot_owner_arrived),
      .entry_owner_o     (entry_owner_arrived),
      .admit_o           (admit),
      .overrun_o         (overrun),
      .held_o            (held_arrived),
      .held_wait_o       (held_wait_arrived),
      .held_drop_o       (held_drop_arrived),
      .held_loop_o       (held_loop_arrived),
      .merge_owed_o      (merge_owed_arrived),
      .merged_leaves_o   (arrival_leaves),
      .merged_reported_o (arrival_reported),
      .merged_entry_o    (arrival_entry)
  );

  always_comb begin
    row_index_t row;
    logic       merged_leaves;
    logic       merged_reported;
    jh_entry_t  merged_entry;

    rows_d           = rows_arrived;
    head_d           = head_q;
    count_d          = count_q + row_count_t'(admit);
    slot_owner_d     = slot_owner_arrived;
    entry_owner_d    = entry_owner_arrived;
    entry_released_d = entry_released_held;
    age_d            = rd_start_i ? AGE_W'(1) :
        (age_q == AGE_W'(AGE_MAX)) ? age_q : age_q + 1'b1;
    events_d         = '0;
    events_d[EV_OVERRUN] = overrun;
    row              = '0;
    merged_leaves    = arrival_leaves;
    merged_reported  = arrival_reported;
    merged_entry     = arrival_entry;
    held_d           = held_arrived;
    held_slot_d      = held_slot_q;
    held_reads_d     = held_reads_next;
    held_wait_d      = held_wait_arrived;
    held_entry_d     = held_entry_q;
    held_drop_d      = held_drop_arrived;
    held_loop_d      = held_loop_arrived;
    merge_d          = merge_next;
    merge_source_d   = merge_source_next;
    merge_row_d      = merge_row_next;
    merge_owed_d     = merge_owed_arrived;

    // Hand the head sector to the RS decoder
    if (release_taken) begin
      head_d  = head_q + 1'b1;
      count_d = count_d - 1'b1;
      if (rows_q[head_q].stored) begin
        entry_released_d[rows_q[head_q].entry] = 1'b1;
      end
    end

    // Take the joining sector into the pair
    if (join_valid) begin
      rows_d[join_row].state = ROW_ACTIVE;
      rows_d[join_row].llr_context = join_context;
      rows_d[join_row].next_dec = 1'b0;
      rows_d[join_row].iterations = '0;
    end

    // SISO pass done, decoder next
    if (siso_close) begin
      rows_d[siso_close_row].next_dec = 1'b1;
    end

    // Decoder pass done, the sector leaves or goes round again
    if (dec_close) begin
      row = dec_close_row;
      rows_d[row].iterations = iterations;
      rows_d[row].unsatisfied = unsatisfied;
      events_d[EV_STALLED] = stalled;
      events_d[EV_FORCED_STOP] = forced_stop;
      if (leave) begin
        rows_d[row].exit_reason = exit_reason;
        rows_d[row].budget_hit = budget_hit;
        rows_d[row].state = ROW_DONE;
        rows_d[row].code = SC_OK;
        entry_owner_d[rows_q[row].entry] = OWN_RS;
        // A read that lost lock or found no mark in a fragment is never held
        if (rows_q[row].combined) begin
          held_loop_d = 1'b0;
          held_drop_d = held_drop_d || rows_q[row].sync_missed;
          merged_leaves = 1'b1;
          merged_reported = 1'b1;
          merged_entry = rows_q[row].entry;
          slot_owner_d[rows_q[row].slot] = OWN_HELD;
        end else if (rows_q[row].combine && !held_q && !rows_q[row].timing_lost &&
                     !rows_q[row].sync_missed) begin
          held_d = 1'b1;
          held_slot_d = rows_q[row].slot;
          held_reads_d = '0;
          held_wait_d = 1'b1;
          held_entry_d = rows_q[row].entry;
          held_drop_d = 1'b0;
          slot_owner_d[rows_q[row].slot] = OWN_HELD;
        end else begin
          slot_owner_d[rows_q[row].slot] = OWN_FREE;
        end
      end else begin
        rows_d[row].next_dec = 1'b0;
      end
    end

    // A combined read that leaves frees the slot after four reads or a release request,
    // and otherwise keeps it until its RS result
    if (merged_leaves && (held_reads_d == 2'd3 || held_drop_d)) begin
      held_d = 1'b0;
      held_wait_d = 1'b0;
      held_drop_d = 1'b0;
      slot_owner_d[held_slot_q] = OWN_FREE;
    end else if (merged_reported) begin
      held_wait_d  = 1'b1;
      held_entry_d = merged_entry;
    end

    // Mark the owners of corrected slot and context words
    for (int unsigned index = 0; index < ROWS; index++) begin
      if (rows_q[index].state != ROW_DONE && row_live[index] &&
          slot_corrected_i[rows_q[index].slot]) begin
        rows_d[index].memory_corrected = 1'b1;
      end
      if (rows_q[index].state == ROW_ACTIVE && row_live[index] &&
          context_corrected_i[rows_q[index].llr_context]) begin
        rows_d[index].memory_corrected = 1'b1;
      end
    end

    // Flush every sector and return all owners
    if (flush_i) begin
      for (int unsigned index = 0; index < ROWS; index++) begin
        rows_d[index] = '0;
      end
      head_d  = '0;
      count_d = '0;
      for (int unsigned index = 0; index < SLOTS; index++) begin
        slot_owner_d[index] = OWN_FREE;
      end
      for (int unsigned index = 0; index < ENTRIES; index++) begin
        entry_owner_d[index] = OWN_FREE;
      end
      entry_released_d = '0;
      age_d = AGE_W'(AGE_MAX);
      held_d = 1'b0;
      held_wait_d = 1'b0;
      held_drop_d = 1'b0;
      held_loop_d = 1'b0;
      merge_d = 1'b0;
      merge_owed_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < ROWS; index++) begin
        rows_q[index] <= '0;
      end
      head_q  <= '0;
      count_q <= '0;
      for (int unsigned index = 0; index < SLOTS; index++) begin
        slot_owner_q[index] <= OWN_FREE;
      end
      for (int unsigned index = 0; index < ENTRIES; index++) begin
        entry_owner_q[index] <= OWN_FREE;
      end
      entry_released_q <= '0;
      age_q <= AGE_W'(AGE_MAX);
      held_q <= 1'b0;
      held_slot_q <= '0;
      held_reads_q <= '0;
      held_wait_q <= 1'b0;
      held_entry_q <= '0;
      held_drop_q <= 1'b0;
      held_loop_q <= 1'b0;
      merge_q <= 1'b0;
      merge_source_q <= '0;
      merge_row_q <= '0;
      merge_owed_q <= 1'b0;
      combine_valid_q <= 1'b0;
      events_q <= '0;
    end else begin
      rows_q <= rows_d;
      head_q <= head_d;
      count_q <= count_d;
      slot_owner_q <= slot_owner_d;
      entry_owner_q <= entry_owner_d;
      entry_released_q <= entry_released_d;
      age_q <= age_d;
      held_q <= held_d;
      held_slot_q <= held_slot_d;
      held_reads_q <= held_reads_d;
      held_wait_q <= held_wait_d;
      held_entry_q <= held_entry_d;
      held_drop_q <= held_drop_d;
      held_loop_q <= held_loop_d;
      merge_q <= merge_d;
      merge_source_q <= merge_source_d;
      merge_row_q <= merge_row_d;
      merge_owed_q <= merge_owed_d;
      combine_valid_q <= combine_valid_i && !flush_i;
      events_q <= events_d;
    end
  end

  // Pass engine and budget
  jh_isched_loop #(
      .BUILD(BUILD)
  ) u_loop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .psets_i         (psets_i),
      .rows_i          (rows_q),
      .count_i         (count_q),
      .row_live_i      (row_live),
      .release_i       (release_taken),
      .release_iterations_i(rows_q[head_q].iterations),
      .waiting_found_i (waiting_found),
      .waiting_row_i   (waiting_row),
      .free_slots_i    (free_slots),
      .free_entries_i  (free_entries),
      .age_i           (age_q),
      .siso_cmd_valid_o(siso_cmd_valid_o),
      .siso_cmd_ready_i(siso_cmd_ready_i),
      .siso_cmd_o      (siso_cmd_o),
      .siso_done_i     (siso_done_i),
      .dec_cmd_valid_o (dec_cmd_valid_o),
      .dec_cmd_ready_i (dec_cmd_ready_i),
      .dec_cmd_o       (dec_cmd_o),
      .dec_done_i      (dec_done_i),
      .dec_result_i    (dec_result_i),
      .join_o          (join_valid),
      .join_row_o      (join_row),
      .join_context_o  (join_context),
      .siso_close_o    (siso_close),
      .siso_close_row_o(siso_close_row),
      .dec_close_o     (dec_close),
      .dec_close_row_o (dec_close_row),
      .leave_o         (leave),
      .exit_reason_o   (exit_reason),
      .budget_hit_o    (budget_hit),
      .iterations_o    (iterations),
      .unsatisfied_o   (unsatisfied),
      .stalled_o       (stalled),
      .forced_stop_o   (forced_stop),
      .active_o        (active),
      .active_row_o    (active_row),
      .context_owner_o (context_owner)
  );

  // Outputs
  assign events_o = events_q;

  assign release_valid_o = (count_q != '0) && (rows_q[head_q].state == ROW_DONE);
  assign release_taken = release_valid_o && release_ready_i;
  always_comb begin
    release_o                = '0;
    release_o.tag            = rows_q[head_q].tag;
    release_o.lba            = rows_q[head_q].lba;
    release_o.pset           = rows_q[head_q].pset;
    release_o.entry          = rows_q[head_q].entry;
    release_o.stored         = rows_q[head_q].stored;
    release_o.code           = rows_q[head_q].code;
    release_o.exit_reason    = rows_q[head_q].exit_reason;
    release_o.budget_hit     = rows_q[head_q].budget_hit;
    release_o.iterations     = rows_q[head_q].iterations;
    release_o.unsatisfied    = rows_q[head_q].unsatisfied;
    release_o.secondary_sync = rows_q[head_q].secondary_sync;
    release_o.asperity       = rows_q[head_q].asperity;
    release_o.reads          = rows_q[head_q].reads;

    release_o.memory_corrected = rows_q[head_q].memory_corrected;
    release_o.timing_lost      = rows_q[head_q].timing_lost;
  end

  assign held_valid_o = held_q;
  assign held_slot_o  = held_slot_q;

  // Ownership and iteration checks
  logic ownership_ok;
  logic budget_ok;

  jh_isched_check #(
      .BUILD(BUILD)
  ) u_check (
      .psets_i         (psets_i),
      .rows_i          (rows_q),
      .row_live_i      (row_live),
      .slot_owner_i    (slot_owner_q),
      .entry_owner_i   (entry_owner_q),
      .entry_released_i(entry_released_q),
      .context_owner_i (context_owner),
      .active_i        (active),
      .active_row_i    (active_row),
      .held_i          (held_q),
      .held_slot_i     (held_slot_q),
      .held_loop_i     (held_loop_q),
      .merge_i         (merge_q),
      .merge_owed_i    (merge_owed_q),
      .merge_source_i  (merge_source_q),
      .merge_row_i     (merge_row_q),
      .ownership_ok_o  (ownership_ok),
      .budget_ok_o     (budget_ok)
  );

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(OwnershipExact_A, clk_i, rst_ni, ownership_ok)
  `JH_ASSERT(IterationBound_A, clk_i, rst_ni, budget_ok)
  `JH_ASSERT(TableBound_A, clk_i, rst_ni, count_q <= row_count_t'(ROWS))
  `JH_ASSERT(StoreOwnsSlot_A, clk_i, rst_ni, fe_store_o |-> (slot_owner_q[fe_slot_o] == OWN_FE))
  `JH_ASSERT(HardOwnsSlot_A, clk_i, rst_ni, hard_store_o |-> (slot_owner_q[hard_slot_o] == OWN_FE))
  `JH_ASSERT(InfoOwnsEntry_A, clk_i, rst_ni,
             info_store_o |-> (entry_owner_q[info_entry_o] == OWN_FE))
  `JH_ASSERT(ReleaseHeld_A, clk_i, rst_ni,
             release_valid_o && !release_ready_i && !flush_i |=> release_valid_o && $stable
             (release_o))
  `JH_ASSERT(MergeIntoHeld_A, clk_i, rst_ni, combine_valid_i && !combine_valid_q |-> held_q)
  `JH_ASSERT(MergeDoneExpected_A, clk_i, rst_ni, combine_done_i |-> merge_q)
  `JH_COVER(HeldReleasedBusy_C, clk_i, rst_ni, release_held_i && held_busy)
  `JH_ASSERT(EntryFreeExpected_A, clk_i, rst_ni,
             entry_free_valid_i && !flush_i |-> entry_owner_q[entry_free_i] == OWN_RS)
  `JH_ASSERT_KNOWN(ReleaseValidKnown_A, clk_i, rst_ni, release_valid_o)
  `JH_COVER(ForcedStop_C, clk_i, rst_ni, events_o[EV_FORCED_STOP])
  `JH_COVER(ForcedStopSlots_C, clk_i, rst_ni, dec_close && forced_stop && free_slots == '0)
  `JH_COVER(ForcedStopEntries_C, clk_i, rst_ni,
            dec_close && forced_stop && free_entries == '0 && free_slots != '0)
  `JH_COVER(LimitAsSlotsFill_C, clk_i, rst_ni,
            dec_close && leave && budget_hit && active[0] && dec_close_row == active_row[0] &&
            free_slots == '0)
  `JH_COVER(Overrun_C, clk_i, rst_ni, events_o[EV_OVERRUN])
  `JH_COVER(HeldFreedByRs_C, clk_i, rst_ni,
            held_q && !held_d && entry_free_valid_i && rs_success_i && !flush_i)
  `JH_COVER(HeldFreedByFourthRead_C, clk_i, rst_ni,
            held_q && !held_d && held_reads_q == 2'd3 && !flush_i)
  `JH_COVER(HeldFreedByRequest_C, clk_i, rst_ni, release_held_i && held_q && !held_busy)
  `JH_COVER(HeldFreedAfterMerge_C, clk_i, rst_ni, combine_done_i && held_drop_q && !held_d)
  `JH_COVER(HeldFreedAfterLoop_C, clk_i, rst_ni,
            held_loop_q && held_drop_q && !held_d && !flush_i)
  `JH_COVER(HeldFreedByFlush_C, clk_i, rst_ni, flush_i && held_q)
  `JH_COVER(HeldFreedByLostRetry_C, clk_i, rst_ni, held_q && !held_d && merge_lost && !flush_i)
  /* verilator lint_on SYNCASYNCNET */

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      ownership_exact : assert (ownership_ok);
`ifndef OWNERSHIP_ONLY
      iteration_bound : assert (budget_ok);
      table_bound : assert (count_q <= row_count_t'(ROWS));
`endif
    end
  end
`endif

endmodule
