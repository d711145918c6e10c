// Viterbi detector

module jh_vit
  import jh_pkg::*;
  import jh_vit_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD)
) (
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // Sector
    input logic     rd_start_i,
    // The detector reads only its own fields of the set
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_pset_t pset_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Equalized samples
    input logic             eq_valid_i,
    input jh_eq_t   [L-1:0] eq_sample_i,
    input logic             window_start_i,
    input logic             window_active_i,
    input logic             sync_valid_i,
    // Which mark gave the origin does not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_sync_t         sync_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Early decisions
    output logic         early_valid_o,
    output logic [L-1:0] early_bits_o,

    // Final decisions in written order from the window start
    output logic         hard_valid_o,
    output logic [L-1:0] hard_bits_o,

    // Info bits in codeword order
    output logic                   info_valid_o,
    output jh_index_t              info_index_o,
    output logic      [DATA_W-1:0] info_word_o,

    // Sector end
    output logic syndrome_valid_o,
    output logic syndrome_zero_o,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned ENGINES = L;
  localparam int unsigned BEATS_PER_WINDOW = WIN_DATA / L;
  localparam int unsigned SERIAL_W = $clog2(BEATS_PER_WINDOW);
  localparam int unsigned LANE_SHIFT = $clog2(L);
  localparam int unsigned WIN_SHIFT = $clog2(WIN_DATA);
  localparam int unsigned HARD_DELAY = 7;
  localparam int unsigned EARLY_DUE_DEPTH = early_latency(BUILD) - 1;
  localparam int unsigned EARLY_QUEUE = 4;
  localparam int unsigned EARLY_QUEUE_W = $clog2(EARLY_QUEUE + 1);
  localparam int unsigned EARLY_OWED_W = 6;
  localparam int unsigned RESULTS = 2;
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULTS + 1);

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_RUN,
    STREAM_PAD
  } stream_e;

  // Start, end and pad the sample stream
  stream_e stream_q;
  logic start;
  logic clear;
  logic take;
  logic stream_end;
  logic pad_done;
  logic ended_q;
  jh_vit_pos_t blocks_q;
  jh_vit_pos_t hard_count_q;
  jh_vit_pos_t early_count_q;

  assign start = eq_valid_i && window_start_i;
  assign clear = flush_i || rd_start_i || start;
  assign take = !flush_i && (start || (eq_valid_i && window_active_i && (stream_q == STREAM_RUN)));
  assign stream_end = (stream_q == STREAM_RUN) && !window_active_i && !start;
  assign pad_done = (hard_count_q == blocks_q) && (early_count_q == blocks_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= STREAM_IDLE;
      ended_q  <= 1'b0;
      blocks_q <= '0;
    end else if (flush_i || (rd_start_i && !start)) begin
      stream_q <= STREAM_IDLE;
      ended_q  <= 1'b0;
      blocks_q <= '0;
    end else if (start) begin
      stream_q <= STREAM_RUN;
      ended_q  <= 1'b0;
      blocks_q <= jh_vit_pos_t'(1);
    end else begin
      if (take) begin
        blocks_q <= blocks_q + 1'b1;
      end
      if (stream_end) begin
        stream_q <= STREAM_PAD;
        ended_q  <= 1'b1;
      end else if ((stream_q == STREAM_PAD) && pad_done) begin
        stream_q <= STREAM_IDLE;
      end
    end
  end

  // Feed the block, or zeros in the pad
  logic in_valid;
  jh_eq_t [L-1:0] in_sample;

  assign in_valid  = take || ((stream_q == STREAM_PAD) && !clear && !pad_done);
  assign in_sample = take ? eq_sample_i : '0;

  // Matched filter
  logic metric_valid;
  jh_vit_m_t [L-1:0] metric;
  jh_vit_k_table_t k;
  jh_vit_pos_t metric_block_q;

  jh_vit_mf #(
      .L(L)
  ) u_mf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear),
      .target_i(pset_i.target),
      .vit_a_i (pset_i.vit_a),
      .vit_b_i (pset_i.vit_b),
      .valid_i (in_valid),
      .sample_i(in_sample),
      .valid_o (metric_valid),
      .metric_o(metric),
      .k_o     (k)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_block_q <= '0;
    end else if (clear) begin
      metric_block_q <= '0;
    end else if (metric_valid) begin
      metric_block_q <= metric_block_q + 1'b1;
    end
  end

  // Final-decision engines
  logic [ENGINES-1:0] done_valid;
  jh_vit_pos_t [ENGINES-1:0] done_window;
  logic [ENGINES-1:0][WIN_DATA-1:0] done_bits;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    jh_vit_engine #(
        .L      (L),
        .ENGINES(ENGINES),
        .ENGINE (engine)
    ) u_engine (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear),
        .write_valid_i(metric_valid),
        .write_block_i(metric_block_q),
        .metric_i     (metric),
        .written_i    (metric_block_q << LANE_SHIFT),
        .k_i          (k),
        .done_valid_o (done_valid[engine]),
        .done_window_o(done_window[engine]),
        .done_bits_o  (done_bits[engine])
    );
  end

  // Queue finished windows in order
  logic result_push;
  jh_vit_pos_t result_window;
  logic [WIN_DATA-1:0] result_bits;

  always_comb begin
    result_push   = 1'b0;
    result_window = '0;
    result_bits   = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (done_valid[engine]) begin
        result_push   = 1'b1;
        result_window = done_window[engine];
        result_bits   = done_bits[engine];
      end
    end
  end

  logic [RESULTS-1:0][WIN_DATA-1:0] result_bits_q;
  jh_vit_pos_t [RESULTS-1:0] result_window_q;
  logic [RESULT_COUNT_W-1:0] result_count_q;
  logic result_read_q;
  logic result_write_q;
  logic result_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_count_q  <= '0;
      result_read_q   <= 1'b0;
      result_write_q  <= 1'b0;
      result_bits_q   <= '0;
      result_window_q <= '0;
    end else if (clear) begin
      result_count_q <= '0;
      result_read_q  <= 1'b0;
      result_write_q <= 1'b0;
    end else begin
      if (result_push) begin
        result_bits_q[result_write_q]   <= result_bits;
        result_window_q[result_write_q] <= result_window;
        result_write_q                  <= ~result_write_q;
      end
      if (result_pop) begin
        result_read_q <= ~result_read_q;
      end
      result_count_q <= result_count_q + RESULT_COUNT_W'(result_push) - RESULT_COUNT_W'(result_pop);
    end
  end

  // Serialize L decisions a clock
  logic serial_active_q;
  logic [WIN_DATA-1:0] serial_bits_q;
  logic [SERIAL_W-1:0] serial_beat_q;
  jh_vit_pos_t serial_block_q;
  jh_vit_pos_t next_window_q;
  logic serial_last_beat;

  assign serial_last_beat = serial_active_q && (serial_beat_q == SERIAL_W'(BEATS_PER_WINDOW - 1));
  assign result_pop = (result_count_q != '0) && (!serial_active_q || serial_last_beat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_active_q <= 1'b0;
      serial_bits_q   <= '0;
      serial_beat_q   <= '0;
      serial_block_q  <= '0;
      next_window_q   <= '0;
    end else if (clear) begin
      serial_active_q <= 1'b0;
      serial_beat_q   <= '0;
      next_window_q   <= '0;
    end else if (result_pop) begin
      serial_active_q <= 1'b1;
      serial_bits_q   <= result_bits_q[result_read_q];
      serial_beat_q   <= '0;
      serial_block_q  <= result_window_q[result_read_q] << (WIN_SHIFT - LANE_SHIFT);
      next_window_q   <= next_window_q + 1'b1;
    end else if (serial_active_q) begin
      serial_bits_q  <= serial_bits_q >> L;
      serial_beat_q  <= serial_beat_q + 1'b1;
      serial_block_q <= serial_block_q + 1'b1;
      if (serial_last_beat) begin
        serial_active_q <= 1'b0;
      end
    end
  end

  // Drop decisions past the end of the stream
  logic decision_valid;
  logic decision_end;
  logic [L-1:0] decision_bits;
  jh_vit_pos_t decision_position;

  assign decision_valid = serial_active_q && !clear && (!ended_q || (serial_block_q < blocks_q));
  assign decision_end = decision_valid && ended_q && (serial_block_q == blocks_q - 1'b1);
  assign decision_bits = serial_bits_q[L-1:0];
  assign decision_position = serial_block_q << LANE_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_count_q <= '0;
    end else if (clear) begin
      hard_count_q <= '0;
    end else if (decision_valid) begin
      hard_count_q <= hard_count_q + 1'b1;
    end
  end

  // Delay the hard path to line up with the syndrome
  logic [HARD_DELAY-1:0] hard_valid_q;
  logic [HARD_DELAY-1:0] hard_end_q;
  logic [HARD_DELAY-1:0][L-1:0] hard_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_valid_q <= '0;
      hard_end_q   <= '0;
      hard_bits_q  <= '0;
    end else if (clear) begin
      hard_valid_q <= '0;
      hard_end_q   <= '0;
    end else begin
      hard_valid_q <= {hard_valid_q[HARD_DELAY-2:0], decision_valid};
      hard_end_q   <= {hard_end_q[HARD_DELAY-2:0], decision_end};
      hard_bits_q  <= {hard_bits_q[HARD_DELAY-2:0], decision_bits};
    end
  end

  assign hard_valid_o = hard_valid_q[HARD_DELAY-1];
  assign hard_bits_o  = hard_bits_q[HARD_DELAY-1];

  // Early decisions
  logic early_valid;
  logic [L-1:0] early_bits;
  logic early_valid_q;
  logic [L-1:0] early_bits_q;

  jh_vit_early #(
      .L(L)
  ) u_early (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear),
      .valid_i (metric_valid),
      .metric_i(metric),
      .k_i     (k),
      .valid_o (early_valid),
      .bits_o  (early_bits)
  );

  // Keep the decisions of received blocks, drop those of pad blocks
  logic early_push;
  assign early_push = early_valid && (!ended_q || (early_count_q < blocks_q));

  // Mark each block when its decisions are due
  // Inside the stream a window's decisions are ready a clock before they are
  // due and at the end of the stream only when due, so they wait in a small
  // queue to leave exactly EARLY_LATENCY clocks after their block.
  logic [EARLY_DUE_DEPTH-1:0] early_due_q;
  logic [EARLY_OWED_W-1:0] early_owed_q;
  logic [EARLY_OWED_W-1:0] early_owed;
  logic [EARLY_QUEUE-1:0][L-1:0] early_queue_q;
  logic [EARLY_QUEUE_W-1:0] early_queue_count_q;
  logic early_pop;
  logic [L-1:0] early_head;

  assign early_owed = early_owed_q + EARLY_OWED_W'(early_due_q[EARLY_DUE_DEPTH-1]);
  assign early_pop  = (early_owed != '0) && ((early_queue_count_q != '0) || early_push);
  assign early_head = (early_queue_count_q != '0) ? early_queue_q[0] : early_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_due_q <= '0;
      early_owed_q <= '0;
    end else if (clear) begin
      early_due_q <= EARLY_DUE_DEPTH'(start);
      early_owed_q <= '0;
    end else begin
      early_due_q <= {early_due_q[EARLY_DUE_DEPTH-2:0], take};
      early_owed_q <= early_owed - EARLY_OWED_W'(early_pop);
    end
  end

  // Queue the decisions until due
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_queue_q       <= '0;
      early_queue_count_q <= '0;
    end else if (clear) begin
      early_queue_count_q <= '0;
    end else begin
      case ({
        early_push, early_pop
      })
        2'b10: begin
          early_queue_q[early_queue_count_q] <= early_bits;
          early_queue_count_q <= early_queue_count_q + 1'b1;
        end
        2'b01: begin
          early_queue_q <= early_queue_q >> L;
          early_queue_count_q <= early_queue_count_q - 1'b1;
        end
        2'b11: begin
          if (early_queue_count_q != '0) begin
            early_queue_q <= early_queue_q >> L;
            early_queue_q[early_queue_count_q-1'b1] <= early_bits;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q <= 1'b0;
      early_bits_q  <= '0;
      early_count_q <= '0;
    end else if (clear) begin
      early_valid_q <= 1'b0;
      early_count_q <= '0;
    end else begin
      early_valid_q <= early_pop;
      early_bits_q  <= early_head;
      if (early_push) begin
        early_count_q <= early_count_q + 1'b1;
      end
    end
  end

  assign early_valid_o = early_valid_q;
  assign early_bits_o  = early_bits_q;

  // Take the first usable origin, one that no released decision has passed
  logic sync_seen_q;
  logic origin_valid_q;
  jh_vit_pos_t origin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_seen_q    <= 1'b0;
      origin_valid_q <= 1'b0;
      origin_q       <= '0;
    end else if (clear) begin
      sync_seen_q    <= 1'b0;
      origin_valid_q <= 1'b0;
    end else if (sync_valid_i && !sync_i.missed && !sync_seen_q) begin
      sync_seen_q <= 1'b1;
      origin_q <= jh_vit_pos_t'(sync_i.origin);
      origin_valid_q <= jh_vit_pos_t'(sync_i.origin) >=
          ((hard_count_q + jh_vit_pos_t'(decision_valid)) << LANE_SHIFT);
    end
  end

  // Info words and block columns
  logic info_column_valid;
  logic [COLUMN_W-1:0] info_column;
  logic [GROUP_BITS-1:0] info_column_bits;
  logic parity_column_valid;
  logic [COLUMN_W-1:0] parity_column;
  logic [GROUP_BITS-1:0] parity_column_bits;
  logic last;
  logic seen_last;

  jh_vit_gather #(
      .L(L)
  ) u_gather (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear),
      .origin_valid_i       (origin_valid_q),
      .origin_i             (origin_q),
      .mark_len_i           (pset_i.mark_len),
      .secondary_offset_i   (pset_i.secondary_offset),
      .valid_i              (decision_valid),
      .position_i           (decision_position),
      .bits_i               (decision_bits),
      .info_valid_o         (info_valid_o),
      .info_index_o         (info_index_o),
      .info_word_o          (info_word_o),
      .info_column_valid_o  (info_column_valid),
      .info_column_o        (info_column),
      .info_column_bits_o   (info_column_bits),
      .parity_column_valid_o(parity_column_valid),
      .parity_column_o      (parity_column),
      .parity_column_bits_o (parity_column_bits),
      .last_o               (last),
      .seen_last_o          (seen_last)
  );

  // Syndrome
  logic syndrome_valid;
  logic syndrome_zero;

  jh_vit_syndrome u_syndrome (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear),
      .info_column_valid_i  (info_column_valid),
      .info_column_i        (info_column),
      .info_column_bits_i   (info_column_bits),
      .parity_column_valid_i(parity_column_valid),
      .parity_column_i      (parity_column),
      .parity_column_bits_i (parity_column_bits),
      .last_i               (last),
      .valid_o              (syndrome_valid),
      .zero_o               (syndrome_zero)
  );

  // Close a window that never completed its codeword
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= hard_end_q[HARD_DELAY-1] && !seen_last && !clear;
    end
  end

  assign syndrome_valid_o = syndrome_valid || abort_q;
  assign syndrome_zero_o  = syndrome_valid && syndrome_zero;
  assign events_o         = '0;

  `JH_ASSERT_NEVER(a_engine_collision, clk_i, rst_ni, !$onehot0(done_valid))
  `JH_ASSERT_NEVER(a_result_overflow, clk_i, rst_ni,
                   result_push && !result_pop && (result_count_q == RESULT_COUNT_W'(RESULTS)))
  `JH_ASSERT_NEVER(a_result_order, clk_i, rst_ni,
                   result_pop && (result_window_q[result_read_q] != next_window_q))
  `JH_ASSERT_NEVER(a_early_queue_overflow, clk_i, rst_ni,
                   early_push && !early_pop && (early_queue_count_q == EARLY_QUEUE_W'(EARLY_QUEUE)))
  `JH_ASSERT_NEVER(a_early_owed_overflow, clk_i, rst_ni, early_owed_q == '1)
  `JH_ASSERT_NEVER(a_hard_ahead, clk_i, rst_ni, ended_q && (hard_count_q > blocks_q))
  `JH_ASSERT_NEVER(a_syndrome_twice, clk_i, rst_ni, syndrome_valid && abort_q)
  `JH_ASSERT_KNOWN(a_hard_valid_known, clk_i, rst_ni, hard_valid_o)
  `JH_ASSERT_KNOWN(a_syndrome_valid_known, clk_i, rst_ni, syndrome_valid_o)
  `JH_COVER(c_clean_sector, clk_i, rst_ni, syndrome_valid_o && syndrome_zero_o)
  `JH_COVER(c_late_origin, clk_i, rst_ni, sync_seen_q && !origin_valid_q && abort_q)

endmodule
