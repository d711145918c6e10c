// SISO position classes

module jh_siso_class
  import jh_pkg::*;
  import jh_siso_pkg::*;
  import jh_code_main_pkg::PAIRS_FULL;
  import jh_code_main_pkg::GROUPS_FULL;
  import jh_code_main_pkg::PAIR_OFFSET;
#(
    parameter int unsigned S = 32
) (
    input  logic                  clk_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frame fields of the pass are used here
    input  jh_siso_pass_t         pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  jh_index_t             base_i,
    output logic          [S-1:0] known_o,
    output logic          [S-1:0] tail_o,
    output logic          [S-1:0] known_value_o
);

  localparam int unsigned OFFSET_W = $clog2(GROUP_BITS);
  localparam int unsigned MARK_INDEX_W = MARK_LEN_W;

  logic [S-1:0] mark_q;
  logic [S-1:0] tail_q;
  logic [S-1:0] codeword_q;
  logic [S-1:0][MARK_INDEX_W-1:0] mark_index_q;
  logic [S-1:0] primary_q;
  jh_index_t [S-1:0] written_q;

  // Split the frame into marks, codeword and tail
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_index_t position;
      position = base_i + jh_index_t'(lane);
      mark_q[lane] <= 1'b0;
      tail_q[lane] <= 1'b0;
      codeword_q[lane] <= 1'b0;
      primary_q[lane] <= position < pass_i.primary_end;
      mark_index_q[lane] <= MARK_INDEX_W'(pass_i.secondary_end - position - 1'b1);
      written_q[lane] <= position - jh_index_t'(pass_i.mark_twice);
      if (position < pass_i.primary_end) begin
        mark_q[lane] <= 1'b1;
        mark_index_q[lane] <= MARK_INDEX_W'(pass_i.primary_end - position - 1'b1);
      end else if (position < pass_i.secondary_start) begin
        codeword_q[lane] <= 1'b1;
        written_q[lane]  <= position - jh_index_t'(pass_i.mark_len);
      end else if (position < pass_i.secondary_end) begin
        mark_q[lane] <= 1'b1;
      end else if (position < pass_i.codeword_end) begin
        codeword_q[lane] <= 1'b1;
      end else begin
        tail_q[lane] <= 1'b1;
      end
    end
  end

  // Find pad bits and mark values
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      logic [OFFSET_W-1:0] offset;
      logic parity;
      logic pad;
      offset = written_q[lane][OFFSET_W-1:0];
      parity = 1'b0;
      for (int unsigned pair = 0; pair < PAIRS_FULL; pair++) begin
        if (pair < PAIRS_FULL - 1 || written_q[lane] < jh_index_t'(GROUPS_FULL * GROUP_BITS)) begin
          if (offset == OFFSET_W'(PAIR_OFFSET[pair]) || offset == OFFSET_W'(PAIR_OFFSET[pair] + 1)) begin
            parity = 1'b1;
          end
        end
      end
      pad = codeword_q[lane] && !parity && written_q[lane] >= pass_i.pad_start;
      known_o[lane] <= mark_q[lane] || pad;
      tail_o[lane]  <= tail_q[lane];
      if (mark_q[lane]) begin
        known_value_o[lane] <= primary_q[lane] ? pass_i.mark_primary[mark_index_q[lane]]
                                               : pass_i.mark_secondary[mark_index_q[lane]];
      end else begin
        known_value_o[lane] <= written_q[lane][0];
      end
    end
  end

endmodule
