// RS decode control with errors-only retry

module jh_rsdec_decode
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                   start_i,
    input logic [RS_PARITY_W-1:0] parity_i,
    input gf_t  [    SYN_MAX-1:0] syndromes_i,
    input gf_t  [    SYN_MAX-1:0] erasures_i,
    input logic [RS_PARITY_W-1:0] erase_count_i,

    // Corrections to the list
    output logic       fix_push_o,
    output jh_rs_fix_t fix_o,
    output logic       fix_commit_o,
    output logic       fix_rewind_o,

    // Result, held until taken
    output logic                   done_o,
    input  logic                   take_i,
    output logic                   fail_o,
    output logic [            5:0] errors_o,
    output logic [RS_PARITY_W-1:0] erasures_o,
    output logic [RS_PARITY_W-1:0] fix_count_o
);

  `include "jh_assert.svh"

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_CHECK,
    DEC_LOCATE,
    DEC_SEARCH,
    DEC_DONE
  } dec_state_e;

  dec_state_e state_q;
  logic [RS_PARITY_W-1:0] parity_q;
  logic [RS_PARITY_W-1:0] erase_count_q;
  gf_t [SYN_MAX-1:0] syndromes_q;
  gf_t [SYN_MAX-1:0] erasures_q;
  logic bm_start;
  logic bm_done;
  logic bm_fail;
  logic [RS_PARITY_W-1:0] degree;
  gf_t [LOC_LEN-1:0] locator;
  gf_t [SYN_MAX-1:0] evaluator;
  logic chien_start;
  logic chien_done;
  logic chien_fail;
  logic chien_fix_valid;
  jh_rs_fix_t chien_fix;
  logic attempt_failed;
  logic retry;

  // Nonzero syndromes within the parity of this sector
  logic syndromes_zero;
  always_comb begin
    syndromes_zero = 1'b1;
    for (int unsigned j = 0; j < SYN_MAX; j++) begin
      if (RS_PARITY_W'(j) < parity_q && syndromes_q[j] != '0) begin
        syndromes_zero = 1'b0;
      end
    end
  end

  jh_rsdec_bm u_bm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (bm_start),
      .parity_i     (parity_q),
      .syndromes_i  (syndromes_q),
      .erasures_i   (erasures_q),
      .erase_count_i(retry ? '0 : erase_count_q),
      .done_o       (bm_done),
      .fail_o       (bm_fail),
      .degree_o     (degree),
      .locator_o    (locator),
      .evaluator_o  (evaluator)
  );

  jh_rsdec_chien #(
      .LANES(LANES)
  ) u_chien (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .start_i    (chien_start),
      .parity_i   (parity_q),
      .degree_i   (degree),
      .locator_i  (locator),
      .evaluator_i(evaluator),
      .fix_valid_o(chien_fix_valid),
      .fix_o      (chien_fix),
      .done_o     (chien_done),
      .fail_o     (chien_fail)
  );

  // A failed erasure decode falls back to errors only
  assign attempt_failed = (state_q == DEC_LOCATE && bm_done && bm_fail) ||
      (state_q == DEC_SEARCH && chien_done && chien_fail);
  assign retry = attempt_failed && erase_count_q != '0;

  assign bm_start = (state_q == DEC_CHECK && !syndromes_zero) || retry;
  assign chien_start = (state_q == DEC_LOCATE && bm_done && !bm_fail);

  assign fix_push_o = chien_fix_valid && state_q == DEC_SEARCH;
  assign fix_o = chien_fix;
  assign fix_commit_o = (state_q == DEC_SEARCH && chien_done && !chien_fail);
  assign fix_rewind_o = (state_q == DEC_SEARCH && chien_done && chien_fail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= DEC_IDLE;
      parity_q      <= '0;
      erase_count_q <= '0;
      syndromes_q   <= '0;
      erasures_q    <= '0;
      fail_o        <= 1'b0;
      errors_o      <= '0;
      erasures_o    <= '0;
      fix_count_o   <= '0;
    end else if (flush_i) begin
      state_q <= DEC_IDLE;
    end else begin
      unique case (state_q)
        DEC_IDLE: begin
          if (start_i) begin
            state_q       <= DEC_CHECK;
            parity_q      <= parity_i;
            erase_count_q <= erase_count_i;
            syndromes_q   <= syndromes_i;
            erasures_q    <= erasures_i;
            fail_o        <= 1'b0;
            errors_o      <= '0;
            erasures_o    <= '0;
            fix_count_o   <= '0;
          end
        end
        DEC_CHECK: begin
          state_q <= syndromes_zero ? DEC_DONE : DEC_LOCATE;
        end
        DEC_LOCATE: begin
          if (bm_done) begin
            state_q <= bm_fail ? (retry ? DEC_LOCATE : DEC_DONE) : DEC_SEARCH;
            fail_o  <= bm_fail && !retry;
          end
        end
        DEC_SEARCH: begin
          if (fix_push_o) begin
            fix_count_o <= fix_count_o + 1'b1;
          end
          if (chien_done) begin
            if (chien_fail) begin
              state_q     <= retry ? DEC_LOCATE : DEC_DONE;
              fail_o      <= !retry;
              fix_count_o <= '0;
            end else begin
              state_q    <= DEC_DONE;
              errors_o   <= 6'(degree - erase_count_q);
              erasures_o <= erase_count_q;
            end
          end
        end
        default: begin
          if (take_i) begin
            state_q <= DEC_IDLE;
          end
        end
      endcase
      if (retry) begin
        erase_count_q <= '0;
      end
    end
  end

  assign done_o = (state_q == DEC_DONE);

  `JH_ASSERT_NEVER(decode_start_busy, clk_i, rst_ni, start_i && state_q != DEC_IDLE)
  `JH_ASSERT_NEVER(decode_take_early, clk_i, rst_ni, take_i && state_q != DEC_DONE)
  `JH_ASSERT_NEVER(decode_push_on_done, clk_i, rst_ni, fix_push_o && chien_done)

endmodule
