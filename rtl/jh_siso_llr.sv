// SISO bit LLR and outputs

module jh_siso_llr
  import jh_pkg::*;
  import jh_siso_pkg::*;
#(
    parameter int unsigned S = 32
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                                     valid_i,
    input  jh_cost_t      [EVENT_FILTERS-1:0][S-1:0] cost_i,
    input  jh_siso_lane_t [            S-1:0]        lane_i,
    output logic                                     valid_o,
    output logic          [            S-1:0]        hard_o,
    output jh_extrinsic_t [            S-1:0]        extrinsic_o
);

  `include "jh_assert.svh"

  typedef logic signed [LLR_W-1:0] jh_llr_t;
  typedef logic signed [COST_W:0] jh_difference_t;

  // Best costs of one start, by the offset of the bit in question
  typedef struct packed {
    jh_cost_t                  any;
    jh_cost_t [EVENT_SPAN-1:0] flip;
    jh_cost_t [EVENT_SPAN-1:0] keep;
  } jh_start_t;

  localparam int unsigned PIPE = 6;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_EVENTS = EVENT_FILTERS / HALVES;
  localparam int unsigned AGG_HISTORY = COST_HISTORY;
  localparam int unsigned AGG_EXT = S + AGG_HISTORY;
  localparam int unsigned LANE_HISTORY = LLR_LAG;
  localparam int unsigned RETAIN_PARTS = 2 * EVENT_SPAN;
  localparam int unsigned RETAIN_GROUPS = 3;

  logic [PIPE-1:0] valid_q;

  jh_start_t [S-1:0][HALVES-1:0] part_q1;
  jh_siso_lane_t [S-1:0] lane_q0;
  jh_start_t [S-1:0] start_q1;
  jh_siso_lane_t [S-1:0] lane_q1;
  jh_start_t [AGG_HISTORY-1:0] start_history_q;
  jh_siso_lane_t [LANE_HISTORY-1:0] lane_history_q;
  jh_start_t [AGG_EXT-1:0] start_ext;

  jh_cost_t [S-1:0][1:0] flip_q2;
  jh_cost_t [S-1:0][RETAIN_GROUPS-1:0] retain_q2;
  jh_siso_lane_t [S-1:0] lane_q2;

  jh_cost_t [S-1:0] flip_q3;
  jh_cost_t [S-1:0] retain_q3;
  jh_siso_lane_t [S-1:0] lane_q3;

  jh_llr_t [S-1:0] lambda_q4;
  jh_siso_lane_t [S-1:0] lane_q4;

  logic [S-1:0] hard_q5;
  jh_extrinsic_t [S-1:0] extrinsic_q5;

  function automatic jh_cost_t lower(jh_cost_t a, jh_cost_t b);
    return (b < a) ? b : a;
  endfunction

  function automatic jh_cost_t lowest4(jh_cost_t [HALF_EVENTS-1:0] values);
    return lower(lower(values[0], values[1]), lower(values[2], values[3]));
  endfunction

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

  // Reduce each half of the event bank by the offset it flips
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      for (int unsigned half = 0; half < HALVES; half++) begin
        jh_cost_t [HALF_EVENTS-1:0] any;
        jh_cost_t [EVENT_SPAN-1:0][HALF_EVENTS-1:0] flip;
        jh_cost_t [EVENT_SPAN-1:0][HALF_EVENTS-1:0] keep;
        for (int unsigned member = 0; member < HALF_EVENTS; member++) begin
          int unsigned e;
          e = half * HALF_EVENTS + member;
          any[member] = cost_i[e][lane];
          for (int unsigned d = 0; d < EVENT_SPAN; d++) begin
            if (d < EVENT_LEN[e] && EVENT_FLIP[e][d]) begin
              flip[d][member] = cost_i[e][lane];
              keep[d][member] = COST_NONE;
            end else begin
              flip[d][member] = COST_NONE;
              keep[d][member] = cost_i[e][lane];
            end
          end
        end
        part_q1[lane][half].any <= lowest4(any);
        for (int unsigned d = 0; d < EVENT_SPAN; d++) begin
          part_q1[lane][half].flip[d] <= lowest4(flip[d]);
          part_q1[lane][half].keep[d] <= lowest4(keep[d]);
        end
      end
      lane_q0[lane] <= lane_i[lane];
    end
  end

  // Join the halves
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      start_q1[lane].any <= lower(part_q1[lane][0].any, part_q1[lane][1].any);
      for (int unsigned d = 0; d < EVENT_SPAN; d++) begin
        start_q1[lane].flip[d] <= lower(part_q1[lane][0].flip[d], part_q1[lane][1].flip[d]);
        start_q1[lane].keep[d] <= lower(part_q1[lane][0].keep[d], part_q1[lane][1].keep[d]);
      end
      lane_q1[lane] <= lane_q0[lane];
    end
  end

  // Keep the tail of the previous block
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      for (int unsigned h = 0; h < AGG_HISTORY; h++) begin
        start_history_q[h].any  <= COST_NONE;
        start_history_q[h].flip <= {EVENT_SPAN{COST_NONE}};
        start_history_q[h].keep <= {EVENT_SPAN{COST_NONE}};
      end
      lane_history_q <= '0;
    end else if (valid_q[1]) begin
      for (int unsigned h = 0; h < AGG_HISTORY; h++) begin
        start_history_q[h] <= start_q1[S-AGG_HISTORY+h];
      end
      for (int unsigned h = 0; h < LANE_HISTORY; h++) begin
        lane_history_q[h] <= lane_q1[S-LANE_HISTORY+h];
      end
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < AGG_EXT; h++) begin
      start_ext[h] = (h < AGG_HISTORY) ? start_history_q[h] : start_q1[h-AGG_HISTORY];
    end
  end

  // Gather the flip and retain candidates of each bit
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_cost_t [  EVENT_SPAN-1:0] flip;
      jh_cost_t [RETAIN_PARTS-1:0] retain;
      for (int unsigned d = 0; d < EVENT_SPAN; d++) begin
        flip[d] = start_ext[lane+EVENT_SPAN-d].flip[d];
        retain[d] = (d == 0) ? start_ext[lane].any : start_ext[lane+EVENT_SPAN-d].keep[d];
        retain[EVENT_SPAN+d] = (d == 0) ? jh_cost_t'(0) : start_ext[lane+EVENT_SPAN+d].any;
      end
      flip_q2[lane][0] <= lower(lower(flip[0], flip[1]), flip[2]);
      flip_q2[lane][1] <= lower(lower(flip[3], flip[4]), flip[5]);
      for (int unsigned group = 0; group < RETAIN_GROUPS; group++) begin
        retain_q2[lane][group] <= lower(lower(retain[4*group], retain[4*group+1]),
                                        lower(retain[4*group+2], retain[4*group+3]));
      end
      lane_q2[lane] <= (lane < LANE_HISTORY) ? lane_history_q[lane] : lane_q1[lane-LANE_HISTORY];
    end
  end

  // Finish the reductions
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      flip_q3[lane]   <= lower(flip_q2[lane][0], flip_q2[lane][1]);
      retain_q3[lane] <= lower(lower(retain_q2[lane][0], retain_q2[lane][1]), retain_q2[lane][2]);
      lane_q3[lane]   <= lane_q2[lane];
    end
  end

  // Take the difference and saturate it
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_difference_t difference;
      difference = jh_difference_t'(flip_q3[lane]) - jh_difference_t'(retain_q3[lane]);
      if (flip_q3[lane] == COST_NONE || difference > jh_difference_t'(LLR_MAX)) begin
        lambda_q4[lane] <= jh_llr_t'(LLR_MAX);
      end else if (difference < -jh_difference_t'(LLR_MAX)) begin
        lambda_q4[lane] <= -jh_llr_t'(LLR_MAX);
      end else begin
        lambda_q4[lane] <= jh_llr_t'(difference);
      end
      lane_q4[lane] <= lane_q3[lane];
    end
  end

  // Choose the hard bit and the extrinsic by class
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_llr_t llr;
      jh_difference_t extrinsic;
      llr = lane_q4[lane].bit_value ? -lambda_q4[lane] : lambda_q4[lane];
      extrinsic = jh_difference_t'(llr) - jh_difference_t'(lane_q4[lane].prior);
      if (extrinsic > jh_difference_t'(LS_MAX)) begin
        extrinsic = jh_difference_t'(LS_MAX);
      end else if (extrinsic < -jh_difference_t'(LS_MAX)) begin
        extrinsic = -jh_difference_t'(LS_MAX);
      end
      if (lane_q4[lane].free) begin
        hard_q5[lane]      <= lane_q4[lane].bit_value ^ lambda_q4[lane][LLR_W-1];
        extrinsic_q5[lane] <= jh_extrinsic_t'(extrinsic);
      end else if (lane_q4[lane].erased) begin
        if (lane_q4[lane].prior < 0) begin
          hard_q5[lane] <= 1'b1;
        end else if (lane_q4[lane].prior > 0) begin
          hard_q5[lane] <= 1'b0;
        end else begin
          hard_q5[lane] <= lane_q4[lane].bit_value;
        end
        extrinsic_q5[lane] <= '0;
      end else begin
        hard_q5[lane]      <= lane_q4[lane].bit_value;
        extrinsic_q5[lane] <= '0;
      end
    end
  end

  assign valid_o     = valid_q[PIPE-1];
  assign hard_o      = hard_q5;
  assign extrinsic_o = extrinsic_q5;

  `JH_ASSERT_KNOWN(llr_valid_known, clk_i, rst_ni, valid_o)

endmodule
