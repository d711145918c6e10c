// Jinghu-RDC shared types

package jh_pkg;

  // Builds
  typedef enum logic [1:0] {
    BUILD_LARGE = 2'd0,
    BUILD_SMALL = 2'd1,
    BUILD_PROOF = 2'd2
  } jh_build_e;

  // Per-build counts
  function automatic int unsigned lanes(jh_build_e build);
    return (build == BUILD_LARGE) ? 8 : 4;
  endfunction

  function automatic int unsigned siso_lanes(jh_build_e build);
    return (build == BUILD_LARGE) ? 32 : 16;
  endfunction

  function automatic int unsigned dec_rows(jh_build_e build);
    return (build == BUILD_LARGE) ? 256 : 128;
  endfunction

  // Clocks from an equalized block to its early decisions
  function automatic int unsigned early_latency(jh_build_e build);
    return (build == BUILD_LARGE) ? 23 : 20;
  endfunction

  function automatic int unsigned slots(jh_build_e build);
    return (build == BUILD_PROOF) ? 2 : 6;
  endfunction

  function automatic int unsigned entries(jh_build_e build);
    return (build == BUILD_PROOF) ? 2 : 8;
  endfunction

  localparam int unsigned MAX_LANES = 8;
  localparam int unsigned MAX_SLOTS = 6;
  localparam int unsigned MAX_ENTRIES = 8;
  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ENTRY_W = 3;
  localparam int unsigned CTX_W = 1;

  // Sample path widths
  localparam int unsigned ADC_W = 6;
  localparam int unsigned EQ_W = 8;
  localparam int unsigned READ_COUNT_MAX = 4;
  localparam int unsigned SUM_W = EQ_W + $clog2(READ_COUNT_MAX);
  localparam int unsigned READ_COUNT_W = $clog2(READ_COUNT_MAX + 1);
  localparam int unsigned PI_W = 7;
  localparam int unsigned FIR_TAPS = 16;
  localparam int unsigned FIR_COEF_W = 10;
  localparam int unsigned TARGET_TAPS = 5;
  localparam int unsigned TARGET_W = 7;

  // Soft values
  localparam int unsigned LS_W = 6;
  localparam int unsigned MSG_W = 6;
  localparam int unsigned LD_W = 8;
  localparam int unsigned POST_W = 9;

  // Sector format
  localparam int unsigned DATA_BYTES = 4096;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned BEATS = DATA_BYTES * 8 / DATA_W;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned LBA_W = 48;
  localparam int unsigned LBA_TAG_W = 16;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned SYM_W = 12;
  localparam int unsigned USER_SYMS = 2734;
  localparam int unsigned MOD_WORD_W = 16;
  localparam int unsigned MOD_WORDS = 2051;
  localparam int unsigned SUPERBLOCKS = 9;
  localparam int unsigned SUPERBLOCK_WORDS = 228;
  localparam int unsigned MOD_BITS = 32960;
  localparam int unsigned RS_K = 2747;
  localparam int unsigned RS_PARITY_MAX = 64;
  localparam int unsigned RS_PARITY_W = 7;
  localparam int unsigned RS_N_MAX = RS_K + RS_PARITY_MAX;
  localparam int unsigned CW_BITS = 35328;
  localparam int unsigned INFO_BITS = 33792;
  localparam int unsigned PARITY_BITS = 1536;
  localparam int unsigned GROUP_BITS = 256;
  localparam int unsigned GROUPS = 138;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned MARK_MAX = 24;
  localparam int unsigned MARK_LEN_W = 5;

  // Iterations and tags
  localparam int unsigned MAX_ITER = 12;
  localparam int unsigned ITER_W = 4;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned PSETS = 4;
  localparam int unsigned PSET_W = 2;
  localparam int unsigned EVENTS = 17;

  // Bus widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned STATUS_W = 128;

  // Status records a soft reset can leave owed, two queued and the closed packet's
  localparam int unsigned STATUS_OWED_W = 2;

  typedef logic [TAG_W-1:0] jh_tag_t;
  typedef logic [INDEX_W-1:0] jh_index_t;
  typedef logic [ITER_W-1:0] jh_iter_t;
  typedef logic [PSET_W-1:0] jh_pset_id_t;
  typedef logic [SLOT_W-1:0] jh_slot_t;
  typedef logic [ENTRY_W-1:0] jh_entry_t;
  typedef logic [CTX_W-1:0] jh_ctx_t;
  typedef logic signed [EQ_W-1:0] jh_eq_t;
  typedef logic signed [ADC_W-1:0] jh_adc_t;

  typedef enum logic {
    OP_READ  = 1'b0,
    OP_WRITE = 1'b1
  } jh_op_e;

  // Sector descriptor from the formatter
  typedef struct packed {
    jh_op_e              op;
    logic [LBA_W-1:0]    lba;
    jh_pset_id_t         pset;
    logic                combine;
    logic                extended;
    logic                split;
    jh_index_t           split_bit;
  } jh_desc_t;

  // Sector completion codes
  typedef enum logic [3:0] {
    SC_OK          = 4'd0,
    SC_FAILED      = 4'd1,
    SC_OVERRUN     = 4'd2,
    SC_SYNC_MISSED = 4'd3,
    SC_ABORTED     = 4'd4,
    SC_FLUSHED     = 4'd5,
    SC_MEM_ERROR   = 4'd6,
    SC_WRITTEN     = 4'd8,
    SC_UNDERRUN    = 4'd9,
    SC_WRITE_ERROR = 4'd10
  } jh_code_e;

  typedef enum logic [1:0] {
    CAUSE_NONE = 2'd0,
    CAUSE_RS   = 2'd1,
    CAUSE_CRC  = 2'd2,
    CAUSE_LBA  = 2'd3
  } jh_cause_e;

  typedef enum logic [1:0] {
    EXIT_CLEAN     = 2'd0,
    EXIT_CONVERGED = 2'd1,
    EXIT_STALLED   = 2'd2,
    EXIT_STOPPED   = 2'd3
  } jh_exit_e;

  // Per-sector status record on the status stream. timing_lost leads so that the fields below
  // keep their bit positions.
  typedef struct packed {
    logic                   timing_lost;
    jh_tag_t                tag;
    logic [LBA_W-1:0]       lba;
    jh_pset_id_t            pset;
    jh_code_e               code;
    jh_cause_e              cause;
    jh_exit_e               exit_reason;
    logic                   budget_hit;
    logic                   secondary_sync;
    logic                   asperity;
    logic                   memory_corrected;
    logic [1:0]             reads;
    jh_iter_t               iterations;
    logic [5:0]             rs_errors;
    logic [RS_PARITY_W-1:0] rs_erasures;
    logic [10:0]            unsatisfied;
  } jh_status_t;

  localparam int unsigned STATUS_BITS = $bits(jh_status_t);

  // Status to the formatter
  typedef struct packed {
    logic     timing_lost;
    jh_tag_t  tag;
    jh_op_e   op;
    jh_code_e code;
    logic     held;
  } jh_fmt_status_t;

  typedef enum logic [2:0] {
    OWN_FREE  = 3'd0,
    OWN_FE    = 3'd1,
    OWN_SISO  = 3'd2,
    OWN_DEC   = 3'd3,
    OWN_RS    = 3'd4,
    OWN_HELD  = 3'd5,
    OWN_MERGE = 3'd6
  } jh_owner_e;

  typedef enum logic [1:0] {
    ERASE_OFF       = 2'd0,
    ERASE_CHECKS    = 2'd1,
    ERASE_ASPERITY  = 2'd2,
    ERASE_BOTH      = 2'd3
  } jh_erase_policy_e;

  localparam int unsigned EVENT_FILTERS = 8;

  // One parameter set
  typedef struct packed {
    // timing lock
    logic [11:0]                                     timing_freq_limit;
    logic [7:0]                                      timing_lock_threshold;
    logic [3:0]                                      timing_lock_window;
    // write framing
    logic [11:0]                                     preamble_bits;
    logic [7:0]                                      split_preamble_bits;
    logic [7:0]                                      postamble_bits;
    logic [MARK_MAX-1:0]                             mark_primary;
    logic [MARK_MAX-1:0]                             mark_secondary;
    logic [MARK_LEN_W-1:0]                           mark_len;
    jh_index_t                                       secondary_offset;
    logic [2:0]                                      mark_tolerance;
    logic [11:0]                                     search_window;
    // equalizer and loops
    logic [TARGET_TAPS-1:0][TARGET_W-1:0]            target;
    logic [FIR_TAPS-1:0][FIR_COEF_W-1:0]             fir_init;
    logic [3:0]                                      lms_shift;
    logic [3:0]                                      gain_shift;
    logic [3:0]                                      baseline_shift;
    logic [5:0]                                      ta_threshold;
    logic [7:0]                                      ta_hold;
    logic [1:0]                                      ta_run;
    logic [3:0]                                      timing_kp_acq;
    logic [3:0]                                      timing_ki_acq;
    logic [3:0]                                      timing_kp_track;
    logic [3:0]                                      timing_ki_track;
    logic [2:0]                                      plant_delay;
    // detector
    logic signed [3:0]                               vit_a;
    logic signed [3:0]                               vit_b;
    logic [EVENT_FILTERS-1:0]                        event_enable;
    logic [EVENT_FILTERS-1:0][3:0]                   event_bias;
    logic [ITER_W-1:0]                               long_filter_off;
    // decoder
    logic [2:0]                                      min_sum_offset;
    jh_iter_t                                        max_iterations;
    logic [3:0]                                      stall_iterations;
    // RS and erasures
    logic [RS_PARITY_W-1:0]                          rs_parity;
    jh_erase_policy_e                                erase_policy;
    logic [RS_PARITY_W-1:0]                          erase_cap;
  } jh_pset_t;

  // Datapath control from the registers
  typedef struct packed {
    logic read_enable;
    logic write_enable;
    logic soft_reset;
    logic rearm;
    logic release_held;
  } jh_ctrl_t;

  // Event pulses for statistics and interrupts
  typedef enum int unsigned {
    EV_READ_DONE     = 0,
    EV_READ_FAILED   = 1,
    EV_OVERRUN       = 2,
    EV_SYNC_MISSED   = 3,
    EV_ASPERITY      = 4,
    EV_WRITE_DONE    = 5,
    EV_UNDERRUN      = 6,
    EV_WRITE_ERROR   = 7,
    EV_FLUSHED       = 8,
    EV_SECDED_SINGLE = 9,
    EV_SECDED_DOUBLE = 10,
    EV_GATE_ERROR    = 11,
    EV_FORCED_STOP   = 12,
    EV_STALLED       = 13,
    EV_CORRECTED     = 14,
    EV_COMMIT_DONE   = 15,
    EV_TIMING_LOST   = 16
  } jh_event_e;

  // Read sector context at gate rise
  typedef struct packed {
    jh_tag_t          tag;
    logic [LBA_W-1:0] lba;
    jh_pset_id_t      pset;
    logic             combine;
    logic             extended;
    logic             split;
    jh_index_t        split_bit;
  } jh_read_sector_t;

  // Write sector context at gate rise
  typedef struct packed {
    jh_tag_t          tag;
    logic [LBA_W-1:0] lba;
    jh_pset_id_t      pset;
    logic             split;
    jh_index_t        split_bit;
  } jh_write_sector_t;

  // Sync search result for one fragment
  typedef struct packed {
    logic      found_primary;
    logic      found_secondary;
    logic      missed;
    jh_index_t origin;
  } jh_sync_t;

  // Front-end sector summary at the last bit
  typedef struct packed {
    jh_tag_t  tag;
    jh_slot_t slot;
    jh_entry_t entry;
    logic     clean;
    logic     sync_missed;
    logic     secondary_sync;
    logic     asperity;
    logic     aborted;
  } jh_arrival_t;

  // SISO pass command
  typedef struct packed {
    jh_slot_t    slot;
    jh_ctx_t     llr_context;
    jh_pset_id_t pset;
    jh_iter_t    iteration;
  } jh_siso_cmd_t;

  // Decoder pass command
  typedef struct packed {
    jh_ctx_t     llr_context;
    jh_entry_t   entry;
    jh_pset_id_t pset;
    jh_iter_t    iteration;
    logic        first;
    logic        final_pass;
  } jh_dec_cmd_t;

  // Decoder pass result
  typedef struct packed {
    logic        converged;
    logic        stalled;
    logic [10:0] unsatisfied;
  } jh_dec_result_t;

  // Sector hand-off to the RS decoder. New fields lead so that the fields below keep their bit
  // positions.
  typedef struct packed {
    logic             timing_lost;
    logic             memory_corrected;
    jh_tag_t          tag;
    logic [LBA_W-1:0] lba;
    jh_pset_id_t      pset;
    jh_entry_t        entry;
    logic             stored;
    jh_code_e         code;
    jh_exit_e         exit_reason;
    logic             budget_hit;
    jh_iter_t         iterations;
    logic [10:0]      unsatisfied;
    logic             secondary_sync;
    logic             asperity;
    logic [1:0]       reads;
  } jh_release_t;

  // SECDED over 64 data bits
  localparam int unsigned SECDED_DATA_W = 64;
  localparam int unsigned SECDED_CHECK_W = 8;

  typedef logic [SECDED_DATA_W-1:0][SECDED_CHECK_W-1:0] jh_secded_matrix_t;

  // Build Hsiao columns of weight three, then five
  function automatic jh_secded_matrix_t secded_matrix();
    jh_secded_matrix_t matrix;
    int unsigned count;
    matrix = '0;
    count = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < 256; value++) begin
        if ($countones(value) == weight && count < SECDED_DATA_W) begin
          matrix[count] = SECDED_CHECK_W'(value);
          count++;
        end
      end
    end
    return matrix;
  endfunction

  localparam jh_secded_matrix_t SECDED_H = secded_matrix();

  typedef struct packed {
    logic [SECDED_DATA_W-1:0] data;
    logic                     corrected;
    logic                     uncorrectable;
  } jh_secded_result_t;

  function automatic logic [SECDED_CHECK_W-1:0] secded_check(
      logic [SECDED_DATA_W-1:0] data);
    logic [SECDED_CHECK_W-1:0] check;
    check = '0;
    for (int unsigned index = 0; index < SECDED_DATA_W; index++) begin
      check ^= data[index] ? SECDED_H[index] : '0;
    end
    return check;
  endfunction

  // Correct one flipped bit and flag two
  function automatic jh_secded_result_t secded_decode(
      logic [SECDED_DATA_W-1:0] data, logic [SECDED_CHECK_W-1:0] check);
    jh_secded_result_t result;
    logic [SECDED_CHECK_W-1:0] syndrome;
    syndrome = secded_check(data) ^ check;
    result.data = data;
    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    if (syndrome != '0) begin
      if (^syndrome) begin
        // An odd syndrome that names no column is three or more flips
        result.corrected = ($countones(syndrome) == 1);
        for (int unsigned index = 0; index < SECDED_DATA_W; index++) begin
          if (SECDED_H[index] == syndrome) begin
            result.data[index] = ~data[index];
            result.corrected = 1'b1;
          end
        end
        result.uncorrectable = ~result.corrected;
      end else begin
        result.uncorrectable = 1'b1;
      end
    end
    return result;
  endfunction

endpackage
