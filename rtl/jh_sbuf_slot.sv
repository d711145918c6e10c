// Sample slot pool

module jh_sbuf_slot
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD),
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned SLOTS = slots(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Front-end writes in stream order
    input logic                fe_store_i,
    input jh_slot_t            fe_slot_i,
    input logic                rd_start_i,
    input logic                rd_fragment_i,
    input jh_index_t           split_bit_i,
    input logic                sync_valid_i,
    input jh_sync_t            sync_i,
    input jh_pset_t            psets_i       [PSETS],
    input jh_pset_id_t         fe_pset_i,
    input logic                window_start_i,
    input logic                sample_valid_i,
    input jh_eq_t      [L-1:0] sample_i,
    input logic                asperity_i,
    input logic                hard_valid_i,
    input logic        [L-1:0] hard_bits_i,

    // Viterbi decisions, which can still belong to the sector before
    input logic                hard_store_i,
    input jh_slot_t            hard_slot_i,
    input logic                hard_first_i,

    // SISO block reads by frame position, the slot already valid in the clock after the start
    input  logic                                read_start_i,
    input  logic                                read_i,
    input  jh_slot_t                            read_slot_i,
    input  jh_index_t                           read_position_i,
    output logic                                read_valid_o,
    output logic      [S-1:0][       SUM_W-1:0] sample_o,
    output logic      [S-1:0][READ_COUNT_W-1:0] count_o,
    output logic      [S-1:0]                   asperity_o,
    output logic      [S-1:0]                   hard_o,

    // SISO hard path write-back, one clock after the port
    input logic              write_i,
    input jh_slot_t          write_slot_i,
    input jh_index_t         write_position_i,
    input logic      [S-1:0] write_hard_i,

    // Frame layout of the read and written slots
    output logic      [MARK_LEN_W-1:0] read_mark_len_o,
    output jh_index_t                  read_secondary_offset_o,
    output logic      [MARK_LEN_W-1:0] write_mark_len_o,
    output jh_index_t                  write_secondary_offset_o,

    // Merge of a combining read into the held slot
    input  logic     combine_valid_i,
    input  jh_slot_t combine_source_i,
    input  jh_slot_t combine_target_i,
    output logic     combine_done_o,

    // Corrections by slot, a merge's against its source
    output logic [SLOTS-1:0] corrected_o,
    output logic             uncorrectable_o
);

  `include "jh_assert.svh"

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the origin and the missed flag of a sync matter here
  logic unused_sync;
  assign unused_sync = ^{sync_i.found_primary, sync_i.found_secondary};
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned CAPACITY = 40960;
  localparam int unsigned FIELD_W = SUM_W + READ_COUNT_W + 1;
  localparam int unsigned SAMPLE_DATA_W = FIELD_W * S;
  localparam int unsigned SAMPLE_CODES = (SAMPLE_DATA_W + SECDED_DATA_W - 1) / SECDED_DATA_W;
  localparam int unsigned SAMPLE_RAM_W = SAMPLE_DATA_W + SECDED_CHECK_W * SAMPLE_CODES;
  localparam int unsigned SAMPLE_WORDS = CAPACITY / S;
  localparam int unsigned SAMPLE_BANK_WORDS = SAMPLE_WORDS / 2;
  localparam int unsigned SAMPLE_ADDR_W = $clog2(SAMPLE_BANK_WORDS);
  localparam int unsigned HARD_W = SECDED_DATA_W;
  localparam int unsigned HARD_RAM_W = HARD_W + SECDED_CHECK_W;
  localparam int unsigned HARD_WORDS = CAPACITY / HARD_W;
  localparam int unsigned HARD_BANK_WORDS = HARD_WORDS / 2;
  localparam int unsigned HARD_LINES = HARD_BANK_WORDS / 2;
  localparam int unsigned HARD_LINE_W = 2 * HARD_RAM_W;
  localparam int unsigned LINE_ADDR_W = $clog2(HARD_LINES);
  localparam int unsigned LANE_W = $clog2(S);
  localparam int unsigned OFFSET_W = $clog2(HARD_W);
  localparam int unsigned WORD_SHIFT = $clog2(S);
  localparam int unsigned BANKS = 2;
  localparam int unsigned FIELD_SUM = 0;
  localparam int unsigned FIELD_COUNT = SUM_W;
  localparam int unsigned FIELD_ASPERITY = SUM_W + READ_COUNT_W;
  localparam int unsigned FRAME_EXTRA = CW_BITS + 4;

  typedef logic [FIELD_W-1:0] field_t;
  typedef logic [SAMPLE_DATA_W-1:0] sample_word_t;
  typedef logic [HARD_W-1:0] hard_word_t;
  typedef logic [LINE_ADDR_W-1:0] line_t;

  typedef struct packed {
    jh_index_t             base;
    jh_index_t             second_base;
    jh_index_t             boundary;
    jh_index_t             first_end;
    jh_index_t             second_start;
    logic                  split;
    logic                  first_found;
    logic                  second_found;
    logic [MARK_LEN_W-1:0] mark_len;
    jh_index_t             secondary_offset;
    jh_index_t             last_block;
  } layout_t;


  // Hard line of two protected words, the lower word first
  function automatic logic [HARD_LINE_W-1:0] hard_line(hard_word_t upper, hard_word_t lower);
    return {secded_check(upper), upper, secded_check(lower), lower};
  endfunction

  // Encode a sample word, the last code shortened
  function automatic logic [SAMPLE_RAM_W-1:0] sample_encode(sample_word_t data);
    logic [SAMPLE_CODES*SECDED_DATA_W-1:0] padded;
    logic [SAMPLE_RAM_W-1:0] encoded;
    padded = '0;
    padded[SAMPLE_DATA_W-1:0] = data;
    encoded = '0;
    encoded[SAMPLE_DATA_W-1:0] = data;
    for (int unsigned code = 0; code < SAMPLE_CODES; code++) begin
      encoded[SAMPLE_DATA_W+code*SECDED_CHECK_W+:SECDED_CHECK_W] =
          secded_check(padded[code*SECDED_DATA_W+:SECDED_DATA_W]);
    end
    return encoded;
  endfunction

  // One field of the front-end stream
  function automatic field_t sample_field(jh_eq_t sample, logic asperity);
    field_t field;
    field = '0;
    field[FIELD_SUM+:SUM_W] = SUM_W'(sample);
    field[FIELD_COUNT+:READ_COUNT_W] = READ_COUNT_W'(1);
    field[FIELD_ASPERITY] = asperity;
    return field;
  endfunction

  // Second fragment of a split read
  logic      fragment_pending_q;
  logic      second_window_q;
  logic      second_window;
  jh_index_t sample_position_q;
  jh_index_t second_start;

  assign second_window = window_start_i && (fragment_pending_q || rd_fragment_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fragment_pending_q <= 1'b0;
      second_window_q    <= 1'b0;
    end else if (flush_i || rd_start_i) begin
      fragment_pending_q <= 1'b0;
      second_window_q    <= 1'b0;
    end else begin
      if (rd_fragment_i) fragment_pending_q <= 1'b1;
      if (window_start_i) begin
        fragment_pending_q <= 1'b0;
        second_window_q    <= second_window;
      end
    end
  end

  // Front-end sample writes
  jh_index_t         sample_position;
  field_t    [S-1:0] sample_stage_q;
  field_t    [S-1:0] sample_merged;
  logic              sample_write;
  jh_index_t         sample_word;
  jh_index_t         sample_end_q      [SLOTS];

  always_comb begin
    sample_position = sample_position_q;
    if (window_start_i) sample_position = second_window ? second_start : '0;
    sample_word = sample_position >> WORD_SHIFT;
    sample_merged = (sample_position[LANE_W-1:0] == '0) ? '0 : sample_stage_q;
    for (int unsigned lane = 0; lane < L; lane++) begin
      sample_merged[sample_position[LANE_W-1:0]+LANE_W'(lane)] =
          sample_field(sample_i[lane], asperity_i);
    end
    sample_write = fe_store_i && sample_valid_i && sample_position < jh_index_t'(CAPACITY);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_position_q <= '0;
      sample_stage_q    <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) sample_end_q[slot] <= '0;
    end else if (flush_i) begin
      sample_position_q <= '0;
    end else begin
      if (window_start_i) begin
        sample_position_q <= sample_position;
        if (fe_store_i && !second_window) sample_end_q[SLOT_INDEX_W'(fe_slot_i)] <= '0;
      end
      if (sample_write) begin
        sample_position_q <= sample_position + jh_index_t'(L);
        sample_stage_q <= sample_merged;
        sample_end_q[SLOT_INDEX_W'(fe_slot_i)] <= sample_position + jh_index_t'(L);
      end
    end
  end

  // Frame layout, set at each window start and by the first usable sync of the window
  layout_t layout_q[SLOTS];
  logic    written_q[SLOTS];

  // Front-end hard bits
  jh_index_t  hard_count_q;
  jh_index_t  hard_count;
  jh_index_t  hard_position;
  hard_word_t hard_stage_q;
  hard_word_t hard_merged;
  logic       hard_write;
  jh_index_t  hard_word;
  jh_index_t  hard_end_q      [SLOTS];

  // Restart at the sector's first block, which can come after the next window start. The
  // second fragment's blocks carry on the count and move to its own start.
  always_comb begin
    hard_count = hard_first_i ? '0 : hard_count_q;
    hard_position = hard_count;
    if (layout_q[SLOT_INDEX_W'(hard_slot_i)].split && hard_count >= layout_q[SLOT_INDEX_W'(hard_slot_i)].first_end) begin
      hard_position = hard_count + layout_q[SLOT_INDEX_W'(hard_slot_i)].second_start - layout_q[SLOT_INDEX_W'(hard_slot_i)].first_end;
    end
    hard_word = hard_position >> OFFSET_W;
    hard_merged = (hard_position[OFFSET_W-1:0] == '0) ? '0 : hard_stage_q;
    hard_merged[hard_position[OFFSET_W-1:0]+:L] = hard_bits_i;
    hard_write = hard_store_i && hard_valid_i && hard_position < jh_index_t'(CAPACITY);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_count_q <= '0;
      hard_stage_q <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) hard_end_q[slot] <= '0;
    end else if (flush_i) begin
      hard_count_q <= '0;
    end else begin
      if (hard_first_i) begin
        hard_count_q <= '0;
        if (hard_store_i) hard_end_q[SLOT_INDEX_W'(hard_slot_i)] <= '0;
      end
      if (hard_write) begin
        hard_count_q <= hard_count + jh_index_t'(L);
        hard_stage_q <= hard_merged;
        hard_end_q[SLOT_INDEX_W'(hard_slot_i)] <= hard_position + jh_index_t'(L);
      end
    end
  end

  // Keep the front end's first word of each line for the second
  // A hard line holds words w and w + 2 of a bank, and the macro has no write mask, so the
  // second word is written with a copy of the first. Any other first word reads as zero.
  jh_slot_t                     fe_partner_slot_q[BANKS];
  line_t                        fe_partner_line_q[BANKS];
  hard_word_t                   fe_partner_q     [BANKS];
  logic     [HARD_LINE_W-1:0]   fe_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        fe_partner_slot_q[bank] <= '0;
        fe_partner_line_q[bank] <= '0;
        fe_partner_q[bank]      <= '0;
      end
    end else if (hard_write && !hard_word[1]) begin
      fe_partner_slot_q[hard_word[0]] <= hard_slot_i;
      fe_partner_line_q[hard_word[0]] <= line_t'(hard_word >> 2);
      fe_partner_q[hard_word[0]]      <= hard_merged;
    end
  end

  always_comb begin
    hard_word_t partner;
    partner = '0;
    if (fe_partner_slot_q[hard_word[0]] == hard_slot_i &&
        fe_partner_line_q[hard_word[0]] == line_t'(hard_word >> 2)) begin
      partner = fe_partner_q[hard_word[0]];
    end
    fe_line = hard_word[1] ? hard_line(hard_merged, partner) : hard_line('0, hard_merged);
  end

  // Framing of the stored read
  logic                  sync_taken_q;
  logic                  sync_take;
  logic [MARK_LEN_W-1:0] fe_mark_len;
  jh_index_t             fe_secondary_offset;
  jh_index_t             fe_last_block;
  jh_index_t             fe_boundary;

  always_comb begin
    jh_index_t frame_end;
    fe_mark_len = psets_i[fe_pset_i].mark_len;
    fe_secondary_offset = psets_i[fe_pset_i].secondary_offset;
    frame_end = (jh_index_t'(fe_mark_len) << 1) + jh_index_t'(FRAME_EXTRA);
    fe_last_block = (frame_end - 1'b1) & ~jh_index_t'(S - 1);

    // The second fragment takes over at written bit split_bit, after the secondary mark
    // when the first fragment holds it
    fe_boundary = jh_index_t'(fe_mark_len) + split_bit_i;
    if (fe_secondary_offset < split_bit_i) fe_boundary = fe_boundary + jh_index_t'(fe_mark_len);
    sync_take = fe_store_i && sync_valid_i && !sync_i.missed && !sync_taken_q && !window_start_i;
  end

  // Start the second fragment on a hard word of its own, so no written-back word holds both.
  // A first fragment cut short before B still keeps room for its frame positions up to B,
  // because the SISO writes their hard path back.
  always_comb begin
    jh_index_t first_frame_end;
    jh_index_t first_extent;
    first_frame_end = layout_q[SLOT_INDEX_W'(fe_slot_i)].base + fe_boundary;
    first_extent = (sample_position_q > first_frame_end) ? sample_position_q : first_frame_end;
    second_start = (first_extent + jh_index_t'(HARD_W - 1)) & ~jh_index_t'(HARD_W - 1);
  end

  // A fragment without an origin keeps a default base, so its hard path is still written back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_taken_q <= 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) layout_q[slot] <= '0;
    end else if (flush_i) begin
      sync_taken_q <= 1'b0;
    end else begin
      if (window_start_i) begin
        sync_taken_q <= 1'b0;
        if (fe_store_i) begin
          layout_q[SLOT_INDEX_W'(fe_slot_i)].mark_len <= fe_mark_len;
          layout_q[SLOT_INDEX_W'(fe_slot_i)].secondary_offset <= fe_secondary_offset;
          layout_q[SLOT_INDEX_W'(fe_slot_i)].last_block <= fe_last_block;
          layout_q[SLOT_INDEX_W'(fe_slot_i)].split <= second_window;
          if (second_window) begin
            layout_q[SLOT_INDEX_W'(fe_slot_i)].second_base <= second_start - fe_boundary;
            layout_q[SLOT_INDEX_W'(fe_slot_i)].boundary <= fe_boundary;
            layout_q[SLOT_INDEX_W'(fe_slot_i)].first_end <= sample_position_q;
            layout_q[SLOT_INDEX_W'(fe_slot_i)].second_start <= second_start;
          end else begin
            layout_q[SLOT_INDEX_W'(fe_slot_i)].base <= '0;
            layout_q[SLOT_INDEX_W'(fe_slot_i)].first_found  <= 1'b0;
            layout_q[SLOT_INDEX_W'(fe_slot_i)].second_found <= 1'b0;
          end
        end
      end else if (sync_take) begin
        sync_taken_q <= 1'b1;
        if (second_window_q) begin
          layout_q[SLOT_INDEX_W'(fe_slot_i)].second_base <=
              layout_q[SLOT_INDEX_W'(fe_slot_i)].second_start + sync_i.origin - layout_q[SLOT_INDEX_W'(fe_slot_i)].boundary;
          layout_q[SLOT_INDEX_W'(fe_slot_i)].second_found <= 1'b1;
        end else begin
          layout_q[SLOT_INDEX_W'(fe_slot_i)].base <= sync_i.origin - jh_index_t'(fe_mark_len);
          layout_q[SLOT_INDEX_W'(fe_slot_i)].first_found <= 1'b1;
        end
      end
    end
  end

  assign read_mark_len_o = layout_q[SLOT_INDEX_W'(read_slot_i)].mark_len;
  assign read_secondary_offset_o = layout_q[SLOT_INDEX_W'(read_slot_i)].secondary_offset;
  assign write_mark_len_o = layout_q[SLOT_INDEX_W'(write_slot_i)].mark_len;
  assign write_secondary_offset_o = layout_q[SLOT_INDEX_W'(write_slot_i)].secondary_offset;

  // Reads of the SISO port
  logic                        read_sample_fetch;
  logic                        read_hard_fetch;
  jh_index_t                   read_bank_word     [BANKS];
  jh_index_t                   read_hard_bank_word[BANKS];
  jh_slot_t                    read_ram_slot;
  logic      [SLOT_INDEX_W-1:0] read_slot_index;
  logic                        lane_corrected;
  logic                        lane_failed;
  logic                        lane_erased;
  logic                        read_seam;
  logic                        read_hard_seam;
  logic                        read_hard_ahead;

  assign read_slot_index = SLOT_INDEX_W'(read_ram_slot);

  // Past a sector's first pass every frame position reads the hard path written back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) written_q[slot] <= 1'b0;
    end else begin
      if (window_start_i && fe_store_i && !second_window) written_q[SLOT_INDEX_W'(fe_slot_i)] <= 1'b0;
      if (write_i && write_position_i == layout_q[SLOT_INDEX_W'(write_slot_i)].last_block) begin
        written_q[SLOT_INDEX_W'(write_slot_i)] <= 1'b1;
      end
    end
  end

  // Hard path write-back by lines
  logic     [      BANKS-1:0] back_write;
  jh_slot_t                   back_slot   [BANKS];
  line_t                      back_line   [BANKS];
  logic     [HARD_LINE_W-1:0] back_data   [BANKS];
  logic     [      BANKS-1:0] held_valid;
  jh_slot_t                   held_slot   [BANKS];

  jh_sbuf_pair #(
      .BUILD(BUILD)
  ) u_pair (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .write_i         (write_i),
      .write_slot_i    (write_slot_i),
      .write_position_i(write_position_i),
      .write_hard_i    (write_hard_i),
      .base_i          (layout_q[SLOT_INDEX_W'(write_slot_i)].base),
      .second_base_i   (layout_q[SLOT_INDEX_W'(write_slot_i)].second_base),
      .boundary_i      (layout_q[SLOT_INDEX_W'(write_slot_i)].boundary),
      .second_start_i  (layout_q[SLOT_INDEX_W'(write_slot_i)].second_start),
      .last_block_i    (layout_q[SLOT_INDEX_W'(write_slot_i)].last_block),
      .split_i         (layout_q[SLOT_INDEX_W'(write_slot_i)].split),
      .hard_fetch_i    (read_hard_fetch),
      .line_write_o    (back_write),
      .line_slot_o     (back_slot),
      .line_address_o  (back_line),
      .line_data_o     (back_data),
      .held_valid_o    (held_valid),
      .held_slot_o     (held_slot)
  );

  // Slot RAMs, two banks by word parity
  logic     [ SAMPLE_RAM_W-1:0] sample_read                [SLOTS] [BANKS];

  // Merge engine, with the front end's writes to the source banks
  logic                         merge_busy;
  jh_slot_t                     merge_source;
  jh_slot_t                     merge_target;
  logic     [        BANKS-1:0] merge_bank_busy;
  logic                         merge_source_read;
  logic                         merge_source_bank;
  logic     [SAMPLE_ADDR_W-1:0] merge_source_address;
  logic                         merge_target_read;
  logic                         merge_target_read_bank;
  logic     [SAMPLE_ADDR_W-1:0] merge_target_read_address;
  logic                         merge_target_write;
  logic                         merge_target_write_bank;
  logic     [SAMPLE_ADDR_W-1:0] merge_target_write_address;
  logic     [ SAMPLE_RAM_W-1:0] merge_target_data;
  logic     [ SAMPLE_RAM_W-1:0] merge_source_raw           [BANKS];
  logic     [ SAMPLE_RAM_W-1:0] merge_target_raw           [BANKS];
  logic                         merge_corrected;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      merge_bank_busy[bank] = fe_store_i && fe_slot_i == merge_source && sample_write &&
          sample_word[0] == 1'(bank);
      merge_source_raw[bank] = sample_read[SLOT_INDEX_W'(merge_source)][bank];
      merge_target_raw[bank] = sample_read[SLOT_INDEX_W'(merge_target)][bank];
    end
  end

  jh_sbuf_merge #(
      .BUILD(BUILD)
  ) u_merge (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (flush_i),
      .combine_valid_i       (combine_valid_i),
      .combine_source_i      (combine_source_i),
      .combine_target_i      (combine_target_i),
      .combine_done_o        (combine_done_o),
      .busy_o                (merge_busy),
      .source_o              (merge_source),
      .target_o              (merge_target),
      .source_split_i        (layout_q[SLOT_INDEX_W'(merge_source)].split),
      .source_first_found_i  (layout_q[SLOT_INDEX_W'(merge_source)].first_found),
      .source_second_found_i (layout_q[SLOT_INDEX_W'(merge_source)].second_found),
      .source_base_i         (layout_q[SLOT_INDEX_W'(merge_source)].base),
      .source_second_base_i  (layout_q[SLOT_INDEX_W'(merge_source)].second_base),
      .source_boundary_i     (layout_q[SLOT_INDEX_W'(merge_source)].boundary),
      .source_first_end_i    (layout_q[SLOT_INDEX_W'(merge_source)].first_end),
      .source_second_start_i (layout_q[SLOT_INDEX_W'(merge_source)].second_start),
      .source_end_i          (sample_end_q[SLOT_INDEX_W'(merge_source)]),
      .source_storing_i      (fe_store_i && fe_slot_i == merge_source),
      .source_bank_busy_i    (merge_bank_busy),
      .target_split_i        (layout_q[SLOT_INDEX_W'(merge_target)].split),
      .target_first_found_i  (layout_q[SLOT_INDEX_W'(merge_target)].first_found),
      .target_second_found_i (layout_q[SLOT_INDEX_W'(merge_target)].second_found),
      .target_base_i         (layout_q[SLOT_INDEX_W'(merge_target)].base),
      .target_second_base_i  (layout_q[SLOT_INDEX_W'(merge_target)].second_base),
      .target_boundary_i     (layout_q[SLOT_INDEX_W'(merge_target)].boundary),
      .target_first_end_i    (layout_q[SLOT_INDEX_W'(merge_target)].first_end),
      .target_last_block_i   (layout_q[SLOT_INDEX_W'(merge_target)].last_block),
      .target_end_i          (sample_end_q[SLOT_INDEX_W'(merge_target)]),
      .source_read_o         (merge_source_read),
      .source_bank_o         (merge_source_bank),
      .source_address_o      (merge_source_address),
      .source_raw_i          (merge_source_raw),
      .target_read_o         (merge_target_read),
      .target_read_bank_o    (merge_target_read_bank),
      .target_read_address_o (merge_target_read_address),
      .target_write_o        (merge_target_write),
      .target_write_bank_o   (merge_target_write_bank),
      .target_write_address_o(merge_target_write_address),
      .target_data_o         (merge_target_data),
      .target_raw_i          (merge_target_raw),
      .corrected_o           (merge_corrected)
  );
  logic [HARD_RAM_W-1:0] hard_read[SLOTS][BANKS];
  logic [SAMPLE_RAM_W-1:0] sample_encoded;

  assign sample_encoded = sample_encode(sample_merged);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic fe_here;
    logic read_here;
    logic hard_here;
    assign fe_here = fe_store_i && fe_slot_i == jh_slot_t'(slot);
    assign hard_here = hard_store_i && hard_slot_i == jh_slot_t'(slot);
    assign read_here = read_sample_fetch && read_slot_i == jh_slot_t'(slot);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                     sample_fe;
      logic                     merge_read_here;
      logic                     merge_write_here;
      logic                     hard_fe;
      logic                     hard_back;
      logic                     hard_reading;
      logic                     hard_upper_q;
      logic [SAMPLE_ADDR_W-1:0] sample_address;
      line_t                    hard_address;
      logic [  HARD_LINE_W-1:0] hard_data;
      logic [  HARD_LINE_W-1:0] hard_line_read;

      assign sample_fe = fe_here && sample_write && sample_word[0] == 1'(bank);
      assign merge_read_here = merge_busy &&
          ((merge_source_read && merge_source == jh_slot_t'(slot) &&
            merge_source_bank == 1'(bank)) ||
           (merge_target_read && merge_target == jh_slot_t'(slot) &&
            merge_target_read_bank == 1'(bank)));
      assign merge_write_here = merge_busy && merge_target_write &&
          merge_target == jh_slot_t'(slot) && merge_target_write_bank == 1'(bank);
      assign hard_fe = hard_here && hard_write && hard_word[0] == 1'(bank);
      assign hard_back = back_write[bank] && back_slot[bank] == jh_slot_t'(slot);
      assign hard_reading = read_hard_fetch && read_slot_i == jh_slot_t'(slot) && !hard_fe &&
          !hard_back;

      // The odd word of a read may be one past the even one
      always_comb begin
        if (sample_fe) begin
          sample_address = SAMPLE_ADDR_W'(sample_word >> 1);
        end else if (merge_write_here) begin
          sample_address = merge_target_write_address;
        end else if (merge_read_here && merge_source == jh_slot_t'(slot)) begin
          sample_address = merge_source_address;
        end else if (merge_read_here) begin
          sample_address = merge_target_read_address;
        end else begin
          sample_address = SAMPLE_ADDR_W'(read_bank_word[bank] >> 1);
        end
        if (hard_fe) begin
          hard_address = line_t'(hard_word >> 2);
          hard_data = fe_line;
        end else if (hard_back) begin
          hard_address = back_line[bank];
          hard_data = back_data[bank];
        end else begin
          hard_address = line_t'(read_hard_bank_word[bank] >> 2);
          hard_data = fe_line;
        end
      end

      jh_ram_sp #(
          .WORDS(SAMPLE_BANK_WORDS),
          .WIDTH(SAMPLE_RAM_W)
      ) u_sample (
          .clk_i       (clk_i),
          .enable_i    (sample_fe || read_here || merge_read_here || merge_write_here),
          .write_i     (sample_fe || merge_write_here),
          .address_i   (sample_address),
          .write_data_i(sample_fe ? sample_encoded : merge_target_data),
          .read_data_o (sample_read[slot][bank])
      );

      jh_ram_sp #(
          .WORDS(HARD_LINES),
          .WIDTH(HARD_LINE_W)
      ) u_hard (
          .clk_i       (clk_i),
          .enable_i    (hard_fe || hard_back || hard_reading),
          .write_i     (hard_fe || hard_back),
          .address_i   (hard_address),
          .write_data_i(hard_data),
          .read_data_o (hard_line_read)
      );

      // Select the word of the line last read
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) hard_upper_q <= 1'b0;
        else if (hard_reading) hard_upper_q <= read_hard_bank_word[bank][1];
      end

      assign hard_read[slot][bank] = hard_upper_q ? hard_line_read[HARD_LINE_W-1:HARD_RAM_W] :
          hard_line_read[HARD_RAM_W-1:0];

      /* verilator lint_off SYNCASYNCNET */
      // Assertions are disabled by the same asynchronous reset that clears the flops
      `JH_ASSERT(SampleOneOwner_A, clk_i, rst_ni, !(sample_fe && read_here))
      `JH_ASSERT(MergeOnePort_A, clk_i, rst_ni,
                 !((sample_fe || read_here) && (merge_read_here || merge_write_here)) &&
                 !(merge_read_here && merge_write_here))
      `JH_ASSERT(HardOneOwner_A, clk_i, rst_ni, !(hard_fe && (hard_back || read_here)))
      `JH_ASSERT(HardReadNotWritten_A, clk_i, rst_ni,
                 !(read_hard_fetch && read_slot_i == jh_slot_t'(slot) && (hard_fe || hard_back)))
      `JH_ASSERT(HardHeldApart_A, clk_i, rst_ni,
                 !(hard_fe && held_valid[bank] && held_slot[bank] == jh_slot_t'(slot)))
      /* verilator lint_on SYNCASYNCNET */
    end
  end

  // Fetch, lanes and seam status of the SISO port
  jh_sbuf_fetch #(
      .BUILD(BUILD)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .read_start_i      (read_start_i),
      .read_i            (read_i),
      .read_slot_i       (read_slot_i),
      .read_position_i   (read_position_i),
      .base_i            (layout_q[SLOT_INDEX_W'(read_slot_i)].base),
      .second_base_i     (layout_q[SLOT_INDEX_W'(read_slot_i)].second_base),
      .boundary_i        (layout_q[SLOT_INDEX_W'(read_slot_i)].boundary),
      .split_i           (layout_q[SLOT_INDEX_W'(read_slot_i)].split),
      .sample_fetch_o    (read_sample_fetch),
      .hard_fetch_o      (read_hard_fetch),
      .sample_word_o     (read_bank_word),
      .hard_word_o       (read_hard_bank_word),
      .ram_slot_o        (read_ram_slot),
      .ram_split_i       (layout_q[read_slot_index].split),
      .ram_first_found_i (layout_q[read_slot_index].first_found),
      .ram_second_found_i(layout_q[read_slot_index].second_found),
      .ram_first_end_i   (layout_q[read_slot_index].first_end),
      .ram_second_start_i(layout_q[read_slot_index].second_start),
      .ram_sample_end_i  (sample_end_q[read_slot_index]),
      .ram_hard_end_i    (hard_end_q[read_slot_index]),
      .ram_written_i     (written_q[read_slot_index]),
      .sample_raw_i      (sample_read[read_slot_index]),
      .hard_raw_i        (hard_read[read_slot_index]),
      .read_valid_o      (read_valid_o),
      .sample_o          (sample_o),
      .count_o           (count_o),
      .asperity_o        (asperity_o),
      .hard_o            (hard_o),
      .corrected_o       (lane_corrected),
      .failed_o          (lane_failed),
      .erased_o          (lane_erased),
      .seam_o            (read_seam),
      .hard_seam_o       (read_hard_seam),
      .hard_ahead_o      (read_hard_ahead)
  );

  // SECDED events of the read and the merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_o     <= '0;
      uncorrectable_o <= 1'b0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        corrected_o[slot] <= (lane_corrected && read_slot_index == SLOT_INDEX_W'(slot)) ||
            (merge_corrected && merge_source == jh_slot_t'(slot));
      end
      uncorrectable_o <= lane_failed;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  // Split sectors
  `JH_COVER(SeamStraddle_C, clk_i, rst_ni, read_seam)
  `JH_COVER(SeamHardAhead_C, clk_i, rst_ni, read_hard_ahead)
  `JH_COVER(SeamInsideWord_C, clk_i, rst_ni, read_hard_seam && !read_seam)
  `JH_COVER(FragmentErased_C, clk_i, rst_ni, lane_erased && layout_q[read_slot_index].split)
  `JH_COVER(FragmentSecondary_C, clk_i, rst_ni,
            sync_take && second_window_q && sync_i.found_secondary && !sync_i.found_primary)
  /* verilator lint_on SYNCASYNCNET */

endmodule
