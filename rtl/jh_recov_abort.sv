// Gate-length abort detection

module jh_recov_abort
  import jh_pkg::*;
#(
    parameter  jh_build_e   BUILD = BUILD_LARGE,
    localparam int unsigned TAGS  = 1 << TAG_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Read fragments, with the set of a new sector and of the one in progress
    input  logic      rd_take_i,
    input  logic      rd_fragment_i,
    input  logic      rd_gate_i,
    input  logic      rd_last_fall_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the framing fields of each set are needed here
    input  jh_pset_t  rd_start_set_i,
    input  jh_pset_t  rd_set_i,
    input  jh_pset_t  wr_set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  jh_index_t rd_split_bit_i,
    output logic      rd_aborted_o,

    // Write fragments, and the written results they turn into aborts
    input  logic           wr_take_i,
    input  logic           wr_fragment_i,
    input  logic           wr_gate_i,
    input  logic           wr_last_fall_i,
    input  jh_index_t      wr_split_bit_i,
    input  jh_tag_t        wr_start_tag_i,
    input  jh_tag_t        wr_tag_i,
    input  jh_fmt_status_t wr_done_i,
    output jh_fmt_status_t wr_result_o
);

  `include "jh_assert.svh"

  localparam int unsigned LANE_SHIFT = $clog2(lanes(BUILD));
  localparam int unsigned GATE_W = 15;
  localparam int unsigned SPAN_W = GATE_W + LANE_SHIFT;
  localparam logic [GATE_W-1:0] GATE_MAX = '1;

  typedef logic [SPAN_W-1:0] span_t;

  // Bits from a gate rise to the last codeword bit, or for a write to the last postamble bit
  function automatic span_t fragment_span(logic [11:0] preamble, logic [MARK_LEN_W-1:0] mark_len,
                                          jh_index_t secondary_offset, logic [7:0] postamble,
                                          jh_index_t first_bit, logic write);
    span_t span;
    span_t offset;
    offset = span_t'(secondary_offset);
    span   = span_t'(preamble) + span_t'(mark_len) + span_t'(CW_BITS) - span_t'(first_bit);
    if (offset >= span_t'(first_bit) && (offset < span_t'(CW_BITS) ||
                                         (write && offset == span_t'(CW_BITS)))) begin
      span += span_t'(mark_len);
    end
    if (write) begin
      span += span_t'(postamble);
    end
    return span;
  endfunction

  // Gate lengths against the sector's span
  logic  [GATE_W-1:0] rd_clocks_q;
  span_t              rd_span_q;
  logic               rd_aborted_q;
  logic  [GATE_W-1:0] wr_clocks_q;
  span_t              wr_span_q;
  logic  [  TAGS-1:0] wr_aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_clocks_q  <= '0;
      rd_span_q    <= '0;
      rd_aborted_q <= 1'b0;
      wr_clocks_q  <= '0;
      wr_span_q    <= '0;
      wr_aborted_q <= '0;
    end else begin
      rd_aborted_q <= rd_last_fall_i && (span_t'(rd_clocks_q) << LANE_SHIFT) < rd_span_q;

      // Count the clocks of each fragment from its gate rise
      if (rd_take_i || rd_fragment_i) begin
        rd_clocks_q <= GATE_W'(1);
      end else if (rd_gate_i && rd_clocks_q != GATE_MAX) begin
        rd_clocks_q <= rd_clocks_q + 1'b1;
      end
      if (rd_take_i) begin
        rd_span_q <= fragment_span(
            rd_start_set_i.preamble_bits,
            rd_start_set_i.mark_len,
            rd_start_set_i.secondary_offset,
            rd_start_set_i.postamble_bits,
            '0,
            1'b0
        );
      end else if (rd_fragment_i) begin
        rd_span_q <= fragment_span(
            12'(rd_set_i.split_preamble_bits),
            rd_set_i.mark_len,
            rd_set_i.secondary_offset,
            rd_set_i.postamble_bits,
            rd_split_bit_i,
            1'b0
        );
      end

      if (wr_take_i || wr_fragment_i) begin
        wr_clocks_q <= GATE_W'(1);
      end else if (wr_gate_i && wr_clocks_q != GATE_MAX) begin
        wr_clocks_q <= wr_clocks_q + 1'b1;
      end
      if (wr_take_i) begin
        wr_span_q <= fragment_span(
            wr_set_i.preamble_bits,
            wr_set_i.mark_len,
            wr_set_i.secondary_offset,
            wr_set_i.postamble_bits,
            '0,
            1'b1
        );
      end else if (wr_fragment_i) begin
        wr_span_q <= fragment_span(
            12'(wr_set_i.split_preamble_bits),
            wr_set_i.mark_len,
            wr_set_i.secondary_offset,
            wr_set_i.postamble_bits,
            wr_split_bit_i,
            1'b1
        );
      end
      if (wr_take_i) begin
        wr_aborted_q[wr_start_tag_i] <= 1'b0;
      end
      if (wr_last_fall_i) begin
        wr_aborted_q[wr_tag_i] <= (span_t'(wr_clocks_q) << LANE_SHIFT) < wr_span_q;
      end
    end
  end

  assign rd_aborted_o = rd_aborted_q;

  // A write cut short reports an abort instead of its written result
  always_comb begin
    wr_result_o = wr_done_i;
    if (wr_done_i.code == SC_WRITTEN && wr_aborted_q[wr_done_i.tag]) begin
      wr_result_o.code = SC_ABORTED;
    end
  end

  `JH_ASSERT(abort_on_last_fall, clk_i, rst_ni, rd_aborted_q |-> $past(rd_last_fall_i))

endmodule
