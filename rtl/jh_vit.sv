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
    input logic            rd_start_i,
    input logic            rd_fragment_i,
    // The detector reads only its own fields of the set and the sector
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_read_sector_t rd_sector_i,
    input jh_pset_t        pset_i,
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
    output logic         hard_first_o,
    output logic [L-1:0] hard_bits_o,

    // Info bits in codeword order
    output logic                   info_valid_o,
    output logic                   info_first_o,
    output jh_index_t              info_index_o,
    output logic      [DATA_W-1:0] info_word_o,

    // Sector end
    output logic syndrome_valid_o,
    output logic syndrome_zero_o,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned ENGINES = L;
  localparam int unsigned ENGINE_W = $clog2(ENGINES);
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
  localparam int unsigned MF_LOOK = (MF_TAPS + L - 2) / L;
  localparam int unsigned PAD_DONE = MF_LOOK + 2;
  localparam int unsigned DRAIN_GAP = (L == 8) ? 13 : 15;
  localparam int unsigned SINCE_W = 7;

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_RUN,
    STREAM_PAD
  } stream_e;

  // Decide what a read start and a window start keep
  logic start;
  logic current_q;
  logic other;
  logic [STREAMS-1:0] live_q;
  logic keep;
  logic drop;
  logic clear;
  logic early_clear;
  stream_e stream_q;
  logic [SINCE_W-1:0] since_end_q;

  assign start = eq_valid_i && window_start_i;
  assign other = ~current_q;
  assign keep = !live_q[other] &&
      (!live_q[current_q] || ((stream_q != STREAM_RUN) && (since_end_q >= SINCE_W'(DRAIN_GAP))));
  assign drop = (start && !keep) || (rd_start_i && live_q[other]);
  assign clear = flush_i || drop;
  assign early_clear = flush_i || rd_start_i || start;

  // Start, end and pad the sample stream
  logic take;
  logic stream_end;
  logic pad_done;
  logic early_on_q;
  logic [STREAMS-1:0] ended_q;
  jh_vit_pos_t [STREAMS-1:0] blocks_q;
  jh_vit_pos_t early_count_q;

  assign take = start ? !flush_i :
      (eq_valid_i && window_active_i && (stream_q == STREAM_RUN) && !clear);
  assign stream_end = (stream_q == STREAM_RUN) && !window_active_i && !start;
  assign pad_done = (since_end_q >= SINCE_W'(PAD_DONE)) &&
      (!early_on_q || (early_count_q == blocks_q[current_q]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q    <= STREAM_IDLE;
      current_q   <= 1'b0;
      ended_q     <= '0;
      blocks_q    <= '0;
      since_end_q <= '0;
    end else if (start && !flush_i) begin
      stream_q        <= STREAM_RUN;
      current_q       <= other;
      ended_q[other]  <= 1'b0;
      blocks_q[other] <= jh_vit_pos_t'(1);
      since_end_q     <= '0;
    end else if (clear) begin
      stream_q    <= STREAM_IDLE;
      ended_q     <= '0;
      since_end_q <= '0;
    end else begin
      if (take) begin
        blocks_q[current_q] <= blocks_q[current_q] + 1'b1;
      end
      if (stream_end) begin
        stream_q           <= STREAM_PAD;
        ended_q[current_q] <= 1'b1;
        since_end_q        <= SINCE_W'(1);
      end else begin
        if ((stream_q != STREAM_RUN) && (since_end_q != '1)) begin
          since_end_q <= since_end_q + 1'b1;
        end
        if ((stream_q == STREAM_PAD) && pad_done) begin
          stream_q <= STREAM_IDLE;
        end
      end
    end
  end

  // Track the streams whose decisions are still in flight, until the last beat
  // of their last window
  logic decision_valid;
  logic decision_end;
  logic decision_stream;
  logic stream_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (clear) begin
        live_q <= '0;
      end else if (stream_done) begin
        live_q[decision_stream] <= 1'b0;
      end
      if (start && !flush_i) begin
        live_q[other] <= 1'b1;
      end
    end
  end

  // Keep each stream's first engine
  logic [STREAMS-1:0][ENGINE_W-1:0] base_q;
  logic [ENGINE_W-1:0] base_next;

  assign base_next = base_q[current_q] +
      ENGINE_W'(((blocks_q[current_q] << LANE_SHIFT) + jh_vit_pos_t'(WIN_DATA - 1)) >> WIN_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (start && !flush_i) begin
      base_q[other] <= keep ? base_next : '0;
    end
  end

  // Frame each stream, a split sector's two fragments as one codeword
  logic [MARK_LEN_W-1:0] frame_mark_len;
  jh_index_t frame_secondary_offset;
  jh_index_t frame_written_base;
  jh_index_t frame_written_limit;
  jh_index_t frame_info_base;
  logic [$clog2(PARITY_BITS)-1:0] frame_parity_base;
  logic frame_opens;
  logic frame_partial;
  logic frame_fragment;

  jh_vit_frame u_frame (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .rd_start_i        (rd_start_i),
      .rd_fragment_i     (rd_fragment_i),
      .rd_sector_i       (rd_sector_i),
      .pset_i            (pset_i),
      .start_i           (start && !flush_i),
      .start_stream_i    (other),
      .select_i          (decision_stream),
      .mark_len_o        (frame_mark_len),
      .secondary_offset_o(frame_secondary_offset),
      .written_base_o    (frame_written_base),
      .written_limit_o   (frame_written_limit),
      .info_base_o       (frame_info_base),
      .parity_base_o     (frame_parity_base),
      .opens_o           (frame_opens),
      .partial_o         (frame_partial),
      .fragment_o        (frame_fragment)
  );

  // Feed the block, or zeros in the pad
  logic in_valid;
  logic in_stream;
  jh_eq_t [L-1:0] in_sample;

  assign in_valid  = take || ((stream_q == STREAM_PAD) && !clear && !pad_done);
  assign in_stream = start ? other : current_q;
  assign in_sample = take ? eq_sample_i : '0;

  // Matched filter
  logic metric_valid;
  logic metric_stream;
  jh_vit_m_t [L-1:0] metric;
  jh_vit_k_table_t k;

  jh_vit_mf #(
      .L(L)
  ) u_mf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear),
      .target_i(pset_i.target),
      .vit_a_i (pset_i.vit_a),
      .vit_b_i (pset_i.vit_b),
      .freeze_i(stream_q == STREAM_PAD),
      .valid_i (in_valid),
      .start_i (start),
      .stream_i(in_stream),
      .sample_i(in_sample),
      .valid_o (metric_valid),
      .stream_o(metric_stream),
      .metric_o(metric),
      .k_o     (k)
  );

  // Count the metric blocks of each stream
  jh_vit_pos_t [STREAMS-1:0] metric_blocks_q;
  jh_vit_pos_t [STREAMS-1:0] written;
  logic [STREAMS-1:0] complete;
  jh_vit_pos_t [STREAMS-1:0] stream_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_blocks_q <= '0;
    end else if (flush_i) begin
      metric_blocks_q <= '0;
    end else begin
      if (metric_valid) begin
        metric_blocks_q[metric_stream] <= metric_blocks_q[metric_stream] + 1'b1;
      end
      if (start) begin
        metric_blocks_q[other] <= '0;
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      written[stream]       = metric_blocks_q[stream] << LANE_SHIFT;
      complete[stream]      = ended_q[stream] && (metric_blocks_q[stream] > blocks_q[stream]);
      stream_length[stream] = blocks_q[stream] << LANE_SHIFT;
    end
  end

  // Hold the state terms of a stream whose read has ended. The set on pset_i
  // changes with rd_start_i, and k follows it some clocks later, so the copy
  // taken at rd_start_i still belongs to the stream in flight.
  jh_vit_k_table_t k_hold_q;
  logic [STREAMS-1:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_hold_q <= '0;
      hold_q   <= '0;
    end else if (clear && !start) begin
      hold_q <= '0;
    end else begin
      if (rd_start_i && !start) begin
        k_hold_q          <= k;
        hold_q[current_q] <= 1'b1;
      end
      if (start) begin
        hold_q[other] <= 1'b0;
      end
    end
  end

  // Final-decision engines
  logic [ENGINES-1:0] done_valid;
  logic [ENGINES-1:0] done_stream;
  jh_vit_pos_t [ENGINES-1:0] done_window;
  logic [ENGINES-1:0][WIN_DATA-1:0] done_bits;
  logic [ENGINES-1:0] busy;
  logic [ENGINES-1:0] busy_stream;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    jh_vit_engine #(
        .L      (L),
        .ENGINES(ENGINES),
        .ENGINE (engine)
    ) u_engine (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear),
        .write_valid_i (metric_valid),
        .write_stream_i(metric_stream),
        .write_base_i  (base_q[metric_stream]),
        .write_block_i (metric_blocks_q[metric_stream]),
        .metric_i      (metric),
        .written_i     (written),
        .complete_i    (complete),
        .ended_i       (ended_q),
        .end_i         (stream_length),
        .k_i           (k),
        .k_hold_i      (k_hold_q),
        .hold_i        (hold_q),
        .done_valid_o  (done_valid[engine]),
        .done_stream_o (done_stream[engine]),
        .done_window_o (done_window[engine]),
        .done_bits_o   (done_bits[engine]),
        .busy_o        (busy[engine]),
        .busy_stream_o (busy_stream[engine])
    );
  end

  // Queue finished windows in order
  logic result_push;
  logic result_stream;
  jh_vit_pos_t result_window;
  logic [WIN_DATA-1:0] result_bits;

  always_comb begin
    result_push   = 1'b0;
    result_stream = 1'b0;
    result_window = '0;
    result_bits   = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (done_valid[engine]) begin
        result_push   = 1'b1;
        result_stream = done_stream[engine];
        result_window = done_window[engine];
        result_bits   = done_bits[engine];
      end
    end
  end

  logic [RESULTS-1:0][WIN_DATA-1:0] result_bits_q;
  logic [RESULTS-1:0] result_stream_q;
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
      result_stream_q <= '0;
      result_window_q <= '0;
    end else if (clear) begin
      result_count_q <= '0;
      result_read_q  <= 1'b0;
      result_write_q <= 1'b0;
    end else begin
      if (result_push) begin
        result_bits_q[result_write_q]   <= result_bits;
        result_stream_q[result_write_q] <= result_stream;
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
  logic serial_stream_q;
  logic [WIN_DATA-1:0] serial_bits_q;
  logic [SERIAL_W-1:0] serial_beat_q;
  jh_vit_pos_t serial_block_q;
  jh_vit_pos_t [STREAMS-1:0] next_window_q;
  logic serial_last_beat;
  logic pop_stream;

  assign serial_last_beat = serial_active_q && (serial_beat_q == SERIAL_W'(BEATS_PER_WINDOW - 1));
  assign result_pop = (result_count_q != '0) && (!serial_active_q || serial_last_beat);
  assign pop_stream = result_stream_q[result_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_active_q <= 1'b0;
      serial_stream_q <= 1'b0;
      serial_bits_q   <= '0;
      serial_beat_q   <= '0;
      serial_block_q  <= '0;
    end else if (clear) begin
      serial_active_q <= 1'b0;
      serial_beat_q   <= '0;
    end else if (result_pop) begin
      serial_active_q <= 1'b1;
      serial_stream_q <= pop_stream;
      serial_bits_q   <= result_bits_q[result_read_q];
      serial_beat_q   <= '0;
      serial_block_q  <= result_window_q[result_read_q] << (WIN_SHIFT - LANE_SHIFT);
    end else if (serial_active_q) begin
      serial_bits_q  <= serial_bits_q >> L;
      serial_beat_q  <= serial_beat_q + 1'b1;
      serial_block_q <= serial_block_q + 1'b1;
      if (serial_last_beat) begin
        serial_active_q <= 1'b0;
      end
    end
  end

  // Count the windows of each stream for the order checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_window_q <= '0;
    end else if (clear && !start) begin
      next_window_q <= '0;
    end else begin
      if (result_pop && !clear) begin
        next_window_q[pop_stream] <= next_window_q[pop_stream] + 1'b1;
      end
      if (start) begin
        next_window_q[other] <= '0;
      end
    end
  end

  // Drop decisions past the end of the stream
  logic decision_start;
  logic decision_first;
  logic decision_resume;
  logic [L-1:0] decision_bits;
  jh_vit_pos_t decision_position;
  jh_vit_pos_t [STREAMS-1:0] hard_count_q;

  assign decision_stream = serial_stream_q;
  assign decision_valid = serial_active_q && !clear &&
      (!ended_q[decision_stream] || (serial_block_q < blocks_q[decision_stream]));
  assign decision_end = decision_valid && ended_q[decision_stream] &&
      (serial_block_q == blocks_q[decision_stream] - 1'b1);
  assign stream_done = serial_last_beat && !clear && ended_q[decision_stream] &&
      (serial_block_q >= blocks_q[decision_stream] - 1'b1);
  assign decision_start = decision_valid && (hard_count_q[decision_stream] == '0);
  assign decision_first = decision_start && frame_opens;
  assign decision_resume = decision_start && frame_fragment;
  assign decision_bits = serial_bits_q[L-1:0];
  assign decision_position = serial_block_q << LANE_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_count_q <= '0;
    end else if (clear && !start) begin
      hard_count_q <= '0;
    end else begin
      if (decision_valid) begin
        hard_count_q[decision_stream] <= hard_count_q[decision_stream] + 1'b1;
      end
      if (start) begin
        hard_count_q[other] <= '0;
      end
    end
  end

  // Delay the hard path to line up with the syndrome
  logic [HARD_DELAY-1:0] hard_valid_q;
  logic [HARD_DELAY-1:0] hard_first_q;
  logic [HARD_DELAY-1:0][L-1:0] hard_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_valid_q <= '0;
      hard_first_q <= '0;
      hard_bits_q  <= '0;
    end else if (clear) begin
      hard_valid_q <= '0;
      hard_first_q <= '0;
    end else begin
      hard_valid_q <= {hard_valid_q[HARD_DELAY-2:0], decision_valid};
      hard_first_q <= {hard_first_q[HARD_DELAY-2:0], decision_first};
      hard_bits_q  <= {hard_bits_q[HARD_DELAY-2:0], decision_bits};
    end
  end

  assign hard_valid_o = hard_valid_q[HARD_DELAY-1];
  assign hard_first_o = hard_first_q[HARD_DELAY-1];
  assign hard_bits_o  = hard_bits_q[HARD_DELAY-1];

  // Early decisions of the current stream only
  logic early_in_valid;
  logic early_valid;
  logic [L-1:0] early_bits;
  logic early_valid_q;
  logic [L-1:0] early_bits_q;

  assign early_in_valid = metric_valid && early_on_q && (metric_stream == current_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_on_q <= 1'b0;
    end else if (start && !flush_i) begin
      early_on_q <= 1'b1;
    end else if (flush_i || rd_start_i) begin
      early_on_q <= 1'b0;
    end
  end

  jh_vit_early #(
      .L(L)
  ) u_early (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (early_clear),
      .valid_i (early_in_valid),
      .metric_i(metric),
      .k_i     (k),
      .valid_o (early_valid),
      .bits_o  (early_bits)
  );

  // Keep the decisions of received blocks, drop those of pad blocks
  logic early_push;
  assign early_push = early_valid && early_on_q &&
      (!ended_q[current_q] || (early_count_q < blocks_q[current_q]));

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
    end else if (early_clear) begin
      early_due_q <= EARLY_DUE_DEPTH'(start && !flush_i);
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
    end else if (early_clear) begin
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
    end else if (early_clear) begin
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
  logic [STREAMS-1:0] sync_seen_q;
  logic [STREAMS-1:0] origin_valid_q;
  jh_vit_pos_t [STREAMS-1:0] origin_q;
  jh_vit_pos_t released;

  assign released = (hard_count_q[current_q] +
      jh_vit_pos_t'(decision_valid && (decision_stream == current_q))) << LANE_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_seen_q    <= '0;
      origin_valid_q <= '0;
      origin_q       <= '0;
    end else if (start && !flush_i) begin
      sync_seen_q[other]    <= 1'b0;
      origin_valid_q[other] <= 1'b0;
    end else if (clear) begin
      sync_seen_q    <= '0;
      origin_valid_q <= '0;
    end else if (sync_valid_i && !sync_i.missed && !sync_seen_q[current_q]) begin
      sync_seen_q[current_q]    <= 1'b1;
      origin_q[current_q]       <= jh_vit_pos_t'(sync_i.origin);
      origin_valid_q[current_q] <= jh_vit_pos_t'(sync_i.origin) >= released;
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
  logic abort;

  jh_vit_gather #(
      .L(L)
  ) u_gather (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear),
      .origin_valid_i       (origin_valid_q[decision_stream]),
      .origin_i             (origin_q[decision_stream]),
      .mark_len_i           (frame_mark_len),
      .secondary_offset_i   (frame_secondary_offset),
      .written_base_i       (frame_written_base),
      .written_limit_i      (frame_written_limit),
      .info_base_i          (frame_info_base),
      .parity_base_i        (frame_parity_base),
      .partial_i            (frame_partial),
      .valid_i              (decision_valid),
      .first_i              (decision_first),
      .resume_i             (decision_resume),
      .end_i                (decision_end),
      .position_i           (decision_position),
      .bits_i               (decision_bits),
      .info_valid_o         (info_valid_o),
      .info_first_o         (info_first_o),
      .info_index_o         (info_index_o),
      .info_word_o          (info_word_o),
      .info_column_valid_o  (info_column_valid),
      .info_column_o        (info_column),
      .info_column_bits_o   (info_column_bits),
      .parity_column_valid_o(parity_column_valid),
      .parity_column_o      (parity_column),
      .parity_column_bits_o (parity_column_bits),
      .last_o               (last),
      .abort_o              (abort)
  );

  // Syndrome, or a pulse with zero low for a stream that closed without its last bit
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
      .abort_i              (abort),
      .valid_o              (syndrome_valid),
      .zero_o               (syndrome_zero)
  );

  assign syndrome_valid_o = syndrome_valid;
  assign syndrome_zero_o  = syndrome_valid && syndrome_zero;
  assign events_o         = '0;

  `JH_ASSERT_NEVER(a_engine_collision, clk_i, rst_ni, !$onehot0(done_valid))
  `JH_ASSERT_NEVER(a_result_overflow, clk_i, rst_ni,
                   result_push && !result_pop && (result_count_q == RESULT_COUNT_W'(RESULTS)))
  `JH_ASSERT_NEVER(a_result_order, clk_i, rst_ni,
                   result_pop && (result_window_q[result_read_q] != next_window_q[pop_stream]))
  // Every window of the draining stream leaves before the first one of the next
  `JH_ASSERT_NEVER(a_stream_order, clk_i, rst_ni,
                   result_pop && (pop_stream == current_q) && live_q[other] &&
                   (next_window_q[other] <= ((blocks_q[other] - 1'b1) >> (WIN_SHIFT - LANE_SHIFT))))
  `JH_ASSERT_NEVER(a_early_queue_overflow, clk_i, rst_ni,
                   early_push && !early_pop && (early_queue_count_q == EARLY_QUEUE_W'(EARLY_QUEUE)))
  `JH_ASSERT_NEVER(a_early_owed_overflow, clk_i, rst_ni, early_owed_q == '1)
  `JH_ASSERT_NEVER(a_hard_ahead, clk_i, rst_ni,
                   ended_q[decision_stream] &&
                   (hard_count_q[decision_stream] > blocks_q[decision_stream]))
  `JH_ASSERT_NEVER(a_engine_owner, clk_i, rst_ni,
                   |(busy & (busy_stream ^ {ENGINES{current_q}})) && !live_q[other])
  `JH_ASSERT_NEVER(a_hard_first_alone, clk_i, rst_ni, hard_first_o && !hard_valid_o)
  `JH_ASSERT_NEVER(a_info_first_alone, clk_i, rst_ni, info_first_o && !info_valid_o)
  `JH_ASSERT_KNOWN(a_hard_valid_known, clk_i, rst_ni, hard_valid_o)
  `JH_ASSERT_KNOWN(a_syndrome_valid_known, clk_i, rst_ni, syndrome_valid_o)
  `JH_COVER(c_clean_sector, clk_i, rst_ni, syndrome_valid_o && syndrome_zero_o)
  `JH_COVER(c_drain, clk_i, rst_ni, start && keep && live_q[current_q])
  `JH_COVER(c_drain_dropped, clk_i, rst_ni, start && !keep)
  `JH_COVER(c_late_origin, clk_i, rst_ni,
            sync_seen_q[decision_stream] && !origin_valid_q[decision_stream] && decision_end)

endmodule
