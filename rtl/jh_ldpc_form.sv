// Column source at the head of the read pipeline

module jh_ldpc_form
  import jh_pkg::*;
#(
    parameter  int unsigned LANES   = 256,
    parameter  int unsigned ROWS    = 256,
    parameter  int unsigned COLUMNS = 138,
    parameter  int unsigned KB      = 132,
    localparam int unsigned HALVES  = LANES / ROWS,
    localparam int unsigned HALF_W  = (HALVES > 1) ? $clog2(HALVES) : 1,
    localparam int unsigned COL_W   = (COLUMNS > 1) ? $clog2(COLUMNS) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // RS parity of the pass, steady from the clock after the accept
    input logic                   load_i,
    input logic [RS_PARITY_W-1:0] parity_i,

    // Buffer answers, two clocks after each read
    input logic                        read_i,
    input logic [HALF_W-1:0]           read_half_i,
    input logic                        read_valid_i,
    input logic [  ROWS-1:0][LS_W-1:0] extrinsic_i,
    input logic [  ROWS-1:0][LD_W-1:0] message_sum_i,

    // Stored posterior, a clock after its read
    input logic [LANES-1:0][POST_W-1:0] post_i,

    // Column of the edge one stage ahead and at this stage
    input  logic [COL_W-1:0]             column_ahead_i,
    input  logic                         first_touch_i,
    input  logic                         first_pass_i,
    output logic [LANES-1:0][POST_W-1:0] form_o
);

  `include "jh_assert.svh"

  localparam int unsigned KNOWN_LLR = 255;

  // Track which half each answer carries
  // Drop the reads in flight on a flush, as the buffer drops their answers.
  logic [1:0]             read_pipe_q;
  logic [1:0][HALF_W-1:0] read_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pipe_q <= '0;
      read_half_q <= '0;
    end else begin
      read_pipe_q <= flush_i ? '0 : {read_pipe_q[0], read_i};
      read_half_q <= {read_half_q[0], read_half_i};
    end
  end

  // Gather the halves of a column
  logic [LANES-1:0][  LS_W-1:0] extrinsic_q;
  logic [LANES-1:0][  LD_W-1:0] sum_q;
  logic [LANES-1:0][POST_W-1:0] post_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      for (int unsigned half = 0; half < HALVES; half++) begin
        if (read_half_q[1] == HALF_W'(half)) begin
          extrinsic_q[half*ROWS+:ROWS] <= extrinsic_i;
          sum_q[half*ROWS+:ROWS]       <= message_sum_i;
        end
      end
    end
    post_q <= post_i;
  end

  // Find where the pad of the info field starts
  localparam int unsigned PAD_W = 16;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned PAD_COL_W = PAD_W - LANE_W;

  logic [      PAD_W-1:0] pad_start;
  logic [  PAD_COL_W-1:0] pad_column_q;
  logic [     LANE_W-1:0] pad_lane_q;
  logic [      LANES-1:0] pad_lanes_q;

  assign pad_start = PAD_W'(SYM_W * RS_K) + PAD_W'(parity_i) * PAD_W'(SYM_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_column_q <= '0;
      pad_lane_q   <= '0;
      pad_lanes_q  <= '0;
    end else begin
      if (load_i) begin
        pad_column_q <= pad_start[PAD_W-1:LANE_W];
        pad_lane_q   <= pad_start[LANE_W-1:0];
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pad_lanes_q[lane] <= LANE_W'(lane) >= pad_lane_q;
      end
    end
  end

  // Mark the known lanes of the next column
  logic [LANES-1:0] known_q;
  logic             info_column;

  assign info_column = 32'(column_ahead_i) < KB;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (info_column && PAD_COL_W'(column_ahead_i) > pad_column_q) begin
      known_q <= '1;
    end else if (info_column && PAD_COL_W'(column_ahead_i) == pad_column_q) begin
      known_q <= pad_lanes_q;
    end else begin
      known_q <= '0;
    end
  end

  // Form P = L_s + L_d at the first touch or take the stored posterior. A
  // known bit takes full confidence instead, and its value is the parity of
  // its lane because a column starts on an even codeword bit.
  always_ff @(posedge clk_i) begin
    if (first_touch_i) begin
      for (int unsigned row = 0; row < LANES; row++) begin
        logic signed [POST_W-1:0] extrinsic;
        logic signed [POST_W-1:0] sum;
        extrinsic = POST_W'($signed(extrinsic_q[row]));
        sum = first_pass_i ? '0 : POST_W'($signed(sum_q[row]));
        if (known_q[row]) begin
          form_o[row] <= row[0] ? -POST_W'(KNOWN_LLR) : POST_W'(KNOWN_LLR);
        end else begin
          form_o[row] <= POST_W'(extrinsic + sum);
        end
      end
    end else begin
      form_o <= post_q;
    end
  end

  `JH_ASSERT(form_parity_legal, clk_i, rst_ni,
             load_i |-> !parity_i[0] && (parity_i <= RS_PARITY_W'(RS_PARITY_MAX)))
  `JH_ASSERT(form_read_latency, clk_i, rst_ni, read_valid_i == read_pipe_q[1])

endmodule
