// Parameter set shadow and active copy

module jh_regs_pset
  import jh_pkg::*;
#(
    localparam int unsigned WORD_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Shadow word access
    input  logic                    write_i,
    input  logic [      WORD_W-1:0] word_i,
    input  logic [  APB_DATA_W-1:0] write_data_i,
    input  logic [APB_DATA_W/8-1:0] strobe_i,
    output logic [  APB_DATA_W-1:0] shadow_word_o,
    output logic [  APB_DATA_W-1:0] active_word_o,

    // Commit
    input  logic     commit_i,
    output jh_pset_t active_o
);

  `include "jh_assert.svh"

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned STROBES = APB_DATA_W / BYTE_W;
  localparam int unsigned FIR_WORDS = FIR_TAPS / 2;
  localparam int unsigned BIAS_W = 4;
  localparam int unsigned HALF_W = APB_DATA_W / 2;

  // Word indices of the set window
  typedef enum logic [WORD_W-1:0] {
    WORD_FRAMING   = 5'd0,
    WORD_PRIMARY   = 5'd1,
    WORD_SECONDARY = 5'd2,
    WORD_OFFSETS   = 5'd3,
    WORD_TARGET    = 5'd4,
    WORD_LOOPS     = 5'd5,
    WORD_TIMING    = 5'd6,
    WORD_DETECTOR  = 5'd7,
    WORD_CODE      = 5'd8,
    WORD_BIAS      = 5'd9,
    WORD_FIR       = 5'd10,
    WORD_LOCK      = 5'd18
  } word_e;

  localparam int unsigned WORDS = int'(WORD_LOCK) + 1;

  // Reset values of every set
  function automatic jh_pset_t reset_value();
    jh_pset_t value;
    value                     = '0;
    value.preamble_bits       = 12'd320;
    value.split_preamble_bits = 8'd64;
    value.postamble_bits      = 8'd32;
    value.mark_primary        = 24'h00F791;
    value.mark_secondary      = 24'h00F748;
    value.mark_len            = 5'd16;
    value.secondary_offset    = 16'd17664;
    value.mark_tolerance      = 3'd2;
    value.search_window       = 12'd64;
    value.target[0]           = 7'd16;
    value.target[1]           = 7'd32;
    value.target[2]           = 7'd16;
    value.fir_init[7]         = 10'd128;
    value.lms_shift           = 4'd3;
    value.gain_shift          = 4'd6;
    value.baseline_shift      = 4'd6;
    value.ta_threshold        = 6'd24;
    value.ta_hold             = 8'd64;
    value.ta_run              = 2'd2;
    value.timing_kp_acq       = 4'd2;
    value.timing_ki_acq       = 4'd7;
    value.timing_kp_track     = 4'd4;
    value.timing_ki_track     = 4'd9;
    value.plant_delay         = 3'd4;
    value.timing_freq_limit   = 12'd512;
    value.timing_lock_threshold = 8'd128;
    value.timing_lock_window  = 4'd8;
    value.event_enable        = 8'hFF;
    value.long_filter_off     = 4'd8;
    value.min_sum_offset      = 3'd1;
    value.max_iterations      = 4'd12;
    value.stall_iterations    = 4'd3;
    value.rs_parity           = 7'd40;
    value.erase_policy        = ERASE_BOTH;
    value.erase_cap           = 7'd24;
    return value;
  endfunction

  localparam jh_pset_t RESET_VALUE = reset_value();

  // Pack one word of a set
  function automatic logic [APB_DATA_W-1:0] pack_word(jh_pset_t set, logic [WORD_W-1:0] word);
    logic [APB_DATA_W-1:0] data;
    data = '0;
    case (word)
      WORD_FRAMING: begin
        data[11:0]  = set.preamble_bits;
        data[23:16] = set.split_preamble_bits;
        data[31:24] = set.postamble_bits;
      end
      WORD_PRIMARY: begin
        data[23:0]  = set.mark_primary;
        data[28:24] = set.mark_len;
      end
      WORD_SECONDARY: begin
        data[23:0]  = set.mark_secondary;
        data[26:24] = set.mark_tolerance;
      end
      WORD_OFFSETS: begin
        data[15:0]  = set.secondary_offset;
        data[27:16] = set.search_window;
      end
      WORD_TARGET: begin
        for (int unsigned tap = 0; tap < 4; tap++) begin
          data[BYTE_W*tap+:TARGET_W] = set.target[tap];
        end
      end
      WORD_LOOPS: begin
        data[6:0]   = set.target[4];
        data[11:8]  = set.lms_shift;
        data[15:12] = set.gain_shift;
        data[19:16] = set.baseline_shift;
        data[22:20] = set.plant_delay;
        data[29:24] = set.ta_threshold;
      end
      WORD_TIMING: begin
        data[7:0]   = set.ta_hold;
        data[11:8]  = set.timing_kp_acq;
        data[15:12] = set.timing_ki_acq;
        data[19:16] = set.timing_kp_track;
        data[23:20] = set.timing_ki_track;
        data[25:24] = set.ta_run;
      end
      WORD_DETECTOR: begin
        data[3:0]   = set.vit_a;
        data[7:4]   = set.vit_b;
        data[15:12] = set.long_filter_off;
        data[18:16] = set.min_sum_offset;
        data[23:20] = set.max_iterations;
        data[27:24] = set.stall_iterations;
      end
      WORD_CODE: begin
        data[7:0]   = set.event_enable;
        data[14:8]  = set.rs_parity;
        data[17:16] = set.erase_policy;
        data[30:24] = set.erase_cap;
      end
      WORD_BIAS: begin
        for (int unsigned event_index = 0; event_index < EVENT_FILTERS; event_index++) begin
          data[BIAS_W*event_index+:BIAS_W] = set.event_bias[event_index];
        end
      end
      WORD_LOCK: begin
        data[11:0]  = set.timing_freq_limit;
        data[23:16] = set.timing_lock_threshold;
        data[27:24] = set.timing_lock_window;
      end
      default: begin
        for (int unsigned pair = 0; pair < FIR_WORDS; pair++) begin
          if (word == WORD_W'(WORD_FIR + pair)) begin
            data[0+:FIR_COEF_W]      = set.fir_init[2*pair];
            data[HALF_W+:FIR_COEF_W] = set.fir_init[2*pair+1];
          end
        end
      end
    endcase
    return data;
  endfunction

  // Unpack one word into a set
  function automatic jh_pset_t unpack_word(jh_pset_t set, logic [WORD_W-1:0] word,
                                           logic [APB_DATA_W-1:0] data);
    jh_pset_t result;
    result = set;
    case (word)
      WORD_FRAMING: begin
        result.preamble_bits       = data[11:0];
        result.split_preamble_bits = data[23:16];
        result.postamble_bits      = data[31:24];
      end
      WORD_PRIMARY: begin
        result.mark_primary = data[23:0];
        result.mark_len     = data[28:24];
      end
      WORD_SECONDARY: begin
        result.mark_secondary = data[23:0];
        result.mark_tolerance = data[26:24];
      end
      WORD_OFFSETS: begin
        result.secondary_offset = data[15:0];
        result.search_window    = data[27:16];
      end
      WORD_TARGET: begin
        for (int unsigned tap = 0; tap < 4; tap++) begin
          result.target[tap] = data[BYTE_W*tap+:TARGET_W];
        end
      end
      WORD_LOOPS: begin
        result.target[4]      = data[6:0];
        result.lms_shift      = data[11:8];
        result.gain_shift     = data[15:12];
        result.baseline_shift = data[19:16];
        result.plant_delay    = data[22:20];
        result.ta_threshold   = data[29:24];
      end
      WORD_TIMING: begin
        result.ta_hold         = data[7:0];
        result.timing_kp_acq   = data[11:8];
        result.timing_ki_acq   = data[15:12];
        result.timing_kp_track = data[19:16];
        result.timing_ki_track = data[23:20];
        result.ta_run          = data[25:24];
      end
      WORD_DETECTOR: begin
        result.vit_a            = data[3:0];
        result.vit_b            = data[7:4];
        result.long_filter_off  = data[15:12];
        result.min_sum_offset   = data[18:16];
        result.max_iterations   = data[23:20];
        result.stall_iterations = data[27:24];
      end
      WORD_CODE: begin
        result.event_enable = data[7:0];
        result.rs_parity    = data[14:8];
        result.erase_policy = jh_erase_policy_e'(data[17:16]);
        result.erase_cap    = data[30:24];
      end
      WORD_BIAS: begin
        for (int unsigned event_index = 0; event_index < EVENT_FILTERS; event_index++) begin
          result.event_bias[event_index] = data[BIAS_W*event_index+:BIAS_W];
        end
      end
      WORD_LOCK: begin
        result.timing_freq_limit     = data[11:0];
        result.timing_lock_threshold = data[23:16];
        result.timing_lock_window    = data[27:24];
      end
      default: begin
        for (int unsigned pair = 0; pair < FIR_WORDS; pair++) begin
          if (word == WORD_W'(WORD_FIR + pair)) begin
            result.fir_init[2*pair]   = data[0+:FIR_COEF_W];
            result.fir_init[2*pair+1] = data[HALF_W+:FIR_COEF_W];
          end
        end
      end
    endcase
    return result;
  endfunction

  // Use an odd or oversized rs_parity as min(rs_parity with bit 0 cleared, 64)
  function automatic jh_pset_t legal_set(jh_pset_t set);
    jh_pset_t                   result;
    logic     [RS_PARITY_W-1:0] parity;
    result = set;
    parity = set.rs_parity & ~RS_PARITY_W'(1);
    result.rs_parity = (parity > RS_PARITY_W'(RS_PARITY_MAX)) ? RS_PARITY_W'(RS_PARITY_MAX) : parity;
    return result;
  endfunction

  jh_pset_t                  shadow_d;
  jh_pset_t                  shadow_q;
  jh_pset_t                  active_q;
  logic     [APB_DATA_W-1:0] merged;

  // Merge the strobed bytes into the old word
  always_comb begin
    merged = pack_word(shadow_q, word_i);
    for (int unsigned lane = 0; lane < STROBES; lane++) begin
      if (strobe_i[lane]) begin
        merged[BYTE_W*lane+:BYTE_W] = write_data_i[BYTE_W*lane+:BYTE_W];
      end
    end
    shadow_d = write_i ? unpack_word(shadow_q, word_i, merged) : shadow_q;
  end

  // Copy the shadow as it stood before this clock's write, with its legal rs_parity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= RESET_VALUE;
      active_q <= RESET_VALUE;
    end else begin
      shadow_q <= shadow_d;
      if (commit_i) begin
        active_q <= legal_set(shadow_q);
      end
    end
  end

  assign shadow_word_o = pack_word(shadow_q, word_i);
  assign active_word_o = pack_word(active_q, word_i);
  assign active_o      = active_q;

  `JH_ASSERT(word_in_window, clk_i, rst_ni, !write_i || (word_i < WORD_W'(WORDS)))
  `JH_ASSERT_KNOWN(active_known, clk_i, rst_ni, active_q)
  `JH_ASSERT(active_parity_legal, clk_i, rst_ni,
             !active_q.rs_parity[0] && (active_q.rs_parity <= RS_PARITY_W'(RS_PARITY_MAX)))

endmodule
