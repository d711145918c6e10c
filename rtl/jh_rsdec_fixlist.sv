// RS correction list with rewind

module jh_rsdec_fixlist
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Decoder side, a rewind drops every entry pushed since the last mark
    input  logic       mark_i,
    input  logic       push_i,
    input  jh_rs_fix_t push_data_i,
    input  logic       rewind_i,
    output logic       room_o,

    // Stream side
    input  logic       pop_i,
    output logic       head_valid_o,
    output jh_rs_fix_t head_o
);

  `include "jh_assert.svh"

jh_rs_fix_t [LIST_DEPTH-1:0] entries_q;
  logic [LIST_PTR_W:0] write_q;
  logic [LIST_PTR_W:0] mark_q;
  logic [LIST_PTR_W:0] read_q;
  logic [LIST_PTR_W:0] used;

  assign used = write_q - read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      mark_q  <= '0;
      read_q  <= '0;
    end else if (flush_i) begin
      write_q <= '0;
      mark_q  <= '0;
      read_q  <= '0;
    end else begin
      if (rewind_i) begin
        write_q <= mark_q;
      end else if (push_i) begin
        write_q <= write_q + 1'b1;
      end
      if (mark_i) begin
        mark_q <= write_q;
      end
      if (pop_i) begin
        read_q <= read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && !rewind_i) begin
      entries_q[write_q[LIST_PTR_W-1:0]] <= push_data_i;
    end
  end

  // Room for one more sector, its corrections and its marker
  assign room_o = used <= (LIST_PTR_W + 1)'(LIST_DEPTH - LIST_SECTOR);

  assign head_valid_o = (read_q != write_q);
  assign head_o = entries_q[read_q[LIST_PTR_W-1:0]];

  `JH_ASSERT_NEVER(fixlist_overflow, clk_i, rst_ni, push_i && used == (LIST_PTR_W + 1)'(LIST_DEPTH))
  `JH_ASSERT_NEVER(fixlist_underflow, clk_i, rst_ni, pop_i && !head_valid_o)
  `JH_ASSERT_NEVER(fixlist_push_rewind, clk_i, rst_ni, push_i && rewind_i)
  `JH_ASSERT_NEVER(fixlist_rewind_consumed, clk_i, rst_ni, rewind_i && (write_q - mark_q) > used)

endmodule
