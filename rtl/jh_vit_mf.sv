// Viterbi matched-filter front

module jh_vit_mf
  import jh_pkg::*;
  import jh_vit_pkg::*;
#(
    parameter int unsigned L = 8,
    localparam int unsigned TAIL_W = 2
) (
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,

    // Whitening and target
    input logic        [TARGET_TAPS-1:0][TARGET_W-1:0] target_i,
    input logic signed [            3:0]               vit_a_i,
    input logic signed [            3:0]               vit_b_i,

    // Keep the sample filter of a stream whose read has ended, because the next
    // read changes the parameter set before the last blocks are filtered
    input logic held_i,

    // Sample blocks, the first one of a stream with start_i
    input logic                   valid_i,
    input logic                   start_i,
    input jh_vit_stream_t         stream_i,
    input jh_eq_t         [L-1:0] sample_i,

    // Pad blocks the previous stream still owes at start_i, filtered in the
    // clocks that the new stream leaves free
    input logic           [TAIL_W-1:0] tail_i,
    input jh_vit_stream_t              tail_stream_i,

    // Metric input blocks, one per sample block after a lookahead of LOOK blocks
    output logic                    valid_o,
    output jh_vit_stream_t          stream_o,
    output jh_vit_m_t       [L-1:0] metric_o,
    output jh_vit_k_table_t         k_o
);

  `include "jh_assert.svh"

  localparam int unsigned LOOK = (MF_TAPS - 1 + L - 1) / L;
  localparam int unsigned BEHIND = WHITEN_TAPS - 1;
  localparam int unsigned HIST = (LOOK + 1) * L + BEHIND;
  localparam int unsigned LOOK_W = $clog2(LOOK + 2);
  localparam int unsigned GROUP = 3;
  localparam int unsigned PARTIALS = SAMPLE_TAPS / GROUP;

  typedef logic signed [H_W-1:0] h_t;
  typedef logic signed [F_W-1:0] f_t;
  typedef logic signed [MF_W-1:0] mf_t;
  typedef logic signed [R_W-1:0] r_t;

  // Form the detector target h = (16, a, b) * g
  h_t [MF_TAPS-1:0] h_q;
  f_t [SAMPLE_TAPS-1:0] f_q;
  r_t [TAIL_LAGS:1] r_q;
  jh_vit_c_t [TAIL_LAGS:1] c_q;
  jh_vit_q_t [STATES-1:0] q_q;

  function automatic h_t target_tap(int index);
    if (index < 0 || index >= TARGET_TAPS) begin
      return '0;
    end
    return h_t'($signed(target_i[index]));
  endfunction

  function automatic f_t detector_tap(int index);
    if (index < 0 || index >= MF_TAPS) begin
      return '0;
    end
    return f_t'(h_q[index]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_q <= '0;
    end else begin
      for (int i = 0; i < MF_TAPS; i++) begin
        h_q[i] <= (target_tap(i) <<< WHITEN_SHIFT) + h_t'(vit_a_i) * target_tap(i - 1) +
            h_t'(vit_b_i) * target_tap(i - 2);
      end
    end
  end

  // Fold the whitening into one filter on the samples, tap k at offset k - 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_q <= '0;
    end else if (!held_i) begin
      for (int k = 0; k < SAMPLE_TAPS; k++) begin
        f_q[k] <= (detector_tap(k - BEHIND) <<< WHITEN_SHIFT) + f_t'(vit_a_i) *
            detector_tap(k - BEHIND + 1) + f_t'(vit_b_i) * detector_tap(k - BEHIND + 2);
      end
    end
  end

  // Correlate h at lags 1 to 4, products first
  r_t [TAIL_LAGS:1][MF_TAPS-2:0] r_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_product_q <= '0;
    end else begin
      for (int d = 1; d <= TAIL_LAGS; d++) begin
        for (int i = 0; i < MF_TAPS - 1; i++) begin
          r_product_q[d][i] <= (i + d < MF_TAPS) ? r_t'(h_q[i]) * r_t'(h_q[i+d]) : '0;
        end
      end
    end
  end

  r_t [TAIL_LAGS:1] r_d;

  always_comb begin
    for (int d = 1; d <= TAIL_LAGS; d++) begin
      r_d[d] = '0;
      for (int i = 0; i < MF_TAPS - 1; i++) begin
        r_d[d] += r_product_q[d][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q <= '0;
    end else begin
      r_q <= r_d;
    end
  end

  // Scale the correlation terms
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_q <= '0;
    end else begin
      for (int d = 1; d <= TAIL_LAGS; d++) begin
        c_q[d] <= jh_vit_c_t'(r_q[d] >>> METRIC_SHIFT);
      end
    end
  end

  // Sum the state terms Q[s]
  jh_vit_q_t [STATES-1:0] q_d;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      q_d[s] = '0;
      for (int d = 1; d <= TAIL_LAGS; d++) begin
        if (s[STATE_BITS-d]) begin
          q_d[s] += jh_vit_q_t'(c_q[d]);
        end else begin
          q_d[s] -= jh_vit_q_t'(c_q[d]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_q <= '0;
    end else begin
      q_q <= q_d;
    end
  end

  // Fold the state terms of both positions into K[s'][j]
  jh_vit_k_table_t k_d;
  jh_vit_k_table_t k_q;

  always_comb begin
    for (int next = 0; next < STATES; next++) begin
      for (int j = 0; j < RADIX; j++) begin
        jh_vit_k_t now_term;
        jh_vit_k_t next_term;
        now_term = jh_vit_k_t'(q_q[previous_state(next, j)]);
        next_term = jh_vit_k_t'(q_q[middle_state(next, j)]);
        k_d[next][j] = (next[2] ? -now_term : now_term) + (next[3] ? -next_term : next_term);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q <= '0;
    end else begin
      k_q <= k_d;
    end
  end

  assign k_o = k_q;

  // Keep the sample history, oldest first, zero before the first block
  jh_eq_t [HIST-L-1:0] history_q;
  jh_eq_t [HIST-1:0] window;
  logic [LOOK_W-1:0] seen_q;
  logic ready;

  assign window = {sample_i, start_i ? '0 : history_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      seen_q    <= '0;
    end else if (valid_i && (start_i || !clear_i)) begin
      history_q <= window[HIST-1:L];
      if (start_i) begin
        seen_q <= LOOK_W'(1);
      end else if (seen_q != LOOK_W'(LOOK)) begin
        seen_q <= seen_q + 1'b1;
      end
    end else if (clear_i) begin
      history_q <= '0;
      seen_q    <= '0;
    end
  end

  // The block LOOK blocks back becomes computable with this one
  assign ready = valid_i && !clear_i && !start_i && (seen_q == LOOK_W'(LOOK));

  // Keep the previous stream's history and filter for its pad blocks. The new
  // stream computes nothing in its first LOOK blocks, and the previous stream
  // owes at most that many pads when the new one starts.
  jh_eq_t [HIST-L-1:0] tail_q;
  f_t [SAMPLE_TAPS-1:0] tail_f_q;
  jh_vit_stream_t tail_stream_q;
  logic [TAIL_W-1:0] tail_owed_q;
  logic tail_now;
  logic tail_fire;
  jh_eq_t [HIST-1:0] tail_window;

  assign tail_now = valid_i && start_i && !clear_i && (tail_i != '0);
  assign tail_fire = tail_now || (!ready && !clear_i && (tail_owed_q != '0));
  assign tail_window = {{L{jh_eq_t'(0)}}, tail_now ? history_q : tail_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q        <= '0;
      tail_f_q      <= '0;
      tail_stream_q <= '0;
      tail_owed_q   <= '0;
    end else if (clear_i) begin
      tail_owed_q <= '0;
    end else begin
      if (tail_now) begin
        tail_f_q      <= f_q;
        tail_stream_q <= tail_stream_i;
        tail_owed_q   <= tail_i - 1'b1;
      end else if (tail_fire) begin
        tail_owed_q <= tail_owed_q - 1'b1;
      end
      if (tail_fire) begin
        tail_q <= tail_window[HIST-1:L];
      end
    end
  end

  // Multiply the samples by the folded filter
  mf_t [L-1:0][SAMPLE_TAPS-1:0] product_q;
  logic product_valid_q;
  jh_vit_stream_t product_stream_q;
  jh_eq_t [HIST-1:0] product_window;
  f_t [SAMPLE_TAPS-1:0] product_f;

  assign product_window = ready ? window : tail_window;
  assign product_f = (ready || tail_now) ? f_q : tail_f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q  <= 1'b0;
      product_stream_q <= '0;
      product_q        <= '0;
    end else begin
      product_valid_q <= ready || tail_fire;
      if (ready || tail_fire) begin
        product_stream_q <= ready ? stream_i : (tail_now ? tail_stream_i : tail_stream_q);
        for (int lane = 0; lane < L; lane++) begin
          for (int k = 0; k < SAMPLE_TAPS; k++) begin
            product_q[lane][k] <= mf_t'(product_f[k]) * mf_t'(product_window[lane+k]);
          end
        end
      end
    end
  end

  // Add the products three at a time
  mf_t [L-1:0][PARTIALS-1:0] partial_q;
  logic partial_valid_q;
  jh_vit_stream_t partial_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q  <= 1'b0;
      partial_stream_q <= '0;
      partial_q        <= '0;
    end else begin
      partial_valid_q <= product_valid_q && !clear_i;
      if (product_valid_q) begin
        partial_stream_q <= product_stream_q;
        for (int lane = 0; lane < L; lane++) begin
          for (int i = 0; i < PARTIALS; i++) begin
            partial_q[lane][i] <= product_q[lane][GROUP*i] + product_q[lane][GROUP*i+1] +
                product_q[lane][GROUP*i+2];
          end
        end
      end
    end
  end

  // Finish the sum, scale and saturate
  jh_vit_m_t [L-1:0] metric_d;
  jh_vit_m_t [L-1:0] metric_q;
  logic metric_valid_q;
  jh_vit_stream_t metric_stream_q;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      mf_t sum;
      mf_t scaled;
      sum = '0;
      for (int i = 0; i < PARTIALS; i++) begin
        sum += partial_q[lane][i];
      end
      scaled = sum >>> METRIC_SHIFT;
      if (scaled > mf_t'(M_MAX)) begin
        metric_d[lane] = jh_vit_m_t'(M_MAX);
      end else if (scaled < mf_t'(M_MIN)) begin
        metric_d[lane] = jh_vit_m_t'(M_MIN);
      end else begin
        metric_d[lane] = jh_vit_m_t'(scaled);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_valid_q  <= 1'b0;
      metric_stream_q <= '0;
      metric_q        <= '0;
    end else begin
      metric_valid_q <= partial_valid_q && !clear_i;
      if (partial_valid_q) begin
        metric_stream_q <= partial_stream_q;
        metric_q        <= metric_d;
      end
    end
  end

  assign valid_o  = metric_valid_q;
  assign stream_o = metric_stream_q;
  assign metric_o = metric_q;

  `JH_ASSERT_KNOWN(a_valid_known, clk_i, rst_ni, valid_o)
  `JH_ASSERT_NEVER(a_seen_range, clk_i, rst_ni, seen_q > LOOK_W'(LOOK))
  `JH_ASSERT_NEVER(a_tail_collision, clk_i, rst_ni, ready && (tail_owed_q != '0))
  `JH_ASSERT_NEVER(a_tail_owed, clk_i, rst_ni, tail_now && (tail_owed_q != '0))

endmodule
