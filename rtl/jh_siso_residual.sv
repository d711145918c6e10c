// SISO residual and matched filter

module jh_siso_residual
  import jh_pkg::*;
  import jh_siso_pkg::*;
#(
    parameter int unsigned S = 32
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  jh_tap_t       [TARGET_TAPS-1:0] target_i,
    input  logic                            valid_i,
    input  jh_siso_lane_t [          S-1:0] lane_i,
    input  jh_sample_t    [          S-1:0] sample_i,
    output logic                            valid_o,
    output jh_matched_t   [          S-1:0] matched_o
);

  `include "jh_assert.svh"

  localparam int unsigned HISTORY = TARGET_TAPS - 1;
  localparam int unsigned PIPE = 4;

  logic [PIPE-1:0] valid_q;
  logic [HISTORY-1:0] bit_history_q;
  jh_residual_t [HISTORY-1:0] residual_history_q;
  jh_expected_t [S-1:0] expected_q;
  jh_sample_t [S-1:0] sample_q;
  logic [S-1:0][READ_COUNT_W-1:0] count_q;
  jh_residual_t [S-1:0] residual_q;
  jh_product_t [S-1:0][TARGET_TAPS-1:0] product_q;
  jh_matched_t [S-1:0] matched_q;

  // Track block valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PIPE-2:0], valid_i};
    end
  end

  // Keep the tail of the previous block
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      bit_history_q      <= '0;
      residual_history_q <= '0;
    end else begin
      if (valid_i) begin
        for (int unsigned h = 0; h < HISTORY; h++) begin
          bit_history_q[h] <= lane_i[S-HISTORY+h].bit_value;
        end
      end
      if (valid_q[1]) begin
        for (int unsigned h = 0; h < HISTORY; h++) begin
          residual_history_q[h] <= residual_q[S-HISTORY+h];
        end
      end
    end
  end

  // Form the expected signal of the hard path
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_expected_t sum;
      logic bit_value;
      sum = '0;
      for (int unsigned tap = 0; tap < TARGET_TAPS; tap++) begin
        if (lane < tap) begin
          bit_value = bit_history_q[lane+HISTORY-tap];
        end else begin
          bit_value = lane_i[lane-tap].bit_value;
        end
        if (bit_value) begin
          sum = sum + jh_expected_t'(target_i[tap]);
        end else begin
          sum = sum - jh_expected_t'(target_i[tap]);
        end
      end
      expected_q[lane] <= sum;
      sample_q[lane]   <= sample_i[lane];
      count_q[lane]    <= lane_i[lane].count;
    end
  end

  // Subtract the expected signal scaled by the read count
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_residual_t single;
      jh_residual_t scaled;
      single = jh_residual_t'(expected_q[lane]);
      case (count_q[lane])
        READ_COUNT_W'(0): scaled = '0;
        READ_COUNT_W'(1): scaled = single;
        READ_COUNT_W'(2): scaled = single <<< 1;
        READ_COUNT_W'(3): scaled = single + (single <<< 1);
        default:          scaled = single <<< 2;
      endcase
      residual_q[lane] <= jh_residual_t'(sample_q[lane]) - scaled;
    end
  end

  // Multiply the residual window by the target
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      for (int unsigned tap = 0; tap < TARGET_TAPS; tap++) begin
        jh_residual_t residual;
        if (lane + tap < HISTORY) begin
          residual = residual_history_q[lane+tap];
        end else begin
          residual = residual_q[lane+tap-HISTORY];
        end
        product_q[lane][tap] <= jh_product_t'(residual) * jh_product_t'(target_i[tap]);
      end
    end
  end

  // Sum the taps
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_matched_t sum;
      sum = '0;
      for (int unsigned tap = 0; tap < TARGET_TAPS; tap++) begin
        sum = sum + jh_matched_t'(product_q[lane][tap]);
      end
      matched_q[lane] <= sum;
    end
  end

  assign valid_o   = valid_q[PIPE-1];
  assign matched_o = matched_q;

  `JH_ASSERT_KNOWN(residual_valid_known, clk_i, rst_ni, valid_o)

endmodule
