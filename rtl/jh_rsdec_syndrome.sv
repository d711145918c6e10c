// RS syndromes at 128 bits per clock

module jh_rsdec_syndrome
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
  import jh_rsdec_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    start_i,
    input logic [     FRAME_W-1:0] length_i,
    input logic [WORD_COUNT_W-1:0] words_i,

    input logic              word_valid_i,
    input logic [WORD_W-1:0] word_i,

    output logic               done_o,
    output gf_t  [SYN_MAX-1:0] syndromes_o
);

  `include "jh_assert.svh"

  localparam int unsigned HOLD_W = 8;
  localparam int unsigned SHORT_SLOTS = CHUNK_SLOTS - 1;

  logic running_q;
  logic [1:0] phase_q;
  logic [HOLD_W-1:0] hold_q;
  logic [WORD_COUNT_W-1:0] words_left_q;
  logic [FRAME_W-1:0] symbols_left_q;
  logic sum_valid_q;
  logic sum_short_q;
  gf_t [SYN_MAX-1:0] sum_d, sum_q;
  gf_t [SYN_MAX-1:0] acc_d, acc_q;

  // Cut the word into one chunk, the first of three has a zero slot 0
  logic [CHUNK_W-1:0] chunk_bits;
  always_comb begin
    unique case (phase_q)
      2'd0: chunk_bits = {word_i[WORD_W-HOLD_W-1:0], GF_W'(0)};
      2'd1: chunk_bits = {word_i[WORD_W-GF_W/3-1:0], hold_q};
      default: chunk_bits = {word_i, hold_q[GF_W/3-1:0]};
    endcase
  end

  // Zero the symbols past the end of the codeword
  logic [CHUNK_W-1:0] chunk_masked;
  always_comb begin
    logic keep;
    for (int unsigned s = 0; s < CHUNK_SLOTS; s++) begin
      if (phase_q == 2'd0) begin
        keep = (s != 0) && FRAME_W'(s - 1) < symbols_left_q;
      end else begin
        keep = FRAME_W'(s) < symbols_left_q;
      end
      chunk_masked[s*GF_W+:GF_W] = keep ? chunk_bits[s*GF_W+:GF_W] : '0;
    end
  end

  // Slot s weighs beta^(10 - s), its first stream bit is the symbol MSB
  gf_t [CHUNK_SLOTS-1:0] slot_symbol;
  for (genvar s = 0; s < CHUNK_SLOTS; s++) begin : g_slot
    assign slot_symbol[s] = symbol_from_stream(chunk_masked[s*GF_W+:GF_W]);
  end

  // Sum the chunk for every syndrome, then accumulate by Horner steps. Every
  // weight carries beta^-top, which puts the syndromes in the search frame.
  for (genvar j = 0; j < SYN_MAX; j++) begin : g_syndrome
    localparam gf_matrix_t ShortStep = gf_const_matrix(ALPHA_POWER[power_index((j+1)*SHORT_SLOTS)]);
    localparam gf_matrix_t LongStep = gf_const_matrix(ALPHA_POWER[power_index((j+1)*CHUNK_SLOTS)]);
    gf_t [CHUNK_SLOTS-1:0] term;

    for (genvar s = 0; s < CHUNK_SLOTS; s++) begin : g_term
      localparam gf_matrix_t Weight = gf_const_matrix(
          ALPHA_POWER[power_index((j+1)*(int'(CHUNK_SLOTS-1-s)-int'(FRAME_TOP)))]
      );
      assign term[s] = gf_apply(Weight, slot_symbol[s]);
    end

    always_comb begin
      sum_d[j] = '0;
      for (int unsigned s = 0; s < CHUNK_SLOTS; s++) begin
        sum_d[j] ^= term[s];
      end
    end

    gf_t short_step;
    gf_t long_step;
    assign short_step = gf_apply(ShortStep, acc_q[j]);
    assign long_step  = gf_apply(LongStep, acc_q[j]);
    assign acc_d[j]   = (sum_short_q ? short_step : long_step) ^ sum_q[j];
  end

  logic take_word;
  assign take_word = running_q && word_valid_i && words_left_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      phase_q        <= '0;
      hold_q         <= '0;
      words_left_q   <= '0;
      symbols_left_q <= '0;
      sum_valid_q    <= 1'b0;
      sum_short_q    <= 1'b0;
    end else if (start_i) begin
      running_q      <= 1'b1;
      phase_q        <= '0;
      words_left_q   <= words_i;
      symbols_left_q <= length_i;
      sum_valid_q    <= 1'b0;
    end else begin
      sum_valid_q <= take_word;
      if (take_word) begin
        sum_short_q <= (phase_q == 2'd0);
        words_left_q <= words_left_q - 1'b1;
        phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 1'b1;
        hold_q <= (phase_q == 2'd0) ? word_i[WORD_W-1-:HOLD_W] : HOLD_W'(word_i[WORD_W-1-:GF_W/3]);
        if (phase_q == 2'd0) begin
          symbols_left_q <= (symbols_left_q > FRAME_W'(SHORT_SLOTS)) ?
              symbols_left_q - FRAME_W'(SHORT_SLOTS) : '0;
        end else begin
          symbols_left_q <= (symbols_left_q > FRAME_W'(CHUNK_SLOTS)) ?
              symbols_left_q - FRAME_W'(CHUNK_SLOTS) : '0;
        end
      end
    end
  end

  // Syndrome registers need no reset, start clears them
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q <= '0;
    end else if (sum_valid_q) begin
      acc_q <= acc_d;
    end
    sum_q <= sum_d;
  end

  assign done_o      = running_q && words_left_q == '0 && !sum_valid_q && !start_i;
  assign syndromes_o = acc_q;

  `JH_ASSERT_NEVER(syn_word_when_idle, clk_i, rst_ni, word_valid_i && !running_q)
  `JH_ASSERT_NEVER(syn_word_overrun, clk_i, rst_ni, word_valid_i && running_q && words_left_q == '0)

endmodule
