// SISO detector types and event table

package jh_siso_pkg;

  import jh_pkg::*;
  import jh_code_main_pkg::PAIRS_FULL;
  import jh_code_main_pkg::GROUPS_FULL;
  import jh_code_main_pkg::PAIR_OFFSET;

  // Events
  localparam int unsigned EVENT_SPAN = 6;
  localparam int unsigned SHORT_EVENTS = 4;

  typedef logic [EVENT_SPAN-1:0] jh_event_mask_t;

  localparam int unsigned EVENT_LEN[EVENT_FILTERS] = '{1, 2, 3, 3, 4, 5, 6, 5};

  // Bit k set where the event flips position j+k
  localparam jh_event_mask_t EVENT_FLIP[EVENT_FILTERS] = '{
      6'b000001,
      6'b000011,
      6'b000111,
      6'b000101,
      6'b001111,
      6'b011111,
      6'b111111,
      6'b011011
  };

  // Bit k set where the event's sign is -1
  localparam jh_event_mask_t EVENT_NEG[EVENT_FILTERS] = '{
      6'b000000,
      6'b000010,
      6'b000010,
      6'b000000,
      6'b001010,
      6'b001010,
      6'b101010,
      6'b010010
  };

  // Datapath widths
  localparam int unsigned Y_W = 10;
  localparam int unsigned RESIDUAL_W = 12;
  localparam int unsigned PRODUCT_W = 18;
  localparam int unsigned MATCHED_W = 21;
  localparam int unsigned FILTER_W = 23;
  localparam int unsigned ENERGY_W = 23;
  localparam int unsigned CHANNEL_W = 24;
  // Scale the channel term by 1/64, which suits targets whose taps sum to about 64
  localparam int unsigned CHANNEL_SHIFT = 6;
  localparam int unsigned PRIOR_COST_W = 9;
  localparam int unsigned BIAS_W = 4;
  localparam int unsigned BIAS_COST_W = 7;
  localparam int unsigned COST_W = 20;
  localparam int unsigned LLR_W = 8;
  localparam int signed LLR_MAX = 127;
  localparam int signed LS_MAX = 31;
  // Mark a missing candidate with a cost that no event reaches
  localparam logic signed [COST_W-1:0] COST_NONE = {1'b0, {(COST_W - 1) {1'b1}}};

  typedef logic signed [SUM_W-1:0] jh_sample_t;
  typedef logic signed [TARGET_W-1:0] jh_tap_t;
  typedef logic signed [Y_W-1:0] jh_expected_t;
  typedef logic signed [RESIDUAL_W-1:0] jh_residual_t;
  typedef logic signed [PRODUCT_W-1:0] jh_product_t;
  typedef logic signed [MATCHED_W-1:0] jh_matched_t;
  typedef logic signed [FILTER_W-1:0] jh_filter_t;
  typedef logic signed [ENERGY_W-1:0] jh_energy_t;
  typedef logic signed [CHANNEL_W-1:0] jh_channel_t;
  typedef logic signed [COST_W-1:0] jh_cost_t;
  typedef logic signed [LS_W-1:0] jh_extrinsic_t;

  // Frame layout
  localparam int unsigned TAIL_BITS = TARGET_TAPS - 1;
  localparam int unsigned FRAME_FIXED = CW_BITS + TAIL_BITS;
  localparam int unsigned PAD_K_BASE = RS_K;
  localparam int unsigned INFO_PER_FULL = GROUP_BITS - 2 * PAIRS_FULL;
  localparam int unsigned INFO_PER_SHORT = GROUP_BITS - 2 * (PAIRS_FULL - 1);
  localparam int unsigned INFO_FULL_BITS = GROUPS_FULL * INFO_PER_FULL;
  localparam int unsigned PARITY_CODES = 1 << RS_PARITY_W;

  // Padded pass length of the loop schedule
  function automatic int unsigned pass_budget(jh_build_e build);
    return (build == BUILD_LARGE) ? 1150 : 2300;
  endfunction

  // Pipeline lags in positions
  localparam int unsigned MATCHED_LAG = TARGET_TAPS - 1;
  localparam int unsigned EVENT_LAG = MATCHED_LAG + EVENT_SPAN - 1;
  localparam int unsigned LLR_LAG = EVENT_LAG + EVENT_SPAN;
  localparam int unsigned COST_HISTORY = 2 * EVENT_SPAN;

  // Per-position class
  typedef struct packed {
    logic                    bit_value;
    logic                    free;
    logic                    erased;
    logic                    fixed;
    logic [READ_COUNT_W-1:0] count;
    logic signed [LS_W-1:0]  prior;
  } jh_siso_lane_t;

  // Pass constants taken at command time
  typedef struct packed {
    logic [TARGET_TAPS-1:0][TARGET_W-1:0] target;
    logic [EVENT_FILTERS-1:0]             enable;
    logic [EVENT_FILTERS-1:0][BIAS_W-1:0] bias;
    logic                                 prior_zero;
    logic [MARK_MAX-1:0]                  mark_primary;
    logic [MARK_MAX-1:0]                  mark_secondary;
    jh_index_t                            primary_end;
    jh_index_t                            secondary_start;
    jh_index_t                            secondary_end;
    jh_index_t                            codeword_end;
    logic [MARK_LEN_W:0]                  mark_twice;
    logic [MARK_LEN_W-1:0]                mark_len;
    jh_index_t                            pad_start;
  } jh_siso_pass_t;

  // Written position of one info bit
  function automatic int unsigned info_position(int unsigned info_index);
    int unsigned group;
    int unsigned rank;
    int unsigned pairs;
    int unsigned offset;
    if (info_index < INFO_FULL_BITS) begin
      group = info_index / INFO_PER_FULL;
      rank  = info_index % INFO_PER_FULL;
      pairs = PAIRS_FULL;
    end else begin
      group = GROUPS_FULL + (info_index - INFO_FULL_BITS) / INFO_PER_SHORT;
      rank  = (info_index - INFO_FULL_BITS) % INFO_PER_SHORT;
      pairs = PAIRS_FULL - 1;
    end
    offset = rank;
    for (int unsigned pair = 0; pair < PAIRS_FULL; pair++) begin
      if (pair < pairs && offset >= PAIR_OFFSET[pair]) begin
        offset += 2;
      end
    end
    return group * GROUP_BITS + offset;
  endfunction

  typedef jh_index_t [PARITY_CODES-1:0] jh_pad_table_t;

  // Written position of the first pad bit for every RS parity count
  function automatic jh_pad_table_t pad_table();
    jh_pad_table_t table_out;
    int unsigned   first_pad;
    for (int unsigned parity = 0; parity < PARITY_CODES; parity++) begin
      first_pad = SYM_W * (PAD_K_BASE + parity);
      if (first_pad < INFO_BITS) begin
        table_out[parity] = jh_index_t'(info_position(first_pad));
      end else begin
        table_out[parity] = jh_index_t'(CW_BITS);
      end
    end
    return table_out;
  endfunction

  localparam jh_pad_table_t PAD_START = pad_table();

endpackage
