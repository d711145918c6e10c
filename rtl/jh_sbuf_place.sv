// Frame to codeword placement

module jh_sbuf_place
  import jh_pkg::*;
#(
    parameter int unsigned LANES = 32
) (
    input  logic      [MARK_LEN_W-1:0] mark_len_i,
    input  jh_index_t                  secondary_offset_i,
    input  jh_index_t                  position_i,
    output logic      [     LANES-1:0] codeword_o,
    output logic      [     LANES-1:0] parity_o,
    output jh_index_t                  index_o           [LANES]
);

  localparam int unsigned POS_W = INDEX_W + 1;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned OFFSET_W = $clog2(GROUP_BITS);
  localparam int unsigned PAIRS_FULL = jh_code_main_pkg::PAIRS_FULL;
  localparam int unsigned GROUPS_FULL = jh_code_main_pkg::GROUPS_FULL;

  typedef logic [POS_W-1:0] position_t;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    position_t                frame;
    position_t                written;
    position_t                mark;
    position_t                secondary_start;
    position_t                secondary_end;
    position_t                frame_end;
    logic                     in_codeword;
    logic      [ GROUP_W-1:0] group_index;
    logic      [OFFSET_W-1:0] offset;
    logic                     full;
    position_t                pairs_before;
    logic                     first_bit;
    logic                     second_bit;
    position_t                pair_index;
    position_t                pairs_done;

    // Split the frame at both marks
    always_comb begin
      mark = position_t'(mark_len_i);
      frame = position_t'(position_i) + position_t'(lane);
      secondary_start = mark + position_t'(secondary_offset_i);
      secondary_end = secondary_start + mark;
      frame_end = (mark << 1) + position_t'(CW_BITS);
      in_codeword = 1'b0;
      written = '0;
      if (frame >= mark && frame < secondary_start) begin
        in_codeword = 1'b1;
        written = frame - mark;
      end else if (frame >= secondary_end && frame < frame_end) begin
        in_codeword = 1'b1;
        written = frame - (mark << 1);
      end
    end

    // Find parity pairs in_codeword the group
    always_comb begin
      group_index = GROUP_W'(written >> OFFSET_W);
      offset = written[OFFSET_W-1:0];
      full = group_index < GROUP_W'(GROUPS_FULL);
      pairs_before = full ? position_t'(PAIRS_FULL) * position_t'(group_index) :
          (position_t'(PAIRS_FULL - 1) * position_t'(group_index) + position_t'(GROUPS_FULL));
      first_bit = 1'b0;
      second_bit = 1'b0;
      pair_index = '0;
      pairs_done = '0;
      for (int unsigned pair = 0; pair < PAIRS_FULL; pair++) begin
        if (full || pair + 1 < PAIRS_FULL) begin
          if (offset == OFFSET_W'(jh_code_main_pkg::PAIR_OFFSET[pair])) begin
            first_bit  = 1'b1;
            pair_index = position_t'(pair);
          end
          if (offset == OFFSET_W'(jh_code_main_pkg::PAIR_OFFSET[pair] + 1)) begin
            second_bit = 1'b1;
            pair_index = position_t'(pair);
          end
          if (32'(offset) > jh_code_main_pkg::PAIR_OFFSET[pair] + 1) begin
            pairs_done = pairs_done + 1'b1;
          end
        end
      end
    end

    // Parity bits follow the info field
    always_comb begin
      codeword_o[lane] = in_codeword;
      parity_o[lane]   = in_codeword && (first_bit || second_bit);
      if (first_bit || second_bit) begin
        index_o[lane] = jh_index_t'(position_t'(INFO_BITS) +
                                    ((pairs_before + pair_index) << 1) + position_t'(second_bit));
      end else begin
        index_o[lane] = jh_index_t'(written - ((pairs_before + pairs_done) << 1));
      end
    end
  end

endmodule
