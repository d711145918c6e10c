// Viterbi final-decision window engine

module jh_vit_engine
  import jh_vit_pkg::*;
#(
    parameter int unsigned L       = 8,
    parameter int unsigned ENGINES = 9,
    parameter int unsigned ENGINE  = 0
) (
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,

    // Metric blocks, with the stream they belong to and the engines of the two
    // windows that cover them
    input logic                                 write_valid_i,
    input jh_vit_stream_t                       write_stream_i,
    input logic           [$clog2(ENGINES)-1:0] write_owner_i,
    input logic           [$clog2(ENGINES)-1:0] write_previous_i,
    input jh_vit_pos_t                          write_block_i,
    input jh_vit_m_t      [              L-1:0] metric_i,

    // Progress and end of each stream
    input jh_vit_pos_t [STREAMS-1:0] written_i,
    input logic        [STREAMS-1:0] complete_i,
    input logic        [STREAMS-1:0] ended_i,
    input jh_vit_pos_t [STREAMS-1:0] end_i,

    // State terms of the live parameter set and of a held one
    input jh_vit_k_table_t               k_i,
    input jh_vit_k_table_t               k_hold_i,
    input logic            [STREAMS-1:0] hold_i,

    // Decided window
    output logic                          done_valid_o,
    output jh_vit_stream_t                done_stream_o,
    output jh_vit_pos_t                   done_window_o,
    output logic           [WIN_DATA-1:0] done_bits_o,

    // A window is in flight
    output logic busy_o,
    output jh_vit_stream_t busy_stream_o
);

  `include "jh_assert.svh"

  localparam int unsigned STEP_W = $clog2(WIN_STEPS);
  localparam int unsigned ENGINE_W = $clog2(ENGINES);
  localparam int unsigned WIN_SHIFT = $clog2(WIN_DATA);
  localparam int unsigned BEST_DELAY = 2;
  localparam int unsigned FIRST_STEP = WIN_WARM / L;

  localparam int unsigned BLOCKS = WIN_SPAN / L;
  localparam int unsigned BLOCK_W = $clog2(BLOCKS);
  localparam int unsigned PAIRS = WIN_SPAN / STEP_BITS;
  localparam int unsigned PAIR_W = $clog2(PAIRS);

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [PAIR_W-1:0] pair_t;

  // Place the block in the windows that cover it
  jh_vit_pos_t block_position;
  jh_vit_pos_t covering;
  logic [ENGINE_W-1:0] owner_now;
  logic [ENGINE_W-1:0] owner_before;
  logic write_here;
  logic start_window;
  logic start_first;
  block_t write_slot;

  assign block_position = write_block_i << $clog2(L);
  assign covering = (block_position + jh_vit_pos_t'(WIN_WARM)) >> WIN_SHIFT;
  assign owner_now = write_owner_i;
  assign owner_before = write_previous_i;
  assign write_here = write_valid_i &&
      ((owner_now == ENGINE_W'(ENGINE)) || ((covering != '0) && (owner_before == ENGINE_W'(ENGINE))));
  assign write_slot = block_t'(write_block_i + jh_vit_pos_t'(WIN_WARM / L));
  assign start_window = write_valid_i && (owner_now == ENGINE_W'(ENGINE)) &&
      (block_position[WIN_SHIFT-1:0] == WIN_SHIFT'(WIN_WARM));
  assign start_first = write_valid_i && (owner_now == ENGINE_W'(ENGINE)) && (write_block_i == '0);

  // Write whole blocks at a block address. A lane-by-lane write at a variable
  // base puts a comparator on every entry and does not fit in synthesis.
  jh_vit_m_t [BLOCKS-1:0][L-1:0] buffer_q;
  jh_vit_m_t [PAIRS-1:0][STEP_BITS-1:0] buffer_pairs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
    end else if (write_here && !clear_i) begin
      buffer_q[write_slot] <= metric_i;
    end
  end

  assign buffer_pairs = buffer_q;

  // Check that blocks tile the window
  if ((WIN_WARM % L) != 0 || (WIN_SPAN % L) != 0) begin : g_block_check
    $error("window engine: the warm-up span and the window must be whole blocks");
  end

  // Fetch two positions a step once they are written. Past the end of an ended
  // stream every metric is zero, so those positions are not waited for.
  logic active_q;
  jh_vit_stream_t stream_q;
  jh_vit_pos_t window_q;
  step_t step_q;
  logic fetch;
  logic fetch_zero;
  logic beyond_end;
  logic finishing;
  pair_t fetch_pair;
  jh_vit_pos_t fetch_end;

  // Start a window with its first block. With one engine more than a stream at
  // full rate keeps busy, the engine has finished its previous window by then.
  logic arriving;
  logic free;
  jh_vit_pos_t launch_window;

  assign finishing = fetch && (step_q == step_t'(WIN_STEPS - 1));
  assign free = !active_q || finishing || beyond_end;
  assign arriving = start_window || start_first;
  assign launch_window = start_first ? '0 : covering;

  assign fetch_end = (window_q << WIN_SHIFT) + jh_vit_pos_t'({step_q, 1'b1});
  assign fetch = active_q && !beyond_end &&
      (complete_i[stream_q] || (fetch_end < written_i[stream_q] + jh_vit_pos_t'(WIN_WARM)));
  assign fetch_zero = complete_i[stream_q] &&
      (fetch_end > end_i[stream_q] + jh_vit_pos_t'(L + WIN_WARM));

  // Drop a window that starts in the last warm-up span and decides nothing
  assign beyond_end = active_q && ended_i[stream_q] && ((window_q << WIN_SHIFT) >= end_i[stream_q]);
  assign fetch_pair = pair_t'({window_q[0], {(WIN_SHIFT - 1) {1'b0}}}) + pair_t'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      stream_q <= '0;
      window_q <= '0;
      step_q   <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      window_q <= '0;
      step_q   <= '0;
    end else if (arriving) begin
      // Window 0 runs dummy steps ahead of position 0, so that it finishes on the
      // same grid as the later windows and after the last window of the previous stream
      active_q <= 1'b1;
      stream_q <= write_stream_i;
      window_q <= launch_window;
      step_q   <= start_first ? step_t'(FIRST_STEP) : '0;
    end else if (beyond_end) begin
      active_q <= 1'b0;
    end else if (fetch) begin
      step_q <= step_q + 1'b1;
      if (step_q == step_t'(WIN_STEPS - 1)) begin
        active_q <= 1'b0;
      end
    end
  end

  logic fetch_valid_q;
  logic fetch_first_q;
  logic fetch_last_q;
  jh_vit_stream_t fetch_stream_q;
  step_t fetch_step_q;
  jh_vit_m_t metric0_q;
  jh_vit_m_t metric1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q  <= 1'b0;
      fetch_first_q  <= 1'b0;
      fetch_last_q   <= 1'b0;
      fetch_stream_q <= '0;
      fetch_step_q   <= '0;
      metric0_q      <= '0;
      metric1_q      <= '0;
    end else begin
      fetch_valid_q <= fetch && !clear_i;
      if (fetch) begin
        fetch_first_q <= (step_q == '0) || ((window_q == '0) &&
            (step_q == step_t'(WIN_FIRST_DATA_STEP)));
        fetch_last_q <= (step_q == step_t'(WIN_STEPS - 1));
        fetch_stream_q <= stream_q;
        fetch_step_q <= step_q;
        metric0_q <= fetch_zero ? '0 : buffer_pairs[fetch_pair][0];
        metric1_q <= fetch_zero ? '0 : buffer_pairs[fetch_pair][1];
      end
    end
  end

  // Keep the state terms of the window's own parameter set
  jh_vit_k_table_t k_window;
  assign k_window = hold_i[fetch_stream_q] ? k_hold_i : k_i;

  // Form the branch metrics
  logic branch_valid_q;
  logic branch_first_q;
  logic branch_last_q;
  step_t branch_step_q;
  jh_vit_bm_table_t bm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_valid_q <= 1'b0;
      branch_first_q <= 1'b0;
      branch_last_q  <= 1'b0;
      branch_step_q  <= '0;
      bm_q           <= '0;
    end else begin
      branch_valid_q <= fetch_valid_q && !clear_i;
      if (fetch_valid_q) begin
        branch_first_q <= fetch_first_q;
        branch_last_q  <= fetch_last_q;
        branch_step_q  <= fetch_step_q;
        bm_q           <= branch_metrics(metric0_q, metric1_q, k_window);
      end
    end
  end

  // Add, compare and select
  jh_vit_pm_t [STATES-1:0] pm_q;
  jh_vit_pm_t [STATES-1:0] pm_next;
  logic [STATES-1:0][STEP_BITS-1:0] select;
  logic [STATES-1:0][WIN_DATA-1:0] survivor_q;
  logic finished_q;
  jh_vit_stream_t finished_stream_q;
  jh_vit_pos_t finished_window_q;

  jh_vit_acs u_acs (
      .start_i (branch_first_q),
      .pm_i    (pm_q),
      .bm_i    (bm_q),
      .pm_o    (pm_next),
      .select_o(select)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_q <= '0;
    end else if (branch_valid_q) begin
      pm_q <= pm_next;
    end
  end

  // Exchange survivors over the decided span only
  always_ff @(posedge clk_i) begin
    if (branch_valid_q && (branch_step_q >= step_t'(WIN_FIRST_DATA_STEP))) begin
      for (int next = 0; next < STATES; next++) begin
        int unsigned previous;
        previous = previous_state(next, int'(select[next]));
        survivor_q[next] <= survivor_q[previous];
        if (branch_step_q <= step_t'(WIN_LAST_DATA_STEP)) begin
          int unsigned offset;
          offset = 2 * (int'(branch_step_q) - WIN_FIRST_DATA_STEP);
          survivor_q[next][offset]   <= next[2];
          survivor_q[next][offset+1] <= next[3];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q        <= 1'b0;
      finished_stream_q <= '0;
      finished_window_q <= '0;
    end else begin
      finished_q <= branch_valid_q && branch_last_q && !clear_i;
      if (finishing) begin
        finished_stream_q <= stream_q;
        finished_window_q <= window_q;
      end
    end
  end

  // Trace from the best end state. The search keeps no clear of its own, so a
  // window dropped in flight is masked by the pending flags below.
  logic best_valid;
  logic [BEST_DELAY-1:0] best_pending_q;
  jh_vit_state_t best_state;

  jh_vit_best u_best (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(finished_q && !clear_i),
      .pm_i   (pm_q),
      .valid_o(best_valid),
      .state_o(best_state)
  );

  assign done_valid_o  = best_valid && best_pending_q[BEST_DELAY-1] && !clear_i;
  assign done_stream_o = finished_stream_q;
  assign done_window_o = finished_window_q;
  assign done_bits_o   = survivor_q[best_state];

  // Track the window until its decisions leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_pending_q <= '0;
    end else if (clear_i) begin
      best_pending_q <= '0;
    end else begin
      best_pending_q <= {best_pending_q[BEST_DELAY-2:0], finished_q};
    end
  end

  assign busy_o = active_q || fetch_valid_q || branch_valid_q || finished_q || (|best_pending_q);
  // A window dropped past the end of its stream can still have a step in
  // flight, so the stream comes from the last fetch and not from a finish
  assign busy_stream_o = active_q ? stream_q : fetch_stream_q;

  `JH_ASSERT_NEVER(a_start_busy, clk_i, rst_ni, arriving && !free && !clear_i)
  `JH_ASSERT_KNOWN(a_done_known, clk_i, rst_ni, done_valid_o)

endmodule
