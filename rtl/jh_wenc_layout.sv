// Fragment layout

module jh_wenc_layout
  import jh_pkg::*;
#(
    localparam int unsigned POS_W = 17
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      [     POS_W-1:0] preamble_bits_i,
    input logic      [MARK_LEN_W-1:0] mark_len_i,
    input jh_index_t                  secondary_offset_i,
    input logic      [     POS_W-1:0] start_bit_i,
    input logic      [     POS_W-1:0] end_bit_i,

    output logic [POS_W-1:0] preamble_end_o,
    output logic [POS_W-1:0] primary_end_o,
    output logic [POS_W-1:0] first_end_o,
    output logic [POS_W-1:0] secondary_end_o,
    output logic [POS_W-1:0] second_end_o
);

  logic [POS_W-1:0] secondary;
  logic [POS_W-1:0] mark;
  logic [POS_W-1:0] before_q, after_q, whole_q;
  logic             inside_q;
  logic [POS_W-1:0] preamble_end_q;
  logic [POS_W-1:0] primary_end_q;
  logic [POS_W-1:0] first_end_q;
  logic [POS_W-1:0] secondary_end_q;
  logic [POS_W-1:0] second_end_q;

  assign secondary = POS_W'(secondary_offset_i);
  assign mark = POS_W'(mark_len_i);

  // Compute one sum a clock from inputs that hold still for the sector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q <= '0;
      after_q <= '0;
      whole_q <= '0;
      inside_q <= 1'b0;
      preamble_end_q <= '0;
      primary_end_q <= '0;
      first_end_q <= '0;
      secondary_end_q <= '0;
      second_end_q <= '0;
    end else begin
      // The secondary mark also follows the last bit when its offset is the codeword length
      inside_q <= (start_bit_i <= secondary && secondary < end_bit_i) ||
          (secondary == end_bit_i && end_bit_i == POS_W'(CW_BITS));
      before_q <= secondary - start_bit_i;
      after_q <= end_bit_i - secondary;
      whole_q <= end_bit_i - start_bit_i;
      preamble_end_q <= preamble_bits_i;
      primary_end_q <= preamble_bits_i + mark;
      first_end_q <= primary_end_q + (inside_q ? before_q : whole_q);
      secondary_end_q <= first_end_q + (inside_q ? mark : '0);
      second_end_q <= secondary_end_q + (inside_q ? after_q : '0);
    end
  end

  assign preamble_end_o  = preamble_end_q;
  assign primary_end_o   = primary_end_q;
  assign first_end_o     = first_end_q;
  assign secondary_end_o = secondary_end_q;
  assign second_end_o    = second_end_q;

endmodule
