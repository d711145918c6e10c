// LDPC decision entry write

module jh_ldpc_entry
  import jh_pkg::*;
  import jh_ldpc_table_pkg::*;
#(
    parameter  bit          PROOF = 1'b0,
    parameter  int unsigned ROWS  = 256,
    localparam int unsigned Z     = code_z(PROOF),
    localparam int unsigned NB    = code_nb(PROOF),
    localparam int unsigned MB    = code_mb(PROOF),
    localparam int unsigned COL_W = (NB > 1) ? $clog2(NB) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Asperity flags of the first-touch answers
    input logic                 clear_i,
    input logic                 read_i,
    input jh_index_t            read_column_i,
    input logic                 read_valid_i,
    input logic      [ROWS-1:0] asperity_i,

    // Settings of the pass
    input jh_entry_t                          entry_i,
    input logic             [RS_PARITY_W-1:0] parity_i,
    input jh_erase_policy_e                   policy_i,
    input logic             [RS_PARITY_W-1:0] cap_i,

    // Decisions at each column's last touch
    input logic             decision_write_i,
    input logic [COL_W-1:0] decision_column_i,
    input logic [    Z-1:0] decision_bits_i,

    // Final syndrome and the convergence verdict
    input  logic                 start_i,
    input  logic [MB-1:0][Z-1:0] syndrome_i,
    input  logic                 converged_valid_i,
    input  logic                 converged_i,
    output logic                 map_done_o,

    // Decision entry, one info column or two map words a clock
    output logic                       entry_write_o,
    output jh_entry_t                  entry_o,
    output jh_index_t                  entry_index_o,
    output logic      [GROUP_BITS-1:0] entry_word_o
);

  `include "jh_assert.svh"

  localparam int unsigned KB = code_kb(PROOF);

  // Hold each info column's decisions for a clock
  logic                       info_write_q;
  logic      [     COL_W-1:0] info_column_q;
  logic      [GROUP_BITS-1:0] info_word_q;
  logic                       map_write;
  jh_index_t                  map_index;
  logic      [GROUP_BITS-1:0] map_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_write_q  <= 1'b0;
      info_column_q <= '0;
    end else begin
      info_write_q  <= decision_write_i && int'(decision_column_i) < KB;
      info_column_q <= decision_column_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision_write_i) begin
      info_word_q <= GROUP_BITS'(decision_bits_i);
    end
  end

  if (!PROOF) begin : g_map
    // Build the erasure map after the syndrome is final
    jh_ldpc_erase #(
        .ROWS(ROWS)
    ) u_erase (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .flush_i          (flush_i),
        .clear_i          (clear_i),
        .read_i           (read_i),
        .read_column_i    (read_column_i),
        .read_valid_i     (read_valid_i),
        .asperity_i       (asperity_i),
        .parity_i         (parity_i),
        .policy_i         (policy_i),
        .cap_i            (cap_i),
        .start_i          (start_i),
        .syndrome_i       (syndrome_i),
        .converged_valid_i(converged_valid_i),
        .converged_i      (converged_i),
        .write_o          (map_write),
        .write_index_o    (map_index),
        .write_word_o     (map_word),
        .done_o           (map_done_o)
    );
  end else begin : g_no_map
    // The proof code has no RS symbols
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_map;
    assign unused_map = ^{clear_i, read_i, read_column_i, read_valid_i, asperity_i, parity_i,
                          policy_i, cap_i, syndrome_i, converged_valid_i, converged_i};
    /* verilator lint_on UNUSEDSIGNAL */
    assign map_write = 1'b0;
    assign map_index = '0;
    assign map_word = '0;
    assign map_done_o = start_i;
  end

  // Share the entry port, info columns first
  assign entry_write_o = (info_write_q || map_write) && !flush_i;
  assign entry_o       = entry_i;
  assign entry_index_o = info_write_q ? jh_index_t'(info_column_q) : map_index;
  assign entry_word_o  = info_write_q ? info_word_q : map_word;

  `JH_ASSERT_NEVER(ldpc_entry_overlap, clk_i, rst_ni, info_write_q && map_write)

endmodule
