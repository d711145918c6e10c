// Viterbi info-bit gatherer

module jh_vit_gather
  import jh_pkg::*;
  import jh_vit_pkg::*;
  import jh_code_main_pkg::PAIR_OFFSET;
  import jh_code_main_pkg::PAIRS_FULL;
  import jh_code_main_pkg::GROUPS_FULL;
#(
    parameter int unsigned L = 8
) (
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,

    // Codeword framing. The origin is written bit written_base_i, the
    // secondary mark secondary_offset_i positions after it, and the stream
    // holds written bits below written_limit_i.
    input logic                         origin_valid_i,
    input jh_vit_pos_t                  origin_i,
    input logic        [MARK_LEN_W-1:0] mark_len_i,
    input jh_index_t                    secondary_offset_i,
    input jh_index_t                    written_base_i,
    input jh_index_t                    written_limit_i,
    input jh_index_t                    info_base_i,
    input logic [$clog2(PARITY_BITS)-1:0] parity_base_i,
    input logic                         partial_i,

    // Final decisions in stream order. first_i marks a sector's first block,
    // resume_i the first block of its second fragment, and end_i the last
    // block of a stream.
    input logic                valid_i,
    input logic                first_i,
    input logic                resume_i,
    input logic                end_i,
    input jh_vit_pos_t         position_i,
    input logic        [L-1:0] bits_i,

    // Info words
    output logic                   info_valid_o,
    output logic                   info_first_o,
    output jh_index_t              info_index_o,
    output logic      [DATA_W-1:0] info_word_o,

    // Completed block columns
    output logic                  info_column_valid_o,
    output logic [  COLUMN_W-1:0] info_column_o,
    output logic [GROUP_BITS-1:0] info_column_bits_o,
    output logic                  parity_column_valid_o,
    output logic [  COLUMN_W-1:0] parity_column_o,
    output logic [GROUP_BITS-1:0] parity_column_bits_o,

    // Last codeword bit, or a stream that ended without it, aligned with the columns
    output logic last_o,
    output logic abort_o
);

  `include "jh_assert.svh"

  localparam int unsigned GROUP_W = $clog2(GROUP_BITS);
  localparam int unsigned WORD_W = $clog2(DATA_W);
  localparam int unsigned INFO_W = $clog2(INFO_BITS);
  localparam int unsigned PARITY_W = $clog2(PARITY_BITS);
  localparam int unsigned LANE_COUNT_W = $clog2(L + 1);
  localparam int unsigned RUN_W = $clog2(L);
  localparam int unsigned WORD_SLOTS = 2 * DATA_W / L;
  localparam int unsigned COLUMN_SLOTS = 2 * GROUP_BITS / L;

  typedef logic signed [POS_W:0] offset_t;

  // Map stream positions to written codeword bits
  logic [L-1:0] codeword_d;
  logic [L-1:0] final_d;
  jh_index_t [L-1:0] written_d;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      offset_t relative;
      offset_t written;
      relative = offset_t'(position_i) + offset_t'(lane) - offset_t'(origin_i);
      written = offset_t'(written_base_i) + relative;
      if (relative >= offset_t'(secondary_offset_i)) begin
        written = written - offset_t'(mark_len_i);
      end
      codeword_d[lane] = origin_valid_i && (relative >= 0) &&
          ((relative < offset_t'(secondary_offset_i)) ||
           (relative >= offset_t'(secondary_offset_i) + offset_t'(mark_len_i))) &&
          (written < offset_t'(written_limit_i));
      final_d[lane] = codeword_d[lane] && (written == offset_t'(written_limit_i) - 1'b1);
      written_d[lane] = jh_index_t'(written);
    end
  end

  logic map_valid_q;
  logic map_end_q;
  logic map_first_q;
  logic map_resume_q;
  logic map_partial_q;
  logic [L-1:0] map_codeword_q;
  logic [L-1:0] map_final_q;
  jh_index_t [L-1:0] map_written_q;
  logic [L-1:0] map_bits_q;
  logic [INFO_W-1:0] map_info_base_q;
  logic [PARITY_W-1:0] map_parity_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q       <= 1'b0;
      map_end_q         <= 1'b0;
      map_first_q       <= 1'b0;
      map_resume_q      <= 1'b0;
      map_partial_q     <= 1'b0;
      map_codeword_q    <= '0;
      map_final_q       <= '0;
      map_written_q     <= '0;
      map_bits_q        <= '0;
      map_info_base_q   <= '0;
      map_parity_base_q <= '0;
    end else begin
      map_valid_q <= valid_i && !clear_i;

      // Keep the count across the end of a split sector's first fragment
      map_end_q <= valid_i && end_i && !partial_i && !clear_i;
      if (valid_i) begin
        map_first_q       <= first_i;
        map_resume_q      <= resume_i;
        map_partial_q     <= partial_i;
        map_codeword_q    <= codeword_d;
        map_final_q       <= final_d;
        map_written_q     <= written_d;
        map_bits_q        <= bits_i;
        map_info_base_q   <= INFO_W'(info_base_i);
        map_parity_base_q <= parity_base_i;
      end
    end
  end

  // Sort each bit into info or parity and number it
  logic [L-1:0] is_info;
  logic [L-1:0] is_parity;
  logic [INFO_W-1:0] info_count_q;
  logic [PARITY_W-1:0] parity_count_q;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      logic [GROUP_W-1:0] offset;
      logic in_pair;
      int unsigned pairs;
      offset = map_written_q[lane][GROUP_W-1:0];
      pairs = (int'(map_written_q[lane][INDEX_W-1:GROUP_W]) < GROUPS_FULL) ? PAIRS_FULL :
          PAIRS_FULL - 1;
      in_pair = 1'b0;
      for (int pair = 0; pair < PAIRS_FULL; pair++) begin
        if ((pair < pairs) && ((int'(offset) == PAIR_OFFSET[pair]) ||
                               (int'(offset) == PAIR_OFFSET[pair] + 1))) begin
          in_pair = 1'b1;
        end
      end
      is_parity[lane] = map_codeword_q[lane] && in_pair;
      is_info[lane]   = map_codeword_q[lane] && !in_pair;
    end
  end

  logic sort_valid_q;
  logic [INFO_W-1:0] sort_info_base_q;
  logic [PARITY_W-1:0] sort_parity_base_q;
  logic [LANE_COUNT_W-1:0] sort_info_count_q;
  logic [LANE_COUNT_W-1:0] sort_parity_count_q;
  logic [L-1:0] sort_info_run_q;
  logic [L-1:0] sort_parity_run_q;
  logic sort_last_q;
  logic sort_joined_q;
  logic sort_end_q;
  logic sort_first_q;
  logic sort_resume_q;
  logic sort_partial_q;
  logic [INFO_W-1:0] info_start;
  logic [PARITY_W-1:0] parity_start;
  logic [L:0][LANE_COUNT_W-1:0] info_before;
  logic [L:0][LANE_COUNT_W-1:0] parity_before;
  logic [L-1:0] info_run;
  logic [L-1:0] parity_run;
  logic last_here;

  // Count the info and parity bits ahead of each lane
  always_comb begin
    logic [LANE_COUNT_W-1:0] info_running;
    logic [LANE_COUNT_W-1:0] parity_running;
    info_running = '0;
    parity_running = '0;
    last_here = 1'b0;
    for (int lane = 0; lane < L; lane++) begin
      info_before[lane] = info_running;
      parity_before[lane] = parity_running;
      info_running = info_running + LANE_COUNT_W'(is_info[lane]);
      parity_running = parity_running + LANE_COUNT_W'(is_parity[lane]);
      if (map_final_q[lane]) begin
        last_here = 1'b1;
      end
    end
    info_before[L]   = info_running;
    parity_before[L] = parity_running;
  end

  // Pack the info bits and the parity bits of a block into runs from lane 0
  always_comb begin
    info_run   = '0;
    parity_run = '0;
    for (int lane = 0; lane < L; lane++) begin
      if (is_info[lane]) begin
        info_run[RUN_W'(info_before[lane])] = map_bits_q[lane];
      end
      if (is_parity[lane]) begin
        parity_run[RUN_W'(parity_before[lane])] = map_bits_q[lane];
      end
    end
  end

  // Count from zero at a sector start and from the split at its second fragment
  always_comb begin
    info_start   = info_count_q;
    parity_start = parity_count_q;
    if (map_first_q) begin
      info_start   = '0;
      parity_start = '0;
    end
    if (map_resume_q) begin
      info_start   = map_info_base_q;
      parity_start = map_parity_base_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sort_valid_q        <= 1'b0;
      sort_info_base_q    <= '0;
      sort_parity_base_q  <= '0;
      sort_info_count_q   <= '0;
      sort_parity_count_q <= '0;
      sort_info_run_q     <= '0;
      sort_parity_run_q   <= '0;
      sort_last_q         <= 1'b0;
      sort_joined_q       <= 1'b0;
      sort_end_q          <= 1'b0;
      sort_first_q        <= 1'b0;
      sort_resume_q       <= 1'b0;
      sort_partial_q      <= 1'b0;
      info_count_q        <= '0;
      parity_count_q      <= '0;
    end else if (clear_i) begin
      sort_valid_q        <= 1'b0;
      sort_info_count_q   <= '0;
      sort_parity_count_q <= '0;
      sort_last_q    <= 1'b0;
      sort_joined_q  <= 1'b0;
      sort_end_q     <= 1'b0;
      sort_first_q   <= 1'b0;
      sort_resume_q  <= 1'b0;
      info_count_q   <= '0;
      parity_count_q <= '0;
    end else begin
      sort_valid_q  <= map_valid_q;
      sort_last_q   <= map_valid_q && last_here && !map_partial_q;
      sort_joined_q <= map_valid_q && last_here && map_partial_q;
      sort_end_q    <= map_end_q;
      sort_first_q  <= map_valid_q && map_first_q;
      sort_resume_q <= map_valid_q && map_resume_q;
      if (map_valid_q) begin
        sort_partial_q <= map_partial_q;
        sort_info_base_q    <= info_start;
        sort_parity_base_q  <= parity_start;
        sort_info_count_q   <= info_before[L];
        sort_parity_count_q <= parity_before[L];
        sort_info_run_q     <= info_run;
        sort_parity_run_q   <= parity_run;

        // Count from zero again after the last block of a stream
        if (map_end_q) begin
          info_count_q   <= '0;
          parity_count_q <= '0;
        end else begin
          info_count_q   <= info_start + INFO_W'(info_before[L]);
          parity_count_q <= parity_start + PARITY_W'(parity_before[L]);
        end
      end else begin
        sort_info_count_q   <= '0;
        sort_parity_count_q <= '0;
      end
    end
  end

  // A sector is whole once every fragment before the last one has given its
  // last codeword bit, so a missed or cut first fragment closes as an abort
  logic whole_q;
  logic whole;
  logic word_seen_q;
  logic word_seen;

  always_comb begin
    whole = whole_q;
    if (sort_first_q) begin
      whole = !sort_partial_q && !sort_resume_q;
    end
    if (sort_joined_q) begin
      whole = 1'b1;
    end
    word_seen = sort_first_q ? 1'b0 : word_seen_q;
  end

  // Fill info words and block columns, two of each in turn
  logic [1:0][DATA_W-1:0] word_q;
  logic [1:0][GROUP_BITS-1:0] info_column_q;
  logic [1:0][GROUP_BITS-1:0] parity_column_q;
  logic [1:0][DATA_W-1:0] word_d;
  logic [1:0][GROUP_BITS-1:0] info_column_d;
  logic [1:0][GROUP_BITS-1:0] parity_column_d;
  logic word_done;
  logic word_side;
  jh_index_t word_index;
  logic info_column_done;
  logic info_column_side;
  logic [COLUMN_W-1:0] info_column_index;
  logic parity_column_done;
  logic parity_column_side;
  logic [COLUMN_W-1:0] parity_column_index;

  // Name the word and the columns that a block can complete. A block is
  // narrower than a word, so the one it completes holds its first info or
  // parity bit, and it completes when the run reaches that word's last bit.
  assign word_side           = sort_info_base_q[WORD_W];
  assign word_index          = jh_index_t'(sort_info_base_q >> WORD_W);
  assign info_column_side    = sort_info_base_q[GROUP_W];
  assign info_column_index   = COLUMN_W'(sort_info_base_q >> GROUP_W);
  assign parity_column_side  = sort_parity_base_q[GROUP_W];
  assign parity_column_index = COLUMN_W'(sort_parity_base_q >> GROUP_W);

  assign word_done = ((WORD_W + 1)'(sort_info_base_q[WORD_W-1:0]) +
                      (WORD_W + 1)'(sort_info_count_q)) >= (WORD_W + 1)'(DATA_W);
  assign info_column_done = ((GROUP_W + 1)'(sort_info_base_q[GROUP_W-1:0]) +
                             (GROUP_W + 1)'(sort_info_count_q)) >= (GROUP_W + 1)'(GROUP_BITS);
  assign parity_column_done = ((GROUP_W + 1)'(sort_parity_base_q[GROUP_W-1:0]) +
                               (GROUP_W + 1)'(sort_parity_count_q)) >= (GROUP_W + 1)'(GROUP_BITS);

  // Write each run as two aligned slots of L bits at a slot address. Writing
  // it bit by bit at its base would put a comparator per lane on every bit.
  typedef logic [1:0][L-1:0] spread_t;
  typedef logic [$clog2(WORD_SLOTS)-1:0] word_slot_t;
  typedef logic [$clog2(COLUMN_SLOTS)-1:0] column_slot_t;

  function automatic spread_t spread(logic [L-1:0] run, logic [RUN_W-1:0] shift);
    return spread_t'({{L{1'b0}}, run} << shift);
  endfunction

  function automatic spread_t spread_fill(logic [LANE_COUNT_W-1:0] count,
                                          logic [RUN_W-1:0] shift);
    logic [L-1:0] fill;
    for (int k = 0; k < L; k++) begin
      fill[k] = LANE_COUNT_W'(k) < count;
    end
    return spread(fill, shift);
  endfunction

  spread_t info_bits;
  spread_t info_mask;
  spread_t parity_bits;
  spread_t parity_mask;
  word_slot_t word_slot;
  column_slot_t info_slot;
  column_slot_t parity_slot;
  logic [WORD_SLOTS-1:0][L-1:0] word_slots;
  logic [COLUMN_SLOTS-1:0][L-1:0] info_slots;
  logic [COLUMN_SLOTS-1:0][L-1:0] parity_slots;

  assign info_bits   = spread(sort_info_run_q, sort_info_base_q[RUN_W-1:0]);
  assign info_mask   = spread_fill(sort_info_count_q, sort_info_base_q[RUN_W-1:0]);
  assign parity_bits = spread(sort_parity_run_q, sort_parity_base_q[RUN_W-1:0]);
  assign parity_mask = spread_fill(sort_parity_count_q, sort_parity_base_q[RUN_W-1:0]);
  assign word_slot   = sort_info_base_q[WORD_W:RUN_W];
  assign info_slot   = sort_info_base_q[GROUP_W:RUN_W];
  assign parity_slot = sort_parity_base_q[GROUP_W:RUN_W];

  // Start the word across the split from zeros when the first fragment is
  // missing, so that its earlier bits are known
  always_comb begin
    word_slots   = (sort_resume_q && !whole) ? '0 : word_q;
    info_slots   = info_column_q;
    parity_slots = parity_column_q;
    for (int half = 0; half < 2; half++) begin
      word_slot_t word_at;
      column_slot_t info_at;
      column_slot_t parity_at;
      word_at   = word_slot + word_slot_t'(half);
      info_at   = info_slot + column_slot_t'(half);
      parity_at = parity_slot + column_slot_t'(half);
      word_slots[word_at] = (word_slots[word_at] & ~info_mask[half]) |
          (info_bits[half] & info_mask[half]);
      info_slots[info_at] = (info_slots[info_at] & ~info_mask[half]) |
          (info_bits[half] & info_mask[half]);
      parity_slots[parity_at] = (parity_slots[parity_at] & ~parity_mask[half]) |
          (parity_bits[half] & parity_mask[half]);
    end
  end

  assign word_d          = word_slots;
  assign info_column_d   = info_slots;
  assign parity_column_d = parity_slots;

  always_ff @(posedge clk_i) begin
    word_q          <= word_d;
    info_column_q   <= info_column_d;
    parity_column_q <= parity_column_d;
  end

  // Register the completed words and columns
  logic info_valid_q;
  logic info_first_q;
  jh_index_t info_index_q;
  logic [DATA_W-1:0] info_word_q;
  logic info_column_valid_q;
  logic [COLUMN_W-1:0] info_column_index_q;
  logic [GROUP_BITS-1:0] info_column_bits_q;
  logic parity_column_valid_q;
  logic [COLUMN_W-1:0] parity_column_index_q;
  logic [GROUP_BITS-1:0] parity_column_bits_q;
  logic last_q;
  logic abort_q;
  logic seen_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_valid_q          <= 1'b0;
      info_first_q          <= 1'b0;
      info_index_q          <= '0;
      info_word_q           <= '0;
      info_column_valid_q   <= 1'b0;
      info_column_index_q   <= '0;
      info_column_bits_q    <= '0;
      parity_column_valid_q <= 1'b0;
      parity_column_index_q <= '0;
      parity_column_bits_q  <= '0;
      last_q                <= 1'b0;
      abort_q               <= 1'b0;
      seen_last_q           <= 1'b0;
      whole_q               <= 1'b0;
      word_seen_q           <= 1'b0;
    end else if (clear_i) begin
      info_valid_q          <= 1'b0;
      info_first_q          <= 1'b0;
      info_column_valid_q   <= 1'b0;
      parity_column_valid_q <= 1'b0;
      last_q                <= 1'b0;
      abort_q               <= 1'b0;
      seen_last_q           <= 1'b0;
      whole_q               <= 1'b0;
      word_seen_q           <= 1'b0;
    end else begin
      info_valid_q          <= word_done;
      info_first_q          <= word_done && !word_seen;
      info_column_valid_q   <= info_column_done;
      parity_column_valid_q <= parity_column_done;
      last_q                <= sort_last_q && whole;
      abort_q               <= (sort_end_q && !seen_last_q && !sort_last_q) ||
          (sort_last_q && !whole);
      whole_q               <= whole;
      word_seen_q           <= word_seen || word_done;
      if (sort_end_q) begin
        seen_last_q <= 1'b0;
      end else if (sort_last_q) begin
        seen_last_q <= 1'b1;
      end
      if (word_done) begin
        info_index_q <= word_index;
        info_word_q  <= word_d[word_side];
      end
      if (info_column_done) begin
        info_column_index_q <= info_column_index;
        info_column_bits_q  <= info_column_d[info_column_side];
      end
      if (parity_column_done) begin
        parity_column_index_q <= parity_column_index;
        parity_column_bits_q  <= parity_column_d[parity_column_side];
      end
    end
  end

  assign info_valid_o          = info_valid_q;
  assign info_first_o          = info_first_q;
  assign info_index_o          = info_index_q;
  assign info_word_o           = info_word_q;
  assign info_column_valid_o   = info_column_valid_q;
  assign info_column_o         = info_column_index_q;
  assign info_column_bits_o    = info_column_bits_q;
  assign parity_column_valid_o = parity_column_valid_q;
  assign parity_column_o       = parity_column_index_q;
  assign parity_column_bits_o  = parity_column_bits_q;
  assign last_o                = last_q;
  assign abort_o               = abort_q;

  `JH_ASSERT_KNOWN(a_info_valid_known, clk_i, rst_ni, info_valid_o)
  `JH_ASSERT_NEVER(a_info_overflow, clk_i, rst_ni,
                   sort_valid_q && (info_count_q > INFO_W'(INFO_BITS)))

  // Check that blocks tile a word
  if ((L >= DATA_W) || ((DATA_W % L) != 0) || ((1 << RUN_W) != L)) begin : g_block_check
    $error("gather: a block must be a power of two narrower than an info word");
  end

endmodule
