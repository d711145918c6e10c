// Slot read fetch

module jh_sbuf_fetch
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned FIELD_W = SUM_W + READ_COUNT_W + 1,
    localparam int unsigned SAMPLE_DATA_W = FIELD_W * S,
    localparam int unsigned SAMPLE_CODES = (SAMPLE_DATA_W + SECDED_DATA_W - 1) / SECDED_DATA_W,
    localparam int unsigned SAMPLE_RAM_W = SAMPLE_DATA_W + SECDED_CHECK_W * SAMPLE_CODES,
    localparam int unsigned HARD_RAM_W = SECDED_DATA_W + SECDED_CHECK_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // SISO block reads by frame position, the slot already valid in the clock after the start
    input logic      read_start_i,
    input logic      read_i,
    input jh_slot_t  read_slot_i,
    input jh_index_t read_position_i,

    // Layout of the slot read
    input jh_index_t base_i,
    input jh_index_t second_base_i,
    input jh_index_t boundary_i,
    input logic      split_i,

    // Word fetches from the slot read, two banks by word parity
    output logic      sample_fetch_o,
    output logic      hard_fetch_o,
    output jh_index_t sample_word_o[2],
    output jh_index_t hard_word_o  [2],

    // Slot in its RAM clock, with its layout, its written extent and both banks
    output jh_slot_t                     ram_slot_o,
    input  logic                         ram_split_i,
    input  logic                         ram_first_found_i,
    input  logic                         ram_second_found_i,
    input  jh_index_t                    ram_first_end_i,
    input  jh_index_t                    ram_second_start_i,
    input  jh_index_t                    ram_sample_end_i,
    input  jh_index_t                    ram_hard_end_i,
    input  logic                         ram_written_i,
    input  logic      [SAMPLE_RAM_W-1:0] sample_raw_i      [2],
    input  logic      [  HARD_RAM_W-1:0] hard_raw_i        [2],

    // Lanes two clocks after the read
    output logic                                read_valid_o,
    output logic      [S-1:0][       SUM_W-1:0] sample_o,
    output logic      [S-1:0][READ_COUNT_W-1:0] count_o,
    output logic      [S-1:0]                   asperity_o,
    output logic      [S-1:0]                   hard_o,

    // Block status in its RAM clock, and seam status as the read is taken
    output logic corrected_o,
    output logic failed_o,
    output logic erased_o,
    output logic seam_o,
    output logic hard_seam_o,
    output logic hard_ahead_o
);

  `include "jh_assert.svh"

  localparam int unsigned CAPACITY = 40960;
  localparam int unsigned HARD_W = SECDED_DATA_W;
  localparam int unsigned HARD_SHIFT_W = $clog2(2 * HARD_W);
  localparam int unsigned BLOCKS_PER_HARD = HARD_W / S;
  localparam int unsigned LANE_W = $clog2(S);
  localparam int unsigned OFFSET_W = $clog2(HARD_W);
  localparam int unsigned WORD_SHIFT = $clog2(S);
  localparam int unsigned BANKS = 2;

  // Read addresses, the seam block and the block before it fetching the second fragment's
  // first words into the bank that the held word leaves free
  jh_index_t                  read_base;
  jh_index_t                  read_stream;
  jh_index_t                  read_sample_word;
  jh_index_t                  read_hard_word;
  logic      [   LANE_W-1:0]  read_block_phase;
  logic                       read_hard;
  logic                       read_second;
  logic                       read_seam;
  logic                       read_ahead;
  logic                       read_hard_extra;
  logic                       read_hard_seam;
  logic                       read_hard_ahead;
  logic                       read_in_order;
  jh_index_t                  head_stream;
  jh_index_t                  head_word;
  jh_index_t                  head_hard_word;
  logic      [   LANE_W-1:0]  seam_phase;
  jh_index_t                  read_bank_word[BANKS];
  jh_index_t                  read_hard_bank_word[BANKS];
  logic                       read_start_q;
  logic                       head_fetch;
  logic                       read_head;
  logic                       read_q;
  jh_slot_t                   read_slot_q;
  jh_index_t                  read_position_q;

  always_comb begin
    jh_index_t seam_position;
    logic      straddle;
    jh_index_t hard_word_read;
    seam_position = boundary_i & ~jh_index_t'(S - 1);
    straddle = split_i && boundary_i[LANE_W-1:0] != '0;
    seam_phase = LANE_W'((seam_position >> WORD_SHIFT) & jh_index_t'(BLOCKS_PER_HARD - 1));
    read_second = split_i && read_position_i >= boundary_i;
    read_seam = read_i && straddle && read_position_i == seam_position;
    read_ahead = read_i && straddle && seam_position >= jh_index_t'(2 * S) &&
        read_position_i + jh_index_t'(S) == seam_position;

    // A seam in block 0 or 1 has no block to fetch ahead in, so the second fragment's first
    // words are fetched in the clock after the pass start, while the SISO is still setting up
    head_fetch = read_start_q && straddle && seam_position < jh_index_t'(2 * S);
    read_head = read_seam && seam_position < jh_index_t'(2 * S);
    read_in_order = read_q && read_slot_q == read_slot_i &&
        read_position_q + jh_index_t'(S) == read_position_i;

    read_base = read_second ? second_base_i :
        base_i;
    read_stream = read_base + read_position_i;
    read_sample_word = read_stream >> WORD_SHIFT;
    read_hard_word = read_stream >> OFFSET_W;
    read_block_phase = LANE_W'((read_position_i >> WORD_SHIFT) & jh_index_t'(BLOCKS_PER_HARD - 1));
    read_hard = read_i && read_block_phase == '0;

    // First words of the second fragment past the seam
    head_stream = second_base_i + seam_position;
    head_word = head_stream >> WORD_SHIFT;
    head_hard_word = (second_base_i + (boundary_i & ~jh_index_t'(HARD_W - 1)))
        >> OFFSET_W;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (head_fetch) begin
        read_bank_word[bank] = (head_word[0] == 1'(bank)) ? head_word : head_word + 1'b1;
      end else if (((read_seam && !read_head) || read_ahead) &&
                   read_sample_word[0] == 1'(bank)) begin
        read_bank_word[bank] = (head_word[0] == 1'(bank)) ? head_word : head_word + 1'b1;
      end else begin
        read_bank_word[bank] = (read_sample_word[0] == 1'(bank)) ? read_sample_word :
            read_sample_word + 1'b1;
      end
    end

    // The seam's hard words come in its own clock, or the clock before when it opens a word.
    // A boundary inside a hard word needs them also when it starts a block.
    read_hard_seam = read_i && split_i &&
        boundary_i[OFFSET_W-1:0] != '0 &&
        read_position_i == seam_position;
    read_hard_ahead = read_i && straddle && seam_phase == '0 && seam_position != '0 &&
        read_position_i + jh_index_t'(S) == seam_position;
    read_hard_extra = (read_hard_seam && seam_phase != '0) || read_hard_ahead;
    hard_word_read = (read_hard_extra || head_fetch) ? head_hard_word : read_hard_word;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      read_hard_bank_word[bank] = (hard_word_read[0] == 1'(bank)) ? hard_word_read :
          hard_word_read + 1'b1;
    end
  end

  assign sample_fetch_o = read_i || head_fetch;
  assign hard_fetch_o   = read_hard || read_hard_extra || head_fetch;
  assign sample_word_o  = read_bank_word;
  assign hard_word_o    = read_hard_bank_word;
  assign seam_o         = read_seam;
  assign hard_seam_o    = read_hard_seam;
  assign hard_ahead_o   = read_hard_ahead;

  // Read stage one
  logic                         read_odd_q;
  logic      [      LANE_W-1:0] read_shift_q;
  logic                         read_hard_q;
  logic                         read_hard_odd_q;
  logic      [HARD_SHIFT_W-1:0] read_hard_shift_q;
  jh_index_t                    read_stream_q;
  logic                         read_second_q;
  logic                         read_seam_q;
  logic                         read_ahead_q;
  logic                         read_in_order_q;
  logic                         read_hard_ahead_q;
  logic                         read_hard_seam_q;
  logic      [      LANE_W-1:0] seam_lanes_q;
  logic      [      LANE_W-1:0] head_shift_q;
  logic                         head_odd_q;
  jh_index_t                    head_stream_q;
  logic      [HARD_SHIFT_W-1:0] head_hard_shift_q;
  logic                         seam_hard_ahead_q;
  logic                         head_start_q;
  logic                         head_load_q;
  logic                         read_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q            <= 1'b0;
      read_slot_q       <= '0;
      read_position_q   <= '0;
      read_odd_q        <= 1'b0;
      read_shift_q      <= '0;
      read_hard_q       <= 1'b0;
      read_hard_odd_q   <= 1'b0;
      read_hard_shift_q <= '0;
      read_stream_q     <= '0;
      read_second_q     <= 1'b0;
      read_seam_q       <= 1'b0;
      read_ahead_q      <= 1'b0;
      read_in_order_q   <= 1'b0;
      read_hard_ahead_q <= 1'b0;
      read_hard_seam_q  <= 1'b0;
      seam_lanes_q      <= '0;
      head_shift_q      <= '0;
      head_odd_q        <= 1'b0;
      head_stream_q     <= '0;
      head_hard_shift_q <= '0;
      seam_hard_ahead_q <= 1'b0;
      read_start_q      <= 1'b0;
      head_start_q      <= 1'b0;
      head_load_q       <= 1'b0;
      read_head_q       <= 1'b0;
    end else begin
      read_start_q    <= read_start_i && !flush_i;
      head_start_q    <= read_start_q;
      head_load_q     <= head_fetch;
      read_head_q     <= read_head;
      read_q          <= read_i && !flush_i;
      read_slot_q     <= read_slot_i;
      read_position_q <= read_position_i;
      read_odd_q      <= read_sample_word[0];
      read_shift_q    <= read_stream[LANE_W-1:0];
      read_hard_q     <= read_hard;
      if (read_hard || read_hard_extra || head_fetch) begin
        read_hard_odd_q <= (read_hard_extra || head_fetch) ? head_hard_word[0] : read_hard_word[0];
      end
      read_hard_shift_q <= HARD_SHIFT_W'(read_base[OFFSET_W-1:0]) +
          HARD_SHIFT_W'(32'(read_block_phase) * S);
      read_stream_q <= read_stream;
      read_second_q <= read_second;
      read_seam_q <= read_seam;
      read_ahead_q <= read_ahead;
      read_in_order_q <= read_in_order;
      read_hard_ahead_q <= read_hard_ahead;
      read_hard_seam_q <= read_hard_seam;
      seam_lanes_q <= boundary_i[LANE_W-1:0];
      head_shift_q <= head_stream[LANE_W-1:0];
      head_odd_q <= head_word[0];
      head_stream_q <= second_base_i + read_position_i;
      head_hard_shift_q <= HARD_SHIFT_W'(second_base_i[OFFSET_W-1:0]) +
          HARD_SHIFT_W'(32'(read_block_phase) * S);
      seam_hard_ahead_q <= seam_phase == '0;
    end
  end

  // Lanes of the block
  jh_sbuf_lanes #(
      .BUILD(BUILD)
  ) u_lanes (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .read_i           (read_q),
      .read_odd_i       (read_odd_q),
      .read_shift_i     (read_shift_q),
      .read_hard_i      (read_hard_q),
      .read_hard_odd_i  (read_hard_odd_q),
      .read_hard_shift_i(read_hard_shift_q),
      .read_stream_i    (read_stream_q),
      .read_second_i    (read_second_q),
      .read_seam_i      (read_seam_q),
      .read_ahead_i     (read_ahead_q),
      .read_in_order_i  (read_in_order_q),
      .read_hard_ahead_i(read_hard_ahead_q),
      .read_hard_seam_i (read_hard_seam_q),
      .seam_lanes_i     (seam_lanes_q),
      .head_shift_i     (head_shift_q),
      .head_odd_i       (head_odd_q),
      .head_stream_i    (head_stream_q),
      .head_hard_shift_i(head_hard_shift_q),
      .seam_hard_ahead_i(seam_hard_ahead_q),
      .head_start_i     (head_start_q),
      .head_load_i      (head_load_q),
      .read_head_i      (read_head_q),
      .sample_raw_i     (sample_raw_i),
      .hard_raw_i       (hard_raw_i),
      .split_i          (ram_split_i),
      .first_found_i    (ram_first_found_i),
      .second_found_i   (ram_second_found_i),
      .first_end_i      (ram_first_end_i),
      .second_start_i   (ram_second_start_i),
      .sample_end_i     (ram_sample_end_i),
      .hard_end_i       (ram_hard_end_i),
      .written_i        (ram_written_i),
      .read_valid_o     (read_valid_o),
      .sample_o         (sample_o),
      .count_o          (count_o),
      .asperity_o       (asperity_o),
      .hard_o           (hard_o),
      .corrected_o      (corrected_o),
      .failed_o         (failed_o),
      .erased_o         (erased_o)
  );

  assign ram_slot_o = read_slot_q;

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(ReadAligned_A, clk_i, rst_ni, read_i |-> read_position_i[LANE_W-1:0] == '0)
  `JH_ASSERT(ReadInOrder_A, clk_i, rst_ni,
             read_i && read_block_phase != '0 |-> $past(read_i) && $past(read_position_i)
             + jh_index_t'(S) == read_position_i && $past(read_slot_i) == read_slot_i)
  `JH_ASSERT(ReadInside_A, clk_i, rst_ni, read_i |-> 32'(read_stream) + 2 * HARD_W <= CAPACITY)
  `JH_ASSERT(SeamInOrder_A, clk_i, rst_ni,
             (read_seam && read_position_i != '0) || read_ahead |-> read_in_order)
  `JH_ASSERT(HeadBeforeReads_A, clk_i, rst_ni, !(head_fetch && read_i))
  `JH_COVER(SeamFromHead_C, clk_i, rst_ni, read_head)
  /* verilator lint_on SYNCASYNCNET */

endmodule
