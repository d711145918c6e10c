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
    input  logic            sync_valid_i,
    input  logic            sync_missed_i,
    input  logic            sync_secondary_i,
    input  logic            asperity_i,
    input  logic            aborted_i,
    input  logic            arrival_valid_i,
    input  logic            arrival_clean_i,
    output logic            fe_store_o,
    output jh_slot_t        fe_slot_o,
    output jh_entry_t       fe_entry_o,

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

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned SLOTS = slots(BUILD);
  localparam int unsigned ENTRIES = entries(BUILD);
  localparam int unsigned ROWS = table_rows(BUILD);
  localparam int unsigned RIDX_W = $clog2(ROWS);
  localparam int unsigned SISO_LENGTH = siso_clocks(BUILD);
  localparam int unsigned DEC_LENGTH = dec_clocks(BUILD);
  localparam int unsigned SLOT_AGE = slot_stop_age(BUILD);
  localparam int unsigned ENTRY_AGE = entry_stop_age(BUILD);
  localparam int unsigned ARRIVALS = 2;
  localparam int unsigned PAIR = 2;

  typedef logic [RIDX_W-1:0] row_index_t;
  typedef logic [RIDX_W:0] row_count_t;
  typedef logic [ITER_W:0] budget_t;

  // Sector table
  jh_row_t                       rows_q             [    ROWS];
  jh_row_t                       rows_d             [    ROWS];
  row_index_t                    head_q;
  row_index_t                    head_d;
  row_count_t                    count_q;
  row_count_t                    count_d;
  logic           [    ROWS-1:0] row_live;

  // Owners
  jh_owner_e                     slot_owner_q       [   SLOTS];
  jh_owner_e                     slot_owner_d       [   SLOTS];
  jh_owner_e                     entry_owner_q      [ ENTRIES];
  jh_owner_e                     entry_owner_d      [ ENTRIES];
  jh_owner_e                     context_owner_q    [CONTEXTS];
  jh_owner_e                     context_owner_d    [CONTEXTS];
  logic           [ ENTRIES-1:0] entry_released_q;
  logic           [ ENTRIES-1:0] entry_released_d;

  // Sectors still in arrival, oldest first
  logic           [ARRIVALS-1:0] arrival_pending_q;
  logic           [ARRIVALS-1:0] arrival_pending_d;
  row_index_t                    arrival_row_q      [ARRIVALS];
  row_index_t                    arrival_row_d      [ARRIVALS];
  logic           [ARRIVALS-1:0] arrival_recorded_q;
  logic           [ARRIVALS-1:0] arrival_recorded_d;

  // Active pair, older first
  logic           [    PAIR-1:0] active_q;
  logic           [    PAIR-1:0] active_d;
  row_index_t                    active_row_q       [    PAIR];
  row_index_t                    active_row_d       [    PAIR];

  // Loop control
  jh_loop_state_e                loop_state_q;
  jh_loop_state_e                loop_state_d;
  logic           [ TIMER_W-1:0] timer_q;
  logic           [ TIMER_W-1:0] timer_d;
  logic                          siso_run_q;
  logic                          siso_run_d;
  logic                          dec_run_q;
  logic                          dec_run_d;
  logic                          siso_position_q;
  logic                          siso_position_d;
  logic                          dec_position_q;
  logic                          dec_position_d;
  logic                          siso_pending_q;
  logic                          siso_pending_d;
  logic                          dec_pending_q;
  logic                          dec_pending_d;
  jh_dec_result_t                result_q;
  jh_dec_result_t                result_d;
  logic           [   AGE_W-1:0] age_q;
  logic           [   AGE_W-1:0] age_d;

  // Outputs held in registers
  logic                          siso_valid_q;
  logic                          siso_valid_d;
  jh_siso_cmd_t                  siso_cmd_q;
  jh_siso_cmd_t                  siso_cmd_d;
  logic                          dec_valid_q;
  logic                          dec_valid_d;
  jh_dec_cmd_t                   dec_cmd_q;
  jh_dec_cmd_t                   dec_cmd_d;
  logic                          fe_store_q;
  logic                          fe_store_d;
  jh_slot_t                      fe_slot_q;
  jh_slot_t                      fe_slot_d;
  jh_entry_t                     fe_entry_q;
  jh_entry_t                     fe_entry_d;
  logic           [  EVENTS-1:0] events_q;
  logic           [  EVENTS-1:0] events_d;

  // Free resources as registered
  logic           [   SLOTS-1:0] slot_free;
  logic           [ ENTRIES-1:0] entry_free;
  logic           [CONTEXTS-1:0] context_free;
  logic           [    SLOT_W:0] free_slots;
  logic           [   ENTRY_W:0] free_entries;
  logic           [   ENTRY_W:0] headroom;
  logic                          slot_found;
  jh_slot_t                      slot_pick;
  logic                          entry_found;
  jh_entry_t                     entry_pick;

  // Oldest waiting sector
  logic                          waiting_found;
  row_index_t                    waiting_row;

  // Sector whose gate rose last, which takes the sync result, abort and asperity
  logic                          newest_found;
  row_index_t                    newest_row;

  always_comb begin
    row_index_t distance;
    for (int unsigned index = 0; index < ROWS; index++) begin
      distance = row_index_t'(index) - head_q;
      row_live[index] = ({1'b0, distance} < count_q);
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < SLOTS; index++) begin
      slot_free[index] = (slot_owner_q[index] == OWN_FREE);
    end
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      entry_free[index] = (entry_owner_q[index] == OWN_FREE);
    end
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      context_free[index] = (context_owner_q[index] == OWN_FREE);
    end
    free_slots = (SLOT_W + 1)'($countones(slot_free));
    free_entries = (ENTRY_W + 1)'($countones(entry_free));
    headroom     = ((ENTRY_W + 1)'(free_slots) < free_entries) ? (ENTRY_W + 1)'(free_slots) :
        free_entries;
  end

  // Pick the lowest free slot and entry
  always_comb begin
    slot_found  = 1'b0;
    slot_pick   = '0;
    entry_found = 1'b0;
    entry_pick  = '0;
    for (int index = SLOTS - 1; index >= 0; index--) begin
      if (slot_free[index]) begin
        slot_found = 1'b1;
        slot_pick  = jh_slot_t'(index);
      end
    end
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (entry_free[index]) begin
        entry_found = 1'b1;
        entry_pick  = jh_entry_t'(index);
      end
    end
  end

  // Find the oldest waiting row
  always_comb begin
    row_index_t position;
    waiting_found = 1'b0;
    waiting_row   = '0;
    for (int index = ROWS - 1; index >= 0; index--) begin
      position = head_q + row_index_t'(index);
      if (row_count_t'(index) < count_q && rows_q[position].state == ROW_WAITING) begin
        waiting_found = 1'b1;
        waiting_row   = position;
      end
    end
  end

  // Budget of the sector that just finished a decoder pass
  function automatic budget_t sector_budget(jh_iter_t max_iterations, logic older,
                                            logic alone_extended, logic [ENTRY_W:0] free_headroom);
    budget_t full;
    budget_t half;
    full = (max_iterations == '0) ? budget_t'(1) : budget_t'(max_iterations);
    half = (full > budget_t'(1)) ? (full >> 1) : budget_t'(1);
    if (alone_extended) begin
      return budget_t'(EXTENDED_BUDGET);
    end else if (older || free_headroom >= (ENTRY_W + 1)'(YOUNG_HEADROOM)) begin
      return full;
    end
    return half;
  endfunction

  assign newest_found = arrival_pending_q[1] ? arrival_recorded_q[1] :
      (arrival_pending_q[0] && arrival_recorded_q[0]);
  assign newest_row = arrival_pending_q[1] ? arrival_row_q[1] : arrival_row_q[0];

  always_comb begin
    logic       [ARRIVALS-1:0] pending;
    row_index_t                pending_row    [ARRIVALS];
    logic       [ARRIVALS-1:0] recorded;
    row_index_t                row;
    row_index_t                tail;
    logic       [    PAIR-1:0] pair;
    row_index_t                pair_row       [    PAIR];
    logic       [    PAIR-1:0] pair_next_dec;
    logic                      issue_siso;
    logic                      issue_dec;
    logic                      siso_at;
    logic                      dec_at;
    logic                      join_at;
    jh_ctx_t                   join_context;
    budget_t                   budget;
    budget_t                   passes;
    logic                      older;
    logic                      leave;
    logic                      arrival_stored;
    logic                      missed;

    rows_d             = rows_q;
    head_d             = head_q;
    count_d            = count_q;
    slot_owner_d       = slot_owner_q;
    entry_owner_d      = entry_owner_q;
    context_owner_d    = context_owner_q;
    entry_released_d   = entry_released_q;
    arrival_pending_d  = arrival_pending_q;
    arrival_row_d      = arrival_row_q;
    arrival_recorded_d = arrival_recorded_q;
    active_d           = active_q;
    active_row_d       = active_row_q;
    loop_state_d       = loop_state_q;
    timer_d            = timer_q;
    siso_run_d         = siso_run_q;
    dec_run_d          = dec_run_q;
    siso_position_d    = siso_position_q;
    dec_position_d     = dec_position_q;
    siso_pending_d     = siso_pending_q;
    dec_pending_d      = dec_pending_q;
    result_d           = result_q;
    age_d              = (age_q == AGE_W'(AGE_MAX)) ? age_q : age_q + 1'b1;
    siso_valid_d       = siso_valid_q;
    siso_cmd_d         = siso_cmd_q;
    dec_valid_d        = dec_valid_q;
    dec_cmd_d          = dec_cmd_q;
    fe_store_d         = fe_store_q;
    fe_slot_d          = fe_slot_q;
    fe_entry_d         = fe_entry_q;
    events_d           = '0;
    pending            = arrival_pending_q;
    pending_row        = arrival_row_q;
    recorded           = arrival_recorded_q;
    row                = '0;
    tail               = '0;
    pair               = active_q;
    pair_row           = active_row_q;
    pair_next_dec      = '0;
    issue_siso         = 1'b0;
    issue_dec          = 1'b0;
    siso_at            = 1'b0;
    dec_at             = 1'b0;
    join_at            = 1'b0;
    join_context       = '0;
    budget             = '0;
    passes             = '0;
    older              = 1'b0;
    leave              = 1'b0;
    arrival_stored     = 1'b0;
    missed             = 1'b0;

    // Return entries freed by the RS decoder
    if (entry_free_valid_i && entry_owner_q[entry_free_i] == OWN_RS) begin
      entry_owner_d[entry_free_i]    = OWN_FREE;
      entry_released_d[entry_free_i] = 1'b0;
    end

    // Hand the head sector to the RS decoder
    if (release_valid_o && release_ready_i) begin
      head_d  = head_q + 1'b1;
      count_d = count_d - 1'b1;
      if (rows_q[head_q].stored) begin
        entry_released_d[rows_q[head_q].entry] = 1'b1;
      end
    end

    // Keep the sync result, gate abort and asperity with the sector in its gate
    if (newest_found && rows_q[newest_row].stored) begin
      if (sync_valid_i && sync_missed_i) begin
        rows_d[newest_row].sync_missed = 1'b1;
      end
      if (sync_valid_i && !sync_missed_i) begin
        rows_d[newest_row].sync_found = 1'b1;
        rows_d[newest_row].secondary_sync = rows_q[newest_row].secondary_sync | sync_secondary_i;
      end
      if (aborted_i) begin
        rows_d[newest_row].aborted = 1'b1;
      end
      if (asperity_i) begin
        rows_d[newest_row].asperity = 1'b1;
      end
    end

    // Close the oldest sector in arrival
    if (arrival_valid_i && pending[0]) begin
      row = pending_row[0];
      arrival_stored = recorded[0] && rows_q[row].stored;
      pending[0] = pending[1];
      pending_row[0] = pending_row[1];
      recorded[0] = recorded[1];
      pending[1] = 1'b0;

      // End the front end's store so that the slot has one owner from here
      if (arrival_stored && fe_store_q && (fe_slot_q == rows_q[row].slot)) begin
        fe_store_d = 1'b0;
      end
      if (arrival_stored) begin
        missed = rows_d[row].sync_missed && !rows_d[row].sync_found;
        if (missed || rows_d[row].aborted) begin
          rows_d[row].state = ROW_DONE;
          rows_d[row].stored = 1'b0;
          rows_d[row].code = missed ? SC_SYNC_MISSED : SC_ABORTED;
          slot_owner_d[rows_q[row].slot] = OWN_FREE;
          entry_owner_d[rows_q[row].entry] = OWN_FREE;
        end else if (arrival_clean_i) begin
          rows_d[row].state = ROW_DONE;
          rows_d[row].exit_reason = EXIT_CLEAN;
          slot_owner_d[rows_q[row].slot] = OWN_FREE;
          entry_owner_d[rows_q[row].entry] = OWN_RS;
        end else begin
          rows_d[row].state = ROW_WAITING;
          slot_owner_d[rows_q[row].slot] = OWN_SISO;
          entry_owner_d[rows_q[row].entry] = OWN_DEC;
        end
      end
    end

    // Admit a sector at the read gate
    if (rd_start_i) begin
      age_d = AGE_W'(1);

      // Close an arrival that never came as aborted
      if (pending[1]) begin
        row = pending_row[0];
        arrival_stored = recorded[0] && rows_q[row].stored;
        pending[0] = 1'b1;
        pending_row[0] = pending_row[1];
        recorded[0] = recorded[1];
        pending[1] = 1'b0;
        if (arrival_stored) begin
          rows_d[row].state = ROW_DONE;
          rows_d[row].stored = 1'b0;
          rows_d[row].code = SC_ABORTED;
          slot_owner_d[rows_q[row].slot] = OWN_FREE;
          entry_owner_d[rows_q[row].entry] = OWN_FREE;
        end
      end

      fe_store_d = 1'b0;
      if (count_q < row_count_t'(ROWS)) begin
        tail = row_index_t'(head_q + row_index_t'(count_q));
        rows_d[tail] = '0;
        rows_d[tail].tag = rd_sector_i.tag;
        rows_d[tail].lba = rd_sector_i.lba;
        rows_d[tail].pset = rd_sector_i.pset;
        rows_d[tail].extended = rd_sector_i.extended;
        rows_d[tail].code = SC_OK;
        if (slot_found && entry_found) begin
          rows_d[tail].state = ROW_ARRIVING;
          rows_d[tail].stored = 1'b1;
          rows_d[tail].slot = slot_pick;
          rows_d[tail].entry = entry_pick;
          slot_owner_d[slot_pick] = OWN_FE;
          entry_owner_d[entry_pick] = OWN_FE;
          fe_store_d = 1'b1;
          fe_slot_d = slot_pick;
          fe_entry_d = entry_pick;
        end else begin
          rows_d[tail].state = ROW_DONE;
          rows_d[tail].code = SC_OVERRUN;
          events_d[EV_OVERRUN] = 1'b1;
        end
        count_d = count_d + 1'b1;
      end else begin
        events_d[EV_OVERRUN] = 1'b1;
      end

      // Queue the arrival, which comes even for a sector with no row
      if (pending[0]) begin
        pending[1] = 1'b1;
        pending_row[1] = tail;
        recorded[1] = (count_q < row_count_t'(ROWS));
      end else begin
        pending[0] = 1'b1;
        pending_row[0] = tail;
        recorded[0] = (count_q < row_count_t'(ROWS));
      end
    end

    arrival_pending_d = pending;
    arrival_row_d = pending_row;
    arrival_recorded_d = recorded;

    // Command handshakes and pass completion
    if (siso_valid_q && siso_cmd_ready_i) begin
      siso_valid_d = 1'b0;
    end
    if (dec_valid_q && dec_cmd_ready_i) begin
      dec_valid_d = 1'b0;
    end
    if (siso_done_i) begin
      siso_pending_d = 1'b0;
    end
    if (dec_done_i) begin
      dec_pending_d = 1'b0;
      result_d = dec_result_i;
    end

    unique case (loop_state_q)
      LOOP_OPEN: begin
        // Let the oldest waiting sector join the pair
        if (!active_q[PAIR-1] && waiting_found) begin
          join_at = active_q[0];
          join_context = context_free[0] ? jh_ctx_t'(0) : jh_ctx_t'(1);
          pair[join_at] = 1'b1;
          pair_row[join_at] = waiting_row;
          rows_d[waiting_row].state = ROW_ACTIVE;
          rows_d[waiting_row].llr_context = join_context;
          rows_d[waiting_row].next_dec = 1'b0;
          rows_d[waiting_row].iterations = '0;
          context_owner_d[join_context] = OWN_SISO;
        end
        for (int unsigned index = 0; index < PAIR; index++) begin
          pair_next_dec[index] = rows_d[pair_row[index]].next_dec;
        end
        active_d = pair;
        active_row_d = pair_row;

        // Older sector first, younger on the other unit
        if (pair[0]) begin
          issue_siso = !pair_next_dec[0];
          issue_dec  = pair_next_dec[0];
          if (pair[1] && pair_next_dec[1] != pair_next_dec[0]) begin
            issue_siso = 1'b1;
            issue_dec = 1'b1;
            siso_at = pair_next_dec[0];
            dec_at = !pair_next_dec[0];
          end
        end

        if (issue_siso) begin
          row = pair_row[siso_at];
          siso_valid_d = 1'b1;
          siso_pending_d = 1'b1;
          siso_cmd_d.slot = rows_d[row].slot;
          siso_cmd_d.llr_context = rows_d[row].llr_context;
          siso_cmd_d.pset = rows_d[row].pset;
          siso_cmd_d.iteration = rows_d[row].iterations;
        end
        if (issue_dec) begin
          row = pair_row[dec_at];
          dec_valid_d = 1'b1;
          dec_pending_d = 1'b1;
          dec_cmd_d.llr_context = rows_d[row].llr_context;
          dec_cmd_d.entry = rows_d[row].entry;
          dec_cmd_d.pset = rows_d[row].pset;
          dec_cmd_d.iteration = rows_d[row].iterations;
          dec_cmd_d.first = (rows_d[row].iterations == '0);
          dec_cmd_d.final_pass = 1'b1;
        end
        if (issue_siso || issue_dec) begin
          siso_run_d = issue_siso;
          dec_run_d = issue_dec;
          siso_position_d = siso_at;
          dec_position_d = dec_at;
          timer_d = issue_siso ? TIMER_W'(SISO_LENGTH - 1) : TIMER_W'(DEC_LENGTH - 1);
          loop_state_d = LOOP_RUN;
        end
      end

      LOOP_RUN: begin
        if (timer_q != '0) begin
          timer_d = timer_q - 1'b1;
        end
        if (timer_q == '0 && (!siso_pending_q || siso_done_i) &&
            (!dec_pending_q || dec_done_i)) begin
          loop_state_d = LOOP_CLOSE;
        end
      end

      LOOP_CLOSE: begin
        loop_state_d = LOOP_OPEN;

        // SISO pass done, decoder next
        if (siso_run_q) begin
          row = active_row_q[siso_position_q];
          rows_d[row].next_dec = 1'b1;
          context_owner_d[rows_q[row].llr_context] = OWN_DEC;
        end

        // Decoder pass done, decide whether the sector leaves
        if (dec_run_q) begin
          row = active_row_q[dec_position_q];
          older = (dec_position_q == 1'b0);
          passes = budget_t'(rows_q[row].iterations) + 1'b1;
          budget = sector_budget(
            psets_i[rows_q[row].pset].max_iterations,
            older,
            rows_q[row].extended && count_q == row_count_t'(1),
            headroom
          );
          rows_d[row].iterations = (passes > budget_t'(EXTENDED_BUDGET)) ?
              jh_iter_t'(EXTENDED_BUDGET) : jh_iter_t'(passes);
          rows_d[row].unsatisfied = result_q.unsatisfied;
          leave = 1'b1;
          if (result_q.converged) begin
            rows_d[row].exit_reason = EXIT_CONVERGED;
          end else if (result_q.stalled) begin
            rows_d[row].exit_reason = EXIT_STALLED;
            events_d[EV_STALLED] = 1'b1;
          end else if (passes >= budget) begin
            rows_d[row].exit_reason = EXIT_STOPPED;
            rows_d[row].budget_hit  = 1'b1;
          end else if (older && ((free_slots == '0 && age_q > AGE_W'(SLOT_AGE)) ||
                                 (free_entries == '0 && age_q > AGE_W'(ENTRY_AGE)))) begin
            rows_d[row].exit_reason  = EXIT_STOPPED;
            events_d[EV_FORCED_STOP] = 1'b1;
          end else begin
            leave = 1'b0;
          end

          if (leave) begin
            rows_d[row].state = ROW_DONE;
            rows_d[row].code = SC_OK;
            slot_owner_d[rows_q[row].slot] = OWN_FREE;
            entry_owner_d[rows_q[row].entry] = OWN_RS;
            context_owner_d[rows_q[row].llr_context] = OWN_FREE;
            if (older) begin
              active_d[0] = active_q[1];
              active_row_d[0] = active_row_q[1];
            end
            active_d[1] = 1'b0;
          end else begin
            rows_d[row].next_dec = 1'b0;
            context_owner_d[rows_q[row].llr_context] = OWN_SISO;
          end
        end
      end

      default: begin
        loop_state_d = LOOP_OPEN;
      end
    endcase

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
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        context_owner_d[index] = OWN_FREE;
      end
      entry_released_d = '0;
      arrival_pending_d = '0;
      active_d = '0;
      loop_state_d = LOOP_OPEN;
      timer_d = '0;
      siso_run_d = 1'b0;
      dec_run_d = 1'b0;
      siso_pending_d = 1'b0;
      dec_pending_d = 1'b0;
      siso_valid_d = 1'b0;
      dec_valid_d = 1'b0;
      fe_store_d = 1'b0;
      age_d = AGE_W'(AGE_MAX);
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
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        context_owner_q[index] <= OWN_FREE;
      end
      entry_released_q   <= '0;
      arrival_pending_q  <= '0;
      arrival_recorded_q <= '0;
      for (int unsigned index = 0; index < ARRIVALS; index++) begin
        arrival_row_q[index] <= '0;
      end
      active_q <= '0;
      for (int unsigned index = 0; index < PAIR; index++) begin
        active_row_q[index] <= '0;
      end
      loop_state_q <= LOOP_OPEN;
      timer_q <= '0;
      siso_run_q <= 1'b0;
      dec_run_q <= 1'b0;
      siso_position_q <= 1'b0;
      dec_position_q <= 1'b0;
      siso_pending_q <= 1'b0;
      dec_pending_q <= 1'b0;
      result_q <= '0;
      age_q <= AGE_W'(AGE_MAX);
      siso_valid_q <= 1'b0;
      siso_cmd_q <= '0;
      dec_valid_q <= 1'b0;
      dec_cmd_q <= '0;
      fe_store_q <= 1'b0;
      fe_slot_q <= '0;
      fe_entry_q <= '0;
      events_q <= '0;
    end else begin
      rows_q <= rows_d;
      head_q <= head_d;
      count_q <= count_d;
      slot_owner_q <= slot_owner_d;
      entry_owner_q <= entry_owner_d;
      context_owner_q <= context_owner_d;
      entry_released_q <= entry_released_d;
      arrival_pending_q <= arrival_pending_d;
      arrival_row_q <= arrival_row_d;
      arrival_recorded_q <= arrival_recorded_d;
      active_q <= active_d;
      active_row_q <= active_row_d;
      loop_state_q <= loop_state_d;
      timer_q <= timer_d;
      siso_run_q <= siso_run_d;
      dec_run_q <= dec_run_d;
      siso_position_q <= siso_position_d;
      dec_position_q <= dec_position_d;
      siso_pending_q <= siso_pending_d;
      dec_pending_q <= dec_pending_d;
      result_q <= result_d;
      age_q <= age_d;
      siso_valid_q <= siso_valid_d;
      siso_cmd_q <= siso_cmd_d;
      dec_valid_q <= dec_valid_d;
      dec_cmd_q <= dec_cmd_d;
      fe_store_q <= fe_store_d;
      fe_slot_q <= fe_slot_d;
      fe_entry_q <= fe_entry_d;
      events_q <= events_d;
    end
  end

  // Outputs
  assign fe_store_o = fe_store_q;
  assign fe_slot_o = fe_slot_q;
  assign fe_entry_o = fe_entry_q;
  assign siso_cmd_valid_o = siso_valid_q;
  assign siso_cmd_o = siso_cmd_q;
  assign dec_cmd_valid_o = dec_valid_q;
  assign dec_cmd_o = dec_cmd_q;
  assign events_o = events_q;

  assign release_valid_o = (count_q != '0) && (rows_q[head_q].state == ROW_DONE);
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
    release_o.reads          = '0;
  end

  // Combining is not granted yet, so no slot is ever held
  assign held_valid_o = 1'b0;
  assign held_slot_o  = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Combining inputs wait for the held-slot owner
  logic unused_combining;
  assign unused_combining = rs_success_i ^ release_held_i ^ (|rd_sector_i.split_bit) ^
      rd_sector_i.split ^ rd_sector_i.combine;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ownership invariants
  logic [SLOTS-1:0] slot_ok;
  logic [ENTRIES-1:0] entry_ok;
  logic [CONTEXTS-1:0] context_ok;
  logic pair_ok;
  logic ownership_ok;
  logic budget_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic [1:0] holders;
      jh_owner_e expected;
      holders  = 0;
      expected = OWN_FREE;
      for (int unsigned index = 0; index < ROWS; index++) begin
        if (row_live[index] && rows_q[index].stored && rows_q[index].state != ROW_DONE &&
            rows_q[index].slot == jh_slot_t'(slot)) begin
          holders  = (holders == 2'd3) ? holders : holders + 1'b1;
          expected = (rows_q[index].state == ROW_ARRIVING) ? OWN_FE : OWN_SISO;
        end
      end
      slot_ok[slot] = (holders <= 2'd1) && (slot_owner_q[slot] == expected);
    end

    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      logic [1:0] holders;
      jh_owner_e expected;
      holders  = {1'b0, entry_released_q[entry]};
      expected = entry_released_q[entry] ? OWN_RS : OWN_FREE;
      for (int unsigned index = 0; index < ROWS; index++) begin
        if (row_live[index] && rows_q[index].stored &&
            rows_q[index].entry == jh_entry_t'(entry)) begin
          holders = (holders == 2'd3) ? holders : holders + 1'b1;
          unique case (rows_q[index].state)
            ROW_ARRIVING: expected = OWN_FE;
            ROW_DONE: expected = OWN_RS;
            default: expected = OWN_DEC;
          endcase
        end
      end
      entry_ok[entry] = (holders <= 2'd1) && (entry_owner_q[entry] == expected);
    end

    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      logic [1:0] holders;
      jh_owner_e expected;
      holders  = 0;
      expected = OWN_FREE;
      for (int unsigned position = 0; position < PAIR; position++) begin
        if (active_q[position] &&
            rows_q[active_row_q[position]].llr_context == jh_ctx_t'(ctx)) begin
          holders  = (holders == 2'd3) ? holders : holders + 1'b1;
          expected = rows_q[active_row_q[position]].next_dec ? OWN_DEC : OWN_SISO;
        end
      end
      context_ok[ctx] = (holders <= 2'd1) && (context_owner_q[ctx] == expected);
    end

    pair_ok = (!active_q[1] || active_q[0]) &&
        (!active_q[0] || (row_live[active_row_q[0]] &&
                          rows_q[active_row_q[0]].state == ROW_ACTIVE)) &&
        (!active_q[1] || (row_live[active_row_q[1]] &&
                          rows_q[active_row_q[1]].state == ROW_ACTIVE &&
                          active_row_q[1] != active_row_q[0]));
    ownership_ok = (&slot_ok) && (&entry_ok) && (&context_ok) && pair_ok;
  end

  // Iteration bound of every live sector
  always_comb begin
    budget_ok = 1'b1;
    for (int unsigned index = 0; index < ROWS; index++) begin
      if (row_live[index] && !rows_q[index].extended &&
          rows_q[index].iterations > jh_iter_t'(1) &&
          rows_q[index].iterations > psets_i[rows_q[index].pset].max_iterations) begin
        budget_ok = 1'b0;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(OwnershipExact_A, clk_i, rst_ni, ownership_ok)
  `JH_ASSERT(IterationBound_A, clk_i, rst_ni, budget_ok)
  `JH_ASSERT(TableBound_A, clk_i, rst_ni, count_q <= row_count_t'(ROWS))
  `JH_ASSERT(StoreOwnsSlot_A, clk_i, rst_ni,
             fe_store_q |-> (slot_owner_q[fe_slot_q] == OWN_FE))
  `JH_ASSERT(ReleaseHeld_A, clk_i, rst_ni,
             release_valid_o && !release_ready_i && !flush_i |=> release_valid_o && $stable
             (release_o))
  `JH_ASSERT(SisoCmdHeld_A, clk_i, rst_ni,
             siso_cmd_valid_o && !siso_cmd_ready_i && !flush_i |=> siso_cmd_valid_o && $stable
             (siso_cmd_o))
  `JH_ASSERT(DecCmdHeld_A, clk_i, rst_ni,
             dec_cmd_valid_o && !dec_cmd_ready_i && !flush_i |=> dec_cmd_valid_o && $stable
             (dec_cmd_o))
  `JH_ASSERT(SisoDoneExpected_A, clk_i, rst_ni, siso_done_i |-> siso_pending_q)
  `JH_ASSERT(DecDoneExpected_A, clk_i, rst_ni, dec_done_i |-> dec_pending_q)
  `JH_ASSERT(EntryFreeExpected_A, clk_i, rst_ni,
             entry_free_valid_i && !flush_i |-> entry_owner_q[entry_free_i] == OWN_RS)
  `JH_ASSERT_KNOWN(ReleaseValidKnown_A, clk_i, rst_ni, release_valid_o)
  `JH_ASSERT_KNOWN(CmdValidKnown_A, clk_i, rst_ni, {siso_cmd_valid_o, dec_cmd_valid_o})
  `JH_COVER(ForcedStop_C, clk_i, rst_ni, events_o[EV_FORCED_STOP])
  `JH_ASSERT(JoinContextFree_A, clk_i, rst_ni,
             loop_state_q == LOOP_OPEN && !active_q[1] && waiting_found |-> |context_free)
  `JH_COVER(PairBusy_C, clk_i, rst_ni, siso_pending_q && dec_pending_q)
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
