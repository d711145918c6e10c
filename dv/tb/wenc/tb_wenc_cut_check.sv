// Split write cut agreement

module tb_wenc_cut_check
  import jh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Write sector taken at a gate rise
    input logic    take_i,
    input jh_tag_t take_tag_i,

    // Recovery unit at the fall of a first fragment
    input logic    recov_judge_i,
    input logic    recov_cut_i,
    input jh_tag_t recov_tag_i,

    // Write encoder at the end of a written first fragment
    input logic    wenc_judge_i,
    input logic    wenc_cut_i,
    input jh_tag_t wenc_tag_i
);

  `include "jh_assert.svh"

  // Verdicts of the sector at the gate
  jh_tag_t sector_tag_q;
  logic    recov_done_q;
  logic    recov_cut_q;
  logic    wenc_done_q;
  logic    wenc_cut_q;
  logic    recov_judge;
  logic    wenc_judge;
  logic    recov_done;
  logic    recov_cut;
  logic    wenc_done;
  logic    wenc_cut;
  logic    paired;

  // A soft reset drops the sector, so neither unit judges in its clock
  assign recov_judge = recov_judge_i && !flush_i;
  assign wenc_judge = wenc_judge_i && !flush_i;

  // Merge each verdict of this clock with the one held for the sector
  assign recov_done = recov_done_q || recov_judge;
  assign recov_cut = recov_judge ? recov_cut_i : recov_cut_q;
  assign wenc_done = wenc_done_q || wenc_judge;
  assign wenc_cut = wenc_judge ? wenc_cut_i : wenc_cut_q;
  assign paired = recov_done && wenc_done && (recov_judge || wenc_judge);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sector_tag_q <= '0;
      recov_done_q <= 1'b0;
      recov_cut_q  <= 1'b0;
      wenc_done_q  <= 1'b0;
      wenc_cut_q   <= 1'b0;
    end else if (flush_i || take_i) begin
      sector_tag_q <= take_tag_i;
      recov_done_q <= 1'b0;
      wenc_done_q  <= 1'b0;
    end else begin
      if (recov_judge) begin
        recov_done_q <= 1'b1;
        recov_cut_q  <= recov_cut_i;
      end
      if (wenc_judge) begin
        wenc_done_q <= 1'b1;
        wenc_cut_q  <= wenc_cut_i;
      end
    end
  end

  // Count the sectors whose two verdicts were compared
  int unsigned agreed;
  int unsigned agreed_cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agreed     <= 0;
      agreed_cut <= 0;
    end else if (paired && recov_cut == wenc_cut) begin
      agreed <= agreed + 1;
      if (wenc_cut) agreed_cut <= agreed_cut + 1;
    end
  end

  `JH_ASSERT(cut_verdicts_agree_a, clk_i, rst_ni, paired |-> recov_cut == wenc_cut)
  `JH_ASSERT(recov_verdict_once_a, clk_i, rst_ni, recov_judge |-> !recov_done_q)
  `JH_ASSERT(wenc_verdict_once_a, clk_i, rst_ni, wenc_judge |-> !wenc_done_q)
  `JH_ASSERT(recov_verdict_tag_a, clk_i, rst_ni, recov_judge |-> recov_tag_i == sector_tag_q)
  `JH_ASSERT(wenc_verdict_tag_a, clk_i, rst_ni, wenc_judge |-> wenc_tag_i == sector_tag_q)
  // The encoder judges only a first fragment it wrote, and the recovery unit judges every one
  `JH_ASSERT(wenc_verdict_paired_a, clk_i, rst_ni,
             take_i && !flush_i |-> !wenc_done_q || recov_done_q)
  `JH_COVER(cut_verdicts_agree_c, clk_i, rst_ni, paired && recov_cut && wenc_cut)

endmodule
