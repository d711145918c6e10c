// Sample slot pool

module jh_sbuf_slot
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD),
    localparam int unsigned S = siso_lanes(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Front-end writes in stream order
    input logic                fe_store_i,
    input jh_slot_t            fe_slot_i,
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

    // SISO block reads by frame position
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

    output logic corrected_o,
    output logic uncorrectable_o
);

  `include "jh_assert.svh"

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the origin and the missed flag of a sync matter here
  logic unused_sync;
  assign unused_sync = ^{sync_i.found_primary, sync_i.found_secondary};
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned SLOTS = slots(BUILD);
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
  localparam int unsigned HARD_ADDR_W = $clog2(HARD_BANK_WORDS);
  localparam int unsigned HARD_SHIFT_W = $clog2(2 * HARD_W);
  localparam int unsigned BLOCKS_PER_HARD = HARD_W / S;
  localparam int unsigned LANE_W = $clog2(S);
  localparam int unsigned OFFSET_W = $clog2(HARD_W);
  localparam int unsigned WORD_SHIFT = $clog2(S);
  localparam int unsigned BANKS = 2;
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned FIELD_SUM = 0;
  localparam int unsigned FIELD_COUNT = SUM_W;
  localparam int unsigned FIELD_ASPERITY = SUM_W + READ_COUNT_W;
  localparam int unsigned FRAME_EXTRA = CW_BITS + 4;

  typedef logic [FIELD_W-1:0] field_t;
  typedef logic [SAMPLE_DATA_W-1:0] sample_word_t;
  typedef logic [HARD_W-1:0] hard_word_t;

  typedef struct packed {
    jh_index_t             base;
    logic [MARK_LEN_W-1:0] mark_len;
    jh_index_t             secondary_offset;
    jh_index_t             last_block;
  } layout_t;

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

  // Front-end sample writes
  jh_index_t         sample_position_q;
  jh_index_t         sample_position;
  field_t    [S-1:0] sample_stage_q;
  field_t    [S-1:0] sample_merged;
  logic              sample_write;
  jh_index_t         sample_word;
  jh_index_t         sample_end_q      [SLOTS];

  always_comb begin
    sample_position = window_start_i ? '0 : sample_position_q;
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
        sample_position_q <= '0;
        if (fe_store_i) sample_end_q[SLOT_INDEX_W'(fe_slot_i)] <= '0;
      end
      if (sample_write) begin
        sample_position_q <= sample_position + jh_index_t'(L);
        sample_stage_q <= sample_merged;
        sample_end_q[SLOT_INDEX_W'(fe_slot_i)] <= sample_position + jh_index_t'(L);
      end
    end
  end

  // Front-end hard bits
  jh_index_t  hard_position_q;
  jh_index_t  hard_position;
  hard_word_t hard_stage_q;
  hard_word_t hard_merged;
  logic       hard_write;
  jh_index_t  hard_word;
  jh_index_t  hard_end_q      [SLOTS];

  // Restart at the sector's first block, which can come after the next window start
  always_comb begin
    hard_position = hard_first_i ? '0 : hard_position_q;
    hard_word = hard_position >> OFFSET_W;
    hard_merged = (hard_position[OFFSET_W-1:0] == '0) ? '0 : hard_stage_q;
    hard_merged[hard_position[OFFSET_W-1:0]+:L] = hard_bits_i;
    hard_write = hard_store_i && hard_valid_i && hard_position < jh_index_t'(CAPACITY);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_position_q <= '0;
      hard_stage_q    <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) hard_end_q[slot] <= '0;
    end else if (flush_i) begin
      hard_position_q <= '0;
    end else begin
      if (hard_first_i) begin
        hard_position_q <= '0;
        if (hard_store_i) hard_end_q[SLOT_INDEX_W'(hard_slot_i)] <= '0;
      end
      if (hard_write) begin
        hard_position_q <= hard_position + jh_index_t'(L);
        hard_stage_q <= hard_merged;
        hard_end_q[SLOT_INDEX_W'(hard_slot_i)] <= hard_position + jh_index_t'(L);
      end
    end
  end

  // Frame layout from the first usable sync of the window
  layout_t layout_q   [SLOTS];
  logic    sync_taken_q;
  layout_t sync_layout;

  always_comb begin
    jh_index_t frame_end;
    sync_layout.mark_len = psets_i[fe_pset_i].mark_len;
    sync_layout.secondary_offset = psets_i[fe_pset_i].secondary_offset;
    sync_layout.base = sync_i.origin - jh_index_t'(sync_layout.mark_len);
    frame_end = (jh_index_t'(sync_layout.mark_len) << 1) + jh_index_t'(FRAME_EXTRA);
    sync_layout.last_block = (frame_end - 1'b1) & ~jh_index_t'(S - 1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_taken_q <= 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) layout_q[slot] <= '0;
    end else if (flush_i) begin
      sync_taken_q <= 1'b0;
    end else begin
      if (window_start_i) begin
        sync_taken_q <= 1'b0;
      end else if (fe_store_i && sync_valid_i && !sync_i.missed && !sync_taken_q) begin
        sync_taken_q <= 1'b1;
        layout_q[SLOT_INDEX_W'(fe_slot_i)] <= sync_layout;
      end
    end
  end

  assign read_mark_len_o = layout_q[SLOT_INDEX_W'(read_slot_i)].mark_len;
  assign read_secondary_offset_o = layout_q[SLOT_INDEX_W'(read_slot_i)].secondary_offset;
  assign write_mark_len_o = layout_q[SLOT_INDEX_W'(write_slot_i)].mark_len;
  assign write_secondary_offset_o = layout_q[SLOT_INDEX_W'(write_slot_i)].secondary_offset;

  // Read addresses
  jh_index_t              read_stream;
  jh_index_t              read_sample_word;
  jh_index_t              read_hard_word;
  logic      [LANE_W-1:0] read_block_phase;
  logic                   read_hard;

  always_comb begin
    read_stream = layout_q[SLOT_INDEX_W'(read_slot_i)].base + read_position_i;
    read_sample_word = read_stream >> WORD_SHIFT;
    read_hard_word = read_stream >> OFFSET_W;
    read_block_phase = LANE_W'((read_position_i >> WORD_SHIFT) & jh_index_t'(BLOCKS_PER_HARD - 1));
    read_hard = read_i && read_block_phase == '0;
  end

  // Hard path write-back, combined into whole words
  typedef struct packed {
    jh_slot_t   slot;
    jh_index_t  word;
    hard_word_t data;
  } hard_write_t;

  hard_word_t                back_acc_q;
  jh_index_t                 back_word_q;
  logic        [  QUEUE_W:0] queue_count_q;
  logic        [QUEUE_W-1:0] queue_head_q;
  hard_write_t               queue_q        [QUEUE];
  logic        [        1:0] push_count;
  hard_write_t               push           [    2];
  hard_word_t                back_acc_next;
  jh_index_t                 back_word_next;
  logic                      drain;

  always_comb begin
    jh_index_t                stream;
    jh_index_t                word;
    logic      [OFFSET_W-1:0] offset;
    logic      [2*HARD_W-1:0] window;
    logic                     complete;
    logic                     spill;
    stream = layout_q[SLOT_INDEX_W'(write_slot_i)].base + write_position_i;
    word = stream >> OFFSET_W;
    offset = stream[OFFSET_W-1:0];
    window = '0;
    window[HARD_W-1:0] = (write_position_i == '0) ? '0 : back_acc_q;
    window[HARD_SHIFT_W'(offset)+:S] = write_hard_i;
    complete = 32'(offset) + S >= HARD_W;
    spill = 32'(offset) + S > HARD_W;
    push_count = '0;
    push[0] = '0;
    push[1] = '0;
    back_acc_next = back_acc_q;
    back_word_next = back_word_q;
    if (write_i) begin
      if (complete) begin
        push[0] = '{slot: write_slot_i, word: word, data: window[HARD_W-1:0]};
        push_count = 2'd1;
        back_acc_next = window[2*HARD_W-1:HARD_W];
        back_word_next = word + 1'b1;
      end else begin
        back_acc_next  = window[HARD_W-1:0];
        back_word_next = word;
      end

      // Flush the open word after the last block of the pass
      if (write_position_i == layout_q[SLOT_INDEX_W'(write_slot_i)].last_block && (spill || !complete)) begin
        push[push_count[0]] = '{slot: write_slot_i, word: back_word_next, data: back_acc_next};
        push_count = push_count + 1'b1;
      end
    end
  end

  assign drain = queue_count_q != '0 && !read_hard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_acc_q <= '0;
      back_word_q <= '0;
      queue_count_q <= '0;
      queue_head_q <= '0;
      for (int unsigned index = 0; index < QUEUE; index++) queue_q[index] <= '0;
    end else if (flush_i) begin
      queue_count_q <= '0;
      queue_head_q  <= '0;
    end else begin
      back_acc_q  <= back_acc_next;
      back_word_q <= back_word_next;
      for (int unsigned index = 0; index < 2; index++) begin
        if (index < 32'(push_count)) begin
          queue_q[QUEUE_W'(queue_head_q+QUEUE_W'(queue_count_q)+QUEUE_W'(index))] <= push[index];
        end
      end
      if (drain) queue_head_q <= queue_head_q + 1'b1;
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(push_count) - (QUEUE_W + 1)'(drain);
    end
  end

  hard_write_t queue_head;
  assign queue_head = queue_q[queue_head_q];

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
      .source_base_i         (layout_q[SLOT_INDEX_W'(merge_source)].base),
      .source_end_i          (sample_end_q[SLOT_INDEX_W'(merge_source)]),
      .source_storing_i      (fe_store_i && fe_slot_i == merge_source),
      .source_bank_busy_i    (merge_bank_busy),
      .target_base_i         (layout_q[SLOT_INDEX_W'(merge_target)].base),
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
  logic [HARD_RAM_W-1:0] hard_encoded;
  logic [HARD_RAM_W-1:0] drain_encoded;

  assign sample_encoded = sample_encode(sample_merged);
  assign hard_encoded   = {secded_check(hard_merged), hard_merged};
  assign drain_encoded  = {secded_check(queue_head.data), queue_head.data};

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic fe_here;
    logic read_here;
    logic drain_here;
    logic hard_here;
    assign fe_here = fe_store_i && fe_slot_i == jh_slot_t'(slot);
    assign hard_here = hard_store_i && hard_slot_i == jh_slot_t'(slot);
    assign read_here = read_i && read_slot_i == jh_slot_t'(slot);
    assign drain_here = drain && queue_head.slot == jh_slot_t'(slot);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                     sample_fe;
      logic                     merge_read_here;
      logic                     merge_write_here;
      logic                     hard_fe;
      logic                     hard_drain;
      logic [SAMPLE_ADDR_W-1:0] sample_address;
      logic [  HARD_ADDR_W-1:0] hard_address;
      logic [   HARD_RAM_W-1:0] hard_data;

      assign sample_fe = fe_here && sample_write && sample_word[0] == 1'(bank);
      assign merge_read_here = merge_busy &&
          ((merge_source_read && merge_source == jh_slot_t'(slot) &&
            merge_source_bank == 1'(bank)) ||
           (merge_target_read && merge_target == jh_slot_t'(slot) &&
            merge_target_read_bank == 1'(bank)));
      assign merge_write_here = merge_busy && merge_target_write &&
          merge_target == jh_slot_t'(slot) && merge_target_write_bank == 1'(bank);
      assign hard_fe = hard_here && hard_write && hard_word[0] == 1'(bank);
      assign hard_drain = drain_here && queue_head.word[0] == 1'(bank);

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
          sample_address = SAMPLE_ADDR_W'((read_sample_word + 16'(bank == 0 &&
                                                                   read_sample_word[0])) >> 1);
        end
        if (hard_fe) begin
          hard_address = HARD_ADDR_W'(hard_word >> 1);
          hard_data = hard_encoded;
        end else if (hard_drain) begin
          hard_address = HARD_ADDR_W'(queue_head.word >> 1);
          hard_data = drain_encoded;
        end else begin
          hard_address = HARD_ADDR_W'((read_hard_word + 16'(bank == 0 && read_hard_word[0])) >> 1);
          hard_data = hard_encoded;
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
          .WORDS(HARD_BANK_WORDS),
          .WIDTH(HARD_RAM_W)
      ) u_hard (
          .clk_i       (clk_i),
          .enable_i    (hard_fe || hard_drain || (read_here && read_hard)),
          .write_i     (hard_fe || hard_drain),
          .address_i   (hard_address),
          .write_data_i(hard_data),
          .read_data_o (hard_read[slot][bank])
      );

      /* verilator lint_off SYNCASYNCNET */
      // Assertions are disabled by the same asynchronous reset that clears the flops
      `JH_ASSERT(SampleOneOwner_A, clk_i, rst_ni, !(sample_fe && read_here))
      `JH_ASSERT(MergeOnePort_A, clk_i, rst_ni,
                 !((sample_fe || read_here) && (merge_read_here || merge_write_here)) &&
                 !(merge_read_here && merge_write_here))
      `JH_ASSERT(HardOneOwner_A, clk_i, rst_ni, !(hard_fe && (hard_drain || read_here)))
      /* verilator lint_on SYNCASYNCNET */
    end
  end

  // Read stage one
  logic                         read_q;
  jh_slot_t                     read_slot_q;
  logic                         read_odd_q;
  logic      [      LANE_W-1:0] read_shift_q;
  logic                         read_hard_q;
  logic                         read_hard_odd_q;
  logic      [HARD_SHIFT_W-1:0] read_hard_shift_q;
  jh_index_t                    read_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q            <= 1'b0;
      read_slot_q       <= '0;
      read_odd_q        <= 1'b0;
      read_shift_q      <= '0;
      read_hard_q       <= 1'b0;
      read_hard_odd_q   <= 1'b0;
      read_hard_shift_q <= '0;
      read_stream_q     <= '0;
    end else begin
      read_q       <= read_i && !flush_i;
      read_slot_q  <= read_slot_i;
      read_odd_q   <= read_sample_word[0];
      read_shift_q <= read_stream[LANE_W-1:0];
      read_hard_q  <= read_hard;
      if (read_hard) read_hard_odd_q <= read_hard_word[0];
      read_hard_shift_q <= HARD_SHIFT_W'(layout_q[SLOT_INDEX_W'(read_slot_i)].base[OFFSET_W-1:0]) +
          HARD_SHIFT_W'(32'(read_block_phase) * S);
      read_stream_q <= read_stream;
    end
  end

  // Correct the two sample words and flag fields of a failed code
  field_t [2*S-1:0] pair_fields;
  logic   [2*S-1:0] pair_corrected;
  logic   [2*S-1:0] pair_failed;

  for (genvar half = 0; half < 2; half++) begin : g_sample_decode
    logic [SAMPLE_RAM_W-1:0] raw;
    sample_word_t data;
    logic [SAMPLE_CODES-1:0] code_corrected;
    logic [SAMPLE_CODES-1:0] code_failed;
    assign raw = sample_read[SLOT_INDEX_W'(read_slot_q)][1'(half)^read_odd_q];

    for (genvar code = 0; code < SAMPLE_CODES; code++) begin : g_code
      localparam int unsigned LOW = code * SECDED_DATA_W;
      localparam int unsigned WIDTH = (SAMPLE_DATA_W - LOW < SECDED_DATA_W) ?
          SAMPLE_DATA_W - LOW : SECDED_DATA_W;
      jh_secded_result_t result;
      assign result = secded_decode(
          SECDED_DATA_W'(raw[LOW+:WIDTH]), raw[SAMPLE_DATA_W+code*SECDED_CHECK_W+:SECDED_CHECK_W]
      );
      assign data[LOW+:WIDTH] = result.data[WIDTH-1:0];
      assign code_corrected[code] = result.corrected;
      assign code_failed[code] = result.uncorrectable;
    end

    for (genvar lane = 0; lane < S; lane++) begin : g_field
      localparam int unsigned FIRST = lane * FIELD_W / SECDED_DATA_W;
      localparam int unsigned LAST = (lane * FIELD_W + FIELD_W - 1) / SECDED_DATA_W;
      assign pair_fields[half*S+lane] = code_failed[LAST:FIRST] != '0 ?
          field_t'(1 << FIELD_ASPERITY) : data[lane*FIELD_W+:FIELD_W];
      assign pair_corrected[half*S+lane] = code_corrected[LAST:FIRST] != '0;
      assign pair_failed[half*S+lane] = code_failed[LAST:FIRST] != '0;
    end
  end

  // Correct the hard window, or reuse the one read earlier
  logic [2*HARD_W-1:0] hard_window_q;
  logic [         1:0] hard_failed_q;
  logic [         1:0] hard_corrected_q;
  logic [2*HARD_W-1:0] hard_window;
  logic [         1:0] hard_failed;
  logic [         1:0] hard_corrected;

  for (genvar half = 0; half < 2; half++) begin : g_hard_decode
    jh_secded_result_t result;
    logic [HARD_RAM_W-1:0] raw;
    assign raw = hard_read[SLOT_INDEX_W'(read_slot_q)][1'(half)^read_hard_odd_q];
    assign result = secded_decode(raw[HARD_W-1:0], raw[HARD_W+:SECDED_CHECK_W]);
    assign hard_window[half*HARD_W+:HARD_W] = read_hard_q ? result.data :
        hard_window_q[half*HARD_W+:HARD_W];
    assign hard_failed[half] = read_hard_q ? result.uncorrectable : hard_failed_q[half];
    assign hard_corrected[half] = read_hard_q ? result.corrected : hard_corrected_q[half];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_window_q    <= '0;
      hard_failed_q    <= '0;
      hard_corrected_q <= '0;
    end else if (read_q) begin
      hard_window_q    <= hard_window;
      hard_failed_q    <= hard_failed;
      hard_corrected_q <= hard_corrected;
    end
  end

  // Select the lanes, blank positions the front end never wrote
  logic   [S-1:0] lane_corrected;
  logic   [S-1:0] lane_failed;
  field_t [S-1:0] lane_field;
  logic   [S-1:0] lane_hard;

  always_comb begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      int unsigned sample_index;
      int unsigned hard_index;
      jh_index_t stream;
      logic sample_known;
      logic hard_known;
      sample_index = 32'(read_shift_q) + lane;
      hard_index = 32'(read_hard_shift_q) + lane;
      stream = read_stream_q + jh_index_t'(lane);
      sample_known = stream < sample_end_q[SLOT_INDEX_W'(read_slot_q)];
      hard_known = stream < hard_end_q[SLOT_INDEX_W'(read_slot_q)];
      lane_field[lane] = sample_known ? pair_fields[sample_index] : '0;
      lane_hard[lane] = hard_known && hard_window[hard_index];
      if (hard_known && hard_failed[hard_index/HARD_W]) lane_field[lane][FIELD_ASPERITY] = 1'b1;
      lane_corrected[lane] = (sample_known && pair_corrected[sample_index]) ||
          (hard_known && hard_corrected[hard_index/HARD_W]);
      lane_failed[lane] = (sample_known && pair_failed[sample_index]) ||
          (hard_known && hard_failed[hard_index/HARD_W]);
    end
  end

  // Read stage two
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o    <= 1'b0;
      sample_o        <= '0;
      count_o         <= '0;
      asperity_o      <= '0;
      hard_o          <= '0;
      corrected_o     <= 1'b0;
      uncorrectable_o <= 1'b0;
    end else begin
      read_valid_o    <= read_q && !flush_i;
      corrected_o     <= (read_q && lane_corrected != '0) || merge_corrected;
      uncorrectable_o <= read_q && lane_failed != '0;
      if (read_q) begin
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
  `JH_ASSERT(QueueNoOverflow_A, clk_i, rst_ni,
             32'(queue_count_q) + 32'(push_count) <= QUEUE + 32'(drain))
  `JH_ASSERT(ReadAligned_A, clk_i, rst_ni, read_i |-> read_position_i[LANE_W-1:0] == '0)
  `JH_ASSERT(ReadInOrder_A, clk_i, rst_ni,
             read_i && read_block_phase != '0 |-> $past(read_i) && $past(read_position_i)
             + jh_index_t'(S) == read_position_i && $past(read_slot_i) == read_slot_i)
  `JH_ASSERT(ReadInside_A, clk_i, rst_ni, read_i |-> 32'(read_stream) + 2 * HARD_W <= CAPACITY)
  /* verilator lint_on SYNCASYNCNET */

endmodule
