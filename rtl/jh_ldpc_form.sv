// Column source at the head of the read pipeline

module jh_ldpc_form
  import jh_pkg::*;
#(
    parameter  int unsigned LANES  = 256,
    parameter  int unsigned ROWS   = 256,
    localparam int unsigned HALVES = LANES / ROWS,
    localparam int unsigned HALF_W = (HALVES > 1) ? $clog2(HALVES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Buffer answers, two clocks after each read
    input logic                        read_i,
    input logic [HALF_W-1:0]           read_half_i,
    input logic                        read_valid_i,
    input logic [  ROWS-1:0][LS_W-1:0] extrinsic_i,
    input logic [  ROWS-1:0][LD_W-1:0] message_sum_i,

    // Stored posterior, a clock after its read
    input logic [LANES-1:0][POST_W-1:0] post_i,

    // Column of the edge at this stage
    input  logic                         first_touch_i,
    input  logic                         first_pass_i,
    output logic [LANES-1:0][POST_W-1:0] form_o,

    // L_s of the column formed at this stage
    output logic [LANES-1:0][LS_W-1:0] extrinsic_o
);

  `include "jh_assert.svh"

  // Track which half each answer carries
  logic [1:0]             read_pipe_q;
  logic [1:0][HALF_W-1:0] read_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pipe_q <= '0;
      read_half_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[0], read_i};
      read_half_q <= {read_half_q[0], read_half_i};
    end
  end

  // Gather the halves of a column
  logic [LANES-1:0][  LS_W-1:0] extrinsic_q;
  logic [LANES-1:0][  LD_W-1:0] sum_q;
  logic [LANES-1:0][POST_W-1:0] post_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        extrinsic_q[int'(read_half_q[1])*ROWS+row] <= extrinsic_i[row];
        sum_q[int'(read_half_q[1])*ROWS+row]       <= message_sum_i[row];
      end
    end
    post_q <= post_i;
  end

  // Form P = L_s + L_d at the first touch or take the stored posterior
  always_ff @(posedge clk_i) begin
    if (first_touch_i) begin
      for (int unsigned row = 0; row < LANES; row++) begin
        logic signed [POST_W-1:0] extrinsic;
        logic signed [POST_W-1:0] sum;
        extrinsic = POST_W'($signed(extrinsic_q[row]));
        sum = first_pass_i ? '0 : POST_W'($signed(sum_q[row]));
        form_o[row] <= POST_W'(extrinsic + sum);
      end
    end else begin
      form_o <= post_q;
    end
  end

  assign extrinsic_o = extrinsic_q;

  `JH_ASSERT(form_read_latency, clk_i, rst_ni, read_valid_i == read_pipe_q[1])

endmodule
