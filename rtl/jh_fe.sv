// Read front end

module jh_fe
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Sector
    input logic     rd_start_i,
    input logic     rd_gate_i,
    input jh_pset_t pset_i,

    // Samples in and out
    input  jh_adc_t [L-1:0] adc_sample_i,
    output logic            eq_valid_o,
    output jh_eq_t  [L-1:0] eq_sample_o,
    output logic            asperity_o,

    // Decision feedback
    input logic         early_valid_i,
    input logic [L-1:0] early_bits_i,
    input logic         hold_i,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  // Early decisions of jh_vit return this many clocks after their block leaves
  localparam int unsigned EARLY_LATENCY = early_latency(BUILD);

  // Loop state widths and limits
  localparam int unsigned BASE_W = 16;
  localparam int unsigned BASE_FRAC = 8;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_Q_W = 10;
  localparam int unsigned TAP_FRAC = 12;
  localparam int unsigned TAP_W = FIR_COEF_W + TAP_FRAC;
  localparam int unsigned Z_W = ADC_W + 3;
  localparam int unsigned X_W = EQ_W;
  localparam int unsigned HIST = FIR_TAPS - 1;
  localparam int unsigned WINDOW = HIST + L;
  localparam int unsigned PROD_W = FIR_COEF_W + X_W;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS_PER_LANE = FIR_TAPS / GROUP;
  localparam int unsigned PART_W = PROD_W + 2;
  localparam int unsigned FIR_SUM_W = PROD_W + 4;
  localparam int unsigned FIR_SHIFT = 7;
  localparam int unsigned IDEAL_W = TARGET_W + 3;
  localparam int unsigned ERR_W = IDEAL_W + 1;
  localparam int unsigned EPROD_W = ERR_W + X_W;
  localparam int unsigned DELTA_W = EPROD_W + 3;
  localparam int unsigned TERM_W = ERR_W + 4;
  localparam int unsigned GAIN_ONE = 16384;
  localparam int unsigned GAIN_STEP_SHIFT = 4;
  localparam int unsigned BASE_STEP_SHIFT = 3;
  localparam int signed TAP_MAX = (1 <<< (TAP_W - 1)) - 1;
  localparam int signed X_MAX = 127;
  localparam int signed X_MIN = -128;
  localparam int unsigned LANE_SHIFT = $clog2(L);
  localparam int unsigned BLOCK_SUM_W = Z_W + LANE_SHIFT;
  localparam int unsigned TA_HOLD_W = $bits(pset_i.ta_hold);

  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [X_W-1:0] x_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [FIR_COEF_W-1:0] coef_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [IDEAL_W-1:0] ideal_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [EPROD_W-1:0] eprod_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // Saturate a wide value to an equalized sample
  function automatic x_t sat_sample(logic signed [31:0] value);
    if (value > X_MAX) return x_t'(X_MAX);
    if (value < X_MIN) return x_t'(X_MIN);
    return x_t'(value);
  endfunction

  function automatic logic signed [31:0] clamp(logic signed [31:0] value, logic signed [31:0] low,
                                               logic signed [31:0] high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  logic clear;
  logic gate_q;
  logic fragment;
  logic restart;

  // A gate rise without rd_start_i starts the second fragment of a split sector,
  // which keeps the loops but not the sample histories.
  assign clear = rd_start_i | flush_i;
  assign fragment = rd_gate_i & ~gate_q & ~clear;
  assign restart = clear | fragment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= 1'b0;
    end else begin
      gate_q <= rd_gate_i;
    end
  end

  logic signed [BASE_W-1:0] base_q;
  logic [GAIN_W-1:0] gain_q;
  tap_t [FIR_TAPS-1:0] tap_q;

  // Baseline step
  // The gate can rise in the clock of rd_start_i, so that block sees the
  // cleared baseline directly.
  logic s1_valid_q;
  z_t [L-1:0] s1_z_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_z_q     <= '0;
    end else begin
      s1_valid_q <= rd_gate_i & ~flush_i;
      for (int k = 0; k < L; k++) begin
        s1_z_q[k] <= z_t'(adc_sample_i[k]) - (rd_start_i ? '0 : z_t'(base_q >>> BASE_FRAC));
      end
    end
  end

  // Gain step and block excursion
  logic s2_valid_q;
  // A block gated before a restart still leaves, but its own flag is low, which keeps it out
  // of the FIR history, P, C and the delay line of the new read.
  logic s2_own_q;
  x_t [L-1:0] s2_x_q;
  logic s2_over_q;
  x_t [HIST-1:0] history_q;
  logic [GAIN_Q_W-1:0] gain_coarse;
  logic signed [BLOCK_SUM_W-1:0] block_sum;
  logic [BLOCK_SUM_W-1:0] block_excursion;
  logic over;

  assign gain_coarse = gain_q[GAIN_W-1-:GAIN_Q_W];

  always_comb begin
    block_sum = '0;
    for (int k = 0; k < L; k++) begin
      block_sum += BLOCK_SUM_W'(s1_z_q[k]);
    end
    block_excursion = block_sum[BLOCK_SUM_W-1] ? BLOCK_SUM_W'(-block_sum) : BLOCK_SUM_W'(block_sum);
    over = block_excursion > (BLOCK_SUM_W'(pset_i.ta_threshold) << LANE_SHIFT);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_own_q   <= 1'b0;
      s2_x_q     <= '0;
      s2_over_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q & ~flush_i;
      s2_own_q   <= s1_valid_q & ~restart;
      s2_over_q  <= over;
      for (int k = 0; k < L; k++) begin
        s2_x_q[k] <= sat_sample((32'(s1_z_q[k]) * $signed({1'b0, gain_coarse})) >>> 6);
      end
    end
  end

  // Sample window of the FIR, oldest first
  x_t [WINDOW-1:0] window;
  assign window = {s2_x_q, history_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (restart) begin
      history_q <= '0;
    end else if (s2_own_q) begin
      history_q <= window[WINDOW-1-:HIST];
    end
  end

  // Multiply and add in groups of four taps
  logic s3_valid_q;
  logic s3_own_q;
  part_t [L-1:0][GROUPS_PER_LANE-1:0] s3_part_q;
  x_t [L-1:0] s3_x_q;
  logic s3_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_own_q   <= 1'b0;
      s3_part_q  <= '0;
      s3_x_q     <= '0;
      s3_over_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q & ~flush_i;
      s3_own_q   <= s2_own_q & ~restart;
      s3_x_q     <= s2_x_q;
      s3_over_q  <= s2_over_q;
      for (int k = 0; k < L; k++) begin
        for (int group = 0; group < GROUPS_PER_LANE; group++) begin
          part_t sum;
          sum = '0;
          for (int t = 0; t < GROUP; t++) begin
            int    tap;
            coef_t coefficient;
            tap = group * GROUP + t;
            coefficient = tap_q[tap][TAP_W-1-:FIR_COEF_W];
            sum += part_t'(part_t'(coefficient) * window[HIST+k-tap]);
          end
          s3_part_q[k][group] <= sum;
        end
      end
    end
  end

  // Final sum, scale and saturate
  logic s4_valid_q;
  logic s4_own_q;
  jh_eq_t [L-1:0] s4_y_q;
  x_t [L-1:0] s4_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_own_q   <= 1'b0;
      s4_y_q     <= '0;
      s4_x_q     <= '0;
    end else begin
      s4_valid_q <= s3_valid_q & ~flush_i;
      s4_own_q   <= s3_own_q & ~restart;
      s4_x_q     <= s3_x_q;
      for (int k = 0; k < L; k++) begin
        logic signed [FIR_SUM_W-1:0] sum;
        sum = '0;
        for (int group = 0; group < GROUPS_PER_LANE; group++) begin
          sum += FIR_SUM_W'(s3_part_q[k][group]);
        end
        s4_y_q[k] <= sat_sample(32'(sum >>> FIR_SHIFT));
      end
    end
  end

  assign eq_valid_o  = s4_valid_q;
  assign eq_sample_o = s4_y_q;

  // Asperity burst and tail
  // The run test looks up to two blocks ahead, into the FIR and gain steps, so
  // a burst is flagged from its first block without adding sample latency.
  logic burst;
  logic run_ahead;
  logic burst_q;
  logic [TA_HOLD_W-1:0] tail_count_q;
  logic s4_flag_q;

  // Check the later blocks of the run
  always_comb begin
    case (pset_i.ta_run)
      2'd0, 2'd1: run_ahead = 1'b1;
      2'd2: run_ahead = s2_valid_q & s2_over_q;
      default: run_ahead = s2_valid_q & s2_over_q & s1_valid_q & over;
    endcase
  end

  assign burst = s3_valid_q & s3_over_q & (burst_q | run_ahead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q      <= 1'b0;
      tail_count_q <= '0;
    end else if (restart) begin
      burst_q      <= 1'b0;
      tail_count_q <= '0;
    end else if (s3_own_q) begin
      burst_q <= burst;
      if (burst) begin
        tail_count_q <= pset_i.ta_hold;
      end else if (tail_count_q != '0) begin
        tail_count_q <= tail_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_flag_q <= 1'b0;
    end else begin
      s4_flag_q <= s3_valid_q & (burst | (tail_count_q != '0));
    end
  end

  assign asperity_o = s4_valid_q & s4_flag_q;

  // Hold each block until its early decisions return
  typedef struct packed {
    logic valid;
    x_t [L-1:0] x;
    jh_eq_t [L-1:0] y;
  } line_t;

  line_t [EARLY_LATENCY-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else if (clear) begin
      line_q <= '0;
    end else begin
      line_q[0] <= '{valid: s4_own_q, x: s4_x_q, y: s4_y_q};
      for (int stage = 1; stage < EARLY_LATENCY; stage++) begin
        line_q[stage] <= line_q[stage-1];
      end
    end
  end

  line_t tail;
  assign tail = line_q[EARLY_LATENCY-1];

  // Error against the ideal target output
  x_t [HIST-1:0] tail_history_q;
  logic [TARGET_TAPS-2:0] decision_q;
  logic [TARGET_TAPS+L-2:0] decisions;
  x_t [WINDOW-1:0] tail_window;
  ideal_t [L-1:0] ideal;
  logic adapt;

  assign decisions = {early_bits_i, decision_q};
  assign tail_window = {tail.x, tail_history_q};
  assign adapt = early_valid_i & tail.valid;

  always_comb begin
    for (int k = 0; k < L; k++) begin
      ideal[k] = '0;
      for (int i = 0; i < TARGET_TAPS; i++) begin
        if (decisions[TARGET_TAPS-1+k-i]) begin
          ideal[k] += ideal_t'($signed(pset_i.target[i]));
        end else begin
          ideal[k] -= ideal_t'($signed(pset_i.target[i]));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_history_q <= '0;
      decision_q     <= '0;
    end else if (restart) begin
      tail_history_q <= '0;
      decision_q     <= '0;
    end else begin
      if (tail.valid) begin
        tail_history_q <= tail_window[WINDOW-1-:HIST];
      end
      if (early_valid_i) begin
        decision_q <= decisions[TARGET_TAPS+L-2-:TARGET_TAPS-1];
      end
    end
  end

  logic e1_valid_q;
  err_t [L-1:0] e1_error_q;
  logic [L-1:0] e1_negative_q;
  x_t [WINDOW-1:0] e1_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q    <= 1'b0;
      e1_error_q    <= '0;
      e1_negative_q <= '0;
      e1_window_q   <= '0;
    end else begin
      e1_valid_q  <= adapt & ~clear;
      e1_window_q <= tail_window;
      for (int k = 0; k < L; k++) begin
        e1_error_q[k]    <= err_t'(tail.y[k]) - err_t'(ideal[k]);
        e1_negative_q[k] <= ideal[k][IDEAL_W-1];
      end
    end
  end

  // Error products per tap and lane
  logic e2_valid_q;
  eprod_t [FIR_TAPS-1:0][L-1:0] e2_product_q;
  term_t e2_gain_q;
  term_t e2_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q   <= 1'b0;
      e2_product_q <= '0;
      e2_gain_q    <= '0;
      e2_base_q    <= '0;
    end else begin
      term_t gain_sum;
      term_t base_sum;
      e2_valid_q <= e1_valid_q & ~clear;
      gain_sum = '0;
      base_sum = '0;
      for (int k = 0; k < L; k++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          e2_product_q[tap][k] <= eprod_t'(e1_error_q[k] * e1_window_q[HIST+k-tap]);
        end
        gain_sum += e1_negative_q[k] ? -term_t'(e1_error_q[k]) : term_t'(e1_error_q[k]);
        base_sum += term_t'(e1_error_q[k]);
      end
      e2_gain_q <= gain_sum;
      e2_base_q <= base_sum;
    end
  end

  // Sum the lanes of each tap
  logic e3_valid_q;
  delta_t [FIR_TAPS-1:0] e3_delta_q;
  term_t e3_gain_q;
  term_t e3_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
      e3_delta_q <= '0;
      e3_gain_q  <= '0;
      e3_base_q  <= '0;
    end else begin
      e3_valid_q <= e2_valid_q & ~clear;
      e3_gain_q  <= e2_gain_q;
      e3_base_q  <= e2_base_q;
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        delta_t sum;
        sum = '0;
        for (int k = 0; k < L; k++) begin
          sum += delta_t'(e2_product_q[tap][k]);
        end
        e3_delta_q[tap] <= sum;
      end
    end
  end

  // Find any block or update still in flight
  logic in_flight;

  always_comb begin
    in_flight = early_valid_i | e1_valid_q | e2_valid_q | e3_valid_q;
    for (int stage = 0; stage < EARLY_LATENCY; stage++) begin
      in_flight |= line_q[stage].valid;
    end
  end

  // Update the loops
  logic update;
  assign update = e3_valid_q & ~hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      gain_q <= GAIN_W'(GAIN_ONE);
      tap_q  <= '0;
    end else if (rd_start_i) begin
      base_q <= '0;
      gain_q <= GAIN_W'(GAIN_ONE);
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        tap_q[tap] <= tap_t'($signed(pset_i.fir_init[tap])) <<< TAP_FRAC;
      end
    end else if (update && !flush_i) begin
      base_q <= BASE_W'(clamp(
          32'(base_q) + ((32'(e3_base_q) <<< BASE_STEP_SHIFT) >>> pset_i.baseline_shift),
          -32'sd32768,
          32'sd32767
      ));
      gain_q <= GAIN_W'(clamp(
          $signed(
              {16'd0, gain_q}
          ) - ((32'(e3_gain_q) <<< GAIN_STEP_SHIFT) >>> pset_i.gain_shift),
          32'sd0,
          32'sd65535
      ));
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        tap_q[tap] <= TAP_W'(clamp(32'(tap_q[tap]) - (32'(e3_delta_q[tap]) >>> pset_i.lms_shift),
                                   -TAP_MAX - 1, TAP_MAX));
      end
    end
  end

  assign events_o = '0;

  // Invariants
  `JH_ASSERT_KNOWN(fe_valid_known_a, clk_i, rst_ni, {eq_valid_o, e3_valid_q})
  `JH_ASSERT(fe_decisions_meet_block_a, clk_i, rst_ni, early_valid_i |-> tail.valid)
  `JH_ASSERT_KNOWN(fe_sample_known_a, clk_i, rst_ni, eq_valid_o ? eq_sample_o : '0)
  `JH_ASSERT_KNOWN(fe_asperity_known_a, clk_i, rst_ni, asperity_o)
  `JH_ASSERT(fe_unflagged_ends_tail_a, clk_i, rst_ni,
             (eq_valid_o && !asperity_o) |-> tail_count_q == '0)
  `JH_ASSERT(fe_fragment_idle_a, clk_i, rst_ni, fragment |-> !(s4_valid_q || in_flight))
  `JH_ASSERT(fe_restart_keeps_line_a, clk_i, rst_ni, restart |=> !line_q[0].valid [* 4])

  // Asperity and loop cases
  `JH_COVER(fe_burst_start_c, clk_i, rst_ni, s3_valid_q && burst && !burst_q)
  `JH_COVER(fe_burst_tail_c, clk_i, rst_ni, s3_valid_q && !burst && tail_count_q != '0)
  `JH_COVER(fe_burst_run_three_c, clk_i, rst_ni, s3_valid_q && burst && pset_i.ta_run == 2'd3)
  `JH_COVER(fe_loops_held_c, clk_i, rst_ni, e3_valid_q && hold_i)
  `JH_COVER(fe_second_fragment_c, clk_i, rst_ni, fragment)
  `JH_COVER(fe_restart_in_flight_c, clk_i, rst_ni, rd_start_i && in_flight)
  `JH_COVER(fe_restart_stale_block_c, clk_i, rst_ni, s4_valid_q && !s4_own_q)
  `JH_COVER(fe_flush_in_flight_c, clk_i, rst_ni, flush_i && (s4_valid_q || in_flight))

endmodule
