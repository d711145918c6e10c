// Check-node minimum search

module jh_ldpc_cnu
  import jh_pkg::*;
#(
    parameter  int unsigned LANES = 256,
    parameter  int unsigned POS_W = 7,
    localparam int unsigned Q_W   = POST_W,
    localparam int unsigned MAG_W = Q_W - 1,
    localparam int unsigned OUT_W = MSG_W - 1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             flush_i,
    input logic        [      2:0]          offset_i,
    input logic                             valid_i,
    input logic                             first_i,
    input logic                             last_i,
    input logic        [POS_W-1:0]          index_i,
    input logic signed [LANES-1:0][Q_W-1:0] q_i,

    output logic                        record_valid_o,
    output logic [LANES-1:0][OUT_W-1:0] min1_o,
    output logic [LANES-1:0][OUT_W-1:0] min2_o,
    output logic [LANES-1:0][POS_W-1:0] index_o,
    output logic [LANES-1:0]            parity_o
);

  `include "jh_assert.svh"

  localparam logic [MAG_W-1:0] MAG_MAX = '1;
  localparam int unsigned MSG_MAX = (1 << OUT_W) - 1;

  logic [LANES-1:0][MAG_W-1:0] min1_q;
  logic [LANES-1:0][MAG_W-1:0] min2_q;
  logic [LANES-1:0][POS_W-1:0] index_q;
  logic [LANES-1:0]            parity_q;
  logic [LANES-1:0][MAG_W-1:0] min1_d;
  logic [LANES-1:0][MAG_W-1:0] min2_d;
  logic [LANES-1:0][POS_W-1:0] index_d;
  logic [LANES-1:0]            parity_d;

  // Offset and clamp one minimum
  function automatic logic [OUT_W-1:0] message_magnitude(logic [MAG_W-1:0] minimum,
                                                         logic [2:0] offset);
    logic [MAG_W-1:0] reduced;
    reduced = (minimum > MAG_W'(offset)) ? minimum - MAG_W'(offset) : '0;
    return (reduced > MAG_W'(MSG_MAX)) ? OUT_W'(MSG_MAX) : reduced[OUT_W-1:0];
  endfunction

  // Update both minima, keeping the earlier index on a tie
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] magnitude;
      logic [MAG_W-1:0] min1_start;
      logic [MAG_W-1:0] min2_start;
      logic             parity_start;
      magnitude    = q_i[lane][Q_W-1] ? MAG_W'(-q_i[lane]) : q_i[lane][MAG_W-1:0];
      min1_start   = first_i ? MAG_MAX : min1_q[lane];
      min2_start   = first_i ? MAG_MAX : min2_q[lane];
      parity_start = first_i ? 1'b0 : parity_q[lane];
      parity_d[lane] = parity_start ^ q_i[lane][Q_W-1];
      if (first_i || magnitude < min1_start) begin
        min1_d[lane]  = magnitude;
        min2_d[lane]  = min1_start;
        index_d[lane] = index_i;
      end else begin
        min1_d[lane]  = min1_start;
        min2_d[lane]  = (magnitude < min2_start) ? magnitude : min2_start;
        index_d[lane] = index_q[lane];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      min1_q   <= min1_d;
      min2_q   <= min2_d;
      index_q  <= index_d;
      parity_q <= parity_d;
    end
  end

  // Register the finished layer record
  always_ff @(posedge clk_i) begin
    if (valid_i && last_i) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        min1_o[lane] <= message_magnitude(min1_d[lane], offset_i);
        min2_o[lane] <= message_magnitude(min2_d[lane], offset_i);
      end
      index_o  <= index_d;
      parity_o <= parity_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_o <= 1'b0;
    end else begin
      record_valid_o <= valid_i && last_i && !flush_i;
    end
  end

  // Check that no value reaches the unclamped negative limit
  logic q_limit;

  always_comb begin
    q_limit = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      q_limit |= (q_i[lane] == {1'b1, {(Q_W - 1) {1'b0}}});
    end
  end

  `JH_ASSERT(cnu_q_range, clk_i, rst_ni, !(valid_i && q_limit))

endmodule
