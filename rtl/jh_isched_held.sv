// Scheduler held slot and merge steps

module jh_isched_held
  import jh_pkg::*;
  import jh_isched_pkg::*;
#(
    parameter  jh_build_e   BUILD   = BUILD_LARGE,
    localparam int unsigned SLOTS   = slots(BUILD),
    localparam int unsigned ENTRIES = entries(BUILD),
    localparam int unsigned ROWS    = table_rows(BUILD),
    localparam int unsigned RIDX_W  = $clog2(ROWS)
) (
    // Table and owners as registered
    input jh_row_t                 rows_i            [   ROWS],
    input jh_owner_e               slot_owner_i      [  SLOTS],
    input jh_owner_e               entry_owner_i     [ENTRIES],
    input logic      [ENTRIES-1:0] entry_released_i,

    // RS results, release requests and the merge handshake
    input logic              entry_free_valid_i,
    input jh_entry_t         entry_free_i,
    input logic              rs_success_i,
    input logic              release_held_i,
    input logic              combine_valid_i,
    input logic              combine_seen_i,
    input logic              combine_done_i,
    input logic              newest_found_i,
    input logic [RIDX_W-1:0] newest_row_i,
    input logic              merge_lost_i,

    // Held slot and merge as registered
    input logic              held_i,
    input jh_slot_t          held_slot_i,
    input logic     [   1:0] held_reads_i,
    input logic              held_wait_i,
    input jh_entry_t         held_entry_i,
    input logic              held_drop_i,
    input logic              held_loop_i,
    input logic              merge_i,
    input jh_slot_t          merge_source_i,
    input logic [RIDX_W-1:0] merge_row_i,
    input logic              merge_owed_i,

    // State after these steps, which the arrival and loop steps continue from
    output jh_row_t                 rows_o          [   ROWS],
    output jh_owner_e               slot_owner_o    [  SLOTS],
    output jh_owner_e               entry_owner_o   [ENTRIES],
    output logic      [ENTRIES-1:0] entry_released_o,
    output logic                    held_o,
    output logic      [        1:0] held_reads_o,
    output logic                    held_wait_o,
    output logic                    held_drop_o,
    output logic                    held_loop_o,
    output logic                    merge_o,
    output jh_slot_t                merge_source_o,
    output logic      [ RIDX_W-1:0] merge_row_o,
    output logic                    merge_owed_o,
    output logic                    held_busy_o
);

  assign held_busy_o = merge_i || merge_owed_i || held_loop_i;

  always_comb begin
    rows_o           = rows_i;
    slot_owner_o     = slot_owner_i;
    entry_owner_o    = entry_owner_i;
    entry_released_o = entry_released_i;
    held_o           = held_i;
    held_reads_o     = held_reads_i;
    held_wait_o      = held_wait_i;
    held_drop_o      = held_drop_i;
    held_loop_o      = held_loop_i;
    merge_o          = merge_i;
    merge_source_o   = merge_source_i;
    merge_row_o      = merge_row_i;
    merge_owed_o     = merge_owed_i;

    // Return entries freed by the RS decoder
    if (entry_free_valid_i && entry_owner_i[entry_free_i] == OWN_RS) begin
      entry_owner_o[entry_free_i]    = OWN_FREE;
      entry_released_o[entry_free_i] = 1'b0;
    end

    // Release the held slot on RS success of its read, or keep it on failure
    if (entry_free_valid_i && held_i && held_wait_i && entry_free_i == held_entry_i) begin
      held_wait_o = 1'b0;
      if (rs_success_i && held_busy_o) begin
        held_drop_o = 1'b1;
      end else if (rs_success_i) begin
        held_o = 1'b0;
        held_drop_o = 1'b0;
        slot_owner_o[held_slot_i] = OWN_FREE;
      end
    end

    // Release on request, or once the slot is out of use
    if (release_held_i && held_i) begin
      if (held_busy_o) begin
        held_drop_o = 1'b1;
      end else begin
        held_o = 1'b0;
        held_wait_o = 1'b0;
        held_drop_o = 1'b0;
        slot_owner_o[held_slot_i] = OWN_FREE;
      end
    end

    // Start the merge of the combining read in its gate
    if (combine_valid_i && !combine_seen_i && !merge_i && held_o && !held_busy_o &&
        newest_found_i && rows_i[newest_row_i].stored && rows_i[newest_row_i].combine) begin
      merge_o = 1'b1;
      merge_source_o = rows_i[newest_row_i].slot;
      merge_row_o = newest_row_i;
      merge_owed_o = 1'b1;
    end

    // Finish the merge, and hand the held slot to a read already waiting for it.
    // A retry judged out of lock drops the hold here as a release request would.
    if (combine_done_i && merge_i) begin
      merge_o = 1'b0;
      held_reads_o = (held_reads_i == 2'd3) ? held_reads_i : held_reads_i + 1'b1;
      if (!merge_owed_i) begin
        slot_owner_o[merge_source_i] = OWN_FREE;
        if (held_drop_i || held_reads_i == 2'd2) begin
          held_o = 1'b0;
          held_wait_o = 1'b0;
          held_drop_o = 1'b0;
          slot_owner_o[held_slot_i] = OWN_FREE;
        end
      end else if (held_drop_i || merge_lost_i) begin
        held_o = 1'b0;
        held_wait_o = 1'b0;
        held_drop_o = 1'b0;
        slot_owner_o[held_slot_i] = OWN_FREE;
        merge_owed_o = 1'b0;
        if (rows_i[merge_row_i].state == ROW_MERGING) begin
          rows_o[merge_row_i].state = ROW_WAITING;
          slot_owner_o[merge_source_i] = OWN_SISO;
        end
      end else if (rows_i[merge_row_i].state == ROW_MERGING) begin
        merge_owed_o = 1'b0;
        held_loop_o = 1'b1;
        rows_o[merge_row_i].state = ROW_WAITING;
        rows_o[merge_row_i].combined = 1'b1;
        rows_o[merge_row_i].reads = held_reads_i + 1'b1;
        rows_o[merge_row_i].slot = held_slot_i;
        slot_owner_o[merge_source_i] = OWN_FREE;
        slot_owner_o[held_slot_i] = OWN_SISO;
      end else begin
        rows_o[merge_row_i].combined = 1'b1;
        rows_o[merge_row_i].reads = held_reads_i + 1'b1;
      end
    end

    // Drop the hold when a retry still arriving is judged out of lock after its merge, and
    // decode that retry alone from its own slot
    if (merge_owed_o && !merge_o && merge_lost_i) begin
      held_o = 1'b0;
      held_wait_o = 1'b0;
      held_drop_o = 1'b0;
      slot_owner_o[held_slot_i] = OWN_FREE;
      merge_owed_o = 1'b0;
      rows_o[merge_row_i].combined = 1'b0;
      rows_o[merge_row_i].reads = '0;
    end
  end

endmodule
