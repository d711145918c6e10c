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

    // Sector from the read step
    input  logic                   start_valid_i,
    output logic                   start_ready_o,
    input  logic                   stored_i,
    input  logic [RS_PARITY_W-1:0] parity_i,
    input  gf_t  [    SYN_MAX-1:0] syndromes_i,
    input  gf_t  [    SYN_MAX-1:0] erasures_i,
    input  logic [RS_PARITY_W-1:0] erase_count_i,

    // Stream record of the sector in Berlekamp-Massey, pending while its
    // search runs alongside the stream
    output logic          record_valid_o,
    input  logic          record_ready_i,
    output logic          record_pending_o,
    output logic          record_searched_o,
    output jh_rs_result_t record_result_o,
    output logic          move_o,

    // Result of the sector whose search runs alongside the stream
    output logic          result_valid_o,
    output jh_rs_result_t result_o,

    // Decode finished, from the search or from Berlekamp-Massey
    output logic finish_valid_o,
    output logic finish_search_o,
    output logic finish_success_o,

    // Corrections and end markers to the list
    input  logic                          fix_room_i,
    output logic                          fix_mark_o,
    output logic                          fix_push_o,
    output jh_rs_fix_t                    fix_o,
    output logic                          fix_rewind_o,
    output logic       [LINE_COUNT_W-1:0] progress_line_o
);

  `include "jh_assert.svh"

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_LOCATE,
    DEC_WAIT,
    DEC_SEARCH,
    DEC_DONE
  } dec_state_e;

  dec_state_e state_q;
  logic [RS_PARITY_W-1:0] parity_q;
  logic stored_q;
  logic erase_mode_q;
  logic hold_stream_q;
  logic searched_q;
  jh_rs_result_t result_q;
  logic detached_q;
  jh_rs_result_t detached_result_q;
  logic bm_start;
  logic bm_retry;
  logic bm_done;
  logic bm_zero;
  logic bm_fail;
  logic [RS_PARITY_W-1:0] degree;
  logic [RS_PARITY_W-1:0] erase_count;
  gf_t [LOC_LEN-1:0] locator;
  gf_t [SYN_MAX-1:0] evaluator;
  logic chien_start;
  logic chien_busy;
  logic chien_done;
  logic chien_fail;
  logic chien_fix_valid;
  jh_rs_fix_t chien_fix;
  logic search_go;
  logic attempt_failed;

  assign start_ready_o = (state_q == DEC_IDLE);
  assign bm_start = start_valid_i && start_ready_o && stored_i;

  jh_rsdec_bm u_bm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (bm_start),
      .retry_i      (bm_retry),
      .parity_i     (parity_i),
      .syndromes_i  (syndromes_i),
      .erasures_i   (erasures_i),
      .erase_count_i(erase_count_i),
      .done_o       (bm_done),
      .zero_o       (bm_zero),
      .fail_o       (bm_fail),
      .degree_o     (degree),
      .erase_count_o(erase_count),
      .locator_o    (locator),
      .evaluator_o  (evaluator)
  );

  jh_rsdec_chien #(
      .LANES(LANES)
  ) u_chien (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .start_i        (chien_start),
      .degree_i       (degree),
      .offset_i       (offset_of(parity_q[RS_PARITY_W-1:1])),
      .length_i       (FRAME_W'(RS_K) + FRAME_W'(parity_q)),
      .locator_i      (locator),
      .evaluator_i    (evaluator),
      .fix_valid_o    (chien_fix_valid),
      .fix_o          (chien_fix),
      .progress_line_o(progress_line_o),
      .busy_o         (chien_busy),
      .done_o         (chien_done),
      .fail_o         (chien_fail)
  );

  // A sector that uses erasures streams only after its search has passed, so
  // a failure can fall back to errors only, and its retry leaves as read if
  // that fails too
  assign search_go = state_q == DEC_WAIT && !chien_busy && fix_room_i &&
      (hold_stream_q || record_ready_i);
  assign chien_start = search_go;

  // A failed erasure decode falls back to errors only
  assign attempt_failed = (state_q == DEC_LOCATE && bm_done && bm_fail) ||
      (state_q == DEC_SEARCH && chien_done && chien_fail);
  assign bm_retry = attempt_failed && erase_mode_q;

  // Stream records leave in sector order from this step
  logic done_leave;
  assign done_leave = state_q == DEC_DONE && record_ready_i && !(detached_q && chien_done);

  assign record_valid_o = done_leave || (search_go && !hold_stream_q);
  assign record_pending_o = (state_q == DEC_WAIT);
  assign record_searched_o = (state_q == DEC_WAIT) || searched_q;
  assign record_result_o = result_q;
  assign move_o = search_go && !hold_stream_q;

  assign result_valid_o = detached_q && chien_done;
  always_comb begin
    result_o = detached_result_q;
    result_o.fail = chien_fail;
    if (chien_fail) begin
      result_o.errors   = '0;
      result_o.erasures = '0;
    end
  end

  assign finish_valid_o   = (detached_q && chien_done) || (done_leave && stored_q);
  assign finish_search_o  = detached_q && chien_done;
  assign finish_success_o = finish_search_o ? !chien_fail : !result_q.fail;

  // Corrections, and a marker once the sector's list is final
  logic marker_push;
  assign marker_push = chien_done && (detached_q || (state_q == DEC_SEARCH && !chien_fail));
  assign fix_mark_o  = chien_start;
  assign fix_push_o  = chien_fix_valid || marker_push;
  always_comb begin
    fix_o = chien_fix;
    if (marker_push) begin
      fix_o = '0;
      fix_o.marker = 1'b1;
    end
  end
  assign fix_rewind_o = (state_q == DEC_SEARCH && chien_done && chien_fail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= DEC_IDLE;
      parity_q          <= '0;
      stored_q          <= 1'b0;
      erase_mode_q      <= 1'b0;
      hold_stream_q     <= 1'b0;
      searched_q        <= 1'b0;
      result_q          <= '0;
      detached_q        <= 1'b0;
      detached_result_q <= '0;
    end else if (flush_i) begin
      state_q    <= DEC_IDLE;
      detached_q <= 1'b0;
    end else begin
      if (bm_retry) begin
        erase_mode_q <= 1'b0;
      end
      if (detached_q && chien_done) begin
        detached_q <= 1'b0;
      end
      unique case (state_q)
        DEC_IDLE: begin
          if (start_valid_i) begin
            state_q       <= stored_i ? DEC_LOCATE : DEC_DONE;
            parity_q      <= parity_i;
            stored_q      <= stored_i;
            erase_mode_q  <= erase_count_i != '0;
            hold_stream_q <= erase_count_i != '0;
            searched_q    <= 1'b0;
            result_q      <= '0;
          end
        end
        DEC_LOCATE: begin
          if (bm_done) begin
            if (bm_zero) begin
              state_q <= DEC_DONE;
            end else if (bm_fail) begin
              state_q       <= erase_mode_q ? DEC_LOCATE : DEC_DONE;
              result_q.fail <= !erase_mode_q;
            end else begin
              state_q <= DEC_WAIT;
            end
          end
        end
        DEC_WAIT: begin
          if (search_go) begin
            state_q <= hold_stream_q ? DEC_SEARCH : DEC_IDLE;
            if (!hold_stream_q) begin
              detached_q                 <= 1'b1;
              detached_result_q.errors   <= 6'(degree);
              detached_result_q.erasures <= '0;
            end
          end
        end
        DEC_SEARCH: begin
          if (chien_done) begin
            if (chien_fail) begin
              state_q       <= erase_mode_q ? DEC_LOCATE : DEC_DONE;
              result_q.fail <= !erase_mode_q;
            end else begin
              state_q           <= DEC_DONE;
              searched_q        <= 1'b1;
              result_q.errors   <= 6'(degree - erase_count);
              result_q.erasures <= erase_count;
            end
          end
        end
        default: begin
          if (done_leave) begin
            state_q <= DEC_IDLE;
          end
        end
      endcase
    end
  end

  `JH_ASSERT_NEVER(decode_fix_while_idle, clk_i, rst_ni, chien_fix_valid && !chien_busy)
  `JH_ASSERT_NEVER(decode_hold_detached, clk_i, rst_ni, search_go && hold_stream_q && detached_q)
  `JH_ASSERT_NEVER(decode_record_when_full, clk_i, rst_ni, record_valid_o && !record_ready_i)

  // Decode outcomes
  `JH_COVER(decode_erasures_corrected, clk_i, rst_ni,
            state_q == DEC_SEARCH && chien_done && !chien_fail && erase_mode_q && erase_count != '0)
  `JH_COVER(decode_errors_only_retry, clk_i, rst_ni, bm_retry)
  `JH_COVER(decode_retry_corrected, clk_i, rst_ni,
            state_q == DEC_SEARCH && chien_done && !chien_fail && !erase_mode_q)
  `JH_COVER(decode_search_failed, clk_i, rst_ni, chien_done && chien_fail)
  `JH_COVER(decode_locator_failed, clk_i, rst_ni, state_q == DEC_LOCATE && bm_done && bm_fail)
  `JH_COVER(decode_alongside_stream, clk_i, rst_ni, search_go && !hold_stream_q)
  `JH_COVER(decode_unstored, clk_i, rst_ni, start_valid_i && start_ready_o && !stored_i)

endmodule
