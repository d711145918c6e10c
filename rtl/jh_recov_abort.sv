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
    input  logic      rd_split_i,
    input  logic      rd_gate_i,
    input  logic      rd_last_fall_i,
    input  logic      flush_i,
    input  logic      sync_valid_i,
    input  logic      sync_missed_i,
    input  jh_index_t sync_origin_i,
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
    input  jh_index_t      wr_start_bit_i,
    input  jh_tag_t        wr_start_tag_i,
    input  jh_tag_t        wr_tag_i,
    input  jh_fmt_status_t wr_done_i,
    output logic           wr_first_cut_o,
    output jh_fmt_status_t wr_result_o
);

  `include "jh_assert.svh"

  localparam int unsigned LANE_SHIFT = $clog2(lanes(BUILD));
  localparam int unsigned GATE_W = 15;
  localparam int unsigned SPAN_W = GATE_W + LANE_SHIFT;
  localparam logic [GATE_W-1:0] GATE_MAX = '1;

  typedef logic [SPAN_W-1:0] span_t;

  // Bits from a write gate rise to the last postamble bit
  function automatic span_t fragment_span(logic [11:0] preamble, logic [MARK_LEN_W-1:0] mark_len,
                                          jh_index_t secondary_offset, logic [7:0] postamble,
                                          jh_index_t first_bit);
    span_t span;
    span_t offset;
    offset = span_t'(secondary_offset);
    span = span_t'(preamble) + span_t'(mark_len) + span_t'(CW_BITS) - span_t'(first_bit) +
        span_t'(postamble);
    if (offset >= span_t'(first_bit) && offset <= span_t'(CW_BITS)) begin
      span += span_t'(mark_len);
    end
    return span;
  endfunction

  // Bits from a write gate rise to codeword bit split_bit-1 of a first fragment
  function automatic span_t first_span(logic [11:0] preamble, logic [MARK_LEN_W-1:0] mark_len,
                                       jh_index_t secondary_offset, jh_index_t split_bit);
    span_t span;
    span = span_t'(preamble) + span_t'(mark_len) + span_t'(split_bit);
    if (secondary_offset < split_bit) span += span_t'(mark_len);
    return span;
  endfunction

  // Gate position of the last codeword bit, less the fragment's origin, plus one. The search
  // window's first block holds stream position 0, so its gate position b_W L is added here.
  function automatic span_t fragment_extent(logic [11:0] preamble, logic [11:0] search_window,
                                            logic [MARK_LEN_W-1:0] mark_len,
                                            jh_index_t secondary_offset, jh_index_t first_bit);
    span_t window;
    span_t half;
    span_t extent;
    half   = span_t'(search_window) >> 1;
    window = (span_t'(preamble) >= half) ? ((span_t'(preamble) - half) >> LANE_SHIFT) : '0;
    extent = (window << LANE_SHIFT) + span_t'(CW_BITS) - span_t'(first_bit);
    if (secondary_offset >= first_bit && span_t'(secondary_offset) < span_t'(CW_BITS)) begin
      extent += span_t'(mark_len);
    end
    return extent;
  endfunction

  // Read gate length against the codeword as its sync result places it
  logic  [GATE_W-1:0] rd_clocks_q;
  span_t              rd_extent_q;
  logic               rd_pending_q;
  logic               rd_fell_q;
  logic  [GATE_W-1:0] rd_fall_clocks_q;
  logic               rd_synced_q;
  logic               rd_found_q;
  span_t              rd_limit_q;
  logic               rd_aborted_q;
  logic               rd_short;
  logic               rd_cut;
  logic               rd_sync;
  logic               rd_fell;
  logic               rd_synced;
  logic               rd_found;
  span_t              rd_limit;
  logic  [GATE_W-1:0] rd_fall_clocks;
  logic               rd_judge;

  // Write gate length against the nominal span
  logic  [GATE_W-1:0] wr_clocks_q;
  span_t              wr_span_q;
  span_t              wr_first_span_q;
  logic  [  TAGS-1:0] wr_aborted_q;

  // Judge the last fragment once both its gate fall and its sync result are in. A sync result
  // in the clock of the next read start still belongs to the read before, because the timing
  // loop restarts its search at the end of that clock, so the judgement is made there too.
  assign rd_sync = sync_valid_i && rd_pending_q;
  assign rd_fell = rd_fell_q || (rd_last_fall_i && rd_pending_q);
  assign rd_synced = rd_synced_q || rd_sync;
  assign rd_found = rd_synced_q ? rd_found_q : !sync_missed_i;
  assign rd_limit = rd_synced_q ? rd_limit_q : span_t'(sync_origin_i) + rd_extent_q;
  assign rd_fall_clocks = rd_fell_q ? rd_fall_clocks_q : rd_clocks_q;
  assign rd_judge = rd_pending_q && rd_fell && rd_synced && !flush_i;

  // Compare the gate with the codeword as placed
  assign rd_short = rd_judge && rd_found && ((span_t'(rd_fall_clocks) << LANE_SHIFT) < rd_limit);

  // Abort a read whose sync result is still owed at the next read start. Its search stops
  // there, and a gate that fell before its sync result came is far short of any codeword.
  assign rd_cut = rd_take_i && rd_pending_q && rd_fell_q && !rd_synced && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_clocks_q      <= '0;
      rd_extent_q      <= '0;
      rd_pending_q     <= 1'b0;
      rd_fell_q        <= 1'b0;
      rd_fall_clocks_q <= '0;
      rd_synced_q      <= 1'b0;
      rd_found_q       <= 1'b0;
      rd_limit_q       <= '0;
      rd_aborted_q     <= 1'b0;
      wr_clocks_q      <= '0;
      wr_span_q        <= '0;
      wr_first_span_q  <= '0;
      wr_aborted_q     <= '0;
    end else begin
      rd_aborted_q <= rd_short && !rd_take_i;

      // Count the clocks of each fragment from its gate rise
      if (rd_take_i || rd_fragment_i) begin
        rd_clocks_q <= GATE_W'(1);
      end else if (rd_gate_i && rd_clocks_q != GATE_MAX) begin
        rd_clocks_q <= rd_clocks_q + 1'b1;
      end

      // Follow the last fragment from its rise to its judgement
      if (flush_i) begin
        rd_pending_q <= 1'b0;
      end else if (rd_take_i || rd_fragment_i) begin
        rd_pending_q <= rd_fragment_i || !rd_split_i;
      end else if (rd_judge) begin
        rd_pending_q <= 1'b0;
      end
      if (rd_take_i || rd_fragment_i) begin
        rd_fell_q   <= 1'b0;
        rd_synced_q <= 1'b0;
      end else begin
        if (rd_last_fall_i && rd_pending_q) begin
          rd_fell_q        <= 1'b1;
          rd_fall_clocks_q <= rd_clocks_q;
        end
        if (rd_sync) begin
          rd_synced_q <= 1'b1;
          rd_found_q  <= !sync_missed_i;
          rd_limit_q  <= rd_limit;
        end
      end
      if (rd_take_i) begin
        rd_extent_q <= fragment_extent(
            rd_start_set_i.preamble_bits,
            rd_start_set_i.search_window,
            rd_start_set_i.mark_len,
            rd_start_set_i.secondary_offset,
            '0
        );
      end else if (rd_fragment_i) begin
        rd_extent_q <= fragment_extent(
            12'(rd_set_i.split_preamble_bits),
            rd_set_i.search_window,
            rd_set_i.mark_len,
            rd_set_i.secondary_offset,
            rd_split_bit_i
        );
      end

      if (wr_take_i || wr_fragment_i) begin
        wr_clocks_q <= GATE_W'(1);
      end else if (wr_gate_i && wr_clocks_q != GATE_MAX) begin
        wr_clocks_q <= wr_clocks_q + 1'b1;
      end
      if (wr_take_i) begin
        wr_first_span_q <= first_span(
            wr_set_i.preamble_bits, wr_set_i.mark_len, wr_set_i.secondary_offset, wr_start_bit_i
        );
        wr_span_q <= fragment_span(
            wr_set_i.preamble_bits,
            wr_set_i.mark_len,
            wr_set_i.secondary_offset,
            wr_set_i.postamble_bits,
            '0
        );
      end else if (wr_fragment_i) begin
        wr_span_q <= fragment_span(
            12'(wr_set_i.split_preamble_bits),
            wr_set_i.mark_len,
            wr_set_i.secondary_offset,
            wr_set_i.postamble_bits,
            wr_split_bit_i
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

  // Report a judgement made at a read start in its own clock, while the scheduler still takes
  // the pulse for the read before. A registered pulse would land on the new sector.
  assign rd_aborted_o = rd_aborted_q || (rd_short && rd_take_i) || rd_cut;

  // A write cut short reports an abort instead of its written result
  always_comb begin
    wr_result_o = wr_done_i;
    if (wr_done_i.code == SC_WRITTEN && wr_aborted_q[wr_done_i.tag]) begin
      wr_result_o.code = SC_ABORTED;
    end
  end

  // A first fragment whose gate falls in this clock has not written bit split_bit-1
  assign wr_first_cut_o = (span_t'(wr_clocks_q) << LANE_SHIFT) < wr_first_span_q;

  `JH_ASSERT(abort_after_fall, clk_i, rst_ni, rd_aborted_q |-> $past(rd_fell))
  `JH_ASSERT(abort_after_sync, clk_i, rst_ni, rd_aborted_q |-> $past(rd_synced && rd_found))
  `JH_COVER(abort_judged_at_sync, clk_i, rst_ni, rd_judge && rd_fell_q && !rd_synced_q)
  `JH_COVER(abort_judged_at_fall, clk_i, rst_ni, rd_judge && rd_synced_q && !rd_fell_q)
  `JH_COVER(abort_judged_at_start, clk_i, rst_ni, rd_short && rd_take_i)
  `JH_COVER(abort_cut_at_start, clk_i, rst_ni, rd_cut)

endmodule
