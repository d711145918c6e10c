// GF(2^12) inverse in two stages

module jh_rsdec_gfinv
  import jh_rsdec_gf_pkg::*;
(
    input logic clk_i,

    input  gf_t value_i,
    output gf_t inverse_o
);

  // a^-1 = (a^(2^11 - 1))^2, built from a^(2^k - 1) with k = 1, 2, 4, 5, 10, 11
  localparam gf_matrix_t SQUARE1 = gf_square_matrix(1);
  localparam gf_matrix_t SQUARE2 = gf_square_matrix(2);
  localparam gf_matrix_t SQUARE5 = gf_square_matrix(5);

  gf_t value_q;
  gf_t power15_q;
  gf_t power3;
  gf_t power31;
  gf_t power1023;
  gf_t power2047;

  // First stage, a^3 and a^15
  assign power3 = gf_mul(gf_apply(SQUARE1, value_i), value_i);

  always_ff @(posedge clk_i) begin
    value_q   <= value_i;
    power15_q <= gf_mul(gf_apply(SQUARE2, power3), power3);
  end

  // Second stage, a^31, a^1023, a^2047 and the final square
  assign power31   = gf_mul(gf_apply(SQUARE1, power15_q), value_q);
  assign power1023 = gf_mul(gf_apply(SQUARE5, power31), power31);
  assign power2047 = gf_mul(gf_apply(SQUARE1, power1023), value_q);

  always_ff @(posedge clk_i) begin
    inverse_o <= gf_apply(SQUARE1, power2047);
  end

endmodule
