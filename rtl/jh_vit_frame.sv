// Viterbi stream framing

module jh_vit_frame
  import jh_pkg::*;
  import jh_vit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Sector and fragment starts
    input logic            rd_start_i,
    input logic            rd_fragment_i,
    // Only the split fields of the sector and the framing of the set are read
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_read_sector_t rd_sector_i,
    input jh_pset_t        pset_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Window start of a stream
    input logic           start_i,
    input jh_vit_stream_t start_stream_i,

    // Framing of the selected stream
    input  jh_vit_stream_t              select_i,
    output logic       [MARK_LEN_W-1:0] mark_len_o,
    output jh_index_t                   secondary_offset_o,
    output jh_index_t                   written_base_o,
    output jh_index_t                   written_limit_o,
    output jh_index_t                   info_base_o,
    output logic [$clog2(PARITY_BITS)-1:0] parity_base_o,
    output logic                        opens_o,
    output logic                        partial_o,
    output logic                        fragment_o
);

  `include "jh_assert.svh"

  // Note the fragment start until its window opens
  logic fragment_pending_q;
  logic sector_open_q;
  logic fragment;

  assign fragment = fragment_pending_q || rd_fragment_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fragment_pending_q <= 1'b0;
      sector_open_q      <= 1'b0;
    end else if (flush_i || rd_start_i) begin
      fragment_pending_q <= 1'b0;
      sector_open_q      <= 1'b0;
    end else if (start_i) begin
      fragment_pending_q <= 1'b0;
      sector_open_q      <= 1'b1;
    end else if (rd_fragment_i) begin
      fragment_pending_q <= 1'b1;
    end
  end

  // Count the info and parity bits ahead of the split
  logic [0:0] split_parity;
  logic [0:0] split_codeword;
  jh_index_t split_index[1];
  jh_index_t split_info;
  jh_index_t split_parities;

  jh_sbuf_place #(
      .LANES(1)
  ) u_split_place (
      .mark_len_i        ('0),
      .secondary_offset_i('1),
      .position_i        (rd_sector_i.split_bit),
      .codeword_o        (split_codeword),
      .parity_o          (split_parity),
      .index_o           (split_index)
  );

  always_comb begin
    if (split_parity[0]) begin
      split_parities = split_index[0] - jh_index_t'(INFO_BITS);
      split_info     = rd_sector_i.split_bit - split_parities;
    end else begin
      split_info     = split_index[0];
      split_parities = rd_sector_i.split_bit - split_index[0];
    end
  end

  // Frame each stream at its window start
  logic [STREAMS-1:0][MARK_LEN_W-1:0] mark_len_q;
  jh_index_t [STREAMS-1:0] secondary_offset_q;
  jh_index_t [STREAMS-1:0] written_base_q;
  jh_index_t [STREAMS-1:0] written_limit_q;
  jh_index_t [STREAMS-1:0] info_base_q;
  logic [STREAMS-1:0][$clog2(PARITY_BITS)-1:0] parity_base_q;
  logic [STREAMS-1:0] opens_q;
  logic [STREAMS-1:0] partial_q;
  logic [STREAMS-1:0] fragment_q;
  logic second_has_mark;

  assign second_has_mark = pset_i.secondary_offset >= rd_sector_i.split_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_len_q         <= '0;
      secondary_offset_q <= '0;
      written_base_q     <= '0;
      written_limit_q    <= '0;
      info_base_q        <= '0;
      parity_base_q      <= '0;
      opens_q            <= '0;
      partial_q          <= '0;
      fragment_q         <= '0;
    end else if (start_i) begin
      mark_len_q[start_stream_i]      <= pset_i.mark_len;
      opens_q[start_stream_i]         <= !fragment || !sector_open_q;
      partial_q[start_stream_i]       <= rd_sector_i.split && !fragment;
      fragment_q[start_stream_i]      <= fragment;
      info_base_q[start_stream_i]     <= split_info;
      parity_base_q[start_stream_i]   <= $clog2(PARITY_BITS)'(split_parities);
      written_limit_q[start_stream_i] <= (rd_sector_i.split && !fragment) ?
          rd_sector_i.split_bit : jh_index_t'(CW_BITS);

      // The second fragment counts from written bit split_bit and holds the
      // secondary mark only when it lies at or past the split
      if (fragment) begin
        written_base_q[start_stream_i]     <= rd_sector_i.split_bit;
        secondary_offset_q[start_stream_i] <= second_has_mark ?
            pset_i.secondary_offset - rd_sector_i.split_bit : '1;
      end else begin
        written_base_q[start_stream_i]     <= '0;
        secondary_offset_q[start_stream_i] <= pset_i.secondary_offset;
      end
    end
  end

  assign mark_len_o         = mark_len_q[select_i];
  assign secondary_offset_o = secondary_offset_q[select_i];
  assign written_base_o     = written_base_q[select_i];
  assign written_limit_o    = written_limit_q[select_i];
  assign info_base_o        = info_base_q[select_i];
  assign parity_base_o      = parity_base_q[select_i];
  assign opens_o            = opens_q[select_i];
  assign partial_o          = partial_q[select_i];
  assign fragment_o         = fragment_q[select_i];

  `JH_ASSERT_NEVER(a_split_outside, clk_i, rst_ni,
                   start_i && rd_sector_i.split && !split_codeword[0])

endmodule
