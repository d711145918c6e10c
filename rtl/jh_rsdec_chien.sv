// Chien search and Forney values ahead of the read stream

module jh_rsdec_chien
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
  import jh_rsdec_table_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Sector from Berlekamp-Massey
    input logic                   start_i,
    input logic [RS_PARITY_W-1:0] degree_i,
    input logic [   OFFSET_W-1:0] offset_i,
    input logic [    FRAME_W-1:0] length_i,
    input gf_t  [    LOC_LEN-1:0] locator_i,
    input gf_t  [    SYN_MAX-1:0] evaluator_i,

    // Corrections of data symbols in stream order
    output logic       fix_valid_o,
    output jh_rs_fix_t fix_o,

    // Every correction that falls in lines below this one has been sent
    output logic [LINE_COUNT_W-1:0] progress_line_o,

    output logic busy_o,
    output logic done_o,
    output logic fail_o
);

  `include "jh_assert.svh"

  localparam int unsigned TERMS = LOC_LEN - 1;
  localparam int unsigned GROUP_COUNT = FRAME_SYMS / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUP_COUNT + 1);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned DELAY = FORNEY_STAGES + 1;

  // Forney values by four Horner chains of 16 terms, three steps a stage
  localparam int unsigned CHAINS = 4;
  localparam int unsigned CHAIN_TERMS = SYN_MAX / CHAINS;
  localparam int unsigned STEPS = 3;
  localparam int unsigned HORNER_STAGES = (CHAIN_TERMS - 1) / STEPS;
  localparam int unsigned STAGES = FORNEY_STAGES;
  localparam gf_matrix_t SQUARE4 = gf_square_matrix(4);

  typedef struct packed {
    logic [LINE_COUNT_W-1:0] line;
    logic [LINE_SHIFT-1:0]   offset;
  } place_t;

  // Powers alpha^lane, one constant per lane
  typedef logic [LANES-1:0][GF_W-1:0] lane_table_t;

  function automatic lane_table_t lane_table();
    lane_table_t value;
    gf_t power;
    power = gf_t'(1);
    for (int unsigned l = 0; l < LANES; l++) begin
      value[l] = power;
      power = gf_xtime(power);
    end
    return value;
  endfunction

  localparam lane_table_t LANE_POWER = lane_table();

  function automatic gf_t lane_power(logic [LANE_W-1:0] lane);
    gf_t value;
    value = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (lane == LANE_W'(l)) begin
        value = LANE_POWER[l];
      end
    end
    return value;
  endfunction
  localparam int unsigned BIT_W = 16;

  typedef enum logic [1:0] {
    CH_IDLE,
    CH_RUN,
    CH_DRAIN
  } ch_state_e;

  ch_state_e state_q;
  gf_t [TERMS-1:0] lambda_q;
  logic [GROUP_W-1:0] group_q;
  logic [FRAME_W-1:0] base_q;
  gf_t x_base_q;
  logic [RS_PARITY_W-1:0] degree_q;
  logic [OFFSET_W-1:0] offset_q;
  logic [FRAME_W-1:0] length_q;
  logic [RS_PARITY_W-1:0] roots_q;
  logic bad_q;
  logic last_q;

  // Evaluate one group, lane l at x = alpha^(base + l)
  logic [LANES-1:0] root;
  gf_t [LANES-1:0] odd_sum;
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    gf_t [TERMS-1:0] term;
    gf_t even_sum;

    for (genvar i = 0; i < TERMS; i++) begin : g_term
      localparam gf_matrix_t Weight = gf_const_matrix(ALPHA_POWER[power_index(i*l)]);
      assign term[i] = gf_apply(Weight, lambda_q[i]);
    end

    always_comb begin
      even_sum   = '0;
      odd_sum[l] = '0;
      for (int unsigned i = 0; i < TERMS; i += 2) begin
        even_sum ^= term[i];
        odd_sum[l] ^= term[i+1];
      end
    end

    assign root[l] = (even_sum == odd_sum[l]);
  end

  // Step every term to the next group
  gf_t [TERMS-1:0] lambda_next;
  for (genvar i = 0; i < TERMS; i++) begin : g_step
    localparam gf_matrix_t Step = gf_const_matrix(ALPHA_POWER[power_index(i*LANES)]);
    assign lambda_next[i] = gf_apply(Step, lambda_q[i]);
  end
  localparam gf_matrix_t BASE_STEP = gf_const_matrix(ALPHA_POWER[LANES]);

  // Group held for the root picker
  logic held_valid_q;
  logic [LANES-1:0] held_roots_q;
  gf_t [LANES-1:0] held_odd_q;
  logic [FRAME_W-1:0] held_base_q;
  gf_t held_x_base_q;

  // Pick the lowest remaining root
  logic pick_valid;
  logic [LANE_W-1:0] pick_lane;
  logic [LANES-1:0] held_after;
  always_comb begin
    pick_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (held_roots_q[l]) begin
        pick_lane = LANE_W'(l);
      end
    end
    pick_valid = held_valid_q && held_roots_q != '0;
    held_after = held_roots_q & ~(held_roots_q & (~held_roots_q + 1'b1));
  end

  // Place of the root in the codeword and in the stream
  logic [FRAME_W-1:0] pick_frame;
  logic [FRAME_W-1:0] pick_position;
  logic [BIT_W-1:0] pick_bit;
  logic pick_inside;
  logic pick_data;
  gf_t pick_odd;
  logic pick_bad;
  logic pick_last;
  assign pick_frame = held_base_q + FRAME_W'(pick_lane);
  assign pick_position = pick_frame - FRAME_W'(offset_q);
  assign pick_bit = (BIT_W'(pick_position) << 3) + (BIT_W'(pick_position) << 2);
  assign pick_inside = pick_frame >= FRAME_W'(offset_q) && pick_position < length_q;
  assign pick_data = pick_position < FRAME_W'(RS_K);
  assign pick_odd = held_odd_q[pick_lane];
  assign pick_bad = !pick_inside || pick_odd == '0;
  assign pick_last = pick_valid && roots_q + 1'b1 == degree_q;

  // Take the next group once the held one has no roots left
  logic running;
  logic groups_left;
  logic advance;
  logic searched;
  assign running = (state_q == CH_RUN);
  assign groups_left = group_q != GROUP_W'(GROUP_COUNT);
  assign advance = running && !last_q && !pick_last && groups_left &&
      (!held_valid_q || held_after == '0);
  assign searched = last_q || (!groups_left && !held_valid_q);

  // Forney values of data roots, e = x Omega(x) / (x Lambda'(x))
  logic root_valid;
  logic forney_busy;
  assign root_valid = pick_valid && running && !pick_bad && pick_data;

  gf_t [CHAINS-1:0][CHAIN_TERMS-1:0] omega_q;
  logic [STAGES-1:1] valid_q;
  gf_t [STAGES-1:1] x_q;
  gf_t [HORNER_STAGES+1:2] x16_q;
  gf_t [STAGES-3:1] odd_q;
  place_t [STAGES-1:1] place_q;
  gf_t [HORNER_STAGES+1:1][CHAINS-1:0] chain_q;
  gf_t combined_q;
  gf_t inverse;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      omega_q <= evaluator_i;
    end
  end

  // Stage 1, x from the group base and the lane
  always_ff @(posedge clk_i) begin
    x_q[1]     <= gf_mul(held_x_base_q, lane_power(pick_lane));
    odd_q[1]   <= pick_odd;
    place_q[1] <= '{line: pick_bit[BIT_W-1:LINE_SHIFT], offset: pick_bit[LINE_SHIFT-1:0]};
    for (int unsigned m = 0; m < CHAINS; m++) begin
      chain_q[1][m] <= omega_q[m][CHAIN_TERMS-1];
    end
  end

  // Carry x, x^16, the derivative and the place down the pipeline
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 2; s < STAGES; s++) begin
      x_q[s]     <= x_q[s-1];
      place_q[s] <= place_q[s-1];
    end
    for (int unsigned s = 2; s <= STAGES - 3; s++) begin
      odd_q[s] <= odd_q[s-1];
    end
    x16_q[2] <= gf_apply(SQUARE4, x_q[1]);
    for (int unsigned s = 3; s <= HORNER_STAGES + 1; s++) begin
      x16_q[s] <= x16_q[s-1];
    end
  end

  // Stages 2 to 6, acc = acc x + omega, from the top term of each chain down
  for (genvar h = 1; h <= HORNER_STAGES; h++) begin : g_horner
    always_ff @(posedge clk_i) begin
      for (int unsigned m = 0; m < CHAINS; m++) begin
        gf_t acc;
        acc = chain_q[h][m];
        for (int unsigned k = 0; k < STEPS; k++) begin
          acc = gf_mul(acc, x_q[h]) ^ omega_q[m][CHAIN_TERMS-2-(h-1)*STEPS-k];
        end
        chain_q[h+1][m] <= acc;
      end
    end
  end

  // Stage 7, join the chains with x^16
  always_ff @(posedge clk_i) begin
    gf_t joined;
    joined = chain_q[HORNER_STAGES+1][CHAINS-1];
    for (int m = CHAINS - 2; m >= 0; m--) begin
      joined = gf_mul(joined, x16_q[HORNER_STAGES+1]) ^ chain_q[HORNER_STAGES+1][m];
    end
    combined_q <= joined;
  end

  // Inverse of x Lambda'(x), ready for the last stage
  jh_rsdec_gfinv u_inverse (
      .clk_i    (clk_i),
      .value_i  (odd_q[STAGES-3]),
      .inverse_o(inverse)
  );

  // Stage 8, e = x Omega(x) / (x Lambda'(x))
  always_ff @(posedge clk_i) begin
    fix_o.marker <= 1'b0;
    fix_o.line   <= place_q[STAGES-1].line;
    fix_o.offset <= place_q[STAGES-1].offset;
    fix_o.value  <= gf_mul(gf_mul(combined_q, x_q[STAGES-1]), inverse);
  end

  // Valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      fix_valid_o <= 1'b0;
    end else if (flush_i) begin
      valid_q     <= '0;
      fix_valid_o <= 1'b0;
    end else begin
      valid_q     <= {valid_q[STAGES-2:1], root_valid};
      fix_valid_o <= valid_q[STAGES-1];
    end
  end

  assign forney_busy = (valid_q != '0) || fix_valid_o;

  // Search front, delayed by the Forney pipeline
  logic [DELAY-1:0][FRAME_W-1:0] front_q;
  logic [FRAME_W-1:0] front;
  logic [FRAME_W-1:0] front_position;
  assign front = searched ? FRAME_W'(FRAME_SYMS) : (held_valid_q ? held_base_q : base_q);
  assign front_position = (front_q[DELAY-1] > FRAME_W'(offset_q)) ?
      front_q[DELAY-1] - FRAME_W'(offset_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q         <= '0;
      progress_line_o <= '0;
    end else if (start_i || flush_i) begin
      front_q         <= '0;
      progress_line_o <= '0;
    end else begin
      front_q <= {front_q[DELAY-2:0], front};
      progress_line_o <= LINE_COUNT_W'(((BIT_W'(front_position) << 3) +
          (BIT_W'(front_position) << 2)) >> LINE_SHIFT);
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CH_IDLE;
      group_q      <= '0;
      base_q       <= '0;
      degree_q     <= '0;
      offset_q     <= '0;
      length_q     <= '0;
      roots_q      <= '0;
      bad_q        <= 1'b0;
      last_q       <= 1'b0;
      held_valid_q <= 1'b0;
      held_roots_q <= '0;
      held_base_q  <= '0;
    end else if (flush_i) begin
      state_q      <= CH_IDLE;
      held_valid_q <= 1'b0;
    end else if (start_i) begin
      state_q      <= CH_RUN;
      group_q      <= '0;
      base_q       <= '0;
      degree_q     <= degree_i;
      offset_q     <= offset_i;
      length_q     <= length_i;
      roots_q      <= '0;
      bad_q        <= 1'b0;
      last_q       <= degree_i == '0;
      held_valid_q <= 1'b0;
      held_roots_q <= '0;
    end else begin
      if (pick_valid && running) begin
        roots_q <= roots_q + 1'b1;
        if (pick_bad) begin
          bad_q <= 1'b1;
        end
        if (pick_last) begin
          last_q <= 1'b1;
        end
      end
      if (advance) begin
        held_valid_q <= 1'b1;
        held_roots_q <= root;
        held_base_q  <= base_q;
        group_q      <= group_q + 1'b1;
        base_q       <= base_q + FRAME_W'(LANES);
      end else if (pick_last || held_after == '0) begin
        held_valid_q <= 1'b0;
        held_roots_q <= '0;
      end else begin
        held_roots_q <= held_after;
      end
      if (running && searched) begin
        state_q <= CH_DRAIN;
      end
      if (state_q == CH_DRAIN && !forney_busy) begin
        state_q <= CH_IDLE;
      end
    end
  end

  // Datapath, set up by every start
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      lambda_q <= locator_i[TERMS-1:0];
      x_base_q <= gf_t'(1);
    end else if (advance) begin
      lambda_q      <= lambda_next;
      x_base_q      <= gf_apply(BASE_STEP, x_base_q);
      held_odd_q    <= odd_sum;
      held_x_base_q <= x_base_q;
    end
  end

  assign busy_o = (state_q != CH_IDLE);
  assign done_o = (state_q == CH_DRAIN) && !forney_busy;
  assign fail_o = bad_q || roots_q != degree_q;

  `JH_ASSERT_NEVER(chien_start_busy, clk_i, rst_ni, start_i && busy_o)
  `JH_ASSERT_NEVER(chien_stage_count, clk_i, rst_ni, STAGES != HORNER_STAGES + 3)
  `JH_ASSERT_NEVER(chien_zero_derivative, clk_i, rst_ni, root_valid && pick_odd == '0)
  `JH_ASSERT_NEVER(chien_top_term, clk_i, rst_ni,
                   start_i && locator_i[TERMS] != '0 && degree_i < RS_PARITY_W'(TERMS))
  `JH_ASSERT_NEVER(chien_root_count, clk_i, rst_ni, pick_valid && running && roots_q >= degree_q)

endmodule
