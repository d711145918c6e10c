// Slot read lanes

module jh_sbuf_lanes
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned FIELD_W = SUM_W + READ_COUNT_W + 1,
    localparam int unsigned SAMPLE_DATA_W = FIELD_W * S,
    localparam int unsigned SAMPLE_CODES = (SAMPLE_DATA_W + SECDED_DATA_W - 1) / SECDED_DATA_W,
    localparam int unsigned SAMPLE_RAM_W = SAMPLE_DATA_W + SECDED_CHECK_W * SAMPLE_CODES,
    localparam int unsigned HARD_W = SECDED_DATA_W,
    localparam int unsigned HARD_RAM_W = HARD_W + SECDED_CHECK_W,
    localparam int unsigned LANE_W = $clog2(S),
    localparam int unsigned HARD_SHIFT_W = $clog2(2 * HARD_W)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Block in its RAM clock, as registered from the read port
    input logic                    read_i,
    input logic                    read_odd_i,
    input logic [      LANE_W-1:0] read_shift_i,
    input logic                    read_hard_i,
    input logic                    read_hard_odd_i,
    input logic [HARD_SHIFT_W-1:0] read_hard_shift_i,
    input jh_index_t               read_stream_i,
    input logic                    read_second_i,
    input logic                    read_seam_i,
    input logic                    read_ahead_i,
    input logic                    read_in_order_i,
    input logic                    read_hard_ahead_i,
    input logic                    read_hard_seam_i,
    input logic [      LANE_W-1:0] seam_lanes_i,
    input logic [      LANE_W-1:0] head_shift_i,
    input logic                    head_odd_i,
    input jh_index_t               head_stream_i,
    input logic [HARD_SHIFT_W-1:0] head_hard_shift_i,
    input logic                    seam_hard_ahead_i,

    // Second fragment's first words fetched at the pass start, for a seam in block 0 or 1
    input logic head_start_i,
    input logic head_load_i,
    input logic read_head_i,

    // Both banks of the read slot
    input logic [SAMPLE_RAM_W-1:0] sample_raw_i[2],
    input logic [  HARD_RAM_W-1:0] hard_raw_i  [2],

    // Layout and written extent of the read slot
    input logic      split_i,
    input logic      first_found_i,
    input logic      second_found_i,
    input jh_index_t first_end_i,
    input jh_index_t second_start_i,
    input jh_index_t sample_end_i,
    input jh_index_t hard_end_i,
    input logic      written_i,

    // Lanes two clocks after the read
    output logic                                read_valid_o,
    output logic      [S-1:0][       SUM_W-1:0] sample_o,
    output logic      [S-1:0][READ_COUNT_W-1:0] count_o,
    output logic      [S-1:0]                   asperity_o,
    output logic      [S-1:0]                   hard_o,

    // Any lane of the block in its RAM clock
    output logic corrected_o,
    output logic failed_o,
    output logic erased_o
);

  `include "jh_assert.svh"

  localparam int unsigned BANKS = 2;
  localparam int unsigned FIELD_SUM = 0;
  localparam int unsigned FIELD_COUNT = SUM_W;
  localparam int unsigned FIELD_ASPERITY = SUM_W + READ_COUNT_W;

  typedef logic [FIELD_W-1:0] field_t;
  typedef logic [SAMPLE_DATA_W-1:0] sample_word_t;

  typedef struct packed {
    field_t [S-1:0] fields;
    logic [S-1:0]   corrected;
    logic [S-1:0]   failed;
  } sample_decoded_t;

  // Decode a sample word, a field of a failed code flagged
  function automatic sample_decoded_t sample_decode(logic [SAMPLE_RAM_W-1:0] raw);
    sample_decoded_t decoded;
    sample_word_t data;
    logic [SAMPLE_CODES-1:0] code_corrected;
    logic [SAMPLE_CODES-1:0] code_failed;
    jh_secded_result_t result;
    data = '0;
    for (int unsigned code = 0; code < SAMPLE_CODES; code++) begin
      logic [SECDED_DATA_W-1:0] word;
      word = '0;
      for (int unsigned bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
        if (code * SECDED_DATA_W + bit_index < SAMPLE_DATA_W) begin
          word[bit_index] = raw[code*SECDED_DATA_W+bit_index];
        end
      end
      result = secded_decode(word, raw[SAMPLE_DATA_W+code*SECDED_CHECK_W+:SECDED_CHECK_W]);
      for (int unsigned bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
        if (code * SECDED_DATA_W + bit_index < SAMPLE_DATA_W) begin
          data[code*SECDED_DATA_W+bit_index] = result.data[bit_index];
        end
      end
      code_corrected[code] = result.corrected;
      code_failed[code] = result.uncorrectable;
    end
    for (int unsigned lane = 0; lane < S; lane++) begin
      logic corrected;
      logic failed;
      corrected = code_corrected[lane*FIELD_W/SECDED_DATA_W] |
          code_corrected[(lane*FIELD_W+FIELD_W-1)/SECDED_DATA_W];
      failed = code_failed[lane*FIELD_W/SECDED_DATA_W] |
          code_failed[(lane*FIELD_W+FIELD_W-1)/SECDED_DATA_W];
      decoded.fields[lane] = failed ? field_t'(1 << FIELD_ASPERITY) : data[lane*FIELD_W+:FIELD_W];
      decoded.corrected[lane] = corrected;
      decoded.failed[lane] = failed;
    end
    return decoded;
  endfunction

  // Correct the words of both banks and keep them for the next block
  sample_decoded_t sample_fresh   [BANKS];
  sample_decoded_t sample_held_q  [BANKS];
  sample_decoded_t head_q         [BANKS];
  logic            head_valid_q;
  logic            ahead_done_q;
  logic            hard_ahead_done_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_sample_decode
    assign sample_fresh[bank] = sample_decode(sample_raw_i[bank]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        sample_held_q[bank] <= '0;
        head_q[bank]        <= '0;
      end
      head_valid_q      <= 1'b0;
      ahead_done_q      <= 1'b0;
      hard_ahead_done_q <= 1'b0;
    end else begin
      if (read_i) begin
        for (int unsigned bank = 0; bank < BANKS; bank++) sample_held_q[bank] <= sample_fresh[bank];
      end

      // Keep the head words until the seam, and forget them at the next pass start
      if (head_load_i) begin
        for (int unsigned bank = 0; bank < BANKS; bank++) head_q[bank] <= sample_fresh[bank];
      end
      if (flush_i) head_valid_q <= 1'b0;
      else if (head_start_i) head_valid_q <= head_load_i;
      ahead_done_q      <= read_i && read_ahead_i;
      hard_ahead_done_q <= read_i && read_hard_ahead_i;
    end
  end

  // Word pairs of the block, the second fragment's pair only at the seam
  sample_decoded_t pair_first  [2];
  sample_decoded_t pair_second [2];
  logic            first_valid [2];
  logic            second_valid[2];

  always_comb begin
    logic held_first;
    logic ahead_valid;
    held_first = (read_seam_i && !read_head_i) || read_ahead_i;
    ahead_valid = read_in_order_i && ahead_done_q;
    pair_first[0] = held_first ? sample_held_q[read_odd_i] : sample_fresh[read_odd_i];
    first_valid[0] = !held_first || read_in_order_i;
    pair_first[1] = sample_fresh[!read_odd_i];
    first_valid[1] = 1'b1;
    for (int unsigned half = 0; half < 2; half++) begin
      logic parity;
      parity = head_odd_i ^ 1'(half);
      if (read_head_i) begin
        pair_second[half]  = head_q[parity];
        second_valid[half] = head_valid_q;
      end else begin
        pair_second[half]  = (parity == read_odd_i) ? sample_fresh[parity] : sample_held_q[parity];
        second_valid[half] = (parity == read_odd_i) || ahead_valid;
      end
    end
  end

  // Correct the hard window, or reuse the one read earlier
  logic [2*HARD_W-1:0] hard_window_q;
  logic [         1:0] hard_failed_q;
  logic [         1:0] hard_corrected_q;
  logic [2*HARD_W-1:0] hard_seam_q;
  logic [         1:0] hard_seam_failed_q;
  logic [         1:0] hard_seam_corrected_q;
  logic [2*HARD_W-1:0] hard_fresh;
  logic [         1:0] hard_fresh_failed;
  logic [         1:0] hard_fresh_corrected;
  logic [2*HARD_W-1:0] hard_window;
  logic [         1:0] hard_failed;
  logic [         1:0] hard_corrected;
  logic [2*HARD_W-1:0] seam_window;
  logic [         1:0] seam_failed;
  logic [         1:0] seam_corrected;
  logic                seam_valid;

  for (genvar half = 0; half < 2; half++) begin : g_hard_decode
    jh_secded_result_t result;
    logic [HARD_RAM_W-1:0] raw;
    assign raw = hard_raw_i[1'(half)^read_hard_odd_i];
    assign result = secded_decode(raw[HARD_W-1:0], raw[HARD_W+:SECDED_CHECK_W]);
    assign hard_fresh[half*HARD_W+:HARD_W] = result.data;
    assign hard_fresh_failed[half] = result.uncorrectable;
    assign hard_fresh_corrected[half] = result.corrected;
  end

  assign hard_window = read_hard_i ? hard_fresh : hard_window_q;
  assign hard_failed = read_hard_i ? hard_fresh_failed : hard_failed_q;
  assign hard_corrected = read_hard_i ? hard_fresh_corrected : hard_corrected_q;
  assign seam_window = seam_hard_ahead_i ? hard_seam_q : hard_fresh;
  assign seam_failed = seam_hard_ahead_i ? hard_seam_failed_q : hard_fresh_failed;
  assign seam_corrected = seam_hard_ahead_i ? hard_seam_corrected_q : hard_fresh_corrected;
  assign seam_valid = !seam_hard_ahead_i || (read_in_order_i && hard_ahead_done_q) ||
      (read_head_i && head_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_window_q         <= '0;
      hard_failed_q         <= '0;
      hard_corrected_q      <= '0;
      hard_seam_q           <= '0;
      hard_seam_failed_q    <= '0;
      hard_seam_corrected_q <= '0;
    end else if (head_load_i) begin
      hard_seam_q           <= hard_fresh;
      hard_seam_failed_q    <= hard_fresh_failed;
      hard_seam_corrected_q <= hard_fresh_corrected;
    end else if (read_i) begin
      // The blocks after the seam go on in the second fragment's words
      hard_window_q    <= read_hard_seam_i ? seam_window : hard_window;
      hard_failed_q    <= read_hard_seam_i ? seam_failed : hard_failed;
      hard_corrected_q <= read_hard_seam_i ? seam_corrected : hard_corrected;
      if (read_hard_ahead_i) begin
        hard_seam_q           <= hard_fresh;
        hard_seam_failed_q    <= hard_fresh_failed;
        hard_seam_corrected_q <= hard_fresh_corrected;
      end
    end
  end

  // Select the lanes of each fragment, blank positions that hold none of its samples
  logic   [S-1:0] lane_corrected;
  logic   [S-1:0] lane_failed;
  field_t [S-1:0] lane_field;
  logic   [S-1:0] lane_hard;
  logic   [S-1:0] lane_erased;

  always_comb begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      logic second_lane;
      logic second_hard_lane;
      logic second;
      int unsigned sample_index;
      int unsigned hard_index;
      jh_index_t stream;
      logic in_fragment;
      logic in_place;
      logic sample_known;
      logic hard_known;
      field_t field;
      logic field_corrected;
      logic field_failed;
      logic window_valid;
      logic hard_bit_failed;
      logic hard_bit_corrected;
      second_lane = read_seam_i && lane >= 32'(seam_lanes_i);
      second_hard_lane = read_hard_seam_i && lane >= 32'(seam_lanes_i);
      second = read_second_i || second_lane;
      if (second_lane) begin
        sample_index = 32'(head_shift_i) + lane;
        hard_index = 32'(head_hard_shift_i) + lane;
        stream = head_stream_i + jh_index_t'(lane);
        field = pair_second[sample_index/S].fields[sample_index%S];
        field_corrected = pair_second[sample_index/S].corrected[sample_index%S];
        field_failed = pair_second[sample_index/S].failed[sample_index%S];
        window_valid = second_valid[sample_index/S];
      end else begin
        sample_index = 32'(read_shift_i) + lane;
        hard_index = 32'(read_hard_shift_i) + lane;
        stream = read_stream_i + jh_index_t'(lane);
        field = pair_first[sample_index/S].fields[sample_index%S];
        field_corrected = pair_first[sample_index/S].corrected[sample_index%S];
        field_failed = pair_first[sample_index/S].failed[sample_index%S];
        window_valid = first_valid[sample_index/S];
      end
      if (second_hard_lane) begin
        hard_bit_failed = seam_failed[hard_index/HARD_W];
        hard_bit_corrected = seam_corrected[hard_index/HARD_W];
      end else begin
        hard_bit_failed = hard_failed[hard_index/HARD_W];
        hard_bit_corrected = hard_corrected[hard_index/HARD_W];
      end

      // A fragment without an origin holds no sample, so all its bits are erased
      if (second) begin
        in_place = stream >= second_start_i;
        in_fragment = second_found_i && in_place;
      end else begin
        in_place = !split_i || stream < second_start_i;
        in_fragment = first_found_i &&
            (!split_i || stream < first_end_i);
      end
      sample_known = in_fragment && window_valid && stream < sample_end_i;
      hard_known = (!second_hard_lane || seam_valid) &&
          ((in_fragment && stream < hard_end_i) ||
           (written_i && in_place));
      lane_erased[lane] = !in_fragment;
      lane_field[lane] = sample_known ? field : '0;
      lane_hard[lane] = hard_known && hard_window[hard_index];
      if (second_hard_lane) lane_hard[lane] = hard_known && seam_window[hard_index];
      if (hard_known && hard_bit_failed) lane_field[lane][FIELD_ASPERITY] = 1'b1;
      lane_corrected[lane] = (sample_known && field_corrected) ||
          (hard_known && hard_bit_corrected);
      lane_failed[lane] = (sample_known && field_failed) || (hard_known && hard_bit_failed);
    end
  end

  assign corrected_o = read_i && lane_corrected != '0;
  assign failed_o = read_i && lane_failed != '0;
  assign erased_o = read_i && lane_erased != '0;

  // Read stage two
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o <= 1'b0;
      sample_o     <= '0;
      count_o      <= '0;
      asperity_o   <= '0;
      hard_o       <= '0;
    end else begin
      read_valid_o <= read_i && !flush_i;
      if (read_i) begin
        for (int unsigned lane = 0; lane < S; lane++) begin
          sample_o[lane]   <= lane_field[lane][FIELD_SUM+:SUM_W];
          count_o[lane]    <= lane_field[lane][FIELD_COUNT+:READ_COUNT_W];
          asperity_o[lane] <= lane_field[lane][FIELD_ASPERITY];
        end
        hard_o <= lane_hard;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(SeamNotAhead_A, clk_i, rst_ni, !(read_i && read_seam_i && read_ahead_i))
  `JH_ASSERT(HardAheadAtSeam_A, clk_i, rst_ni,
             read_i && read_hard_ahead_i |-> ##1 (!read_i || read_seam_i || !read_in_order_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
