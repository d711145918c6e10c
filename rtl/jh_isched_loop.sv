// Iteration loop controller

module jh_isched_loop
  import jh_pkg::*;
  import jh_isched_pkg::*;
#(
    parameter  jh_build_e   BUILD  = BUILD_LARGE,
    localparam int unsigned ROWS   = table_rows(BUILD),
    localparam int unsigned RIDX_W = $clog2(ROWS),
    localparam int unsigned PAIR   = 2
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i[PSETS],

    // Sector table as registered
    input jh_row_t              rows_i         [ROWS],
    input logic    [  RIDX_W:0] count_i,
    input logic    [    ROWS-1:0] row_live_i,
    input logic                 release_i,
    input jh_iter_t             release_iterations_i,
    input logic                 waiting_found_i,
    input logic    [RIDX_W-1:0] waiting_row_i,
    input logic    [  SLOT_W:0] free_slots_i,
    input logic    [ ENTRY_W:0] free_entries_i,
    input logic    [ AGE_W-1:0] age_i,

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

    // Row updates for the table
    output logic                  join_o,
    output logic     [RIDX_W-1:0] join_row_o,
    output jh_ctx_t               join_context_o,
    output logic                  siso_close_o,
    output logic     [RIDX_W-1:0] siso_close_row_o,
    output logic                  dec_close_o,
    output logic     [RIDX_W-1:0] dec_close_row_o,
    output logic                  leave_o,
    output jh_exit_e              exit_reason_o,
    output logic                  budget_hit_o,
    output jh_iter_t              iterations_o,
    output logic     [      10:0] unsatisfied_o,
    output logic                  stalled_o,
    output logic                  forced_stop_o,

    // Pair and contexts for the ownership checks
    output logic      [  PAIR-1:0] active_o,
    output logic      [RIDX_W-1:0] active_row_o   [    PAIR],
    output jh_owner_e              context_owner_o[CONTEXTS]
);

  `include "jh_assert.svh"

  localparam int unsigned SISO_LENGTH = siso_clocks(BUILD);
  localparam int unsigned DEC_LENGTH = dec_clocks(BUILD);
  localparam int unsigned SLOT_AGE = slot_stop_age(BUILD);
  localparam int unsigned ENTRY_AGE = entry_stop_age(BUILD);
  localparam int unsigned ALONE_SLOT_AGE = alone_slot_stop_age(BUILD);
  localparam int unsigned ALONE_ENTRY_AGE = alone_entry_stop_age(BUILD);
  localparam int unsigned SISO_SPAN = SISO_LENGTH + BOUNDARY_CLOCKS;
  localparam int unsigned DEC_SPAN = DEC_LENGTH + BOUNDARY_CLOCKS;
  localparam int unsigned GATE_LENGTH = gate_clocks(BUILD);
  localparam int unsigned DRAIN_LENGTH = drain_clocks(BUILD);
  localparam int unsigned CLOCKS_W = 18;

  typedef logic [RIDX_W-1:0] row_index_t;
  typedef logic [ITER_W:0] budget_t;
  typedef logic [CLOCKS_W-1:0] clocks_t;

  // Active pair, older first
  logic           [    PAIR-1:0] active_q;
  logic           [    PAIR-1:0] active_d;
  row_index_t                    active_row_q    [    PAIR];
  row_index_t                    active_row_d    [    PAIR];
  jh_owner_e                     context_owner_q [CONTEXTS];
  jh_owner_e                     context_owner_d [CONTEXTS];
  logic           [CONTEXTS-1:0] context_free;

  // Iterations of the last sector handed to the RS decoder
  jh_iter_t                      released_iterations_q;

  // Phase state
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

  // Commands held in registers
  logic                          siso_valid_q;
  logic                          siso_valid_d;
  jh_siso_cmd_t                  siso_cmd_q;
  jh_siso_cmd_t                  siso_cmd_d;
  logic                          dec_valid_q;
  logic                          dec_valid_d;
  jh_dec_cmd_t                   dec_cmd_q;
  jh_dec_cmd_t                   dec_cmd_d;

  always_comb begin
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      context_free[index] = (context_owner_q[index] == OWN_FREE);
    end
  end

  // Budget of the sector that just finished a decoder pass
  function automatic budget_t sector_budget(jh_iter_t max_iterations, logic alone_extended);
    budget_t full;

    // Give the younger sector of the pair the full budget as well. The deadline stop of the
    // older sector already keeps room for the next gate, and the younger row is released
    // behind it, so a cut would only leave sectors short of their need.
    full = (max_iterations == '0) ? budget_t'(1) : budget_t'(max_iterations);

    // Extended sector alone in the table
    if (alone_extended) begin
      return budget_t'(EXTENDED_BUDGET);
    end
    return full;
  endfunction

  // Whether the younger sector's SISO pass stays out of the older sector's decoder phase. The
  // deadline is the earliest gate that can find no slot, or no entry DRAIN_LENGTH earlier.
  function automatic logic hold_younger(budget_t budget, jh_iter_t older_iterations,
                                        jh_iter_t younger_iterations, budget_t younger_bound,
                                        logic [SLOT_W:0] free_slots,
                                        logic [ENTRY_W:0] free_entries, logic [AGE_W-1:0] age);
    clocks_t deadline;
    clocks_t remaining;
    clocks_t younger_left;
    clocks_t alone;
    clocks_t paired;
    clocks_t younger;
    logic    last;
    logic    budget_alone;

    // Earliest gate that finds a pool empty
    if (free_entries <= (ENTRY_W + 1)'(free_slots)) begin
      deadline = (clocks_t'(free_entries) + 1'b1) * clocks_t'(GATE_LENGTH) -
          clocks_t'(DRAIN_LENGTH + STOP_MARGIN);
    end else begin
      deadline = (clocks_t'(free_slots) + 1'b1) * clocks_t'(GATE_LENGTH) - clocks_t'(STOP_MARGIN);
    end

    // Last passes of a long sector
    last = (budget_t'(older_iterations) + 1'b1 >= budget_t'(SOLO_FROM)) &&
        (clocks_t'(age) + clocks_t'(SISO_SPAN) > deadline);

    // Budget of the older sector that only a run alone reaches
    remaining = clocks_t'(budget) - clocks_t'(older_iterations) - 1'b1;
    alone = clocks_t'(age) + clocks_t'(DEC_SPAN) + remaining * clocks_t'(SISO_SPAN + DEC_SPAN);
    paired = clocks_t'(age) + clocks_t'(SISO_SPAN) + remaining * clocks_t'(2 * SISO_SPAN);
    younger_left = (budget_t'(younger_iterations) >= younger_bound) ? '0 :
        clocks_t'(younger_bound) - clocks_t'(younger_iterations);
    younger = clocks_t'(age) + younger_left * clocks_t'(2 * SISO_SPAN);
    budget_alone = (younger_iterations >= jh_iter_t'(PROBE_ITERATIONS)) &&
        (alone <= deadline) && (paired > deadline) && (younger > deadline);
    return (budget > budget_t'(older_iterations)) && (last || budget_alone);
  endfunction

  always_comb begin
    row_index_t            row;
    logic       [PAIR-1:0] pair;
    row_index_t            pair_row       [PAIR];
    logic       [PAIR-1:0] pair_next_dec;
    jh_iter_t              pair_iterations[PAIR];
    jh_ctx_t               pair_context   [PAIR];
    logic                  issue_siso;
    logic                  issue_dec;
    logic                  siso_at;
    logic                  dec_at;
    logic                  join_at;
    budget_t               budget;
    budget_t               passes;
    logic                  older;
    row_index_t            ahead_row;
    row_index_t            further_row;
    jh_iter_t              ahead_iterations;
    budget_t               window_iterations;
    budget_t               younger_bound;
    budget_t               older_budget;
    logic                  alone_stop;

    active_d          = active_q;
    active_row_d      = active_row_q;
    context_owner_d   = context_owner_q;
    loop_state_d      = loop_state_q;
    timer_d           = timer_q;
    siso_run_d        = siso_run_q;
    dec_run_d         = dec_run_q;
    siso_position_d   = siso_position_q;
    dec_position_d    = dec_position_q;
    siso_pending_d    = siso_pending_q;
    dec_pending_d     = dec_pending_q;
    result_d          = result_q;
    siso_valid_d      = siso_valid_q;
    siso_cmd_d        = siso_cmd_q;
    dec_valid_d       = dec_valid_q;
    dec_cmd_d         = dec_cmd_q;
    join_o            = 1'b0;
    join_row_o        = '0;
    join_context_o    = '0;
    siso_close_o      = 1'b0;
    siso_close_row_o  = '0;
    dec_close_o       = 1'b0;
    dec_close_row_o   = '0;
    leave_o           = 1'b0;
    exit_reason_o     = EXIT_CLEAN;
    budget_hit_o      = 1'b0;
    iterations_o      = '0;
    unsatisfied_o     = '0;
    stalled_o         = 1'b0;
    forced_stop_o     = 1'b0;
    row               = '0;
    pair              = active_q;
    pair_row          = active_row_q;
    pair_next_dec     = '0;
    issue_siso        = 1'b0;
    issue_dec         = 1'b0;
    siso_at           = 1'b0;
    dec_at            = 1'b0;
    join_at           = 1'b0;
    budget            = '0;
    passes            = '0;
    older             = 1'b0;
    ahead_row         = '0;
    further_row       = '0;
    ahead_iterations  = '0;
    window_iterations = '0;
    younger_bound     = '0;
    older_budget      = '0;
    alone_stop        = 1'b0;
    for (int unsigned index = 0; index < PAIR; index++) begin
      pair_iterations[index] = '0;
      pair_context[index] = '0;
    end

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
        for (int unsigned index = 0; index < PAIR; index++) begin
          pair_next_dec[index] = rows_i[pair_row[index]].next_dec;
          pair_iterations[index] = rows_i[pair_row[index]].iterations;
          pair_context[index] = rows_i[pair_row[index]].llr_context;
        end

        // Let the oldest waiting sector join the pair
        if (!active_q[PAIR-1] && waiting_found_i) begin
          join_at = active_q[0];
          join_o = 1'b1;
          join_row_o = waiting_row_i;
          join_context_o = context_free[0] ? jh_ctx_t'(0) : jh_ctx_t'(1);
          pair[join_at] = 1'b1;
          pair_row[join_at] = waiting_row_i;
          pair_next_dec[join_at] = 1'b0;
          pair_iterations[join_at] = '0;
          pair_context[join_at] = join_context_o;
          context_owner_d[join_context_o] = OWN_SISO;
        end
        active_d = pair;
        active_row_d = pair_row;

        // Bound the younger sector's need, taking the older one as the sector of 12
        ahead_row = pair_row[1] - 1'b1;
        further_row = pair_row[1] - row_index_t'(2);
        if (row_index_t'(pair_row[1] - pair_row[0]) > row_index_t'(2)) begin
          // Window of the younger sector and the two finished rows ahead of it
          window_iterations = budget_t'(rows_i[ahead_row].iterations) +
              budget_t'(rows_i[further_row].iterations);
          younger_bound = (window_iterations >= budget_t'(WINDOW_LOAD)) ? '0 :
              budget_t'(WINDOW_LOAD) - window_iterations;
        end else begin
          // Window of both sectors, with the row ahead passing over the older one
          if (ahead_row == pair_row[0]) begin
            ahead_row = further_row;
          end
          ahead_iterations = row_live_i[ahead_row] ? rows_i[ahead_row].iterations :
              released_iterations_q;
          younger_bound = (budget_t'(ahead_iterations) >= budget_t'(BESIDE_HEAVY)) ? '0 :
              budget_t'(BESIDE_HEAVY) - budget_t'(ahead_iterations);
        end
        older_budget = sector_budget(
          psets_i[rows_i[pair_row[0]].pset].max_iterations,
          rows_i[pair_row[0]].extended && count_i == (RIDX_W + 1)'(1)
        );

        // Older sector first, younger on the other unit unless held out
        if (pair[0]) begin
          issue_siso = !pair_next_dec[0];
          issue_dec  = pair_next_dec[0];
          if (pair[1] && pair_next_dec[1] != pair_next_dec[0] && !(pair_next_dec[0] &&
              hold_younger(
              older_budget,
              pair_iterations[0],
              pair_iterations[1],
              younger_bound,
              free_slots_i,
              free_entries_i,
              age_i
          ))) begin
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
          siso_cmd_d.slot = rows_i[row].slot;
          siso_cmd_d.llr_context = pair_context[siso_at];
          siso_cmd_d.pset = rows_i[row].pset;
          siso_cmd_d.iteration = pair_iterations[siso_at];
        end
        if (issue_dec) begin
          row = pair_row[dec_at];
          dec_valid_d = 1'b1;
          dec_pending_d = 1'b1;
          dec_cmd_d.llr_context = pair_context[dec_at];
          dec_cmd_d.entry = rows_i[row].entry;
          dec_cmd_d.pset = rows_i[row].pset;
          dec_cmd_d.iteration = pair_iterations[dec_at];
          dec_cmd_d.first = (pair_iterations[dec_at] == '0);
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
          siso_close_o = 1'b1;
          siso_close_row_o = row;
          context_owner_d[rows_i[row].llr_context] = OWN_DEC;
        end

        // Decoder pass done, decide whether the sector leaves
        if (dec_run_q) begin
          row = active_row_q[dec_position_q];
          older = (dec_position_q == 1'b0);
          passes = budget_t'(rows_i[row].iterations) + 1'b1;
          budget = sector_budget(
            psets_i[rows_i[row].pset].max_iterations,
            rows_i[row].extended && count_i == (RIDX_W + 1)'(1)
          );
          dec_close_o = 1'b1;
          dec_close_row_o = row;
          alone_stop = (passes >= budget_t'(SOLO_FROM));
          iterations_o = (passes > budget_t'(EXTENDED_BUDGET)) ?
              jh_iter_t'(EXTENDED_BUDGET) : jh_iter_t'(passes);
          unsatisfied_o = result_q.unsatisfied;
          leave_o = 1'b1;
          if (result_q.converged) begin
            exit_reason_o = EXIT_CONVERGED;
          end else if (result_q.stalled) begin
            exit_reason_o = EXIT_STALLED;
            stalled_o = 1'b1;
          end else if (passes >= budget) begin
            exit_reason_o = EXIT_STOPPED;
            budget_hit_o  = 1'b1;
          end else if (older && ((free_slots_i == '0 &&
                                  age_i > AGE_W'(alone_stop ? ALONE_SLOT_AGE : SLOT_AGE)) ||
                                 (free_entries_i == '0 &&
                                  age_i > AGE_W'(alone_stop ? ALONE_ENTRY_AGE : ENTRY_AGE)))) begin
            exit_reason_o = EXIT_STOPPED;
            forced_stop_o = 1'b1;
          end else begin
            leave_o = 1'b0;
          end

          if (leave_o) begin
            context_owner_d[rows_i[row].llr_context] = OWN_FREE;
            if (older) begin
              active_d[0] = active_q[1];
              active_row_d[0] = active_row_q[1];
            end
            active_d[1] = 1'b0;
          end else begin
            context_owner_d[rows_i[row].llr_context] = OWN_SISO;
          end
        end
      end

      default: begin
        loop_state_d = LOOP_OPEN;
      end
    endcase

    // Drop every pass on a flush
    if (flush_i) begin
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        context_owner_d[index] = OWN_FREE;
      end
      active_d = '0;
      loop_state_d = LOOP_OPEN;
      timer_d = '0;
      siso_run_d = 1'b0;
      dec_run_d = 1'b0;
      siso_pending_d = 1'b0;
      dec_pending_d = 1'b0;
      siso_valid_d = 1'b0;
      dec_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_iterations_q <= '0;
    end else if (flush_i) begin
      released_iterations_q <= '0;
    end else if (release_i) begin
      released_iterations_q <= release_iterations_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      for (int unsigned index = 0; index < PAIR; index++) begin
        active_row_q[index] <= '0;
      end
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        context_owner_q[index] <= OWN_FREE;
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
      siso_valid_q <= 1'b0;
      siso_cmd_q <= '0;
      dec_valid_q <= 1'b0;
      dec_cmd_q <= '0;
    end else begin
      active_q <= active_d;
      active_row_q <= active_row_d;
      context_owner_q <= context_owner_d;
      loop_state_q <= loop_state_d;
      timer_q <= timer_d;
      siso_run_q <= siso_run_d;
      dec_run_q <= dec_run_d;
      siso_position_q <= siso_position_d;
      dec_position_q <= dec_position_d;
      siso_pending_q <= siso_pending_d;
      dec_pending_q <= dec_pending_d;
      result_q <= result_d;
      siso_valid_q <= siso_valid_d;
      siso_cmd_q <= siso_cmd_d;
      dec_valid_q <= dec_valid_d;
      dec_cmd_q <= dec_cmd_d;
    end
  end

  // Outputs
  assign siso_cmd_valid_o = siso_valid_q;
  assign siso_cmd_o = siso_cmd_q;
  assign dec_cmd_valid_o = dec_valid_q;
  assign dec_cmd_o = dec_cmd_q;
  assign active_o = active_q;
  assign active_row_o = active_row_q;
  assign context_owner_o = context_owner_q;

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(SisoCmdHeld_A, clk_i, rst_ni,
             siso_cmd_valid_o && !siso_cmd_ready_i && !flush_i |=> siso_cmd_valid_o && $stable
             (siso_cmd_o))
  `JH_ASSERT(DecCmdHeld_A, clk_i, rst_ni,
             dec_cmd_valid_o && !dec_cmd_ready_i && !flush_i |=> dec_cmd_valid_o && $stable
             (dec_cmd_o))
  `JH_ASSERT(SisoDoneExpected_A, clk_i, rst_ni, siso_done_i |-> siso_pending_q)
  `JH_ASSERT(DecDoneExpected_A, clk_i, rst_ni, dec_done_i |-> dec_pending_q)
  `JH_ASSERT_KNOWN(CmdValidKnown_A, clk_i, rst_ni, {siso_cmd_valid_o, dec_cmd_valid_o})
  `JH_ASSERT(JoinContextFree_A, clk_i, rst_ni,
             loop_state_q == LOOP_OPEN && !active_q[1] && waiting_found_i |-> |context_free)
  `JH_COVER(PairBusy_C, clk_i, rst_ni, siso_pending_q && dec_pending_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
