// Decoder check-node layout slice

module jh_ldpc_slice
  import jh_pkg::*;
#(
    parameter  int unsigned LANES   = 64,
    parameter  int unsigned POS_W   = 7,
    localparam int unsigned SHIFT_W = $clog2(LANES),
    localparam int unsigned OUT_W   = MSG_W - 1
) (
    input logic       clk_i,
    // The record flag takes this reset asynchronously and the assertion samples it
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic       flush_i,
    input logic [2:0] offset_i,

    // Column word and its circulant shift
    input logic [SHIFT_W-1:0]             shift_i,
    input logic [  LANES-1:0][POST_W-1:0] data_i,

    // Edge at the check nodes, two clocks after its column
    input logic             valid_i,
    input logic             first_i,
    input logic             last_i,
    input logic [POS_W-1:0] index_i,

    // Finished layer record
    output logic                        record_valid_o,
    output logic [LANES-1:0][OUT_W-1:0] min1_o,
    output logic [LANES-1:0][OUT_W-1:0] min2_o,
    output logic [LANES-1:0][POS_W-1:0] index_o,
    output logic [LANES-1:0]            parity_o
);

  logic signed [LANES-1:0][POST_W-1:0] aligned;

  // Align the column to the check rows
  jh_ldpc_rotate #(
      .LANES(LANES),
      .WIDTH(POST_W)
  ) u_rotate (
      .clk_i  (clk_i),
      .shift_i(shift_i),
      .data_i (data_i),
      .data_o (aligned)
  );

  // Find both minima of every check row
  jh_ldpc_cnu #(
      .LANES(LANES),
      .POS_W(POS_W)
  ) u_cnu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .offset_i      (offset_i),
      .valid_i       (valid_i),
      .first_i       (first_i),
      .last_i        (last_i),
      .index_i       (index_i),
      .q_i           (aligned),
      .record_valid_o(record_valid_o),
      .min1_o        (min1_o),
      .min2_o        (min2_o),
      .index_o       (index_o),
      .parity_o      (parity_o)
  );

endmodule
