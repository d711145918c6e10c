// Stall detection on the unsatisfied set

module jh_ldpc_stall
  import jh_pkg::*;
#(
    parameter  int unsigned LAYERS  = 6,
    parameter  int unsigned LANES   = 256,
    localparam int unsigned LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1,
    localparam int unsigned LIMIT_W = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Final syndrome of the pass
    input logic                             start_i,
    input jh_ctx_t                          context_i,
    input logic                             first_i,
    input logic    [LIMIT_W-1:0]            limit_i,
    input logic    [ LAYERS-1:0][LANES-1:0] syndrome_i,

    // Verdict, a clock after the last layer
    output logic done_o,
    output logic stall_o
);

  `include "jh_assert.svh"

  localparam logic [LIMIT_W-1:0] COUNT_MAX = '1;

  typedef logic [LAYERS-1:0][LANES-1:0] set_t;

  // Previous set and unchanged-pass count of each context
  set_t               stored_q    [CONTEXTS];
  logic [LIMIT_W-1:0] unchanged_q [CONTEXTS];
  logic               active_q;
  logic [LAYER_W-1:0] layer_q;
  logic               same_q;
  logic               same;
  logic               last_layer;
  logic [LIMIT_W-1:0] unchanged_d;

  assign same = same_q && (syndrome_i[layer_q] == stored_q[context_i][layer_q]);
  assign last_layer = active_q && (layer_q == LAYER_W'(LAYERS - 1));

  // Count the pass, unchanged or not
  always_comb begin
    unchanged_d = '0;
    if (!first_i && same) begin
      unchanged_d = (unchanged_q[context_i] == COUNT_MAX) ? COUNT_MAX :
          unchanged_q[context_i] + 1'b1;
    end
  end

  // Compare and replace one layer a clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      layer_q  <= '0;
      same_q   <= 1'b0;
      done_o   <= 1'b0;
      stall_o  <= 1'b0;
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        unchanged_q[index] <= '0;
      end
    end else if (flush_i) begin
      active_q <= 1'b0;
      layer_q  <= '0;
      done_o   <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        active_q <= 1'b1;
        layer_q  <= '0;
        same_q   <= 1'b1;
      end else if (active_q) begin
        same_q  <= same;
        layer_q <= layer_q + 1'b1;
        if (last_layer) begin
          active_q <= 1'b0;
          done_o <= 1'b1;
          stall_o <= (limit_i != '0) && (unchanged_d >= limit_i);
          unchanged_q[context_i] <= unchanged_d;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        if (active_q && !start_i && !flush_i && context_i == jh_ctx_t'(index) &&
            layer_q == LAYER_W'(layer)) begin
          stored_q[index][layer] <= syndrome_i[layer];
        end
      end
    end
  end

  `JH_ASSERT_NEVER(stall_restart, clk_i, rst_ni, start_i && active_q)

endmodule
