// SISO error-event filter

module jh_siso_event
  import jh_pkg::*;
  import jh_siso_pkg::*;
#(
    parameter int unsigned S = 32,
    parameter int unsigned EVENT = 0,
    localparam int unsigned MATCHED_EXT = S + EVENT_SPAN - 1,
    localparam int unsigned LANE_EXT = S + EVENT_SPAN + 1
) (
    input  logic                            clk_i,
    input  logic                            enable_i,
    input  logic          [     BIAS_W-1:0] bias_i,
    input  jh_energy_t                      energy_i,
    input  jh_energy_t                      energy_triple_i,
    input  jh_matched_t   [MATCHED_EXT-1:0] matched_i,
    input  jh_siso_lane_t [   LANE_EXT-1:0] lane_i,
    output jh_cost_t      [          S-1:0] cost_o
);

  localparam int unsigned LEN = EVENT_LEN[EVENT];
  localparam jh_event_mask_t FLIP = EVENT_FLIP[EVENT];
  localparam jh_event_mask_t NEG = EVENT_NEG[EVENT];
  localparam int unsigned PAIRS = EVENT_SPAN / 2;
  localparam logic [EVENT_SPAN:0] FLIP_HERE = {1'b0, FLIP};
  localparam logic [EVENT_SPAN:0] FLIP_BEFORE = {FLIP, 1'b0};

  typedef logic signed [PRIOR_COST_W-1:0] jh_prior_cost_t;
  typedef logic signed [BIAS_COST_W-1:0] jh_bias_cost_t;

  logic [S-1:0] valid_q1;
  logic [S-1:0] sign_q1;
  jh_filter_t [S-1:0][PAIRS-1:0] pair_q1;
  jh_prior_cost_t [S-1:0] prior_q1;
  logic [S-1:0][READ_COUNT_W-1:0] weight_q1;
  logic [S-1:0] more_q1;
  logic [S-1:0] fewer_q1;

  logic [S-1:0] valid_q2;
  jh_filter_t [S-1:0] filter_q2;
  jh_energy_t [S-1:0] energy_q2;
  jh_prior_cost_t [S-1:0] other_q2;

  logic [S-1:0] valid_q3;
  jh_channel_t [S-1:0] channel_q3;
  jh_prior_cost_t [S-1:0] other_q3;

  jh_cost_t [S-1:0] cost_q4;

  // Check the pattern and gather the filter, prior and transition terms
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      logic first_bit;
      logic ok;
      jh_prior_cost_t prior;
      logic [READ_COUNT_W-1:0] weight;
      int up;
      int down;
      first_bit = lane_i[lane+1].bit_value;
      ok = enable_i;
      prior = '0;
      weight = READ_COUNT_W'(READ_COUNT_MAX);
      for (int unsigned k = 0; k < EVENT_SPAN; k++) begin
        if (FLIP[k]) begin
          ok = ok && lane_i[lane+1+k].free && (lane_i[lane+1+k].bit_value == (first_bit ^ NEG[k]));
          if (lane_i[lane+1+k].bit_value) begin
            prior = prior - jh_prior_cost_t'(lane_i[lane+1+k].prior);
          end else begin
            prior = prior + jh_prior_cost_t'(lane_i[lane+1+k].prior);
          end
          if (lane_i[lane+1+k].count < weight) begin
            weight = lane_i[lane+1+k].count;
          end
        end
      end
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        jh_filter_t sum;
        sum = '0;
        for (int unsigned half = 0; half < 2; half++) begin
          if (FLIP[2*pair+half]) begin
            if (NEG[2*pair+half]) begin
              sum = sum - jh_filter_t'(matched_i[lane+2*pair+half]);
            end else begin
              sum = sum + jh_filter_t'(matched_i[lane+2*pair+half]);
            end
          end
        end
        pair_q1[lane][pair] <= sum;
      end
      up   = 0;
      down = 0;
      for (int unsigned t = 0; t <= LEN; t++) begin
        if (FLIP_HERE[t] ^ FLIP_BEFORE[t]) begin
          if (lane_i[lane+t].bit_value ^ lane_i[lane+t+1].bit_value) begin
            down++;
          end else begin
            up++;
          end
        end
      end
      valid_q1[lane]  <= ok;
      sign_q1[lane]   <= first_bit;
      prior_q1[lane]  <= prior;
      weight_q1[lane] <= weight;
      more_q1[lane]   <= up > down;
      fewer_q1[lane]  <= up < down;
    end
  end

  // Finish the filter and weight the energy and bias
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_filter_t filter;
      jh_bias_cost_t bias;
      filter = '0;
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        filter = filter + pair_q1[lane][pair];
      end
      filter_q2[lane] <= sign_q1[lane] ? filter : -filter;
      case (weight_q1[lane])
        READ_COUNT_W'(1): energy_q2[lane] <= energy_i;
        READ_COUNT_W'(2): energy_q2[lane] <= energy_i <<< 1;
        READ_COUNT_W'(3): energy_q2[lane] <= energy_triple_i;
        default:          energy_q2[lane] <= energy_i <<< 2;
      endcase
      bias = jh_bias_cost_t'({1'b0, bias_i}) * jh_bias_cost_t'({1'b0, weight_q1[lane]});
      if (more_q1[lane]) begin
        other_q2[lane] <= prior_q1[lane] - jh_prior_cost_t'(bias);
      end else if (fewer_q1[lane]) begin
        other_q2[lane] <= prior_q1[lane] + jh_prior_cost_t'(bias);
      end else begin
        other_q2[lane] <= prior_q1[lane];
      end
      valid_q2[lane] <= valid_q1[lane];
    end
  end

  // Add the channel terms
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      channel_q3[lane] <= jh_channel_t'(energy_q2[lane]) + jh_channel_t'(filter_q2[lane]);
      other_q3[lane]   <= other_q2[lane];
      valid_q3[lane]   <= valid_q2[lane];
    end
  end

  // Scale and close the cost
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      if (valid_q3[lane]) begin
        cost_q4[lane] <= jh_cost_t'(channel_q3[lane] >>> CHANNEL_SHIFT) + jh_cost_t'(other_q3[lane]);
      end else begin
        cost_q4[lane] <= COST_NONE;
      end
    end
  end

  assign cost_o = cost_q4;

endmodule
