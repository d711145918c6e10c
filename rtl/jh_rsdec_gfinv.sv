// GF(2^12) inverse by exponentiation

module jh_rsdec_gfinv
  import jh_rsdec_gf_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic              valid_i,
    input gf_t               value_i,
    input logic [SIDE_W-1:0] side_i,

    output logic              valid_o,
    output gf_t               inverse_o,
    output logic [SIDE_W-1:0] side_o
);

  `include "jh_assert.svh"

  // a^-1 = a^(2^12 - 2), one square and multiply per stage
  localparam int unsigned STAGES = GF_W - 1;

  logic [STAGES:0] valid_q;
  // The last square is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  gf_t [STAGES:0] square_q;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_t [STAGES:0] product_q;
  logic [STAGES:0][SIDE_W-1:0] side_q;

  assign valid_q[0]   = valid_i;
  assign square_q[0]  = value_i;
  assign product_q[0] = gf_t'(1);
  assign side_q[0]    = side_i;

  for (genvar k = 1; k <= STAGES; k++) begin : g_stage
    gf_t square;
    assign square = gf_mul(square_q[k-1], square_q[k-1]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[k] <= 1'b0;
      end else begin
        valid_q[k] <= valid_q[k-1] && !flush_i;
      end
    end

    always_ff @(posedge clk_i) begin
      square_q[k]  <= square;
      product_q[k] <= gf_mul(product_q[k-1], square);
      side_q[k]    <= side_q[k-1];
    end
  end

  assign valid_o   = valid_q[STAGES];
  assign inverse_o = product_q[STAGES];
  assign side_o    = side_q[STAGES];

  `JH_ASSERT_KNOWN(gfinv_valid_known, clk_i, rst_ni, valid_o)

endmodule
