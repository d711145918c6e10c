// Scheduler ownership checks

module jh_isched_check
  import jh_pkg::*;
  import jh_isched_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned SLOTS = slots(BUILD),
    localparam int unsigned ENTRIES = entries(BUILD),
    localparam int unsigned ROWS = table_rows(BUILD),
    localparam int unsigned RIDX_W = $clog2(ROWS),
    localparam int unsigned PAIR = 2
) (
    input jh_pset_t psets_i[PSETS],

    // Sector table and owners as registered
    input jh_row_t                 rows_i          [    ROWS],
    input logic      [   ROWS-1:0] row_live_i,
    input jh_owner_e               slot_owner_i    [   SLOTS],
    input jh_owner_e               entry_owner_i   [ ENTRIES],
    input logic      [ENTRIES-1:0] entry_released_i,
    input jh_owner_e               context_owner_i [CONTEXTS],
    input logic      [   PAIR-1:0] active_i,
    input logic      [ RIDX_W-1:0] active_row_i    [    PAIR],

    // Held slot and merge
    input logic                  held_i,
    input jh_slot_t              held_slot_i,
    input logic                  held_loop_i,
    input logic                  merge_i,
    input logic                  merge_owed_i,
    input jh_slot_t              merge_source_i,
    input logic     [RIDX_W-1:0] merge_row_i,

    output logic ownership_ok_o,
    output logic budget_ok_o
);

  logic [SLOTS-1:0] slot_ok;
  logic [ENTRIES-1:0] entry_ok;
  logic [CONTEXTS-1:0] context_ok;
  logic pair_ok;
  logic held_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic [1:0] holders;
      jh_owner_e expected;
      holders  = 0;
      expected = OWN_FREE;
      for (int unsigned index = 0; index < ROWS; index++) begin
        if (row_live_i[index] && rows_i[index].stored && rows_i[index].state != ROW_DONE &&
            rows_i[index].slot == jh_slot_t'(slot)) begin
          holders = (holders == 2'd3) ? holders : holders + 1'b1;
          unique case (rows_i[index].state)
            ROW_ARRIVING: expected = OWN_FE;
            ROW_MERGING: expected = OWN_MERGE;
            default: expected = OWN_SISO;
          endcase
        end
      end

      // Count the held slot outside the loop and a merge source whose read has closed
      if (held_i && !held_loop_i && held_slot_i == jh_slot_t'(slot)) begin
        holders  = (holders == 2'd3) ? holders : holders + 1'b1;
        expected = OWN_HELD;
      end
      if (merge_i && !merge_owed_i && merge_source_i == jh_slot_t'(slot)) begin
        holders  = (holders == 2'd3) ? holders : holders + 1'b1;
        expected = OWN_MERGE;
      end
      slot_ok[slot] = (holders <= 2'd1) && (slot_owner_i[slot] == expected);
    end

    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      logic [1:0] holders;
      jh_owner_e expected;
      holders  = {1'b0, entry_released_i[entry]};
      expected = entry_released_i[entry] ? OWN_RS : OWN_FREE;
      for (int unsigned index = 0; index < ROWS; index++) begin
        if (row_live_i[index] && rows_i[index].stored &&
            rows_i[index].entry == jh_entry_t'(entry)) begin
          holders = (holders == 2'd3) ? holders : holders + 1'b1;
          unique case (rows_i[index].state)
            ROW_ARRIVING: expected = OWN_FE;
            ROW_DONE: expected = OWN_RS;
            default: expected = OWN_DEC;
          endcase
        end
      end
      entry_ok[entry] = (holders <= 2'd1) && (entry_owner_i[entry] == expected);
    end

    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      logic [1:0] holders;
      jh_owner_e expected;
      holders  = 0;
      expected = OWN_FREE;
      for (int unsigned position = 0; position < PAIR; position++) begin
        if (active_i[position] && rows_i[active_row_i[position]].llr_context == jh_ctx_t'(ctx)) begin
          holders  = (holders == 2'd3) ? holders : holders + 1'b1;
          expected = rows_i[active_row_i[position]].next_dec ? OWN_DEC : OWN_SISO;
        end
      end
      context_ok[ctx] = (holders <= 2'd1) && (context_owner_i[ctx] == expected);
    end

    pair_ok = (!active_i[1] || active_i[0]) &&
        (!active_i[0] || (row_live_i[active_row_i[0]] && rows_i[active_row_i[0]].state == ROW_ACTIVE)) &&
        (!active_i[1] || (row_live_i[active_row_i[1]] && rows_i[active_row_i[1]].state == ROW_ACTIVE &&
                        active_row_i[1] != active_row_i[0]));
    ownership_ok_o = (&slot_ok) && (&entry_ok) && (&context_ok) && pair_ok && held_ok;
  end

  // The held slot is in the loop exactly while a combined read there names it, and a merge
  // owed to a read belongs to a read still arriving or merging
  always_comb begin
    logic [1:0] users;
    users = '0;
    for (int unsigned index = 0; index < ROWS; index++) begin
      if (row_live_i[index] && rows_i[index].combined &&
          (rows_i[index].state == ROW_WAITING || rows_i[index].state == ROW_ACTIVE)) begin
        users = (users == 2'd3) ? users : users + 1'b1;
        if (!held_i || rows_i[index].slot != held_slot_i) users = 2'd3;
      end
    end
    held_ok = (users == {1'b0, held_loop_i}) && (!held_loop_i || held_i) &&
        (!merge_i || held_i) && (!merge_owed_i || (row_live_i[merge_row_i] &&
        (rows_i[merge_row_i].state == ROW_ARRIVING || rows_i[merge_row_i].state == ROW_MERGING)));
  end

  // Iteration bound of every live sector
  always_comb begin
    budget_ok_o = 1'b1;
    for (int unsigned index = 0; index < ROWS; index++) begin
      if (row_live_i[index] && !rows_i[index].extended &&
          rows_i[index].iterations > jh_iter_t'(1) &&
          rows_i[index].iterations > psets_i[rows_i[index].pset].max_iterations) begin
        budget_ok_o = 1'b0;
      end
    end
  end

endmodule
