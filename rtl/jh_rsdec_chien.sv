// Chien search and Forney error values

module jh_rsdec_chien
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
    input logic [RS_PARITY_W-1:0] degree_i,
    input gf_t  [    LOC_LEN-1:0] locator_i,
    input gf_t  [    SYN_MAX-1:0] evaluator_i,

    // Corrections in position order
    output logic       fix_valid_o,
    output jh_rs_fix_t fix_o,

    output logic done_o,
    output logic fail_o
);

  `include "jh_assert.svh"

  localparam int unsigned GROUP_COUNT = (CHIEN_TOP + LANES) / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUP_COUNT + 1);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned DEGREE_W = 13;

  typedef logic signed [DEGREE_W-1:0] degree_t;

  typedef struct packed {
    logic [POS_W-1:0] position;
    gf_t              numerator;
  } side_t;

  typedef enum logic [1:0] {
    CH_IDLE,
    CH_RUN,
    CH_DRAIN,
    CH_DONE
  } ch_state_e;

  ch_state_e state_q, state_d;
  gf_t [LOC_LEN-1:0] lambda_q;
  gf_t [LOC_LEN-1:0] omega_q;
  logic [GROUP_W-1:0] group_q;
  degree_t base_q;
  degree_t length_q;
  logic [RS_PARITY_W-1:0] degree_q;
  logic [RS_PARITY_W:0] roots_q;
  logic bad_q;

  // Evaluate one group of positions, lane l at degree base - l
  logic [LANES-1:0] root;
  gf_t [LANES-1:0] odd_sum;
  gf_t [LANES-1:0] omega_sum;
  always_comb begin
    gf_t even_value;
    gf_t odd_value;
    gf_t omega_value;
    for (int unsigned l = 0; l < LANES; l++) begin
      even_value  = '0;
      odd_value   = '0;
      omega_value = '0;
      for (int unsigned i = 0; i < LOC_LEN; i++) begin
        if (i % 2 == 1) begin
          odd_value ^= gf_mul(lambda_q[i], gf_alpha(i * l));
        end else begin
          even_value ^= gf_mul(lambda_q[i], gf_alpha(i * l));
        end
        omega_value ^= gf_mul(omega_q[i], gf_alpha(i * l));
      end
      root[l]      = (even_value == odd_value) && (base_q >= degree_t'(l));
      odd_sum[l]   = odd_value;
      omega_sum[l] = omega_value;
    end
  end

  // Group held for the root picker
  logic held_valid_q;
  logic [LANES-1:0] held_roots_q, held_roots_d;
  gf_t [LANES-1:0] held_odd_q;
  gf_t [LANES-1:0] held_omega_q;
  degree_t held_base_q;
  logic advance;

  // Pick the lowest remaining root
  logic pick_valid;
  logic [LANE_W-1:0] pick_lane;
  degree_t pick_degree;
  logic pick_outside;
  always_comb begin
    pick_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (held_roots_q[l]) begin
        pick_lane = LANE_W'(l);
      end
    end
    pick_valid   = held_valid_q && held_roots_q != '0;
    pick_degree  = held_base_q - degree_t'(pick_lane);
    pick_outside = pick_degree >= length_q;
    held_roots_d = held_roots_q;
    if (pick_valid) begin
      held_roots_d[pick_lane] = 1'b0;
    end
  end

  // Take a new group once the held one has no roots left
  assign advance = (state_q == CH_RUN) && (!held_valid_q || held_roots_d == '0);

  // Invert the derivative term
  logic  inv_valid;
  gf_t   inverse;
  side_t inv_side;
  side_t pick_side;
  logic  pick_send;
  assign pick_side.position = POS_W'(length_q - degree_t'(1) - pick_degree);
  assign pick_side.numerator = held_omega_q[pick_lane];
  assign pick_send = pick_valid && !pick_outside && held_odd_q[pick_lane] != '0;

  jh_rsdec_gfinv #(
      .SIDE_W($bits(side_t))
  ) u_inverse (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .valid_i  (pick_send),
      .value_i  (held_odd_q[pick_lane]),
      .side_i   (pick_side),
      .valid_o  (inv_valid),
      .inverse_o(inverse),
      .side_o   (inv_side)
  );

  // Form the value and keep data symbols only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_o <= 1'b0;
    end else begin
      fix_valid_o <= inv_valid && inv_side.position < POS_W'(RS_K) && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fix_o.position <= inv_side.position;
    fix_o.value    <= gf_mul(inv_side.numerator, inverse);
  end

  // Drain the inverse pipeline before reporting
  localparam int unsigned DRAIN = GF_W + 1;
  logic [$clog2(DRAIN+1)-1:0] drain_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CH_RUN: begin
        if (advance && group_q == GROUP_W'(GROUP_COUNT)) begin
          state_d = CH_DRAIN;
        end
      end
      CH_DRAIN: begin
        if (drain_q == '0) begin
          state_d = CH_DONE;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CH_IDLE;
      lambda_q     <= '0;
      omega_q      <= '0;
      group_q      <= '0;
      base_q       <= '0;
      length_q     <= '0;
      degree_q     <= '0;
      roots_q      <= '0;
      bad_q        <= 1'b0;
      held_valid_q <= 1'b0;
      held_roots_q <= '0;
      held_odd_q   <= '0;
      held_omega_q <= '0;
      held_base_q  <= '0;
      drain_q      <= '0;
    end else if (flush_i) begin
      state_q      <= CH_IDLE;
      held_valid_q <= 1'b0;
    end else if (start_i) begin
      // Scale coefficient i to the top degree, alpha^(-i * top)
      for (int unsigned i = 0; i < LOC_LEN; i++) begin
        lambda_q[i] <= gf_mul(locator_i[i], gf_alpha(-int'(i * CHIEN_TOP)));
        omega_q[i] <= (i == 0) ? gf_t'(0) : gf_mul(
            evaluator_i[i-1], gf_alpha(-int'(i * CHIEN_TOP))
        );
      end
      state_q      <= CH_RUN;
      group_q      <= '0;
      base_q       <= degree_t'(CHIEN_TOP);
      length_q     <= degree_t'(RS_K) + degree_t'(parity_i);
      degree_q     <= degree_i;
      roots_q      <= '0;
      bad_q        <= 1'b0;
      held_valid_q <= 1'b0;
      held_roots_q <= '0;
    end else begin
      state_q      <= state_d;
      held_roots_q <= held_roots_d;
      if (pick_valid) begin
        roots_q <= roots_q + 1'b1;
        if (pick_outside || held_odd_q[pick_lane] == '0) begin
          bad_q <= 1'b1;
        end
      end
      if (advance) begin
        if (group_q == GROUP_W'(GROUP_COUNT)) begin
          held_valid_q <= 1'b0;
        end else begin
          held_valid_q <= 1'b1;
          held_roots_q <= root;
          held_odd_q   <= odd_sum;
          held_omega_q <= omega_sum;
          held_base_q  <= base_q;
          group_q      <= group_q + 1'b1;
          base_q       <= base_q - degree_t'(LANES);
          for (int unsigned i = 0; i < LOC_LEN; i++) begin
            lambda_q[i] <= gf_mul(lambda_q[i], gf_alpha(i * LANES));
            omega_q[i]  <= gf_mul(omega_q[i], gf_alpha(i * LANES));
          end
        end
      end
      drain_q <= (state_q == CH_DRAIN) ? drain_q - 1'b1 : ($bits(drain_q))'(DRAIN);
    end
  end

  assign done_o = (state_q == CH_DONE);
  assign fail_o = bad_q || roots_q != {1'b0, degree_q};

  `JH_ASSERT_NEVER(chien_start_busy, clk_i, rst_ni,
                   start_i && (state_q == CH_RUN || state_q == CH_DRAIN))

endmodule
