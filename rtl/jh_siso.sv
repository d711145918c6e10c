// Error-event SISO detector

module jh_siso
  import jh_pkg::*;
  import jh_siso_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned S = siso_lanes(BUILD)
) (
    input logic     clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic     flush_i,
    input jh_pset_t psets_i[PSETS],

    // Pass command
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  jh_siso_cmd_t cmd_i,
    output logic         done_o,

    // Sector buffer
    output logic                                read_o,
    output jh_slot_t                            slot_o,
    output jh_ctx_t                             context_o,
    output jh_index_t                           read_position_o,
    input  logic                                read_valid_i,
    input  logic      [S-1:0][       SUM_W-1:0] sample_i,
    input  logic      [S-1:0][READ_COUNT_W-1:0] count_i,
    input  logic      [S-1:0]                   asperity_i,
    input  logic      [S-1:0]                   hard_i,
    input  logic      [S-1:0][        LS_W-1:0] prior_i,
    output logic                                write_o,
    output jh_index_t                           write_position_o,
    output logic      [S-1:0]                   write_hard_o,
    output logic      [S-1:0][        LS_W-1:0] write_extrinsic_o
);

  `include "jh_assert.svh"

  localparam int unsigned LANE_SHIFT = $clog2(S);
  localparam int unsigned BUDGET = pass_budget(BUILD);
  localparam int unsigned BUDGET_W = $clog2(BUDGET + 1);
  localparam int unsigned SETUP_CLOCKS = 8;
  localparam int unsigned SETUP_W = $clog2(SETUP_CLOCKS);
  localparam int unsigned MATCHED_HISTORY = EVENT_SPAN - 1;
  localparam int unsigned MATCHED_EXT = S + MATCHED_HISTORY;
  localparam int unsigned LANE_HISTORY = EVENT_LAG + 1;
  localparam int unsigned LANE_EXT = S + EVENT_SPAN + 1;
  localparam int unsigned EVENT_PIPE = 4;
  localparam int unsigned RESIDUAL_PIPE = 4;
  localparam int unsigned OUT_HISTORY = S - LLR_LAG;

  typedef enum logic [1:0] {
    SISO_IDLE,
    SISO_SETUP,
    SISO_READ,
    SISO_DRAIN
  } jh_siso_state_e;

  // Command and pass constants
  jh_siso_state_e state_q;
  jh_slot_t slot_q;
  jh_ctx_t context_q;
  jh_iter_t iteration_q;
  jh_siso_pass_t pass_q;
  jh_index_t blocks_q;
  logic start_q;
  logic [SETUP_W-1:0] setup_q;
  jh_index_t block_q;
  logic [1:0] issue_q;
  logic [1:0] dummy_q;
  logic [BUDGET_W-1:0] pass_clocks_q;

  logic accept;
  logic clear;
  logic issue;
  logic last_write;

  // Refuse commands in reset and during a flush
  assign cmd_ready_o = (state_q == SISO_IDLE) && rst_ni && !flush_i;
  assign accept      = cmd_valid_i && cmd_ready_o;
  assign clear       = accept || flush_i;
  assign issue       = (state_q == SISO_READ);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SISO_IDLE;
      slot_q        <= '0;
      context_q     <= '0;
      iteration_q   <= '0;
      start_q       <= 1'b0;
      setup_q       <= '0;
      block_q       <= '0;
      issue_q       <= '0;
      dummy_q       <= '0;
      done_o        <= 1'b0;
      pass_clocks_q <= '0;
    end else if (flush_i) begin
      state_q <= SISO_IDLE;
      start_q <= 1'b0;
      issue_q <= '0;
      dummy_q <= '0;
      done_o  <= 1'b0;
    end else begin
      start_q <= accept;
      issue_q <= {issue_q[0], issue};
      dummy_q <= {dummy_q[0], issue && block_q == blocks_q};
      done_o  <= last_write;
      if (state_q != SISO_IDLE) begin
        pass_clocks_q <= pass_clocks_q + 1'b1;
      end
      case (state_q)
        SISO_IDLE: begin
          if (accept) begin
            state_q       <= SISO_SETUP;
            slot_q        <= cmd_i.slot;
            context_q     <= cmd_i.llr_context;
            iteration_q   <= cmd_i.iteration;
            setup_q       <= '0;
            pass_clocks_q <= '0;
          end
        end
        SISO_SETUP: begin
          setup_q <= setup_q + 1'b1;
          if (setup_q == SETUP_W'(SETUP_CLOCKS - 1)) begin
            state_q <= SISO_READ;
            block_q <= '0;
          end
        end
        SISO_READ: begin
          block_q <= block_q + 1'b1;
          if (block_q == blocks_q) begin
            state_q <= SISO_DRAIN;
          end
        end
        default: begin
          if (last_write) begin
            state_q <= SISO_IDLE;
          end
        end
      endcase
    end
  end

  // Copy the fields of the parameter set that the pass uses
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target_q;
  logic [EVENT_FILTERS-1:0] event_enable_q;
  logic [EVENT_FILTERS-1:0][BIAS_W-1:0] event_bias_q;
  jh_iter_t long_filter_off_q;
  logic [MARK_MAX-1:0] mark_primary_q;
  logic [MARK_MAX-1:0] mark_secondary_q;
  logic [MARK_LEN_W-1:0] mark_len_q;
  jh_index_t secondary_offset_q;
  logic [RS_PARITY_W-1:0] rs_parity_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      target_q           <= psets_i[cmd_i.pset].target;
      event_enable_q     <= psets_i[cmd_i.pset].event_enable;
      event_bias_q       <= psets_i[cmd_i.pset].event_bias;
      long_filter_off_q  <= psets_i[cmd_i.pset].long_filter_off;
      mark_primary_q     <= psets_i[cmd_i.pset].mark_primary;
      mark_secondary_q   <= psets_i[cmd_i.pset].mark_secondary;
      mark_len_q         <= psets_i[cmd_i.pset].mark_len;
      secondary_offset_q <= psets_i[cmd_i.pset].secondary_offset;
      rs_parity_q        <= psets_i[cmd_i.pset].rs_parity;
    end
  end

  // Derive the frame layout
  always_ff @(posedge clk_i) begin
    logic [MARK_LEN_W:0] mark_twice;
    jh_index_t frame_end;
    mark_twice = {1'b0, mark_len_q} + {1'b0, mark_len_q};
    frame_end  = jh_index_t'(mark_twice) + jh_index_t'(FRAME_FIXED + S - 1);
    pass_q.target          <= target_q;
    pass_q.bias            <= event_bias_q;
    pass_q.prior_zero      <= (iteration_q == '0);
    pass_q.mark_primary    <= mark_primary_q;
    pass_q.mark_secondary  <= mark_secondary_q;
    pass_q.mark_len        <= mark_len_q;
    pass_q.mark_twice      <= mark_twice;
    pass_q.primary_end     <= jh_index_t'(mark_len_q);
    pass_q.secondary_start <= jh_index_t'(mark_len_q) + secondary_offset_q;
    pass_q.secondary_end   <= jh_index_t'(mark_twice) + secondary_offset_q;
    pass_q.codeword_end    <= jh_index_t'(mark_twice) + jh_index_t'(CW_BITS);
    pass_q.pad_start       <= PAD_START[rs_parity_q];
    for (int unsigned e = 0; e < EVENT_FILTERS; e++) begin
      pass_q.enable[e] <= event_enable_q[e] &&
          (e < SHORT_EVENTS || iteration_q < long_filter_off_q);
    end
    blocks_q <= frame_end >> LANE_SHIFT;
  end

  // Issue one block read a clock
  assign read_o          = issue && block_q != blocks_q;
  assign slot_o          = slot_q;
  assign context_o       = context_q;
  assign read_position_o = block_q << LANE_SHIFT;

  // Classify the block as it is read
  logic [S-1:0] known;
  logic [S-1:0] tail;
  logic [S-1:0] known_value;

  jh_siso_class #(
      .S(S)
  ) u_class (
      .clk_i        (clk_i),
      .pass_i       (pass_q),
      .base_i       (read_position_o),
      .known_o      (known),
      .tail_o       (tail),
      .known_value_o(known_value)
  );

  // Event energies
  logic energy_ready;
  jh_energy_t [EVENT_FILTERS-1:0] energy;
  jh_energy_t [EVENT_FILTERS-1:0] energy_triple;

  jh_siso_energy u_energy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_q),
      .target_i       (target_q),
      .ready_o        (energy_ready),
      .energy_o       (energy),
      .energy_triple_o(energy_triple)
  );

  // Take in the block and apply the bit classes
  logic in_valid_q;
  jh_siso_lane_t [S-1:0] lane_q;
  jh_sample_t [S-1:0] sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= issue_q[1] && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      logic mute;
      logic fixed;
      mute  = dummy_q[1] || asperity_i[lane] || count_i[lane] == '0;
      fixed = known[lane] || tail[lane];
      lane_q[lane].bit_value <= known[lane] ? known_value[lane] : hard_i[lane] && !dummy_q[1];
      lane_q[lane].fixed <= fixed;
      lane_q[lane].free <= !fixed && !mute;
      lane_q[lane].erased <= !fixed && mute;
      lane_q[lane].count <= mute ? '0 : count_i[lane];
      lane_q[lane].prior <= (pass_q.prior_zero || dummy_q[1]) ? '0 : jh_extrinsic_t'(prior_i[lane]);
      sample_q[lane] <= mute ? '0 : jh_sample_t'(sample_i[lane]);
    end
  end

  // Residual and matched filter
  logic matched_valid;
  jh_matched_t [S-1:0] matched;

  jh_siso_residual #(
      .S(S)
  ) u_residual (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear),
      .target_i (pass_q.target),
      .valid_i  (in_valid_q),
      .lane_i   (lane_q),
      .sample_i (sample_q),
      .valid_o  (matched_valid),
      .matched_o(matched)
  );

  // Delay the classes to the event stage and to the LLR stage
  jh_siso_lane_t [RESIDUAL_PIPE+EVENT_PIPE-1:0][S-1:0] lane_delay_q;
  jh_siso_lane_t [S-1:0] lane_event;
  jh_siso_lane_t [S-1:0] lane_llr;

  always_ff @(posedge clk_i) begin
    lane_delay_q[0] <= lane_q;
    for (int unsigned stage = 1; stage < RESIDUAL_PIPE + EVENT_PIPE; stage++) begin
      lane_delay_q[stage] <= lane_delay_q[stage-1];
    end
  end

  assign lane_event = lane_delay_q[RESIDUAL_PIPE-1];
  assign lane_llr   = lane_delay_q[RESIDUAL_PIPE+EVENT_PIPE-1];

  // Extend the event window with the previous block
  jh_matched_t [MATCHED_HISTORY-1:0] matched_history_q;
  jh_siso_lane_t [LANE_HISTORY-1:0] lane_history_q;
  jh_matched_t [MATCHED_EXT-1:0] matched_ext;
  jh_siso_lane_t [LANE_EXT-1:0] lane_ext;

  always_ff @(posedge clk_i) begin
    if (clear) begin
      matched_history_q <= '0;
      lane_history_q    <= '0;
    end else if (matched_valid) begin
      for (int unsigned h = 0; h < MATCHED_HISTORY; h++) begin
        matched_history_q[h] <= matched[S-MATCHED_HISTORY+h];
      end
      for (int unsigned h = 0; h < LANE_HISTORY; h++) begin
        lane_history_q[h] <= lane_event[S-LANE_HISTORY+h];
      end
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < MATCHED_EXT; h++) begin
      matched_ext[h] = (h < MATCHED_HISTORY) ? matched_history_q[h] : matched[h-MATCHED_HISTORY];
    end
    for (int unsigned h = 0; h < LANE_EXT; h++) begin
      lane_ext[h] = (h < LANE_HISTORY) ? lane_history_q[h] : lane_event[h-LANE_HISTORY];
    end
  end

  // Event filters
  jh_cost_t [EVENT_FILTERS-1:0][S-1:0] cost;

  for (genvar e = 0; e < EVENT_FILTERS; e++) begin : g_event
    jh_siso_event #(
        .S    (S),
        .EVENT(e)
    ) u_event (
        .clk_i          (clk_i),
        .enable_i       (pass_q.enable[e]),
        .bias_i         (pass_q.bias[e]),
        .energy_i       (energy[e]),
        .energy_triple_i(energy_triple[e]),
        .matched_i      (matched_ext),
        .lane_i         (lane_ext),
        .cost_o         (cost[e])
    );
  end

  logic [EVENT_PIPE-1:0] event_valid_q;
  logic cost_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
    end else if (clear) begin
      event_valid_q <= '0;
    end else begin
      event_valid_q <= {event_valid_q[EVENT_PIPE-2:0], matched_valid};
    end
  end

  assign cost_valid = event_valid_q[EVENT_PIPE-1];

  // Bit LLRs
  logic out_valid;
  logic [S-1:0] out_hard;
  jh_extrinsic_t [S-1:0] out_extrinsic;

  jh_siso_llr #(
      .S(S)
  ) u_llr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .valid_i    (cost_valid),
      .cost_i     (cost),
      .lane_i     (lane_llr),
      .valid_o    (out_valid),
      .hard_o     (out_hard),
      .extrinsic_o(out_extrinsic)
  );

  // Realign the outputs to whole blocks and write them back
  logic [OUT_HISTORY-1:0] hard_history_q;
  jh_extrinsic_t [OUT_HISTORY-1:0] extrinsic_history_q;
  logic out_started_q;
  jh_index_t write_block_q;

  assign last_write = write_o && (write_block_q == blocks_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_o       <= 1'b0;
      out_started_q <= 1'b0;
      write_block_q <= '0;
    end else if (clear) begin
      write_o       <= 1'b0;
      out_started_q <= 1'b0;
      write_block_q <= '0;
    end else begin
      write_o <= out_valid && out_started_q;
      if (out_valid) begin
        out_started_q <= 1'b1;
      end
      if (out_valid && out_started_q) begin
        write_block_q <= write_block_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      for (int unsigned lane = 0; lane < OUT_HISTORY; lane++) begin
        hard_history_q[lane]      <= out_hard[lane+LLR_LAG];
        extrinsic_history_q[lane] <= out_extrinsic[lane+LLR_LAG];
      end
      for (int unsigned lane = 0; lane < S; lane++) begin
        if (lane < OUT_HISTORY) begin
          write_hard_o[lane]      <= hard_history_q[lane];
          write_extrinsic_o[lane] <= extrinsic_history_q[lane];
        end else begin
          write_hard_o[lane]      <= out_hard[lane-OUT_HISTORY];
          write_extrinsic_o[lane] <= out_extrinsic[lane-OUT_HISTORY];
        end
      end
      write_position_o <= write_block_q << LANE_SHIFT;
    end
  end

  // Command handshake and pass protocol
  `JH_ASSERT(cmd_held, clk_i, rst_ni,
             cmd_valid_i && !cmd_ready_o && !flush_i |=> flush_i || cmd_valid_i && $stable(cmd_i))
  `JH_ASSERT(parity_legal, clk_i, rst_ni,
             accept |-> !psets_i[cmd_i.pset].rs_parity[0] &&
                 (psets_i[cmd_i.pset].rs_parity <= RS_PARITY_W'(RS_PARITY_MAX)))
  `JH_ASSERT(done_single, clk_i, rst_ni, done_o |=> !done_o)
  `JH_ASSERT(done_after_drain, clk_i, rst_ni, done_o |-> $past(state_q) == SISO_DRAIN)
  `JH_ASSERT(read_latency, clk_i, rst_ni, read_valid_i |-> $past(read_o, 2))
  `JH_ASSERT(read_in_frame, clk_i, rst_ni, read_o |-> block_q < blocks_q)
  `JH_ASSERT(write_in_frame, clk_i, rst_ni, write_o |-> write_block_q <= blocks_q)
  `JH_ASSERT(energy_before_use, clk_i, rst_ni, matched_valid |-> energy_ready)
  `JH_ASSERT(pass_in_budget, clk_i, rst_ni, done_o |-> pass_clocks_q < BUDGET_W'(BUDGET))
  `JH_ASSERT_KNOWN(write_known, clk_i, rst_ni, write_o)
  `JH_ASSERT_KNOWN(done_known, clk_i, rst_ni, done_o)
  `JH_COVER(pass_done, clk_i, rst_ni, done_o)
  `JH_COVER(pass_flushed, clk_i, rst_ni, flush_i && state_q != SISO_IDLE)
  `JH_COVER(long_filters_off, clk_i, rst_ni,
            issue && iteration_q >= long_filter_off_q &&
            event_enable_q[EVENT_FILTERS-1:SHORT_EVENTS] != '0)
  `JH_COVER(asperity_bits, clk_i, rst_ni, read_valid_i && asperity_i != '0)
  `JH_COVER(combined_bits, clk_i, rst_ni, read_valid_i && count_i[0] > READ_COUNT_W'(1))
  `JH_COVER(four_read_bits, clk_i, rst_ni,
            read_valid_i && count_i[0] == READ_COUNT_W'(READ_COUNT_MAX))

endmodule
