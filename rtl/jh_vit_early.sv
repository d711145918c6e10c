// Viterbi early-decision pipeline

module jh_vit_early
  import jh_vit_pkg::*;
#(
    parameter int unsigned L = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Metric blocks
    input logic                    valid_i,
    input jh_vit_m_t       [L-1:0] metric_i,
    input jh_vit_k_table_t         k_i,

    // Early decisions of one block
    output logic         valid_o,
    output logic [L-1:0] bits_o
);

  `include "jh_assert.svh"

  // Stage i of window n runs with block n + i - LEAD, on branch metrics formed a block earlier
  localparam int STAGES = (L + EARLY_WARM + EARLY_TAIL) / STEP_BITS;
  localparam int LEAD = (L + EARLY_WARM - 2) / L - 1;
  localparam int FIRST_DATA = EARLY_WARM / STEP_BITS;
  localparam int LAST_DATA = (EARLY_WARM + L) / STEP_BITS - 1;
  localparam int DEPTH = (STAGES - 2 - LEAD) * L + EARLY_WARM - STEP_BITS * (STAGES - 1);
  localparam int HISTORY_BLOCKS = (DEPTH + L - 1) / L;
  localparam int VIEW = (HISTORY_BLOCKS + 1) * L;
  localparam int COUNT_W = 6;
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int BEST_DELAY = 2;

  // Offset of stage i's first position from the current block
  function automatic int stage_offset(int stage);
    return (LEAD + 1 - stage) * L - EARLY_WARM + STEP_BITS * stage;
  endfunction

  // Keep the recent metric blocks, oldest first
  jh_vit_m_t [VIEW-L-1:0] history_q;
  jh_vit_m_t [VIEW-1:0] view;
  logic [COUNT_W-1:0] count_q;

  assign view = {metric_i, history_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      count_q   <= '0;
    end else if (clear_i) begin
      history_q <= '0;
      count_q   <= '0;
    end else if (valid_i) begin
      history_q <= view[VIEW-1:L];
      if (count_q != COUNT_W'(COUNT_MAX)) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // One radix-4 stage per step of the window
  jh_vit_pm_t [STAGES-1:0][STATES-1:0] pm_q;
  logic [STAGES-1:FIRST_DATA][STATES-1:0][L-1:0] survivor_q;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int OFFSET = stage_offset(stage);
    localparam int INDEX = HISTORY_BLOCKS * L + OFFSET;

    jh_vit_bm_table_t bm_q;
    jh_vit_pm_t [STATES-1:0] pm_in;
    jh_vit_pm_t [STATES-1:0] pm_next;
    // Warm-up stages keep no survivors, so their selects go unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [STATES-1:0][STEP_BITS-1:0] select;
    /* verilator lint_on UNUSEDSIGNAL */
    logic start;
    int position;

    // Start the window at its first step or at stream position 0
    assign position = (int'(count_q) - stage + LEAD) * L - EARLY_WARM + STEP_BITS * stage;
    assign start = (stage == 0) || (position == 0);

    // Form the branch metrics of the next block's step
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bm_q <= '0;
      end else if (valid_i && !clear_i) begin
        bm_q <= branch_metrics(view[INDEX], view[INDEX+1], k_i);
      end
    end

    if (stage == 0) begin : g_head
      assign pm_in = '0;
    end else begin : g_chain
      assign pm_in = pm_q[stage-1];
    end

    jh_vit_acs u_acs (
        .start_i (start),
        .pm_i    (pm_in),
        .bm_i    (bm_q),
        .pm_o    (pm_next),
        .select_o(select)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pm_q[stage] <= '0;
      end else if (valid_i && !clear_i) begin
        pm_q[stage] <= pm_next;
      end
    end

    if (stage >= FIRST_DATA) begin : g_survivor
      logic [STATES-1:0][L-1:0] survivor_in;

      if (stage == FIRST_DATA) begin : g_first
        assign survivor_in = '0;
      end else begin : g_next
        assign survivor_in = survivor_q[stage-1];
      end

      always_ff @(posedge clk_i) begin
        if (valid_i) begin
          for (int next = 0; next < STATES; next++) begin
            int unsigned previous;
            previous = previous_state(next, int'(select[next]));
            survivor_q[stage][next] <= survivor_in[previous];
            if (stage <= LAST_DATA) begin
              survivor_q[stage][next][STEP_BITS*(stage-FIRST_DATA)]   <= next[2];
              survivor_q[stage][next][STEP_BITS*(stage-FIRST_DATA)+1] <= next[3];
            end
          end
        end
      end
    end
  end

  // Pick the best end state and hold the survivors beside it
  logic finished_q;
  logic [STATES-1:0][L-1:0] survivor_hold_q;
  logic [STATES-1:0][L-1:0] survivor_out_q;
  logic best_valid;
  jh_vit_state_t best_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= 1'b0;
    end else begin
      finished_q <= valid_i && !clear_i && (int'(count_q) >= STAGES - 1 - LEAD);
    end
  end

  always_ff @(posedge clk_i) begin
    survivor_hold_q <= survivor_q[STAGES-1];
    survivor_out_q  <= survivor_hold_q;
  end

  jh_vit_best u_best (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(finished_q && !clear_i),
      .pm_i   (pm_q[STAGES-1]),
      .valid_o(best_valid),
      .state_o(best_state)
  );

  // Mask a search still in flight at a clear, because a second fragment can start
  // while the first one still decides its last blocks
  logic [BEST_DELAY-1:0] best_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_pending_q <= '0;
    end else if (clear_i) begin
      best_pending_q <= '0;
    end else begin
      best_pending_q <= {best_pending_q[BEST_DELAY-2:0], finished_q};
    end
  end

  assign valid_o = best_valid && best_pending_q[BEST_DELAY-1] && !clear_i;
  assign bits_o  = survivor_out_q[best_state];

  `JH_ASSERT_KNOWN(a_valid_known, clk_i, rst_ni, valid_o)

endmodule
