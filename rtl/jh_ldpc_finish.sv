// Message sums and decisions at a column's last touch

module jh_ldpc_finish
  import jh_pkg::*;
#(
    parameter int unsigned LANES = 256,
    parameter int unsigned ROWS  = 256,
    parameter int unsigned COL_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Posterior and L_s in column order
    input logic                         finish_i,
    input logic [LANES-1:0][POST_W-1:0] column_i,
    input logic [LANES-1:0][  LS_W-1:0] extrinsic_i,

    // Buffer write of the finished column, a clock later
    input  logic                            write_i,
    input  logic      [COL_W-1:0]           write_column_i,
    output logic                            write_o,
    output jh_index_t                       write_column_o,
    output logic      [ ROWS-1:0][LD_W-1:0] write_message_sum_o,
    output logic      [LANES-1:0]           decision_o
);

  `include "jh_assert.svh"

  localparam int unsigned HALVES = LANES / ROWS;
  localparam int unsigned HALF_W = (HALVES > 1) ? $clog2(HALVES) : 1;
  localparam int unsigned LD_MAX = (1 << (LD_W - 1)) - 1;

  function automatic logic [LD_W-1:0] clamp_sum(logic signed [POST_W+1:0] value);
    logic [LD_W-1:0] clamped;
    if (value > $signed((POST_W + 2)'(LD_MAX))) begin
      clamped = LD_W'(LD_MAX);
    end else if (value < -$signed((POST_W + 2)'(LD_MAX))) begin
      clamped = LD_W'(-LD_MAX);
    end else begin
      clamped = value[LD_W-1:0];
    end
    return clamped;
  endfunction

  // Take L_d = P - L_s and the hard decisions
  logic [LANES-1:0][LD_W-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    if (finish_i) begin
      for (int unsigned row = 0; row < LANES; row++) begin
        logic signed [POST_W+1:0] difference;
        difference = (POST_W + 2)'($signed(column_i[row])) -
            (POST_W + 2)'($signed(extrinsic_i[row]));
        sum_q[row]      <= clamp_sum(difference);
        decision_o[row] <= column_i[row][POST_W-1];
      end
    end
  end

  // Send one half a clock
  logic [HALF_W-1:0] half_q;
  logic [ COL_W-1:0] column_q;
  logic              more;

  assign more = half_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q   <= '0;
      column_q <= '0;
    end else if (flush_i) begin
      half_q <= '0;
    end else if (write_o) begin
      half_q <= (HALVES > 1 && half_q != HALF_W'(HALVES - 1)) ? half_q + 1'b1 : '0;
      if (!more) begin
        column_q <= write_column_i;
      end
    end
  end

  always_comb begin
    int unsigned half;
    int unsigned column;
    half = int'(half_q);
    column = more ? int'(column_q) : int'(write_column_i);
    write_o = (more || write_i) && !flush_i;
    write_column_o = jh_index_t'(column * HALVES + half);
    write_message_sum_o = sum_q[0+:ROWS];
    for (int unsigned index = 1; index < HALVES; index++) begin
      if (half_q == HALF_W'(index)) begin
        write_message_sum_o = sum_q[index*ROWS+:ROWS];
      end
    end
  end

  `JH_ASSERT_NEVER(finish_overlap, clk_i, rst_ni, write_i && more)

endmodule
