// SISO event energies

module jh_siso_energy
  import jh_pkg::*;
  import jh_siso_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      start_i,
    input  jh_tap_t [  TARGET_TAPS-1:0]               target_i,
    output logic                                      ready_o,
    output logic    [EVENT_FILTERS-1:0][ENERGY_W-1:0] energy_o,
    output logic    [EVENT_FILTERS-1:0][ENERGY_W-1:0] energy_triple_o
);

  `include "jh_assert.svh"

  localparam int unsigned TERMS = EVENT_SPAN + TARGET_TAPS - 1;
  localparam int unsigned TERM_W = $clog2(TERMS + 1);
  localparam int unsigned EVENT_INDEX_W = $clog2(EVENT_FILTERS);
  localparam int unsigned SQUARE_W = 2 * Y_W;

  typedef enum logic [1:0] {
    ENERGY_IDLE,
    ENERGY_RUN,
    ENERGY_TRIPLE,
    ENERGY_DONE
  } jh_energy_state_e;

  jh_energy_state_e state_q;
  logic [TERM_W-1:0] term_q;
  logic [1:0] stage_valid_q;
  jh_expected_t [EVENT_FILTERS-1:0] conv_q;
  logic [EVENT_FILTERS-1:0][SQUARE_W-1:0] square_q;
  logic [EVENT_FILTERS-1:0][ENERGY_W-1:0] energy_q;
  logic [EVENT_FILTERS-1:0][ENERGY_W-1:0] triple_q;

  // Convolve each event with the target at one term
  function automatic jh_expected_t conv_term(logic [EVENT_INDEX_W-1:0] event_index,
                                             jh_tap_t [TARGET_TAPS-1:0] target,
                                             logic [TERM_W-1:0] term);
    jh_expected_t sum;
    int tap;
    sum = '0;
    for (int unsigned k = 0; k < EVENT_SPAN; k++) begin
      tap = int'(term) - int'(k);
      if (EVENT_FLIP[event_index][k] && tap >= 0 && tap < TARGET_TAPS) begin
        if (EVENT_NEG[event_index][k]) begin
          sum = sum - jh_expected_t'(target[tap]);
        end else begin
          sum = sum + jh_expected_t'(target[tap]);
        end
      end
    end
    return sum;
  endfunction

  // Step through the terms
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ENERGY_IDLE;
      term_q        <= '0;
      stage_valid_q <= '0;
    end else if (start_i) begin
      state_q       <= ENERGY_RUN;
      term_q        <= '0;
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], state_q == ENERGY_RUN};
      case (state_q)
        ENERGY_RUN: begin
          if (term_q == TERM_W'(TERMS - 1)) begin
            state_q <= ENERGY_TRIPLE;
          end
          term_q <= term_q + 1'b1;
        end
        ENERGY_TRIPLE: begin
          if (stage_valid_q == '0) begin
            state_q <= ENERGY_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // Square and accumulate
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      energy_q <= '0;
    end else begin
      for (int unsigned e = 0; e < EVENT_FILTERS; e++) begin
        conv_q[e]   <= conv_term(EVENT_INDEX_W'(e), target_i, term_q);
        square_q[e] <= SQUARE_W'(jh_energy_t'(conv_q[e]) * jh_energy_t'(conv_q[e]));
        if (stage_valid_q[1]) begin
          energy_q[e] <= energy_q[e] + ENERGY_W'(square_q[e]);
        end
        triple_q[e] <= energy_q[e] + {energy_q[e][ENERGY_W-2:0], 1'b0};
      end
    end
  end

  assign ready_o         = (state_q == ENERGY_DONE);
  assign energy_o        = energy_q;
  assign energy_triple_o = triple_q;

  `JH_ASSERT(energy_start_idle, clk_i, rst_ni,
             start_i |-> state_q inside {ENERGY_IDLE, ENERGY_DONE})

endmodule
