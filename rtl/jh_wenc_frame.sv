// Write framer

module jh_wenc_frame
  import jh_pkg::*;
#(
    parameter int unsigned L = 8,
    localparam int unsigned POS_W = 17,
    localparam int unsigned WRITTEN = 3 * L,
    localparam int unsigned LANE_W = $clog2(L + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Fragment layout, loaded at the gate rise
    input logic                  start_i,
    input logic                  gate_i,
    input logic [     POS_W-1:0] preamble_end_i,
    input logic [     POS_W-1:0] primary_end_i,
    input logic [     POS_W-1:0] first_end_i,
    input logic [     POS_W-1:0] secondary_end_i,
    input logic [     POS_W-1:0] second_end_i,
    input logic [  MARK_MAX-1:0] mark_primary_i,
    input logic [  MARK_MAX-1:0] mark_secondary_i,
    input logic [MARK_LEN_W-1:0] mark_len_i,

    // Written bits from the feed of the buffer being written
    input  logic [WRITTEN-1:0] written_i,
    output logic [ LANE_W-1:0] consume_o,

    output logic [L-1:0] nrz_o,
    // The chunk of this clock holds the fragment's last codeword bit or a later one
    output logic         reached_o
);

  localparam int unsigned WRITTEN_IDX_W = $clog2(WRITTEN);

  logic active_q;
  logic reached_q;
  logic [POS_W-1:0] position_q;
  logic [POS_W-1:0] preamble_end_q, primary_end_q, first_end_q, secondary_end_q, second_end_q;
  logic [MARK_MAX-1:0] mark_primary_q, mark_secondary_q;
  logic [MARK_LEN_W-1:0] mark_len_q;
  logic [L-1:0] frame_bits;
  logic [LANE_W-1:0] consumed;

  // Lay out the framed bits of this clock
  always_comb begin
    logic [POS_W-1:0] lane_position;
    logic [MARK_LEN_W-1:0] mark_index;
    logic [1:0] tail_phase;
    consumed = '0;
    for (int unsigned lane = 0; lane < L; lane++) begin
      lane_position = position_q + POS_W'(lane);
      mark_index = '0;
      tail_phase = lane_position[1:0] - second_end_q[1:0];
      if (lane_position < preamble_end_q) begin
        frame_bits[lane] = !lane_position[1];
      end else if (lane_position < primary_end_q) begin
        mark_index = mark_len_q - 1'b1 - MARK_LEN_W'(lane_position - preamble_end_q);
        frame_bits[lane] = mark_primary_q[mark_index];
      end else if (lane_position < first_end_q) begin
        frame_bits[lane] = written_i[WRITTEN_IDX_W'(consumed)];
        consumed = consumed + 1'b1;
      end else if (lane_position < secondary_end_q) begin
        mark_index = mark_len_q - 1'b1 - MARK_LEN_W'(lane_position - first_end_q);
        frame_bits[lane] = mark_secondary_q[mark_index];
      end else if (lane_position < second_end_q) begin
        frame_bits[lane] = written_i[WRITTEN_IDX_W'(consumed)];
        consumed = consumed + 1'b1;
      end else begin
        frame_bits[lane] = (tail_phase < 2'd2);
      end
    end
    if (!active_q) consumed = '0;
  end

  assign consume_o = consumed;
  assign reached_o = reached_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      reached_q <= 1'b0;
      position_q <= '0;
      preamble_end_q <= '0;
      primary_end_q <= '0;
      first_end_q <= '0;
      secondary_end_q <= '0;
      second_end_q <= '0;
      mark_primary_q <= '0;
      mark_secondary_q <= '0;
      mark_len_q <= '0;
      nrz_o <= '0;
    end else begin
      active_q <= gate_i;
      nrz_o <= frame_bits;

      // Hold the position once every lane is in the tail pattern. Look one chunk ahead for
      // the end of the codeword bits, so that the gate fall sees a flop.
      if (start_i) begin
        position_q <= '0;
        reached_q <= (POS_W'(L) >= second_end_i);
        preamble_end_q <= preamble_end_i;
        primary_end_q <= primary_end_i;
        first_end_q <= first_end_i;
        secondary_end_q <= secondary_end_i;
        second_end_q <= second_end_i;
        mark_primary_q <= mark_primary_i;
        mark_secondary_q <= mark_secondary_i;
        mark_len_q <= mark_len_i;
      end else if (active_q && position_q < second_end_q) begin
        position_q <= position_q + POS_W'(L);
        reached_q  <= (position_q + POS_W'(2 * L) >= second_end_q);
      end
    end
  end

endmodule
