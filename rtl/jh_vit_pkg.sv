// Viterbi detector constants and types

package jh_vit_pkg;

  // Trellis
  localparam int unsigned STATE_BITS = 4;
  localparam int unsigned STATES = 1 << STATE_BITS;
  localparam int unsigned RADIX = 4;
  localparam int unsigned STEP_BITS = 2;
  localparam int unsigned TAIL_LAGS = STATE_BITS;

  // Whitening (16, a, b) and matched filter
  localparam int unsigned WHITEN_TAPS = 3;
  localparam int unsigned WHITEN_SHIFT = 4;
  localparam int unsigned MF_TAPS = 7;
  localparam int unsigned SAMPLE_TAPS = MF_TAPS + WHITEN_TAPS - 1;
  localparam int unsigned METRIC_SHIFT = 8;

  // Arithmetic widths
  localparam int unsigned H_W = 13;
  localparam int unsigned F_W = 18;
  localparam int unsigned MF_W = 28;
  localparam int unsigned R_W = 26;
  localparam int unsigned M_W = 18;
  localparam int unsigned C_W = 18;
  localparam int unsigned Q_W = 20;
  localparam int unsigned K_W = 21;
  localparam int unsigned BM_W = 22;
  localparam int unsigned PM_W = 25;
  localparam int signed M_MAX = (1 <<< (M_W - 1)) - 1;
  localparam int signed M_MIN = -(1 <<< (M_W - 1));

  typedef logic signed [M_W-1:0] jh_vit_m_t;
  typedef logic signed [C_W-1:0] jh_vit_c_t;
  typedef logic signed [Q_W-1:0] jh_vit_q_t;
  typedef logic signed [K_W-1:0] jh_vit_k_t;
  typedef logic signed [BM_W-1:0] jh_vit_bm_t;
  typedef jh_vit_k_t [STATES-1:0][RADIX-1:0] jh_vit_k_table_t;
  typedef jh_vit_bm_t [STATES-1:0][RADIX-1:0] jh_vit_bm_table_t;
  typedef logic [PM_W-1:0] jh_vit_pm_t;
  typedef logic [STATE_BITS-1:0] jh_vit_state_t;

  // Final windows: 32 warm-up, 64 decided, 32 tail
  localparam int unsigned WIN_DATA = 64;
  localparam int unsigned WIN_WARM = 32;
  localparam int unsigned WIN_TAIL = 32;
  localparam int unsigned WIN_SPAN = WIN_WARM + WIN_DATA + WIN_TAIL;
  localparam int unsigned WIN_STEPS = WIN_SPAN / STEP_BITS;
  localparam int unsigned WIN_FIRST_DATA_STEP = WIN_WARM / STEP_BITS;
  localparam int unsigned WIN_LAST_DATA_STEP = (WIN_WARM + WIN_DATA) / STEP_BITS - 1;

  // Early windows: 16 warm-up, L decided, 8 tail
  localparam int unsigned EARLY_WARM = 16;
  localparam int unsigned EARLY_TAIL = 8;

  // Streams in flight: a draining read, both fragments of a split read, and a spare
  localparam int unsigned STREAMS = 4;
  localparam int unsigned STREAM_W = $clog2(STREAMS);
  typedef logic [STREAM_W-1:0] jh_vit_stream_t;

  // Block columns of the code
  localparam int unsigned COLUMN_W = 8;

  // Stream positions and block counts
  localparam int unsigned POS_W = 20;
  typedef logic [POS_W-1:0] jh_vit_pos_t;

  // Predecessor j of state s, and the state between them
  function automatic int unsigned previous_state(int unsigned next, int unsigned j);
    return RADIX * (next % RADIX) + j;
  endfunction

  function automatic int unsigned middle_state(int unsigned next, int unsigned j);
    return 8 * ((next >> 2) % 2) + 2 * (next % RADIX) + (j / 2);
  endfunction

  // Branch metrics of one radix-4 step: x[p] M[p] + x[p+1] M[p+1] + K[s'][j]
  function automatic jh_vit_bm_table_t branch_metrics(jh_vit_m_t metric0, jh_vit_m_t metric1,
                                                      jh_vit_k_table_t k);
    jh_vit_bm_table_t bm;
    for (int next = 0; next < STATES; next++) begin
      jh_vit_bm_t signal;
      signal = next[2] ? jh_vit_bm_t'(metric0) : -jh_vit_bm_t'(metric0);
      signal += next[3] ? jh_vit_bm_t'(metric1) : -jh_vit_bm_t'(metric1);
      for (int j = 0; j < RADIX; j++) begin
        bm[next][j] = signal + jh_vit_bm_t'(k[next][j]);
      end
    end
    return bm;
  endfunction

  // Modulo compare of path metrics, a >= b
  function automatic logic pm_ge(jh_vit_pm_t a, jh_vit_pm_t b);
    jh_vit_pm_t difference;
    difference = a - b;
    return ~difference[PM_W-1];
  endfunction

endpackage
