// Inversionless Berlekamp-Massey with erasures

module jh_rsdec_bm
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // New sector, or the same syndromes again without erasures
    input logic                   start_i,
    input logic                   retry_i,
    input logic [RS_PARITY_W-1:0] parity_i,
    input gf_t  [    SYN_MAX-1:0] syndromes_i,
    input gf_t  [    SYN_MAX-1:0] erasures_i,
    input logic [RS_PARITY_W-1:0] erase_count_i,

    output logic                   done_o,
    output logic                   zero_o,
    output logic                   fail_o,
    output logic [RS_PARITY_W-1:0] degree_o,
    output logic [RS_PARITY_W-1:0] erase_count_o,
    output gf_t  [    LOC_LEN-1:0] locator_o,
    output gf_t  [    SYN_MAX-1:0] evaluator_o
);

  `include "jh_assert.svh"

  typedef enum logic [2:0] {
    BM_IDLE,
    BM_CHECK,
    BM_ERASE,
    BM_ROUND,
    BM_OMEGA,
    BM_DONE
  } bm_state_e;

  bm_state_e state_q, state_d;
  logic [RS_PARITY_W-1:0] parity_q;
  logic [RS_PARITY_W-1:0] erase_count_q;
  logic [RS_PARITY_W-1:0] step_q, step_d;
  logic [RS_PARITY_W-1:0] round_q, round_d;
  logic [RS_PARITY_W-1:0] degree_q, degree_d;
  logic zero_q, zero_d;
  gf_t [SYN_MAX-1:0] syndromes_q;
  gf_t [SYN_MAX-1:0] erasures_q, erasures_d;
  gf_t [LOC_LEN-1:0] window_q, window_d;
  gf_t [LOC_LEN-1:0] lambda_q, lambda_d;
  gf_t [LOC_LEN-1:0] helper_q, helper_d;
  gf_t [SYN_MAX-1:0] omega_q, omega_d;
  gf_t gamma_q, gamma_d;

  // Discrepancy, the window holds S(r-j) at j
  gf_t discrepancy;
  always_comb begin
    discrepancy = '0;
    for (int unsigned j = 0; j < LOC_LEN; j++) begin
      discrepancy ^= gf_mul(lambda_q[j], window_q[j]);
    end
  end

  // Next syndrome into the window
  gf_t [LOC_LEN-1:0] window_next;
  always_comb begin
    window_next[0] = (round_q < parity_q) ? syndromes_q[round_q[$clog2(SYN_MAX)-1:0]] : '0;
    for (int unsigned j = 1; j < LOC_LEN; j++) begin
      window_next[j] = window_q[j-1];
    end
  end

  // Shared update, gamma lambda + factor x other
  logic erase_step;
  gf_t factor;
  gf_t [LOC_LEN-1:0] lambda_next;
  assign erase_step = (state_q == BM_ERASE);
  assign factor = erase_step ? erasures_q[0] : discrepancy;
  always_comb begin
    gf_t other;
    for (int unsigned i = 0; i < LOC_LEN; i++) begin
      other = '0;
      if (i > 0) begin
        other = erase_step ? lambda_q[i-1] : helper_q[i-1];
      end
      lambda_next[i] = (erase_step ? lambda_q[i] : gf_mul(gamma_q, lambda_q[i])) ^
          gf_mul(factor, other);
    end
  end

  // Syndromes inside the parity of this sector
  logic syndromes_zero;
  always_comb begin
    syndromes_zero = 1'b1;
    for (int unsigned j = 0; j < SYN_MAX; j++) begin
      if (RS_PARITY_W'(j) < parity_q && syndromes_q[j] != '0) begin
        syndromes_zero = 1'b0;
      end
    end
  end

  // Length change rule, the erasures count towards the length
  logic lengthen;
  assign lengthen = discrepancy != '0 &&
      (RS_PARITY_W + 1)'(2 * degree_q) <= (RS_PARITY_W + 1)'(round_q) +
      (RS_PARITY_W + 1)'(erase_count_q) - 1'b1;

  // Too many errata for the parity
  logic too_long;
  assign too_long = (RS_PARITY_W + 1)'(2 * degree_q) >
      (RS_PARITY_W + 1)'(parity_q) + (RS_PARITY_W + 1)'(erase_count_q);

  // One erasure, one iteration or one evaluator term per clock
  always_comb begin
    state_d    = state_q;
    step_d     = step_q;
    round_d    = round_q;
    degree_d   = degree_q;
    zero_d     = zero_q;
    erasures_d = erasures_q;
    window_d   = window_q;
    lambda_d   = lambda_q;
    helper_d   = helper_q;
    omega_d    = omega_q;
    gamma_d    = gamma_q;
    unique case (state_q)
      BM_IDLE: ;
      BM_CHECK: begin
        zero_d  = syndromes_zero;
        state_d = syndromes_zero ? BM_DONE : BM_ERASE;
      end
      BM_ERASE: begin
        if (step_q == erase_count_q) begin
          helper_d = lambda_q;
          degree_d = erase_count_q;
          state_d  = BM_ROUND;
        end else begin
          lambda_d   = lambda_next;
          erasures_d = {gf_t'(0), erasures_q[SYN_MAX-1:1]};
          window_d   = window_next;
          round_d    = round_q + 1'b1;
          step_d     = step_q + 1'b1;
        end
      end
      BM_ROUND: begin
        lambda_d = lambda_next;
        if (lengthen) begin
          helper_d = lambda_q;
          degree_d = round_q + erase_count_q - degree_q;
          gamma_d  = discrepancy;
        end else begin
          helper_d = {helper_q[LOC_LEN-2:0], gf_t'(0)};
        end
        window_d = window_next;
        round_d  = round_q + 1'b1;
        if (round_q == parity_q) begin
          state_d     = BM_OMEGA;
          window_d    = '0;
          window_d[0] = syndromes_q[0];
          step_d      = '0;
          round_d     = RS_PARITY_W'(1);
        end
      end
      BM_OMEGA: begin
        // The evaluator has fewer terms than the locator degree
        if (step_q == degree_q || too_long) begin
          state_d = BM_DONE;
        end else begin
          omega_d[step_q[$clog2(SYN_MAX)-1:0]] = discrepancy;
          window_d = window_next;
          round_d = round_q + 1'b1;
          step_d = step_q + 1'b1;
        end
      end
      default: ;
    endcase
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= BM_IDLE;
      parity_q      <= '0;
      erase_count_q <= '0;
      step_q        <= '0;
      round_q       <= '0;
      degree_q      <= '0;
      zero_q        <= 1'b0;
    end else if (flush_i) begin
      state_q <= BM_IDLE;
    end else if (start_i || retry_i) begin
      state_q       <= BM_CHECK;
      erase_count_q <= start_i ? erase_count_i : '0;
      step_q        <= '0;
      round_q       <= RS_PARITY_W'(1);
      degree_q      <= '0;
      zero_q        <= 1'b0;
      if (start_i) begin
        parity_q <= parity_i;
      end
    end else begin
      state_q  <= state_d;
      step_q   <= step_d;
      round_q  <= round_d;
      degree_q <= degree_d;
      zero_q   <= zero_d;
    end
  end

  // Polynomials, set up by every start
  always_ff @(posedge clk_i) begin
    if (start_i || retry_i) begin
      if (start_i) begin
        syndromes_q <= syndromes_i;
        erasures_q  <= erasures_i;
        window_q    <= '0;
        window_q[0] <= syndromes_i[0];
      end else begin
        window_q    <= '0;
        window_q[0] <= syndromes_q[0];
      end
      lambda_q    <= '0;
      lambda_q[0] <= gf_t'(1);
      helper_q    <= '0;
      omega_q     <= '0;
      gamma_q     <= gf_t'(1);
    end else begin
      erasures_q <= erasures_d;
      window_q   <= window_d;
      lambda_q   <= lambda_d;
      helper_q   <= helper_d;
      omega_q    <= omega_d;
      gamma_q    <= gamma_d;
    end
  end

  assign done_o        = (state_q == BM_DONE);
  assign zero_o        = zero_q;
  assign fail_o        = !zero_q && too_long;
  assign degree_o      = degree_q;
  assign erase_count_o = erase_count_q;
  assign locator_o     = lambda_q;
  assign evaluator_o   = omega_q;

  `JH_ASSERT_NEVER(bm_start_busy, clk_i, rst_ni,
                   (start_i || retry_i) && state_q != BM_IDLE && state_q != BM_DONE)
  `JH_ASSERT_NEVER(bm_erasures_exceed_parity, clk_i, rst_ni,
                   start_i && erase_count_i >= parity_i && erase_count_i != '0)
  `JH_ASSERT_NEVER(bm_retry_without_syndromes, clk_i, rst_ni, retry_i && state_q == BM_IDLE)

endmodule
