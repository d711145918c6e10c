// Written-order feed of one buffer

module jh_wenc_feed
  import jh_pkg::*;
#(
    parameter int unsigned L = 8,
    localparam int unsigned ADDR_W = 10,
    localparam int unsigned WRITTEN = 3 * L,
    localparam int unsigned WRITTEN_W = $clog2(WRITTEN + 1),
    localparam int unsigned LANE_W = $clog2(L + 1)
) (
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Queue priming from the buffer
    input  logic prime_i,
    input  logic release_i,
    output logic primed_o,

    // Buffer read port
    output logic              ram_enable_o,
    output logic [ADDR_W-1:0] ram_address_o,
    input  logic [DATA_W-1:0] ram_read_data_i,

    // Written bits, the next one in bit 0
    input  logic [   LANE_W-1:0] consume_i,
    output logic [  WRITTEN-1:0] written_o,
    output logic [WRITTEN_W-1:0] count_o
);

  `include "jh_assert.svh"

  localparam int unsigned SLOTS = GROUP_BITS / L;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned INFO_WORDS = INFO_BITS / DATA_W;
  localparam int unsigned PARITY_WORDS = PARITY_BITS / DATA_W;
  localparam int unsigned SOURCE = 2 * DATA_W;
  localparam int unsigned SOURCE_W = $clog2(SOURCE + 1);
  localparam int unsigned SOURCE_IDX_W = $clog2(SOURCE);
  localparam int unsigned PAIRS_FULL = jh_code_main_pkg::PAIRS_FULL;
  localparam int unsigned GROUPS_FULL = jh_code_main_pkg::GROUPS_FULL;
  localparam int unsigned PARITY_REFILL = 4 * L;

  typedef logic [SLOTS-1:0][L-1:0] slot_masks_t;

  // Parity lanes of each slot of a group with all pairs or one pair fewer
  function automatic slot_masks_t make_masks(int unsigned pairs);
    slot_masks_t masks;
    masks = '0;
    for (int unsigned pair = 0; pair < pairs; pair++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        masks[(jh_code_main_pkg::PAIR_OFFSET[pair]+half)/L]
             [(jh_code_main_pkg::PAIR_OFFSET[pair]+half)%L] = 1'b1;
      end
    end
    return masks;
  endfunction

  localparam slot_masks_t MASK_FULL = make_masks(PAIRS_FULL);
  localparam slot_masks_t MASK_SHORT = make_masks(PAIRS_FULL - 1);

  // Queue state
  logic filling_q;
  logic [SOURCE-1:0] info_q, info_d;
  logic [SOURCE_W-1:0] info_count_q, info_count_d;
  logic [SOURCE-1:0] parity_q, parity_d;
  logic [SOURCE_W-1:0] parity_count_q, parity_count_d;
  logic [WRITTEN-1:0] written_q, written_d;
  logic [WRITTEN_W-1:0] written_count_q, written_count_d;
  logic [ADDR_W-1:0] info_address_q;
  logic [ADDR_W-1:0] parity_address_q;
  logic read_pending_q;
  logic read_parity_q;
  logic [SLOT_IDX_W-1:0] slot_q;
  logic [GROUP_W-1:0] group_q;
  logic generated_all_q;

  // Assemble one written chunk from the info and parity queues
  logic [L-1:0] lane_parity;
  logic [L-1:0] chunk;
  logic [LANE_W-1:0] parity_lanes;
  logic [LANE_W-1:0] info_lanes;
  logic generate_chunk;

  always_comb begin
    lane_parity  = (group_q < GROUP_W'(GROUPS_FULL)) ? MASK_FULL[slot_q] : MASK_SHORT[slot_q];
    parity_lanes = '0;
    info_lanes   = '0;
    for (int unsigned lane = 0; lane < L; lane++) begin
      if (lane_parity[lane]) begin
        chunk[lane]  = parity_q[SOURCE_IDX_W'(parity_lanes)];
        parity_lanes = parity_lanes + 1'b1;
      end else begin
        chunk[lane] = info_q[SOURCE_IDX_W'(info_lanes)];
        info_lanes  = info_lanes + 1'b1;
      end
    end
    generate_chunk = filling_q && !generated_all_q &&
        written_count_q <= WRITTEN_W'(2 * L) &&
        info_count_q >= SOURCE_W'(info_lanes) && parity_count_q >= SOURCE_W'(parity_lanes);
  end

  // Queue updates
  logic [WRITTEN_W-1:0] written_left;
  logic [SOURCE_W-1:0] info_left;
  logic [SOURCE_W-1:0] parity_left;
  logic issue_info;
  logic issue_parity;

  always_comb begin
    // Bits above the count are stale, so clear them before new bits are merged in
    written_left = written_count_q - WRITTEN_W'(consume_i);
    written_d = (written_q >> consume_i) & ~({WRITTEN{1'b1}} << written_left);
    if (generate_chunk) written_d |= WRITTEN'(chunk) << written_left;
    written_count_d = written_left + (generate_chunk ? WRITTEN_W'(L) : '0);

    info_left = info_count_q - (generate_chunk ? SOURCE_W'(info_lanes) : '0);
    parity_left = parity_count_q - (generate_chunk ? SOURCE_W'(parity_lanes) : '0);
    info_d = (generate_chunk ? (info_q >> info_lanes) : info_q) & ~({SOURCE{1'b1}} << info_left);
    parity_d = (generate_chunk ? (parity_q >> parity_lanes) : parity_q) &
        ~({SOURCE{1'b1}} << parity_left);
    if (read_pending_q && !read_parity_q) begin
      info_d |= SOURCE'(ram_read_data_i) << info_left;
    end
    if (read_pending_q && read_parity_q) begin
      parity_d |= SOURCE'(ram_read_data_i) << parity_left;
    end
    info_count_d = info_left + ((read_pending_q && !read_parity_q) ? SOURCE_W'(DATA_W) : '0);
    parity_count_d = parity_left + ((read_pending_q && read_parity_q) ? SOURCE_W'(DATA_W) : '0);

    // Keep one read in flight, parity first when it runs low
    issue_parity = filling_q && !read_pending_q &&
        parity_address_q != ADDR_W'(INFO_WORDS + PARITY_WORDS) &&
        parity_count_q < SOURCE_W'(PARITY_REFILL);
    issue_info = filling_q && !read_pending_q && !issue_parity &&
        info_address_q != ADDR_W'(INFO_WORDS) && info_count_q <= SOURCE_W'(DATA_W);
    ram_enable_o = issue_info || issue_parity;
    ram_address_o = issue_parity ? parity_address_q : info_address_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= 1'b0;
      info_count_q <= '0;
      parity_count_q <= '0;
      written_count_q <= '0;
      info_address_q <= '0;
      parity_address_q <= ADDR_W'(INFO_WORDS);
      read_pending_q <= 1'b0;
      read_parity_q <= 1'b0;
      slot_q <= '0;
      group_q <= '0;
      generated_all_q <= 1'b0;
    end else if (release_i) begin
      filling_q <= 1'b0;
      info_count_q <= '0;
      parity_count_q <= '0;
      written_count_q <= '0;
      info_address_q <= '0;
      parity_address_q <= ADDR_W'(INFO_WORDS);
      read_pending_q <= 1'b0;
      slot_q <= '0;
      group_q <= '0;
      generated_all_q <= 1'b0;
    end else begin
      if (prime_i) filling_q <= 1'b1;
      info_count_q <= info_count_d;
      parity_count_q <= parity_count_d;
      written_count_q <= written_count_d;
      read_pending_q <= issue_info || issue_parity;
      read_parity_q <= issue_parity;
      if (issue_info) info_address_q <= info_address_q + 1'b1;
      if (issue_parity) parity_address_q <= parity_address_q + 1'b1;
      if (generate_chunk) begin
        if (slot_q == SLOT_IDX_W'(SLOTS - 1)) begin
          slot_q  <= '0;
          group_q <= group_q + 1'b1;
          if (group_q == GROUP_W'(GROUPS - 1)) generated_all_q <= 1'b1;
        end else begin
          slot_q <= slot_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    info_q <= info_d;
    parity_q <= parity_d;
    written_q <= written_d;
  end

  // A short second fragment can start with fewer bits than two chunks once all are generated
  assign primed_o  = filling_q && (written_count_q >= WRITTEN_W'(2 * L) || generated_all_q);
  assign written_o = written_q;
  assign count_o   = written_count_q;

  `JH_ASSERT_NEVER(written_starved_a, clk_i, rst_ni, WRITTEN_W'(consume_i) > written_count_q)
  `JH_ASSERT_NEVER(info_overflow_a, clk_i, rst_ni, info_count_d > SOURCE_W'(SOURCE))
  `JH_ASSERT_NEVER(parity_overflow_a, clk_i, rst_ni, parity_count_d > SOURCE_W'(SOURCE))
  `JH_ASSERT_NEVER(written_overflow_a, clk_i, rst_ni, written_count_d > WRITTEN_W'(WRITTEN))
  `JH_ASSERT_NEVER(consume_unprimed_a, clk_i, rst_ni, consume_i != '0 && !filling_q)

endmodule
