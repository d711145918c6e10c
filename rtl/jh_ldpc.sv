// Layered min-sum decoder

module jh_ldpc
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned R = dec_rows(BUILD)
) (
    input logic     clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic     flush_i,
    input jh_pset_t psets_i[PSETS],

    // Pass command
    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  jh_dec_cmd_t    cmd_i,
    output logic           done_o,
    output jh_dec_result_t result_o,

    // LLR contexts
    output logic                        read_o,
    output logic                        ls_read_o,
    output jh_ctx_t                     context_o,
    output jh_index_t                   read_column_o,
    input  logic                        read_valid_i,
    input  logic      [R-1:0][LS_W-1:0] extrinsic_i,
    input  logic      [R-1:0][LD_W-1:0] message_sum_i,
    input  logic      [R-1:0]           asperity_i,
    output logic                        write_o,
    output jh_index_t                   write_column_o,
    output logic      [R-1:0][LD_W-1:0] write_message_sum_o,

    // Decision entry
    output logic                       entry_write_o,
    output jh_entry_t                  entry_o,
    output jh_index_t                  entry_index_o,
    output logic      [GROUP_BITS-1:0] entry_word_o
);

  `include "jh_assert.svh"

  localparam int unsigned STALL_W = 16;
  localparam int unsigned Z = jh_ldpc_table_pkg::code_z(1'b0);
  localparam int unsigned MB = jh_ldpc_table_pkg::code_mb(1'b0);
  localparam int unsigned NB = jh_ldpc_table_pkg::code_nb(1'b0);
  localparam int unsigned COL_W = $clog2(NB);

  // Observation outputs serve the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      decision_write;
  logic [  COL_W-1:0]        decision_column;
  logic [      Z-1:0]        decision_bits;
  logic [     MB-1:0][Z-1:0] syndrome;
  logic [STALL_W-1:0]        stalls;
  /* verilator lint_on UNUSEDSIGNAL */

  jh_ldpc_core #(
      .PROOF(1'b0),
      .ROWS (R)
  ) u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .psets_i            (psets_i),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready_o),
      .cmd_i              (cmd_i),
      .done_o             (done_o),
      .result_o           (result_o),
      .read_o             (read_o),
      .ls_read_o          (ls_read_o),
      .context_o          (context_o),
      .read_column_o      (read_column_o),
      .read_valid_i       (read_valid_i),
      .extrinsic_i        (extrinsic_i),
      .message_sum_i      (message_sum_i),
      .asperity_i         (asperity_i),
      .write_o            (write_o),
      .write_column_o     (write_column_o),
      .write_message_sum_o(write_message_sum_o),
      .entry_write_o      (entry_write_o),
      .entry_o            (entry_o),
      .entry_index_o      (entry_index_o),
      .entry_word_o       (entry_word_o),
      .decision_write_o   (decision_write),
      .decision_column_o  (decision_column),
      .decision_bits_o    (decision_bits),
      .syndrome_o         (syndrome),
      .stalls_o           (stalls)
  );

  // Note the pass in flight for the coverage points
`ifndef SYNTHESIS
  logic     pass_busy_q;
  jh_iter_t pass_iteration_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_busy_q      <= 1'b0;
      pass_iteration_q <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      pass_busy_q      <= 1'b1;
      pass_iteration_q <= cmd_i.iteration;
    end else if (done_o || flush_i) begin
      pass_busy_q <= 1'b0;
    end
  end
`endif

  // The decoder cannot tell a forced stop from a budget stop, so the last two
  // points mark the pass either one ends on and a pass cut short by a flush.
  `JH_COVER(c_early_stop, clk_i, rst_ni, done_o && result_o.converged && pass_iteration_q != '0)
  `JH_COVER(c_stall, clk_i, rst_ni, done_o && result_o.stalled)
  `JH_COVER(c_stop_unconverged, clk_i, rst_ni,
            done_o && !result_o.converged && !result_o.stalled && pass_iteration_q != '0)
  `JH_COVER(c_flush_in_pass, clk_i, rst_ni, flush_i && pass_busy_q)

endmodule
