// Pass result and decision entry

module jh_ldpc_result
  import jh_pkg::*;
  import jh_ldpc_table_pkg::*;
#(
    parameter  bit          PROOF   = 1'b0,
    parameter  int unsigned ROWS    = 256,
    localparam int unsigned Z       = code_z(PROOF),
    localparam int unsigned NB      = code_nb(PROOF),
    localparam int unsigned MB      = code_mb(PROOF),
    localparam int unsigned COL_W   = (NB > 1) ? $clog2(NB) : 1,
    localparam int unsigned UNSAT_W = 11
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic clear_i,

    // Settings of the pass
    input jh_ctx_t                            context_i,
    input logic                               first_i,
    input logic             [            3:0] stall_limit_i,
    input jh_entry_t                          entry_i,
    input logic             [RS_PARITY_W-1:0] parity_i,
    input jh_erase_policy_e                   policy_i,
    input logic             [RS_PARITY_W-1:0] cap_i,

    // Asperity flags of the first-touch answers
    input logic                 read_i,
    input jh_index_t            read_column_i,
    input logic                 read_valid_i,
    input logic      [ROWS-1:0] asperity_i,

    // Decisions at each column's last touch
    input logic             decision_write_i,
    input logic [COL_W-1:0] decision_column_i,
    input logic [    Z-1:0] decision_bits_i,

    // Count, stall verdict and map after the pass
    input  logic                      count_i,
    output logic                      count_done_o,
    output logic [UNSAT_W-1:0]        unsatisfied_o,
    output logic                      converged_o,
    output logic [     MB-1:0][Z-1:0] syndrome_o,
    output logic                      stall_o,
    output logic                      map_done_o,

    // Decision entry, one info column or two map words a clock
    output logic                       entry_write_o,
    output jh_entry_t                  entry_o,
    output jh_index_t                  entry_index_o,
    output logic      [GROUP_BITS-1:0] entry_word_o
);

  `include "jh_assert.svh"

  logic stall_done;
  logic stall_done_q;

  // Count the unsatisfied checks of the released decisions
  jh_ldpc_synd #(
      .PROOF(PROOF)
  ) u_synd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .clear_i      (clear_i),
      .valid_i      (decision_write_i),
      .column_i     (decision_column_i),
      .bits_i       (decision_bits_i),
      .count_i      (count_i),
      .done_o       (count_done_o),
      .unsatisfied_o(unsatisfied_o),
      .converged_o  (converged_o),
      .syndrome_o   (syndrome_o)
  );

  // Detect a sector whose unsatisfied set stopped changing
  jh_ldpc_stall #(
      .LAYERS(MB),
      .LANES (Z)
  ) u_stall (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .start_i   (count_i),
      .context_i (context_i),
      .first_i   (first_i),
      .limit_i   (stall_limit_i),
      .syndrome_i(syndrome_o),
      .done_o    (stall_done),
      .stall_o   (stall_o)
  );

  // Write the decisions and the erasure map into the entry
  jh_ldpc_entry #(
      .PROOF(PROOF),
      .ROWS (ROWS)
  ) u_entry (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .clear_i          (clear_i),
      .read_i           (read_i),
      .read_column_i    (read_column_i),
      .read_valid_i     (read_valid_i),
      .asperity_i       (asperity_i),
      .entry_i          (entry_i),
      .parity_i         (parity_i),
      .policy_i         (policy_i),
      .cap_i            (cap_i),
      .decision_write_i (decision_write_i),
      .decision_column_i(decision_column_i),
      .decision_bits_i  (decision_bits_i),
      .start_i          (count_i),
      .syndrome_i       (syndrome_o),
      .converged_valid_i(count_done_o),
      .converged_i      (converged_o),
      .map_done_o       (map_done_o),
      .entry_write_o    (entry_write_o),
      .entry_o          (entry_o),
      .entry_index_o    (entry_index_o),
      .entry_word_o     (entry_word_o)
  );

  // Check that the stall verdict is in before the count ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_done_q <= 1'b0;
    end else if (count_i || flush_i) begin
      stall_done_q <= 1'b0;
    end else if (stall_done) begin
      stall_done_q <= 1'b1;
    end
  end

  `JH_ASSERT_NEVER(ldpc_stall_late, clk_i, rst_ni, count_done_o && !stall_done_q)

endmodule
