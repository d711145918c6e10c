// Reed-Solomon parity encoder

module jh_wenc_rs
  import jh_pkg::*;
(
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Generator build for 2t parity symbols
    input  logic                   start_i,
    input  logic [RS_PARITY_W-1:0] parity_count_i,
    output logic                   ready_o,

    // Up to two message symbols a clock, highest degree first in symbols_i[0]
    input logic [1:0]            symbol_count_i,
    input logic [1:0][SYM_W-1:0] symbols_i,

    // Remainder aligned to the top cell, highest degree in tap 63
    output logic [RS_PARITY_MAX-1:0][SYM_W-1:0] parity_o
);

  `include "jh_assert.svh"

  localparam logic [SYM_W-1:0] FIELD_POLY = 12'h053;
  localparam int unsigned CELLS = RS_PARITY_MAX;

  typedef logic [SYM_W-1:0] symbol_t;

  // Multiply by alpha
  function automatic symbol_t times_alpha(symbol_t value);
    return {value[SYM_W-2:0], 1'b0} ^ (value[SYM_W-1] ? FIELD_POLY : '0);
  endfunction

  localparam int unsigned STEPS = 2;
  typedef logic [CELLS-1:0][SYM_W-1:0] taps_t;

  logic [CELLS-1:0][SYM_W-1:0] generator_q, generator_d;
  logic [CELLS-1:0][SYM_W-1:0] remainder_q, remainder_d;
  symbol_t root_q, root_d;
  logic [RS_PARITY_W-1:0] steps_q, steps_d;
  logic building_q, building_d;

  // Powers of alpha times the operand
  function automatic logic [SYM_W-1:0][SYM_W-1:0] alpha_powers(symbol_t value);
    logic [SYM_W-1:0][SYM_W-1:0] powers;
    powers[0] = value;
    for (int unsigned bit_index = 1; bit_index < SYM_W; bit_index++) begin
      powers[bit_index] = times_alpha(powers[bit_index-1]);
    end
    return powers;
  endfunction

  // Multiply every tap by one broadcast operand through its alpha powers
  function automatic taps_t scale_taps(symbol_t operand, taps_t taps);
    logic [SYM_W-1:0][SYM_W-1:0] scaled;
    taps_t product;
    scaled = alpha_powers(operand);
    for (int unsigned tap = 0; tap < CELLS; tap++) begin
      product[tap] = '0;
      for (int unsigned bit_index = 0; bit_index < SYM_W; bit_index++) begin
        if (taps[tap][bit_index]) product[tap] ^= scaled[bit_index];
      end
    end
    return product;
  endfunction

  // The first multiplier array also builds the generator, so only two are needed
  taps_t   first_product;
  taps_t   second_product;
  taps_t   first_remainder;
  symbol_t first_operand;

  assign first_operand   = building_q ? root_q : (symbols_i[0] ^ remainder_q[CELLS-1]);
  assign first_product   = scale_taps(first_operand, generator_q);
  assign first_remainder = first_product ^ (remainder_q << SYM_W);
  assign second_product  = scale_taps(symbols_i[1] ^ first_remainder[CELLS-1], generator_q);

  always_comb begin
    generator_d = generator_q;
    remainder_d = remainder_q;
    root_d = root_q;
    steps_d = steps_q;
    building_d = building_q;

    // Multiply the generator by (x + alpha^i), one root a clock
    if (building_q) begin
      generator_d = first_product ^ (generator_q << SYM_W);
      root_d = times_alpha(root_q);
      steps_d = steps_q - 1'b1;
      if (steps_q == RS_PARITY_W'(1)) building_d = 1'b0;
    end else if (symbol_count_i == 2'd1) begin
      remainder_d = first_remainder;
    end else if (symbol_count_i == 2'd2) begin
      remainder_d = second_product ^ (first_remainder << SYM_W);
    end

    // Place x^(64-2t) so that the finished generator ends in the top cell
    if (start_i) begin
      generator_d = '0;
      for (int unsigned tap = 0; tap < CELLS; tap++) begin
        if (RS_PARITY_W'(CELLS - tap) == parity_count_i) generator_d[tap] = symbol_t'(1);
      end
      remainder_d = '0;
      root_d = symbol_t'(2);
      steps_d = parity_count_i;
      building_d = (parity_count_i != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_q <= '0;
      building_q <= 1'b0;
    end else begin
      steps_q <= steps_d;
      building_q <= building_d;
    end
  end

  always_ff @(posedge clk_i) begin
    generator_q <= generator_d;
    remainder_q <= remainder_d;
    root_q <= root_d;
  end

  assign ready_o  = !building_q;
  assign parity_o = remainder_q;

  `JH_ASSERT_NEVER(symbol_while_building_a, clk_i, rst_ni, symbol_count_i != '0 && building_q)
  `JH_ASSERT_NEVER(symbol_count_range_a, clk_i, rst_ni, symbol_count_i > 2'(STEPS))
  `JH_ASSERT_NEVER(odd_parity_count_a, clk_i, rst_ni, start_i && parity_count_i[0])

endmodule
