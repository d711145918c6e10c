// Radix-4 add-compare-select over 16 states

module jh_vit_acs
  import jh_vit_pkg::*;
(
    input  logic                                         start_i,
    input  jh_vit_pm_t       [STATES-1:0]                pm_i,
    input  jh_vit_bm_table_t                             bm_i,
    output jh_vit_pm_t       [STATES-1:0]                pm_o,
    output logic             [STATES-1:0][STEP_BITS-1:0] select_o
);

  always_comb begin
    for (int next = 0; next < STATES; next++) begin
      jh_vit_pm_t [RADIX-1:0] candidate;
      logic [RADIX-1:0] wins;

      // Add the branch metrics of the four predecessors
      for (int j = 0; j < RADIX; j++) begin
        candidate[j] = (start_i ? '0 : pm_i[previous_state(next, j)]) + jh_vit_pm_t'(bm_i[next][j]);
      end

      // Take the largest, the lowest predecessor on ties
      wins[0] = pm_ge(candidate[0], candidate[1]) && pm_ge(candidate[0], candidate[2]) &&
          pm_ge(candidate[0], candidate[3]);
      wins[1] = !pm_ge(candidate[0], candidate[1]) && pm_ge(candidate[1], candidate[2]) &&
          pm_ge(candidate[1], candidate[3]);
      wins[2] = !pm_ge(candidate[0], candidate[2]) && !pm_ge(candidate[1], candidate[2]) &&
          pm_ge(candidate[2], candidate[3]);
      wins[3] = !pm_ge(candidate[0], candidate[3]) && !pm_ge(candidate[1], candidate[3]) &&
          !pm_ge(candidate[2], candidate[3]);

      pm_o[next] = candidate[0];
      select_o[next] = '0;
      for (int j = 1; j < RADIX; j++) begin
        if (wins[j]) begin
          pm_o[next] = candidate[j];
          select_o[next] = STEP_BITS'(j);
        end
      end
    end
  end

endmodule
