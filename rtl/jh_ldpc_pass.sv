// LDPC pass control

module jh_ldpc_pass
  import jh_pkg::*;
#(
    parameter  int unsigned EDGES   = 2,
    parameter  int unsigned HALVES  = 1,
    parameter  int unsigned COLUMNS = 2,
    parameter  int unsigned UNSAT_W = 11,
    parameter  int unsigned STALL_W = 16,
    localparam int unsigned EDGE_W  = $clog2(EDGES + 1),
    localparam int unsigned HALF_W  = (HALVES > 1) ? $clog2(HALVES) : 1,
    localparam int unsigned COL_W   = (COLUMNS > 1) ? $clog2(COLUMNS) : 1
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i[PSETS],

    // Pass command
    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The iteration number and the final flag do not change the pass
    input  jh_dec_cmd_t    cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           accept_o,
    output logic           done_o,
    output jh_dec_result_t result_o,

    // Settings of the accepted pass
    output jh_ctx_t                            context_o,
    output jh_entry_t                          entry_o,
    output logic                               first_pass_o,
    output logic             [            2:0] offset_o,
    output logic             [            3:0] stall_limit_o,
    output logic             [RS_PARITY_W-1:0] parity_o,
    output jh_erase_policy_e                   policy_o,
    output logic             [RS_PARITY_W-1:0] cap_o,

    // Edge issue, one column half a clock
    input  logic              issue_first_i,
    input  logic [ COL_W-1:0] issue_column_i,
    input  logic              issue_hold_i,
    output logic              load_o,
    output logic [EDGE_W-1:0] issue_edge_o,
    output logic [HALF_W-1:0] issue_half_o,
    output logic              issue_step_o,
    output logic              issue_o,

    // Posterior leaving the update pipeline, and the same edge a clock ahead
    input logic             store_i,
    input logic [COL_W-1:0] store_column_i,
    input logic             store_ahead_i,
    input logic [COL_W-1:0] store_column_ahead_i,

    // End of the pass
    input  logic               drain_event_i,
    output logic               count_start_o,
    input  logic               count_done_i,
    input  logic               count_converged_i,
    input  logic [UNSAT_W-1:0] count_unsatisfied_i,
    input  logic               stall_i,
    input  logic               map_done_i,
    output logic [STALL_W-1:0] stalls_o
);

  `include "jh_assert.svh"

  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_LOAD,
    PASS_RUN,
    PASS_DRAIN,
    PASS_COUNT,
    PASS_MAP,
    PASS_FINISH
  } pass_state_e;

  pass_state_e               state_q;
  logic        [ EDGE_W-1:0] issue_edge_q;
  logic        [ HALF_W-1:0] issue_half_q;
  logic        [COLUMNS-1:0] busy_q;
  logic        [STALL_W-1:0] stalls_q;
  logic        [   HALF_W:0] drain_q;
  logic                      issue_ready;
  logic                      map_pending_q;

  // Step the issue pointer
  assign issue_ready = (issue_first_i || !busy_q[issue_column_i]) && !issue_hold_i;
  assign issue_step_o = (state_q == PASS_RUN) && (issue_half_q != '0 || issue_ready);
  assign issue_o = issue_step_o && (issue_half_q == '0);
  assign accept_o = cmd_valid_i && cmd_ready_o;
  assign cmd_ready_o = (state_q == PASS_IDLE) && !flush_i;
  assign load_o = (state_q == PASS_LOAD);
  assign issue_edge_o = issue_edge_q;
  assign issue_half_o = issue_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PASS_IDLE;
      context_o     <= '0;
      entry_o       <= '0;
      first_pass_o  <= 1'b0;
      offset_o      <= '0;
      stall_limit_o <= '0;
      parity_o      <= '0;
      policy_o      <= ERASE_OFF;
      cap_o         <= '0;
      issue_edge_q  <= '0;
      issue_half_q  <= '0;
      stalls_q      <= '0;
      drain_q       <= '0;
    end else if (flush_i) begin
      state_q      <= PASS_IDLE;
      issue_edge_q <= '0;
      issue_half_q <= '0;
      drain_q      <= '0;
    end else begin
      unique case (state_q)
        PASS_IDLE: begin
          if (accept_o) begin
            context_o     <= cmd_i.llr_context;
            entry_o       <= cmd_i.entry;
            first_pass_o  <= cmd_i.first;
            offset_o      <= psets_i[cmd_i.pset].min_sum_offset;
            stall_limit_o <= psets_i[cmd_i.pset].stall_iterations;
            parity_o      <= psets_i[cmd_i.pset].rs_parity;
            policy_o      <= psets_i[cmd_i.pset].erase_policy;
            cap_o         <= psets_i[cmd_i.pset].erase_cap;
            stalls_q      <= '0;
            state_q       <= PASS_LOAD;
          end
        end
        PASS_LOAD: begin
          issue_edge_q <= '0;
          issue_half_q <= '0;
          state_q      <= PASS_RUN;
        end
        PASS_RUN: begin
          if (!issue_step_o) begin
            stalls_q <= stalls_q + 1'b1;
          end else if (issue_half_q == HALF_W'(HALVES - 1)) begin
            issue_half_q <= '0;
            if (issue_edge_q == EDGE_W'(EDGES - 1)) begin
              issue_edge_q <= '0;
              state_q <= PASS_DRAIN;
            end else begin
              issue_edge_q <= issue_edge_q + 1'b1;
            end
          end else begin
            issue_half_q <= issue_half_q + 1'b1;
          end
        end
        PASS_DRAIN: begin
          // Let the last decisions reach the syndrome before counting
          if (drain_event_i || drain_q != '0) begin
            drain_q <= drain_q + 1'b1;
          end
          if (drain_q == (HALF_W + 1)'(HALVES + 1)) begin
            drain_q <= '0;
            state_q <= PASS_COUNT;
          end
        end
        PASS_COUNT: begin
          if (count_done_i) begin
            state_q <= PASS_MAP;
          end
        end
        PASS_MAP: begin
          if (!map_pending_q || map_done_i) begin
            state_q <= PASS_FINISH;
          end
        end
        PASS_FINISH: begin
          state_q <= PASS_IDLE;
        end
        default: begin
          state_q <= PASS_IDLE;
        end
      endcase
    end
  end

  assign count_start_o = (state_q == PASS_DRAIN) && (drain_q == (HALF_W + 1)'(HALVES + 1));

  // Remember the map in flight, which the proof core finishes at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_pending_q <= 1'b0;
    end else if (flush_i) begin
      map_pending_q <= 1'b0;
    end else if (count_start_o || map_done_i) begin
      map_pending_q <= count_start_o && !map_done_i;
    end
  end

  // Report the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o   <= 1'b0;
      result_o <= '0;
    end else begin
      done_o <= (state_q == PASS_FINISH) && !flush_i;
      if (state_q == PASS_COUNT && count_done_i) begin
        result_o.converged   <= count_converged_i;
        result_o.stalled     <= stall_i && !count_converged_i;
        result_o.unsatisfied <= count_unsatisfied_i;
      end
    end
  end

  assign stalls_o = stalls_q;

  // Decode the stored column a clock ahead. Its index would otherwise fan out to
  // every busy flag in the store clock, the decoder's longest path.
  logic [COLUMNS-1:0] store_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_clear_q <= '0;
    end else if (flush_i) begin
      store_clear_q <= '0;
    end else begin
      for (int unsigned column = 0; column < COLUMNS; column++) begin
        store_clear_q[column] <= store_ahead_i && store_column_ahead_i == COL_W'(column);
      end
    end
  end

  // Track columns whose posterior is in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (flush_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_q & ~store_clear_q;
      if (issue_o) begin
        busy_q[issue_column_i] <= 1'b1;
      end
    end
  end

  // Handshake and scoreboard checks
  logic busy_pass;
  logic outstanding_q;

  assign busy_pass = state_q != PASS_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else if (flush_i) begin
      outstanding_q <= 1'b0;
    end else if (accept_o) begin
      outstanding_q <= 1'b1;
    end else if (done_o) begin
      outstanding_q <= 1'b0;
    end
  end

  `JH_ASSERT(ldpc_parity_legal, clk_i, rst_ni,
             accept_o |-> !psets_i[cmd_i.pset].rs_parity[0] &&
                 (psets_i[cmd_i.pset].rs_parity <= RS_PARITY_W'(RS_PARITY_MAX)))
  `JH_ASSERT_NEVER(ldpc_accept_busy, clk_i, rst_ni, accept_o && busy_pass)
  `JH_ASSERT_NEVER(ldpc_done_once, clk_i, rst_ni, done_o && !outstanding_q)
  `JH_ASSERT_NEVER(ldpc_accept_outstanding, clk_i, rst_ni, accept_o && outstanding_q && !done_o)
  `JH_ASSERT_NEVER(ldpc_issue_busy, clk_i, rst_ni, issue_o && busy_q[issue_column_i])
  `JH_ASSERT_NEVER(ldpc_store_idle, clk_i, rst_ni, store_i && !busy_q[store_column_i])
  `JH_ASSERT(ldpc_store_clear, clk_i, rst_ni,
             store_clear_q == (store_i ? COLUMNS'(1) << store_column_i : COLUMNS'(0)))
  `JH_ASSERT_NEVER(ldpc_map_done_idle, clk_i, rst_ni,
                   map_done_i && !map_pending_q && !count_start_o)
  `JH_ASSERT_NEVER(ldpc_done_outside_pass, clk_i, rst_ni, done_o && state_q != PASS_IDLE)

endmodule
