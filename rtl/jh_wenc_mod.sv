// Write CRC and mask modulation

module jh_wenc_mod
  import jh_pkg::*;
(
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,

    // Sector start and host beats
    input logic              start_i,
    input logic [ CRC_W-1:0] crc_preset_i,
    input logic              beat_valid_i,
    input logic [DATA_W-1:0] beat_i,
    input logic              beat_last_i,

    // Modulated chunks, first bit in the top bit
    output logic              chunk_valid_o,
    output logic [DATA_W-1:0] chunk_o,
    output logic              chunk_last_o
);

  `include "jh_assert.svh"

  localparam int unsigned WORDS_PER_BEAT = DATA_W / MOD_WORD_W;
  localparam int unsigned SB_BEATS = SUPERBLOCK_WORDS / WORDS_PER_BEAT;
  localparam int unsigned SB_BEAT_W = $clog2(SB_BEATS);
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_WORDS = 64;
  localparam int unsigned CANDIDATES = 256;
  localparam int unsigned CAND_W = 8;
  localparam logic [7:0] MASK_PREFIX = 8'h96;
  localparam int unsigned POOL = 20;
  localparam int unsigned POOL_W = $clog2(POOL + 1);
  localparam int unsigned IN_WORDS = WORDS_PER_BEAT + 1;
  localparam int unsigned CHUNKS = MOD_BITS / DATA_W;
  localparam int unsigned CHUNK_CNT_W = $clog2(CHUNKS);
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h04C1_1DB7;

  typedef logic [MOD_WORD_W-1:0] word_t;

  // Advance the CRC over one beat, first bit in the top bit
  function automatic logic [CRC_W-1:0] crc_beat(logic [CRC_W-1:0] crc, logic [DATA_W-1:0] data);
    logic [CRC_W-1:0] value;
    value = crc;
    for (int index = DATA_W - 1; index >= 0; index--) begin
      value = {value[CRC_W-2:0], 1'b0} ^ ((value[CRC_W-1] ^ data[index]) ? CRC_POLY : '0);
    end
    return value;
  endfunction

  // Mark the candidates that one data word excludes
  function automatic logic [CANDIDATES-1:0] exclusions(word_t word);
    logic [CANDIDATES-1:0] vector;
    vector = '0;
    if (word[MOD_WORD_W-1:CAND_W] == MASK_PREFIX) vector[word[CAND_W-1:0]] = 1'b1;
    if (word[MOD_WORD_W-1:CAND_W] == ~MASK_PREFIX) vector[~word[CAND_W-1:0]] = 1'b1;
    return vector;
  endfunction

  // Byte order and CRC
  logic [DATA_W-1:0] swapped;
  logic [ CRC_W-1:0] crc_q;
  logic [ CRC_W-1:0] crc_base;
  logic [ CRC_W-1:0] crc_next;
  logic              crc_pending_q;

  always_comb begin
    for (int unsigned index = 0; index < DATA_W / 8; index++) begin
      swapped[DATA_W-1-8*index-:8] = beat_i[8*index+:8];
    end
  end

  assign crc_base = start_i ? crc_preset_i : crc_q;
  assign crc_next = crc_beat(crc_base, swapped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
      crc_pending_q <= 1'b0;
    end else if (clear_i) begin
      crc_pending_q <= 1'b0;
    end else begin
      if (start_i) crc_q <= crc_preset_i;
      if (beat_valid_i) crc_q <= crc_next;
      crc_pending_q <= beat_valid_i && beat_last_i;
    end
  end

  // Word beats, with the CRC beat after the last data beat
  logic              word_valid_q;
  logic [DATA_W-1:0] word_beat_q;
  logic              word_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_short_q <= 1'b0;
      word_beat_q  <= '0;
    end else if (clear_i) begin
      word_valid_q <= 1'b0;
      word_short_q <= 1'b0;
    end else begin
      word_valid_q <= beat_valid_i || crc_pending_q;
      word_short_q <= crc_pending_q;
      if (beat_valid_i) begin
        word_beat_q <= swapped;
      end else if (crc_pending_q) begin
        word_beat_q <= {crc_q, {(DATA_W - CRC_W) {1'b0}}};
      end
    end
  end

  // Write side of the superblock banks
  logic [SB_BEAT_W-1:0] write_beat_q;
  logic [BANK_W-1:0] write_bank_q;
  logic [CANDIDATES-1:0] excluded_q;
  logic [CANDIDATES-1:0] excluded_beat;
  logic write_end;

  always_comb begin
    excluded_beat = '0;
    for (int unsigned index = 0; index < WORDS_PER_BEAT; index++) begin
      // The spare word of the CRC beat is not data
      if (!(word_short_q && index == WORDS_PER_BEAT - 1)) begin
        excluded_beat |= exclusions(word_beat_q[DATA_W-1-MOD_WORD_W*index-:MOD_WORD_W]);
      end
    end
  end

  assign write_end = word_valid_q && (write_beat_q == SB_BEAT_W'(SB_BEATS - 1) || word_short_q);

  // Bank status: filled and waiting for its mask, or ready to read
  logic [BANKS-1:0] bank_full_q;
  logic [BANKS-1:0][CANDIDATES-1:0] bank_excluded_q;
  logic [BANKS-1:0] bank_short_q;
  logic [BANKS-1:0][SB_BEAT_W-1:0] bank_beats_q;
  logic [BANKS-1:0] bank_ready_q;
  logic [BANKS-1:0][MOD_WORD_W-1:0] bank_mask_q;
  logic [BANKS-1:0] bank_release;
  logic [BANKS-1:0][CAND_W-1:0] bank_choice;

  // Pick the smallest candidate that no word excludes
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_choice[bank] = '0;
      for (int index = CANDIDATES - 1; index >= 0; index--) begin
        if (!bank_excluded_q[bank][index]) bank_choice[bank] = CAND_W'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_beat_q <= '0;
      write_bank_q <= '0;
      excluded_q <= '0;
      bank_full_q <= '0;
      bank_ready_q <= '0;
      bank_short_q <= '0;
      bank_beats_q <= '0;
      bank_excluded_q <= '0;
      bank_mask_q <= '0;
    end else if (clear_i || start_i) begin
      write_beat_q <= '0;
      write_bank_q <= '0;
      excluded_q   <= '0;
      bank_full_q  <= '0;
      bank_ready_q <= '0;
    end else begin
      if (word_valid_q) begin
        if (write_end) begin
          write_beat_q <= '0;
          write_bank_q <= (write_bank_q == BANK_W'(BANKS - 1)) ? '0 : write_bank_q + 1'b1;
          excluded_q <= '0;
          bank_full_q[write_bank_q] <= 1'b1;
          bank_excluded_q[write_bank_q] <= excluded_q | excluded_beat;
          bank_short_q[write_bank_q] <= word_short_q;
          bank_beats_q[write_bank_q] <= write_beat_q;
        end else begin
          write_beat_q <= write_beat_q + 1'b1;
          excluded_q   <= excluded_q | excluded_beat;
        end
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_full_q[bank] && !bank_ready_q[bank]) begin
          bank_mask_q[bank]  <= {MASK_PREFIX, bank_choice[bank]};
          bank_ready_q[bank] <= 1'b1;
        end
        if (bank_release[bank]) begin
          bank_full_q[bank]  <= 1'b0;
          bank_ready_q[bank] <= 1'b0;
        end
      end
    end
  end

  // Read side of the superblock banks
  logic [BANK_W-1:0] read_bank_q;
  logic [SB_BEAT_W-1:0] read_beat_q;
  logic read_active;
  logic read_first;
  logic read_last;
  logic data_valid_q;
  logic data_first_q;
  logic data_short_q;
  logic [BANK_W-1:0] data_bank_q;
  logic [BANKS-1:0][DATA_W-1:0] bank_data;

  assign read_active = bank_ready_q[read_bank_q];
  assign read_first  = (read_beat_q == '0);
  assign read_last   = read_active && (read_beat_q == bank_beats_q[read_bank_q]);

  always_comb begin
    bank_release = '0;
    if (read_last) bank_release[read_bank_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q  <= '0;
      read_beat_q  <= '0;
      data_valid_q <= 1'b0;
      data_first_q <= 1'b0;
      data_short_q <= 1'b0;
      data_bank_q  <= '0;
    end else if (clear_i || start_i) begin
      read_bank_q  <= '0;
      read_beat_q  <= '0;
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_active;
      data_first_q <= read_first;
      data_short_q <= read_last && bank_short_q[read_bank_q];
      data_bank_q  <= read_bank_q;
      if (read_active) begin
        if (read_last) begin
          read_beat_q <= '0;
          read_bank_q <= (read_bank_q == BANK_W'(BANKS - 1)) ? '0 : read_bank_q + 1'b1;
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic write_here;
    logic read_here;

    assign write_here = word_valid_q && (write_bank_q == BANK_W'(bank));
    assign read_here  = read_active && (read_bank_q == BANK_W'(bank));

    jh_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk_i       (clk_i),
        .enable_i    (write_here || read_here),
        .write_i     (write_here),
        .address_i   (write_here ? write_beat_q : read_beat_q),
        .write_data_i(word_beat_q),
        .read_data_o (bank_data[bank])
    );

    `JH_ASSERT_NEVER(bank_port_conflict_a, clk_i, rst_ni, write_here && read_here)
  end

  `JH_ASSERT_NEVER(bank_overwrite_a, clk_i, rst_ni, word_valid_q && bank_full_q[write_bank_q])

  // Masked words into the packer, the mask word first in each superblock
  logic [IN_WORDS-1:0][MOD_WORD_W-1:0] in_words;
  logic [POOL_W-1:0] in_count;
  logic [MOD_WORD_W-1:0] mask;
  logic [WORDS_PER_BEAT-1:0][MOD_WORD_W-1:0] masked;

  assign mask = bank_mask_q[data_bank_q];

  always_comb begin
    for (int unsigned index = 0; index < WORDS_PER_BEAT; index++) begin
      masked[index] = bank_data[data_bank_q][DATA_W-1-MOD_WORD_W*index-:MOD_WORD_W] ^ mask;
    end
    in_words = '0;
    in_count = '0;
    if (data_valid_q) begin
      if (data_first_q) begin
        in_words[0] = mask;
        for (int unsigned index = 0; index < WORDS_PER_BEAT; index++) begin
          in_words[index+1] = masked[index];
        end
      end else begin
        for (int unsigned index = 0; index < WORDS_PER_BEAT; index++) begin
          in_words[index] = masked[index];
        end
      end
      in_count = POOL_W'(WORDS_PER_BEAT) + POOL_W'(data_first_q) - POOL_W'(data_short_q);
    end
  end

  // Pack words into full chunks
  logic [POOL-1:0][MOD_WORD_W-1:0] pool_q, pool_d;
  logic [POOL_W-1:0] pool_count_q, pool_count_d;
  logic [POOL+IN_WORDS-1:0][MOD_WORD_W-1:0] joined;
  logic [POOL_W:0] total;
  logic emit;
  logic [CHUNK_CNT_W-1:0] chunk_count_q;

  always_comb begin
    for (int unsigned index = 0; index < POOL + IN_WORDS; index++) begin
      joined[index] = '0;
      if (index < POOL && POOL_W'(index) < pool_count_q) begin
        joined[index] = pool_q[index];
      end else begin
        for (int unsigned slot = 0; slot < IN_WORDS; slot++) begin
          if ((POOL_W + 1)'(index) == (POOL_W + 1)'(pool_count_q) + (POOL_W + 1)'(slot)) begin
            joined[index] = in_words[slot];
          end
        end
      end
    end
    total = (POOL_W + 1)'(pool_count_q) + (POOL_W + 1)'(in_count);
    emit  = (total >= (POOL_W + 1)'(WORDS_PER_BEAT));
    for (int unsigned index = 0; index < POOL; index++) begin
      pool_d[index] = emit ? joined[index+WORDS_PER_BEAT] : joined[index];
    end
    pool_count_d = emit ? POOL_W'(total - (POOL_W + 1)'(WORDS_PER_BEAT)) : POOL_W'(total);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_count_q <= '0;
      chunk_count_q <= '0;
      chunk_valid_o <= 1'b0;
      chunk_last_o <= 1'b0;
      chunk_o <= '0;
    end else if (clear_i || start_i) begin
      pool_count_q  <= '0;
      chunk_count_q <= '0;
      chunk_valid_o <= 1'b0;
      chunk_last_o  <= 1'b0;
    end else begin
      pool_count_q  <= pool_count_d;
      chunk_valid_o <= emit;
      chunk_last_o  <= emit && (chunk_count_q == CHUNK_CNT_W'(CHUNKS - 1));
      if (emit) begin
        chunk_o <= {joined[0], joined[1], joined[2], joined[3]};
        chunk_count_q <= chunk_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pool_q <= pool_d;
  end

  `JH_ASSERT_NEVER(pool_overflow_a, clk_i, rst_ni, total > (POOL_W + 1)'(POOL + WORDS_PER_BEAT))
  `JH_ASSERT_NEVER(start_in_sector_a, clk_i, rst_ni, start_i && word_valid_q)

endmodule
