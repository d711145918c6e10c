// RS syndromes at 128 bits per clock

module jh_rsdec_syndrome
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic [RS_PARITY_W-1:0] parity_i,

    input logic              word_valid_i,
    input logic [WORD_W-1:0] word_i,

    output logic               done_o,
    output gf_t  [SYN_MAX-1:0] syndromes_o
);

  `include "jh_assert.svh"

  localparam int unsigned CHUNK_COUNT_W = 8;
  localparam int unsigned SYMBOL_COUNT_W = 12;

  typedef enum logic [1:0] {
    SYN_IDLE,
    SYN_RUN,
    SYN_ALIGN,
    SYN_DONE
  } syn_state_e;

  syn_state_e state_q, state_d;
  logic [1:0] phase_q, phase_d;
  logic [DATA_W-1:0] hold_low_q, hold_low_d;
  logic [DATA_W-1:0] hold_high_q, hold_high_d;
  logic [CHUNK_COUNT_W-1:0] chunk_count_q, chunk_count_d;
  logic [ CHUNK_COUNT_W-1:0] chunk_total_q;
  logic [SYMBOL_COUNT_W-1:0] symbol_total_q;
  logic [CHUNK_COUNT_W-1:0] summed_q, summed_d;
  logic [$clog2(CHUNK_SYMS)-1:0] align_q, align_d;

  logic chunk_valid;
  logic [CHUNK_W-1:0] chunk_bits;
  logic sum_valid_q;
  gf_t [SYN_MAX-1:0] sum_q, sum_d;
  gf_t [SYN_MAX-1:0] acc_q, acc_d;

  // Size the codeword of this sector
  logic [SYMBOL_COUNT_W-1:0] symbol_total;
  logic [ CHUNK_COUNT_W-1:0] chunk_total;
  assign symbol_total = SYMBOL_COUNT_W'(RS_K) + SYMBOL_COUNT_W'(parity_i);
  assign chunk_total = CHUNK_COUNT_W'((symbol_total + SYMBOL_COUNT_W'(CHUNK_SYMS - 1)) >> $clog2(
      CHUNK_SYMS
  ));

  // Cut three words into two chunks
  always_comb begin
    phase_d     = phase_q;
    hold_low_d  = hold_low_q;
    hold_high_d = hold_high_q;
    chunk_valid = 1'b0;
    chunk_bits  = '0;
    if (state_q == SYN_RUN && word_valid_i) begin
      unique case (phase_q)
        2'd0: begin
          hold_low_d  = word_i[DATA_W-1:0];
          hold_high_d = word_i[WORD_W-1:DATA_W];
          phase_d     = 2'd1;
        end
        2'd1: begin
          chunk_valid = 1'b1;
          chunk_bits  = {word_i[DATA_W-1:0], hold_high_q, hold_low_q};
          hold_low_d  = word_i[WORD_W-1:DATA_W];
          phase_d     = 2'd2;
        end
        default: begin
          chunk_valid = 1'b1;
          chunk_bits  = {word_i, hold_low_q};
          phase_d     = 2'd0;
        end
      endcase
    end
  end

  // Sum one chunk for every syndrome
  always_comb begin
    gf_t symbol;
    sum_d = '0;
    for (int unsigned s = 0; s < CHUNK_SYMS; s++) begin
      symbol = symbol_from_stream(chunk_bits[s*GF_W+:GF_W]);
      if (SYMBOL_COUNT_W'(chunk_count_q) * SYMBOL_COUNT_W'(CHUNK_SYMS) + SYMBOL_COUNT_W'(s) >=
          symbol_total_q) begin
        symbol = '0;
      end
      for (int unsigned j = 0; j < SYN_MAX; j++) begin
        sum_d[j] ^= gf_mul(symbol, gf_alpha((j + 1) * (CHUNK_SYMS - 1 - s)));
      end
    end
  end

  // Accumulate chunks, then undo the zero symbols past the end
  always_comb begin
    state_d       = state_q;
    chunk_count_d = chunk_count_q;
    summed_d      = summed_q;
    align_d       = align_q;
    acc_d         = acc_q;
    if (chunk_valid) begin
      chunk_count_d = chunk_count_q + 1'b1;
    end
    if (sum_valid_q) begin
      summed_d = summed_q + 1'b1;
      for (int unsigned j = 0; j < SYN_MAX; j++) begin
        acc_d[j] = gf_mul(acc_q[j], gf_alpha((j + 1) * CHUNK_SYMS)) ^ sum_q[j];
      end
    end
    unique case (state_q)
      SYN_IDLE: ;
      SYN_RUN: begin
        if (chunk_count_q == chunk_total_q) begin
          state_d = SYN_ALIGN;
        end
      end
      SYN_ALIGN: begin
        if (summed_q == chunk_total_q && !sum_valid_q) begin
          if (align_q == '0) begin
            state_d = SYN_DONE;
          end else begin
            align_d = align_q - 1'b1;
            for (int unsigned j = 0; j < SYN_MAX; j++) begin
              acc_d[j] = gf_mul(acc_q[j], gf_alpha(-int'(j + 1)));
            end
          end
        end
      end
      default:  ;
    endcase
    if (start_i) begin
      state_d       = SYN_RUN;
      chunk_count_d = '0;
      summed_d      = '0;
      acc_d         = '0;
      align_d       = $bits(align_d)'(chunk_total * CHUNK_SYMS - symbol_total);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SYN_IDLE;
      phase_q        <= '0;
      hold_low_q     <= '0;
      hold_high_q    <= '0;
      chunk_count_q  <= '0;
      chunk_total_q  <= '0;
      symbol_total_q <= '0;
      summed_q       <= '0;
      align_q        <= '0;
      sum_valid_q    <= 1'b0;
      sum_q          <= '0;
      acc_q          <= '0;
    end else begin
      state_q       <= state_d;
      phase_q       <= start_i ? 2'd0 : phase_d;
      hold_low_q    <= hold_low_d;
      hold_high_q   <= hold_high_d;
      chunk_count_q <= chunk_count_d;
      summed_q      <= summed_d;
      align_q       <= align_d;
      sum_valid_q   <= chunk_valid && !start_i;
      sum_q         <= sum_d;
      acc_q         <= acc_d;
      if (start_i) begin
        chunk_total_q  <= chunk_total;
        symbol_total_q <= symbol_total;
      end
    end
  end

  assign done_o      = (state_q == SYN_DONE);
  assign syndromes_o = acc_q;

  `JH_ASSERT_NEVER(syn_word_when_idle, clk_i, rst_ni, word_valid_i && state_q != SYN_RUN)
  `JH_ASSERT_NEVER(syn_chunk_overrun, clk_i, rst_ni, chunk_valid && chunk_count_q >= chunk_total_q)

endmodule
