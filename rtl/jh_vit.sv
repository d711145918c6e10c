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

  // One engine more than the L that one stream at full rate keeps busy, so that
  // every engine is free again before a window of the next stream reaches it
  localparam int unsigned ENGINES = L + 1;
  localparam int unsigned ENGINE_W = $clog2(ENGINES);
  localparam int unsigned LANE_SHIFT = $clog2(L);
  localparam int unsigned WIN_SHIFT = $clog2(WIN_DATA);
  localparam int unsigned BLOCK_SHIFT = WIN_SHIFT - LANE_SHIFT;
  localparam int unsigned HARD_DELAY = 7;
  localparam int unsigned MF_LOOK = (MF_TAPS + L - 2) / L;
  localparam int unsigned MF_PADS = MF_LOOK + 1;
  localparam int unsigned TAIL_W = 2;
  localparam int unsigned SINCE_W = 7;

  function automatic logic [ENGINE_W-1:0] next_engine(logic [ENGINE_W-1:0] engine);
    return (engine == ENGINE_W'(ENGINES - 1)) ? '0 : engine + 1'b1;
  endfunction

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_RUN,
    STREAM_PAD
  } stream_e;

  // Give each window start the next stream tag. Older streams drain beside it.
  logic start;
  jh_vit_stream_t current_q;
  jh_vit_stream_t next_stream;
  logic [STREAMS-1:0] live_q;
  logic clear;
  stream_e stream_q;
  logic [SINCE_W-1:0] since_end_q;

  assign start = eq_valid_i && window_start_i;
  assign next_stream = current_q + 1'b1;
  assign clear = flush_i;

  // Start, end and pad the sample stream
  logic take;
  logic stream_end;
  logic pad_done;
  logic early_on;
  logic [STREAMS-1:0] ended_q;
  jh_vit_pos_t [STREAMS-1:0] blocks_q;
  jh_vit_pos_t early_count;

  assign take = start ? !flush_i :
      (eq_valid_i && window_active_i && (stream_q == STREAM_RUN) && !clear);
  assign stream_end = (stream_q == STREAM_RUN) && !window_active_i && !start;
  assign pad_done = (since_end_q >= SINCE_W'(MF_PADS)) &&
      (!early_on || (early_count == blocks_q[current_q]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q    <= STREAM_IDLE;
      current_q   <= '0;
      ended_q     <= '0;
      blocks_q    <= '0;
      since_end_q <= '0;
    end else if (start && !flush_i) begin
      stream_q              <= STREAM_RUN;
      current_q             <= next_stream;
      ended_q[next_stream]  <= 1'b0;
      blocks_q[next_stream] <= jh_vit_pos_t'(1);
      since_end_q           <= '0;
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
  jh_vit_stream_t decision_stream;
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
        live_q[next_stream] <= 1'b1;
      end
    end
  end

  // Give the windows to the engines in turn, carrying the turn from one stream to
  // the next. The first engine of the next stream is the one after the last
  // window that the input has begun.
  logic [STREAMS-1:0][ENGINE_W-1:0] base_q;
  logic [ENGINE_W-1:0] next_base_q;
  logic window_begins;

  assign window_begins = take && !start && (blocks_q[current_q][BLOCK_SHIFT-1:0] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q      <= '0;
      next_base_q <= '0;
    end else if (start && !flush_i) begin
      base_q[next_stream] <= next_base_q;
      next_base_q         <= next_engine(next_base_q);
    end else if (window_begins) begin
      next_base_q <= next_engine(next_base_q);
    end
  end

  logic [STREAMS-1:0] hold_q;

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
      .start_stream_i    (next_stream),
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

  // Feed the block, or zeros in the pad from the clock in which the stream ends.
  // A window start inside the pad leaves the pads still owed to the matched filter.
  logic in_valid;
  jh_vit_stream_t in_stream;
  jh_eq_t [L-1:0] in_sample;
  logic [TAIL_W-1:0] tail;

  assign in_valid = take || ((stream_end || ((stream_q == STREAM_PAD) && !pad_done)) && !clear);
  assign in_stream = start ? next_stream : current_q;
  assign in_sample = take ? eq_sample_i : '0;
  assign tail = ((stream_q == STREAM_PAD) && (since_end_q < SINCE_W'(MF_PADS))) ?
      TAIL_W'(SINCE_W'(MF_PADS) - since_end_q) : '0;

  // Matched filter
  logic metric_valid;
  jh_vit_stream_t metric_stream;
  jh_vit_m_t [L-1:0] metric;
  jh_vit_k_table_t k;

  jh_vit_mf #(
      .L(L)
  ) u_mf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .target_i     (pset_i.target),
      .vit_a_i      (pset_i.vit_a),
      .vit_b_i      (pset_i.vit_b),
      .held_i       (hold_q[current_q] && !start),
      .valid_i      (in_valid),
      .start_i      (start),
      .stream_i     (in_stream),
      .sample_i     (in_sample),
      .tail_i       (tail),
      .tail_stream_i(current_q),
      .valid_o      (metric_valid),
      .stream_o     (metric_stream),
      .metric_o     (metric),
      .k_o          (k)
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
        metric_blocks_q[next_stream] <= '0;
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

  // Hold the state terms of the streams whose read has ended. The set on pset_i
  // changes with rd_start_i, and k follows it some clocks later, so the copy
  // taken at rd_start_i still belongs to the streams in flight.
  jh_vit_k_table_t k_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_hold_q <= '0;
      hold_q   <= '0;
    end else if (clear && !start) begin
      hold_q <= '0;
    end else begin
      if (rd_start_i && !start) begin
        k_hold_q          <= k;
        hold_q            <= hold_q | live_q;
        hold_q[current_q] <= 1'b1;
      end
      if (start) begin
        hold_q[next_stream] <= 1'b0;
      end
    end
  end

  // Name the engine of the window that each metric block reaches and of the
  // window before it. The metric blocks of one stream all come before those of
  // the next, so one turn serves every stream.
  jh_vit_pos_t write_block;
  logic write_first;
  logic write_boundary;
  logic [ENGINE_W-1:0] write_owner;
  logic [ENGINE_W-1:0] write_previous;
  logic [ENGINE_W-1:0] owner_q;
  logic [ENGINE_W-1:0] previous_q;
  jh_vit_stream_t write_stream_q;

  assign write_block = metric_blocks_q[metric_stream];
  assign write_first = (write_block == '0);
  assign write_boundary = (write_block[BLOCK_SHIFT-1:0] == BLOCK_SHIFT'(WIN_WARM / L));
  assign write_owner = write_first ? base_q[metric_stream] :
      (write_boundary ? next_engine(owner_q) : owner_q);
  assign write_previous = write_boundary ? owner_q : previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q        <= '0;
      previous_q     <= '0;
      write_stream_q <= '0;
    end else if (metric_valid) begin
      owner_q        <= write_owner;
      previous_q     <= write_previous;
      write_stream_q <= metric_stream;
    end
  end

  // Final-decision engines
  logic [ENGINES-1:0] done_valid;
  jh_vit_stream_t [ENGINES-1:0] done_stream;
  jh_vit_pos_t [ENGINES-1:0] done_window;
  logic [ENGINES-1:0][WIN_DATA-1:0] done_bits;
  logic [ENGINES-1:0] busy;
  jh_vit_stream_t [ENGINES-1:0] busy_stream;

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
        .write_owner_i   (write_owner),
        .write_previous_i(write_previous),
        .write_block_i   (write_block),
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

  // Queue finished windows in order and serialize them
  logic result_pop;
  jh_vit_stream_t pop_stream;
  jh_vit_pos_t pop_window;
  logic serial_active;
  jh_vit_stream_t serial_stream;
  logic [L-1:0] serial_bits;
  jh_vit_pos_t serial_block;
  logic serial_last_beat;

  jh_vit_serial #(
      .L      (L),
      .ENGINES(ENGINES)
  ) u_serial (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .done_valid_i (done_valid),
      .done_stream_i(done_stream),
      .done_window_i(done_window),
      .done_bits_i  (done_bits),
      .stream_end_i (decision_end),
      .pop_o        (result_pop),
      .pop_stream_o (pop_stream),
      .pop_window_o (pop_window),
      .active_o     (serial_active),
      .stream_o     (serial_stream),
      .bits_o       (serial_bits),
      .block_o      (serial_block),
      .last_beat_o  (serial_last_beat)
  );

  // Count the windows of each stream for the order checks
  jh_vit_pos_t [STREAMS-1:0] next_window_q;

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
        next_window_q[next_stream] <= '0;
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

  assign decision_stream = serial_stream;
  assign decision_valid = serial_active && !clear &&
      (!ended_q[decision_stream] || (serial_block < blocks_q[decision_stream]));
  assign decision_end = decision_valid && ended_q[decision_stream] &&
      (serial_block == blocks_q[decision_stream] - 1'b1);
  assign stream_done = serial_last_beat && !clear && ended_q[decision_stream] &&
      (serial_block >= blocks_q[decision_stream] - 1'b1);
  assign decision_start = decision_valid && (hard_count_q[decision_stream] == '0);
  assign decision_first = decision_start && frame_opens;
  assign decision_resume = decision_start && frame_fragment;
  assign decision_bits = serial_bits;
  assign decision_position = serial_block << LANE_SHIFT;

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
        hard_count_q[next_stream] <= '0;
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

  // Early decisions of the current stream
  jh_vit_release #(
      .BUILD(BUILD)
  ) u_release (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .rd_start_i   (rd_start_i),
      .start_i      (start),
      .take_i       (take),
      .ended_i      (ended_q[current_q]),
      .blocks_i     (blocks_q[current_q]),
      .valid_i      (metric_valid && (metric_stream == current_q)),
      .metric_i     (metric),
      .k_i          (k),
      .early_valid_o(early_valid_o),
      .early_bits_o (early_bits_o),
      .on_o         (early_on),
      .count_o      (early_count)
  );

  // Take the first usable origin, a primary one that no released decision has passed. A
  // secondary origin is never used, even one found in time in a split sector's second
  // fragment, because only a sector with both primary marks may take the clean path.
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
      sync_seen_q[next_stream]    <= 1'b0;
      origin_valid_q[next_stream] <= 1'b0;
    end else if (clear) begin
      sync_seen_q    <= '0;
      origin_valid_q <= '0;
    end else if (sync_valid_i && !sync_i.missed && !sync_seen_q[current_q]) begin
      sync_seen_q[current_q] <= 1'b1;
      origin_q[current_q] <= jh_vit_pos_t'(sync_i.origin);
      origin_valid_q[current_q] <= sync_i.found_primary &&
          (jh_vit_pos_t'(sync_i.origin) >= released);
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

  // Every window of a stream leaves before the first one of the next
  jh_vit_stream_t pop_previous;
  logic [ENGINES-1:0] stray;

  assign pop_previous = pop_stream - 1'b1;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      stray[engine] = busy[engine] && !live_q[busy_stream[engine]] &&
          (busy_stream[engine] != current_q);
    end
  end

  `JH_ASSERT_NEVER(a_result_order, clk_i, rst_ni,
                   result_pop && (pop_window != next_window_q[pop_stream]))
  `JH_ASSERT_NEVER(
      a_stream_order, clk_i, rst_ni,
      result_pop && live_q[pop_previous] && !(stream_done && (decision_stream == pop_previous)))
  `JH_ASSERT_NEVER(a_start_running, clk_i, rst_ni, start && (stream_q == STREAM_RUN))
  `JH_ASSERT_NEVER(a_stream_reuse, clk_i, rst_ni, start && live_q[next_stream])
  // One copy of the held terms serves every stream that drains
  `JH_ASSERT_NEVER(a_hold_reused, clk_i, rst_ni, rd_start_i && |(hold_q & live_q))
  `JH_ASSERT_NEVER(
      a_hard_ahead, clk_i, rst_ni,
      ended_q[decision_stream] && (hard_count_q[decision_stream] > blocks_q[decision_stream]))
  `JH_ASSERT_NEVER(a_engine_owner, clk_i, rst_ni, |stray)
  `JH_ASSERT_NEVER(a_write_interleave, clk_i, rst_ni,
                   metric_valid && !write_first && (metric_stream != write_stream_q))
  `JH_ASSERT_NEVER(a_hard_first_alone, clk_i, rst_ni, hard_first_o && !hard_valid_o)
  `JH_ASSERT_NEVER(a_info_first_alone, clk_i, rst_ni, info_first_o && !info_valid_o)
  `JH_ASSERT_KNOWN(a_hard_valid_known, clk_i, rst_ni, hard_valid_o)
  `JH_ASSERT_KNOWN(a_syndrome_valid_known, clk_i, rst_ni, syndrome_valid_o)
  `JH_COVER(c_clean_sector, clk_i, rst_ni, syndrome_valid_o && syndrome_zero_o)
  `JH_COVER(c_drain, clk_i, rst_ni, start && live_q[current_q])
  `JH_COVER(c_drain_two, clk_i, rst_ni, start && live_q[current_q] && live_q[current_q-1'b1])
  `JH_COVER(c_drain_read_start, clk_i, rst_ni, rd_start_i && live_q[current_q])
  `JH_COVER(c_split_second_window, clk_i, rst_ni, decision_resume)
  `JH_COVER(c_late_origin, clk_i, rst_ni,
            sync_seen_q[decision_stream] && !origin_valid_q[decision_stream] && decision_end)

endmodule
