// Scheduler gate and arrival steps

module jh_isched_arrive
  import jh_pkg::*;
  import jh_isched_pkg::*;
#(
    parameter  jh_build_e   BUILD    = BUILD_LARGE,
    localparam int unsigned SLOTS    = slots(BUILD),
    localparam int unsigned ENTRIES  = entries(BUILD),
    localparam int unsigned ROWS     = table_rows(BUILD),
    localparam int unsigned RIDX_W   = $clog2(ROWS),
    localparam int unsigned ARRIVALS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Read gates and the reports of the sector in its gate
    input logic            rd_start_i,
    // The split bit is not needed here, because both fragments share one row
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_read_sector_t rd_sector_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            rd_fragment_i,
    input logic            window_start_i,
    input logic            sync_valid_i,
    input logic            sync_missed_i,
    input logic            sync_secondary_i,
    input logic            asperity_i,
    input logic            aborted_i,
    input logic            arrival_valid_i,
    input logic            arrival_clean_i,
    input logic            timing_lost_i,
    input logic            hard_first_i,
    input logic            info_first_i,

    // Table as registered and after the held slot steps
    input jh_row_t                rows_q_i     [   ROWS],
    input jh_row_t                rows_i       [   ROWS],
    input logic      [RIDX_W-1:0] head_i,
    input logic      [  RIDX_W:0] count_i,
    input jh_owner_e              slot_owner_i [  SLOTS],
    input jh_owner_e              entry_owner_i[ENTRIES],
    input logic                   slot_found_i,
    input jh_slot_t               slot_pick_i,
    input logic                   entry_found_i,
    input jh_entry_t              entry_pick_i,

    // Sample and decision targets
    output logic      fe_store_o,
    output jh_slot_t  fe_slot_o,
    output jh_entry_t fe_entry_o,
    output logic      hard_store_o,
    output jh_slot_t  hard_slot_o,
    output logic      info_store_o,
    output jh_entry_t info_entry_o,

    // Sector whose gate rose last, which takes the sync result, abort and asperity
    output logic              newest_found_o,
    output logic [RIDX_W-1:0] newest_row_o,

    // Held slot and merge after the held slot steps
    input jh_slot_t              held_slot_q_i,
    input logic     [       1:0] held_reads_q_i,
    input logic                  held_i,
    input logic                  held_wait_i,
    input logic                  held_drop_i,
    input logic                  held_loop_i,
    input logic                  merge_i,
    input logic     [RIDX_W-1:0] merge_row_i,
    input logic                  merge_owed_i,

    // State after these steps, which the loop step continues from
    output jh_row_t   rows_o           [   ROWS],
    output jh_owner_e slot_owner_o     [  SLOTS],
    output jh_owner_e entry_owner_o    [ENTRIES],
    output logic      admit_o,
    output logic      overrun_o,
    output logic      held_o,
    output logic      held_wait_o,
    output logic      held_drop_o,
    output logic      held_loop_o,
    output logic      merge_owed_o,
    output logic      merged_leaves_o,
    output logic      merged_reported_o,
    output jh_entry_t merged_entry_o
);

  `include "jh_assert.svh"

  typedef logic [RIDX_W-1:0] row_index_t;
  typedef logic [RIDX_W:0] row_count_t;

  // Sectors still in arrival, oldest first
  logic       [ARRIVALS-1:0] arrival_pending_q;
  logic       [ARRIVALS-1:0] arrival_pending_d;
  row_index_t                arrival_row_q      [ARRIVALS];
  row_index_t                arrival_row_d      [ARRIVALS];
  logic       [ARRIVALS-1:0] arrival_recorded_q;
  logic       [ARRIVALS-1:0] arrival_recorded_d;

  // Fragments and windows of the sector whose gate rose last, open until it arrives or closes
  logic                      gate_open_q;
  logic                      gate_open_d;
  logic                      gate_split_q;
  logic                      gate_split_d;
  logic                      gate_second_q;
  logic                      gate_second_d;
  logic                      gate_window_q;
  logic                      gate_window_d;

  // Sample target from the gate, decision targets from the first decisions
  logic                      fe_store_q;
  logic                      fe_store_d;
  jh_slot_t                  fe_slot_q;
  jh_slot_t                  fe_slot_d;
  jh_entry_t                 fe_entry_q;
  jh_entry_t                 fe_entry_d;
  logic                      hard_store_q;
  logic                      hard_store_d;
  jh_slot_t                  hard_slot_q;
  logic                      info_store_q;
  logic                      info_store_d;
  jh_entry_t                 info_entry_q;

  // Gate rise of the clock before, whose combine flag comes now
  logic                      start_q;

  assign newest_found_o = gate_open_q && (arrival_pending_q[1] ? arrival_recorded_q[1] :
      (arrival_pending_q[0] && arrival_recorded_q[0]));
  assign newest_row_o = arrival_pending_q[1] ? arrival_row_q[1] : arrival_row_q[0];

  // A gate with no window in its last fragment gives no arrival pulse
  logic gate_closes;
  assign gate_closes = gate_open_q && arrival_pending_q[0] && sync_valid_i &&
      !(gate_window_q || window_start_i) && (!gate_split_q || gate_second_q);

  always_comb begin
    logic       [ARRIVALS-1:0] pending;
    row_index_t                pending_row  [ARRIVALS];
    logic       [ARRIVALS-1:0] recorded;
    row_index_t                row;
    row_index_t                tail;
    logic                      take;
    logic                      position;
    logic                      stored;
    logic                      missed;
    logic                      aborted;
    logic                      clean;
    logic                      merging;
    logic                      gate_arrived;

    rows_o            = rows_i;
    slot_owner_o      = slot_owner_i;
    entry_owner_o     = entry_owner_i;
    admit_o           = 1'b0;
    overrun_o         = 1'b0;
    fe_store_d        = fe_store_q;
    fe_slot_d         = fe_slot_q;
    fe_entry_d        = fe_entry_q;
    hard_store_d      = hard_store_q;
    info_store_d      = info_store_q;
    gate_open_d       = gate_open_q && !gate_closes;
    gate_split_d      = gate_split_q;
    gate_second_d     = gate_second_q;
    gate_window_d     = gate_window_q;
    held_o            = held_i;
    held_wait_o       = held_wait_i;
    held_drop_o       = held_drop_i;
    held_loop_o       = held_loop_i;
    merge_owed_o      = merge_owed_i;
    merged_leaves_o   = 1'b0;
    merged_reported_o = 1'b0;
    merged_entry_o    = '0;
    pending           = arrival_pending_q;
    pending_row       = arrival_row_q;
    recorded          = arrival_recorded_q;
    tail              = '0;
    gate_arrived      = 1'b0;

    // Keep the sync result, gate abort and asperity with the sector in its gate
    if (newest_found_o && rows_q_i[newest_row_o].stored) begin
      if (sync_valid_i && sync_missed_i) begin
        rows_o[newest_row_o].sync_missed = 1'b1;
      end
      if (sync_valid_i && !sync_missed_i) begin
        rows_o[newest_row_o].sync_found = 1'b1;
        rows_o[newest_row_o].secondary_sync = rows_q_i[newest_row_o].secondary_sync |
            sync_secondary_i;
      end
      if (aborted_i) begin
        rows_o[newest_row_o].aborted = 1'b1;
      end
      if (asperity_i) begin
        rows_o[newest_row_o].asperity = 1'b1;
      end
      if (timing_lost_i) begin
        rows_o[newest_row_o].timing_lost = 1'b1;
      end
    end

    // Take the combine flag of the sector whose gate rose in the clock before
    if (start_q && newest_found_o && !flush_i) begin
      rows_o[newest_row_o].combine = rd_sector_i.combine;
    end

    // Follow the fragments and windows of the sector in its gate
    if (window_start_i) gate_window_d = 1'b1;
    if (rd_fragment_i) begin
      gate_second_d = 1'b1;
      gate_window_d = 1'b0;
    end

    // Close the oldest sector at its arrival, then the newest one if its gate had no window.
    // A closed gate counts as aborted unless no mark was found, because it never arrives.
    for (int unsigned step = 0; step < ARRIVALS; step++) begin
      if (step == 0) begin
        take     = arrival_valid_i && pending[0];
        position = 1'b0;
        clean    = arrival_clean_i;
      end else begin
        take = gate_closes && (arrival_pending_q[1] || !arrival_valid_i);
        position = pending[1];
        clean = 1'b0;
      end
      row = pending_row[position];
      stored = take && recorded[position] && rows_q_i[row].stored;
      if (take) begin
        if (!position) begin
          pending[0] = pending[1];
          pending_row[0] = pending_row[1];
          recorded[0] = recorded[1];
        end
        pending[1] = 1'b0;
      end

      // End the front end's store so that the slot has one owner from here
      if (stored && fe_store_q && (fe_slot_q == rows_q_i[row].slot)) begin
        fe_store_d   = 1'b0;
        gate_arrived = 1'b1;
      end
      if (stored && hard_store_q && (hard_slot_q == rows_q_i[row].slot)) begin
        hard_store_d = 1'b0;
      end
      if (stored && info_store_q && (info_entry_q == rows_q_i[row].entry)) begin
        info_store_d = 1'b0;
      end

      missed  = rows_o[row].sync_missed && !rows_o[row].sync_found;
      aborted = rows_o[row].aborted || step != 0;
      merging = merge_owed_o && merge_row_i == row;
      if (stored && (missed || aborted || clean)) begin
        rows_o[row].state = ROW_DONE;
        if (clean && !missed && !aborted) begin
          rows_o[row].exit_reason = EXIT_CLEAN;
          entry_owner_o[rows_q_i[row].entry] = OWN_RS;
          merged_reported_o = merging || rows_o[row].combined;
          merged_entry_o = rows_q_i[row].entry;
        end else begin
          rows_o[row].stored = 1'b0;
          rows_o[row].code = missed ? SC_SYNC_MISSED : SC_ABORTED;
          entry_owner_o[rows_q_i[row].entry] = OWN_FREE;

          // Count an aborted read whose merge still runs among the held reads. One that lost
          // lock leaves alone with no reads and drops the hold at the merge end.
          if (merging && merge_i) begin
            rows_o[row].combined = ~rows_o[row].timing_lost;
            rows_o[row].reads = rows_o[row].timing_lost ? '0 : held_reads_q_i + 1'b1;
            held_drop_o = held_drop_o || rows_o[row].timing_lost;
          end
        end
        if (merging && merge_i) begin
          slot_owner_o[rows_q_i[row].slot] = OWN_MERGE;
          merge_owed_o = 1'b0;
        end else begin
          slot_owner_o[rows_q_i[row].slot] = OWN_FREE;
          merge_owed_o = merge_owed_o && !merging;
          merged_leaves_o = merged_leaves_o || merging;
        end
      end else if (stored && merging && merge_i) begin
        rows_o[row].state = ROW_MERGING;
        slot_owner_o[rows_q_i[row].slot] = OWN_MERGE;
        entry_owner_o[rows_q_i[row].entry] = OWN_DEC;
      end else if (stored && merging && rows_o[row].combined && !held_drop_o) begin
        rows_o[row].state = ROW_WAITING;
        rows_o[row].slot = held_slot_q_i;
        slot_owner_o[rows_q_i[row].slot] = OWN_FREE;
        slot_owner_o[held_slot_q_i] = OWN_SISO;
        entry_owner_o[rows_q_i[row].entry] = OWN_DEC;
        merge_owed_o = 1'b0;
        held_loop_o = 1'b1;
      end else if (stored) begin
        rows_o[row].state = ROW_WAITING;
        rows_o[row].combined = 1'b0;
        rows_o[row].reads = '0;
        slot_owner_o[rows_q_i[row].slot] = OWN_SISO;
        entry_owner_o[rows_q_i[row].entry] = OWN_DEC;
        if (merging) begin
          merge_owed_o = 1'b0;
          if (held_drop_o && held_o) begin
            held_o = 1'b0;
            held_wait_o = 1'b0;
            held_drop_o = 1'b0;
            slot_owner_o[held_slot_q_i] = OWN_FREE;
          end
        end
      end
    end

    // Admit a sector at the read gate
    if (rd_start_i) begin
      gate_open_d   = 1'b1;
      gate_split_d  = rd_sector_i.split;
      gate_second_d = 1'b0;
      gate_window_d = 1'b0;

      // Close an arrival that never came as aborted
      if (pending[1]) begin
        row = pending_row[0];
        stored = recorded[0] && rows_q_i[row].stored;
        pending[0] = 1'b1;
        pending_row[0] = pending_row[1];
        recorded[0] = recorded[1];
        pending[1] = 1'b0;
        if (stored) begin
          merging = merge_owed_o && merge_row_i == row;
          rows_o[row].state = ROW_DONE;
          rows_o[row].stored = 1'b0;
          rows_o[row].code = SC_ABORTED;
          if (merging && merge_i) begin
            rows_o[row].combined = ~rows_o[row].timing_lost;
            rows_o[row].reads = rows_o[row].timing_lost ? '0 : held_reads_q_i + 1'b1;
            held_drop_o = held_drop_o || rows_o[row].timing_lost;
          end
          slot_owner_o[rows_q_i[row].slot] = (merging && merge_i) ? OWN_MERGE : OWN_FREE;
          entry_owner_o[rows_q_i[row].entry] = OWN_FREE;
          merged_leaves_o = merged_leaves_o || (merging && !merge_i);
          merge_owed_o = merge_owed_o && !merging;
          if (hard_store_q && hard_slot_q == rows_q_i[row].slot) hard_store_d = 1'b0;
          if (info_store_q && info_entry_q == rows_q_i[row].entry) info_store_d = 1'b0;
        end
      end

      fe_store_d = 1'b0;
      if (count_i < row_count_t'(ROWS)) begin
        tail = row_index_t'(head_i + row_index_t'(count_i));
        rows_o[tail] = '0;
        rows_o[tail].tag = rd_sector_i.tag;
        rows_o[tail].lba = rd_sector_i.lba;
        rows_o[tail].pset = rd_sector_i.pset;
        rows_o[tail].extended = rd_sector_i.extended;
        rows_o[tail].combine = 1'b0;
        rows_o[tail].code = SC_OK;
        if (slot_found_i && entry_found_i) begin
          rows_o[tail].state = ROW_ARRIVING;
          rows_o[tail].stored = 1'b1;
          rows_o[tail].slot = slot_pick_i;
          rows_o[tail].entry = entry_pick_i;
          slot_owner_o[slot_pick_i] = OWN_FE;
          entry_owner_o[entry_pick_i] = OWN_FE;
          fe_store_d = 1'b1;
          fe_slot_d = slot_pick_i;
          fe_entry_d = entry_pick_i;
        end else begin
          rows_o[tail].state = ROW_DONE;
          rows_o[tail].code = SC_OVERRUN;
          overrun_o = 1'b1;
        end
        admit_o = 1'b1;
      end else begin
        overrun_o = 1'b1;
      end

      // Queue the arrival, which comes even for a sector with no row
      if (pending[0]) begin
        pending[1] = 1'b1;
        pending_row[1] = tail;
        recorded[1] = (count_i < row_count_t'(ROWS));
      end else begin
        pending[0] = 1'b1;
        pending_row[0] = tail;
        recorded[0] = (count_i < row_count_t'(ROWS));
      end
    end

    arrival_pending_d  = pending;
    arrival_row_d      = pending_row;
    arrival_recorded_d = recorded;

    // Move the decision targets to the sector in the gate at its first decisions.
    // An arrival in the same clock wins, so the target never outlives its owner.
    if (hard_first_i) hard_store_d = fe_store_q && !gate_arrived;
    if (info_first_i) info_store_d = fe_store_q && !gate_arrived;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_pending_q  <= '0;
      arrival_recorded_q <= '0;
      for (int unsigned index = 0; index < ARRIVALS; index++) begin
        arrival_row_q[index] <= '0;
      end
      gate_open_q   <= 1'b0;
      gate_split_q  <= 1'b0;
      gate_second_q <= 1'b0;
      gate_window_q <= 1'b0;
      fe_store_q    <= 1'b0;
      fe_slot_q     <= '0;
      fe_entry_q    <= '0;
      hard_store_q  <= 1'b0;
      hard_slot_q   <= '0;
      info_store_q  <= 1'b0;
      info_entry_q  <= '0;
      start_q       <= 1'b0;
    end else begin
      start_q            <= rd_start_i && !flush_i;
      arrival_pending_q  <= flush_i ? '0 : arrival_pending_d;
      arrival_row_q      <= arrival_row_d;
      arrival_recorded_q <= arrival_recorded_d;
      gate_open_q        <= gate_open_d && !flush_i;
      gate_split_q       <= gate_split_d;
      gate_second_q      <= gate_second_d;
      gate_window_q      <= gate_window_d;
      fe_store_q         <= fe_store_d && !flush_i;
      fe_slot_q          <= fe_slot_d;
      fe_entry_q         <= fe_entry_d;
      hard_store_q       <= hard_store_d && !flush_i;
      info_store_q       <= info_store_d && !flush_i;
      if (hard_first_i) hard_slot_q <= fe_slot_q;
      if (info_first_i) info_entry_q <= fe_entry_q;
    end
  end

  // The first block of a sector goes to the new target in its own clock
  assign fe_store_o   = fe_store_q;
  assign fe_slot_o    = fe_slot_q;
  assign fe_entry_o   = fe_entry_q;
  assign hard_store_o = hard_first_i ? fe_store_q : hard_store_q;
  assign hard_slot_o  = hard_first_i ? fe_slot_q : hard_slot_q;
  assign info_store_o = info_first_i ? fe_store_q : info_store_q;
  assign info_entry_o = info_first_i ? fe_entry_q : info_entry_q;

  `JH_COVER(GateWithoutWindow_C, clk_i, rst_ni, gate_closes && newest_found_o)
  // Cover a split sector with one fragment missed
  logic split_one_missed;
  assign split_one_missed = sync_valid_i && newest_found_o && gate_split_q && gate_second_q &&
      (sync_missed_i ? rows_q_i[newest_row_o].sync_found : rows_q_i[newest_row_o].sync_missed);
  `JH_COVER(SplitOneFragmentMissed_C, clk_i, rst_ni, split_one_missed)

endmodule
