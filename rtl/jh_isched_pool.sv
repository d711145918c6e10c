// Scheduler pool and table search

module jh_isched_pool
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
    input jh_row_t                rows_i       [   ROWS],
    input logic      [RIDX_W-1:0] head_i,
    input logic      [  RIDX_W:0] count_i,
    input jh_owner_e              slot_owner_i [  SLOTS],
    input jh_owner_e              entry_owner_i[ENTRIES],

    output logic [ROWS-1:0] row_live_o,

    // Free counts and the lowest free slot and entry
    output logic     [ SLOT_W:0] free_slots_o,
    output logic     [ENTRY_W:0] free_entries_o,
    output logic                 slot_found_o,
    output jh_slot_t             slot_pick_o,
    output logic                 entry_found_o,
    output jh_entry_t            entry_pick_o,

    // Oldest waiting sector
    output logic              waiting_found_o,
    output logic [RIDX_W-1:0] waiting_row_o
);

  typedef logic [RIDX_W-1:0] row_index_t;
  typedef logic [RIDX_W:0] row_count_t;

  logic [  SLOTS-1:0] slot_free;
  logic [ENTRIES-1:0] entry_free;

  always_comb begin
    row_index_t distance;
    for (int unsigned index = 0; index < ROWS; index++) begin
      distance = row_index_t'(index) - head_i;
      row_live_o[index] = ({1'b0, distance} < count_i);
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      slot_free[index] = (slot_owner_i[index] == OWN_FREE);
    end
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      entry_free[index] = (entry_owner_i[index] == OWN_FREE);
    end
    free_slots_o = (SLOT_W + 1)'($countones(slot_free));
    free_entries_o = (ENTRY_W + 1)'($countones(entry_free));
  end

  // Pick the lowest free slot and entry
  always_comb begin
    slot_found_o  = 1'b0;
    slot_pick_o   = '0;
    entry_found_o = 1'b0;
    entry_pick_o  = '0;
    for (int index = SLOTS - 1; index >= 0; index--) begin
      if (slot_free[index]) begin
        slot_found_o = 1'b1;
        slot_pick_o  = jh_slot_t'(index);
      end
    end
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (entry_free[index]) begin
        entry_found_o = 1'b1;
        entry_pick_o  = jh_entry_t'(index);
      end
    end
  end

  // Find the oldest waiting row
  always_comb begin
    row_index_t position;
    waiting_found_o = 1'b0;
    waiting_row_o   = '0;
    for (int index = ROWS - 1; index >= 0; index--) begin
      position = head_i + row_index_t'(index);
      if (row_count_t'(index) < count_i && rows_i[position].state == ROW_WAITING) begin
        waiting_found_o = 1'b1;
        waiting_row_o   = position;
      end
    end
  end

endmodule
