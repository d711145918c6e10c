// Best path metric of 16 states

module jh_vit_best
  import jh_vit_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  jh_vit_pm_t    [STATES-1:0] pm_i,
    output logic                       valid_o,
    output jh_vit_state_t              state_o
);

  `include "jh_assert.svh"

  localparam int unsigned GROUPS = STATES / RADIX;

  // Pick the best of four, the lowest index on ties
  function automatic logic [STEP_BITS-1:0] best_of_four(jh_vit_pm_t [RADIX-1:0] pm);
    if (pm_ge(pm[0], pm[1]) && pm_ge(pm[0], pm[2]) && pm_ge(pm[0], pm[3])) begin
      return 2'd0;
    end
    if (pm_ge(pm[1], pm[2]) && pm_ge(pm[1], pm[3])) begin
      return 2'd1;
    end
    if (pm_ge(pm[2], pm[3])) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // Reduce each group of four states
  jh_vit_pm_t [GROUPS-1:0] group_pm_q;
  logic [GROUPS-1:0][STEP_BITS-1:0] group_index_q;
  logic [GROUPS-1:0][STEP_BITS-1:0] group_index;
  logic group_valid_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_index[g] = best_of_four(pm_i[RADIX*g+:RADIX]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_pm_q    <= '0;
      group_index_q <= '0;
    end else begin
      group_valid_q <= valid_i;
      if (valid_i) begin
        group_index_q <= group_index;
        for (int g = 0; g < GROUPS; g++) begin
          group_pm_q[g] <= pm_i[RADIX*g+int'(group_index[g])];
        end
      end
    end
  end

  // Reduce the four group winners
  logic valid_q;
  jh_vit_state_t state_q;
  logic [STEP_BITS-1:0] group;

  assign group = best_of_four(group_pm_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      state_q <= '0;
    end else begin
      valid_q <= group_valid_q;
      if (group_valid_q) begin
        state_q <= {group, group_index_q[group]};
      end
    end
  end

  assign valid_o = valid_q;
  assign state_o = state_q;

  `JH_ASSERT_KNOWN(a_valid_known, clk_i, rst_ni, valid_o)

endmodule
