// Inversionless Berlekamp-Massey with erasures

module jh_rsdec_bm
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                   start_i,
    input logic [RS_PARITY_W-1:0] parity_i,
    input gf_t  [    SYN_MAX-1:0] syndromes_i,
    input gf_t  [    SYN_MAX-1:0] erasures_i,
    input logic [RS_PARITY_W-1:0] erase_count_i,

    output logic                   done_o,
    output logic                   fail_o,
    output logic [RS_PARITY_W-1:0] degree_o,
    output gf_t  [    LOC_LEN-1:0] locator_o,
    output gf_t  [    SYN_MAX-1:0] evaluator_o
);

  `include "jh_assert.svh"

  typedef enum logic [2:0] {
    BM_IDLE,
    BM_ERASE,
    BM_SEED,
    BM_DELTA,
    BM_UPDATE,
    BM_OMEGA,
    BM_DONE
  } bm_state_e;

  bm_state_e state_q, state_d;
  logic [RS_PARITY_W-1:0] parity_q;
  logic [RS_PARITY_W-1:0] erase_count_q;
  logic [RS_PARITY_W-1:0] step_q, step_d;
  logic [RS_PARITY_W-1:0] round_q, round_d;
  logic [RS_PARITY_W-1:0] degree_q, degree_d;
  gf_t [SYN_MAX-1:0] syndromes_q;
  gf_t [SYN_MAX-1:0] erasures_q;
  gf_t [LOC_LEN-1:0] window_q, window_d;
  gf_t [LOC_LEN-1:0] lambda_q, lambda_d;
  gf_t [LOC_LEN-1:0] helper_q, helper_d;
  gf_t [SYN_MAX-1:0] omega_q, omega_d;
  gf_t gamma_q, gamma_d;
  gf_t delta_q, delta_d;

  // Discrepancy, the window holds S(r-j) at j
  gf_t discrepancy;
  always_comb begin
    discrepancy = '0;
    for (int unsigned j = 0; j < LOC_LEN; j++) begin
      discrepancy ^= gf_mul(lambda_q[j], window_q[j]);
    end
  end

  // Shift the next syndrome into the window
  gf_t [LOC_LEN-1:0] window_next;
  always_comb begin
    window_next[0] = (round_q < parity_q) ? syndromes_q[round_q] : '0;
    for (int unsigned j = 1; j < LOC_LEN; j++) begin
      window_next[j] = window_q[j-1];
    end
  end

  // Shared update, lambda * gamma + factor * x * other
  logic erase_step;
  gf_t factor;
  gf_t [LOC_LEN-1:0] lambda_next;
  assign erase_step = (state_q == BM_ERASE);
  assign factor = erase_step ? erasures_q[step_q] : delta_q;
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

  // Sequence the erasures, the iterations and the evaluator
  always_comb begin
    state_d  = state_q;
    step_d   = step_q;
    round_d  = round_q;
    degree_d = degree_q;
    window_d = window_q;
    lambda_d = lambda_q;
    helper_d = helper_q;
    omega_d  = omega_q;
    gamma_d  = gamma_q;
    delta_d  = delta_q;
    unique case (state_q)
      BM_IDLE: ;
      BM_ERASE: begin
        if (step_q == erase_count_q) begin
          state_d = BM_SEED;
        end else begin
          lambda_d = lambda_next;
          window_d = window_next;
          round_d  = round_q + 1'b1;
          step_d   = step_q + 1'b1;
        end
      end
      BM_SEED: begin
        helper_d = lambda_q;
        degree_d = erase_count_q;
        state_d  = (round_q > parity_q) ? BM_OMEGA : BM_DELTA;
        if (round_q > parity_q) begin
          window_d    = '0;
          window_d[0] = syndromes_q[0];
          round_d     = RS_PARITY_W'(1);
          step_d      = '0;
        end
      end
      BM_DELTA: begin
        delta_d = discrepancy;
        state_d = BM_UPDATE;
      end
      BM_UPDATE: begin
        lambda_d = lambda_next;
        // Round r is round_q, the length rule counts the erasures
        if (delta_q != '0 &&
            (RS_PARITY_W + 1)'(2 * degree_q) <= (RS_PARITY_W + 1)'(round_q) +
            (RS_PARITY_W + 1)'(erase_count_q) - 1'b1) begin
          helper_d = lambda_q;
          degree_d = round_q + erase_count_q - degree_q;
          gamma_d  = delta_q;
        end else begin
          helper_d = {helper_q[LOC_LEN-2:0], gf_t'(0)};
        end
        if (round_q == parity_q) begin
          state_d     = BM_OMEGA;
          window_d    = '0;
          window_d[0] = syndromes_q[0];
          round_d     = RS_PARITY_W'(1);
          step_d      = '0;
        end else begin
          state_d  = BM_DELTA;
          window_d = window_next;
          round_d  = round_q + 1'b1;
        end
      end
      BM_OMEGA: begin
        if (step_q == parity_q) begin
          state_d = BM_DONE;
        end else begin
          omega_d[step_q] = discrepancy;
          window_d        = window_next;
          round_d         = round_q + 1'b1;
          step_d          = step_q + 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= BM_IDLE;
      parity_q      <= '0;
      erase_count_q <= '0;
      step_q        <= '0;
      round_q       <= '0;
      degree_q      <= '0;
      syndromes_q   <= '0;
      erasures_q    <= '0;
      window_q      <= '0;
      lambda_q      <= '0;
      helper_q      <= '0;
      omega_q       <= '0;
      gamma_q       <= '0;
      delta_q       <= '0;
    end else if (flush_i) begin
      state_q <= BM_IDLE;
    end else if (start_i) begin
      state_q       <= BM_ERASE;
      parity_q      <= parity_i;
      erase_count_q <= erase_count_i;
      step_q        <= '0;
      round_q       <= RS_PARITY_W'(1);
      degree_q      <= '0;
      syndromes_q   <= syndromes_i;
      erasures_q    <= erasures_i;
      window_q      <= '0;
      window_q[0]   <= syndromes_i[0];
      lambda_q      <= '0;
      lambda_q[0]   <= gf_t'(1);
      helper_q      <= '0;
      omega_q       <= '0;
      gamma_q       <= gf_t'(1);
      delta_q       <= '0;
    end else begin
      state_q  <= state_d;
      step_q   <= step_d;
      round_q  <= round_d;
      degree_q <= degree_d;
      window_q <= window_d;
      lambda_q <= lambda_d;
      helper_q <= helper_d;
      omega_q  <= omega_d;
      gamma_q  <= gamma_d;
      delta_q  <= delta_d;
    end
  end

  // Too many errata for the parity
  assign done_o = (state_q == BM_DONE);
  assign fail_o = (RS_PARITY_W + 1)'(2 * degree_q) >
      (RS_PARITY_W + 1)'(parity_q) + (RS_PARITY_W + 1)'(erase_count_q);
  assign degree_o = degree_q;
  assign locator_o = lambda_q;
  assign evaluator_o = omega_q;

  `JH_ASSERT_NEVER(bm_start_busy, clk_i, rst_ni,
                   start_i && state_q != BM_IDLE && state_q != BM_DONE)
  `JH_ASSERT_NEVER(bm_erasures_exceed_parity, clk_i, rst_ni,
                   start_i && erase_count_i >= parity_i && erase_count_i != '0)

endmodule
