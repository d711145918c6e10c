// Decision entry pool

module jh_sbuf_entry
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    // Viterbi info bits of the stored sector
    input logic                   info_store_i,
    input jh_entry_t              info_entry_i,
    input logic                   info_valid_i,
    input logic                   info_first_i,
    input jh_index_t              info_index_i,
    input logic      [DATA_W-1:0] info_word_i,

    // Decoder info bits and erasure flags, one group of two RAM words a clock
    input logic                       dec_entry_write_i,
    input jh_entry_t                  dec_entry_i,
    input jh_index_t                  dec_entry_index_i,
    input logic      [GROUP_BITS-1:0] dec_entry_word_i,

    // RS decoder reads, 2 clocks of latency
    input  logic                     rs_read_i,
    input  jh_entry_t                rs_entry_i,
    input  jh_index_t                rs_read_index_i,
    output logic                     rs_read_valid_o,
    output logic      [2*DATA_W-1:0] rs_read_data_o,
    output logic      [2*DATA_W-1:0] rs_read_erase_o,
    output logic                     rs_read_error_o,

    output logic corrected_o,
    output logic uncorrectable_o
);

  `include "jh_assert.svh"

  localparam int unsigned ENTRIES = entries(BUILD);
  localparam int unsigned HALF_W = SECDED_DATA_W + SECDED_CHECK_W;
  localparam int unsigned WORD_W = 2 * HALF_W;
  localparam int unsigned INFO_WORDS = INFO_BITS / (2 * DATA_W);
  localparam int unsigned ERASE_WORDS = 22;
  localparam int unsigned ENTRY_WORDS = INFO_WORDS + ERASE_WORDS;
  localparam int unsigned BANK_WORDS = ENTRY_WORDS / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned INFO_GROUPS = INFO_WORDS / 2;
  localparam int unsigned ERASE_GROUPS = ERASE_WORDS / 2;
  localparam int unsigned ERASE_W = $clog2(ERASE_GROUPS);
  localparam int unsigned GROUP_CODES = GROUP_BITS / DATA_W;

  typedef logic [BANK_ADDR_W-1:0] bank_address_t;

  // Encode one 128-bit RAM word
  function automatic logic [WORD_W-1:0] encode_word(logic [2*DATA_W-1:0] data);
    return {
      secded_check(data[DATA_W+:DATA_W]),
      data[DATA_W+:DATA_W],
      secded_check(data[0+:DATA_W]),
      data[0+:DATA_W]
    };
  endfunction

  // Pair the 64-bit Viterbi words into one RAM word
  logic                   fe_write;
  logic                   fe_commit;
  logic                   fe_even_valid_q;
  logic      [DATA_W-1:0] fe_even_data_q;
  jh_index_t              fe_even_index_q;
  logic      [WORD_W-1:0] fe_word;
  jh_index_t              fe_ram_index;

  assign fe_write = info_valid_i && info_store_i;
  assign fe_commit = fe_write && info_index_i[0];
  assign fe_ram_index = info_index_i >> 1;
  // Pair a first word that is odd with zeros, since its even word lies in a missing fragment
  assign fe_word = encode_word({info_word_i, info_first_i ? '0 : fe_even_data_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_even_valid_q <= 1'b0;
      fe_even_data_q  <= '0;
      fe_even_index_q <= '0;
    end else if (fe_write) begin
      fe_even_valid_q <= !info_index_i[0];
      if (!info_index_i[0]) begin
        fe_even_data_q  <= info_word_i;
        fe_even_index_q <= info_index_i;
      end
    end
  end

  // Encode the decoder's group, which fills the same address of both banks
  logic [1:0][WORD_W-1:0] dec_words;

  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      dec_words[half] = encode_word(dec_entry_word_i[half*2*DATA_W+:2*DATA_W]);
    end
  end

  // Erasure groups read as zero until the decoder writes them
  logic [ERASE_GROUPS-1:0] erase_written_q [ENTRIES];
  logic                    dec_erase_write;
  logic [     ERASE_W-1:0] dec_erase_group;

  assign dec_erase_write = dec_entry_write_i && dec_entry_index_i >= jh_index_t'(INFO_GROUPS);
  assign dec_erase_group = ERASE_W'(dec_entry_index_i - jh_index_t'(INFO_GROUPS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        erase_written_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (fe_write && info_first_i && info_entry_i == jh_entry_t'(entry)) begin
          erase_written_q[entry] <= '0;
        end else if (dec_erase_write && dec_entry_i == jh_entry_t'(entry)) begin
          erase_written_q[entry][dec_erase_group] <= 1'b1;
        end
      end
    end
  end

  // Two banks per entry by RAM word parity, each used by its one owner
  logic                             rs_in_range;
  logic          [ENTRIES-1:0][1:0] bank_enable;
  logic          [ENTRIES-1:0][1:0] bank_write;
  bank_address_t                    bank_address[ENTRIES] [2];
  logic          [ WORD_W-1:0]      bank_data   [ENTRIES] [2];
  logic          [ WORD_W-1:0]      bank_read   [ENTRIES] [2];
  logic          [        1:0]      users       [ENTRIES];

  assign rs_in_range = (rs_read_index_i < jh_index_t'(ENTRY_WORDS));

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      users[entry] = '0;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        bank_enable[entry][bank] = 1'b0;
        bank_write[entry][bank] = 1'b0;
        bank_address[entry][bank] = '0;
        bank_data[entry][bank] = dec_words[bank];
      end
      if (dec_entry_write_i && dec_entry_i == jh_entry_t'(entry)) begin
        users[entry] = users[entry] + 1'b1;
        for (int unsigned bank = 0; bank < 2; bank++) begin
          bank_enable[entry][bank]  = 1'b1;
          bank_write[entry][bank]   = 1'b1;
          bank_address[entry][bank] = bank_address_t'(dec_entry_index_i);
        end
      end
      if (fe_commit && info_entry_i == jh_entry_t'(entry)) begin
        users[entry] = users[entry] + 1'b1;
        bank_enable[entry][fe_ram_index[0]] = 1'b1;
        bank_write[entry][fe_ram_index[0]] = 1'b1;
        bank_address[entry][fe_ram_index[0]] = bank_address_t'(fe_ram_index >> 1);
        bank_data[entry][fe_ram_index[0]] = fe_word;
      end
      if (rs_read_i && rs_in_range && rs_entry_i == jh_entry_t'(entry)) begin
        users[entry] = users[entry] + 1'b1;
        bank_enable[entry][rs_read_index_i[0]] = 1'b1;
        bank_address[entry][rs_read_index_i[0]] = bank_address_t'(rs_read_index_i >> 1);
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      jh_ram_sp #(
          .WORDS(BANK_WORDS),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk_i       (clk_i),
          .enable_i    (bank_enable[entry][bank]),
          .write_i     (bank_write[entry][bank]),
          .address_i   (bank_address[entry][bank]),
          .write_data_i(bank_data[entry][bank]),
          .read_data_o (bank_read[entry][bank])
      );
    end
  end

  // Read stage one, RAM access
  logic      read_q;
  jh_entry_t read_entry_q;
  logic      read_bank_q;
  logic      read_erase_q;
  logic      read_blank_q;
  logic      read_range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_entry_q <= '0;
      read_bank_q  <= 1'b0;
      read_erase_q <= 1'b0;
      read_blank_q <= 1'b0;
      read_range_q <= 1'b0;
    end else begin
      read_q <= rs_read_i;
      read_entry_q <= rs_entry_i;
      read_bank_q <= rs_read_index_i[0];
      read_erase_q <= (rs_read_index_i >= jh_index_t'(INFO_WORDS));
      read_range_q <= rs_in_range;
      read_blank_q <= rs_in_range && (rs_read_index_i >= jh_index_t'(INFO_WORDS)) &&
          !erase_written_q[rs_entry_i][ERASE_W'((rs_read_index_i - jh_index_t'(INFO_WORDS)) >> 1)];
    end
  end

  // Read stage two, correct and register
  logic              [WORD_W-1:0] stored_word;
  jh_secded_result_t              low_result;
  jh_secded_result_t              high_result;
  logic                           read_live;

  assign stored_word = bank_read[read_entry_q][read_bank_q];
  assign read_live = read_q && read_range_q && !read_blank_q;
  assign low_result = secded_decode(
      stored_word[SECDED_DATA_W-1:0], stored_word[HALF_W-1:SECDED_DATA_W]
  );
  assign high_result = secded_decode(
      stored_word[HALF_W+SECDED_DATA_W-1:HALF_W], stored_word[WORD_W-1:HALF_W+SECDED_DATA_W]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_read_valid_o <= 1'b0;
      rs_read_data_o  <= '0;
      rs_read_erase_o <= '0;
      rs_read_error_o <= 1'b0;
      corrected_o     <= 1'b0;
      uncorrectable_o <= 1'b0;
    end else begin
      rs_read_valid_o <= read_q;
      rs_read_data_o  <= '0;
      rs_read_erase_o <= '0;
      if (read_live && !read_erase_q) begin
        rs_read_data_o <= {high_result.data, low_result.data};
      end
      if (read_live && read_erase_q) begin
        rs_read_erase_o <= {high_result.data, low_result.data};
      end
      rs_read_error_o <= read_live && (low_result.uncorrectable || high_result.uncorrectable);
      corrected_o <= read_live && (low_result.corrected || high_result.corrected);
      uncorrectable_o <= read_live && (low_result.uncorrectable || high_result.uncorrectable);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_check
    `JH_ASSERT(OnePortPerEntry_A, clk_i, rst_ni, users[entry] <= 2'd1)
  end
  `JH_ASSERT(EvenBeforeOdd_A, clk_i, rst_ni,
             fe_commit && !info_first_i |->
                 fe_even_valid_q && (fe_even_index_q >> 1) == fe_ram_index)
  `JH_ASSERT(DecoderInRange_A, clk_i, rst_ni,
             dec_entry_write_i |-> dec_entry_index_i < jh_index_t'(INFO_GROUPS + ERASE_GROUPS))
  `JH_ASSERT(ReadInRange_A, clk_i, rst_ni, rs_read_i |-> rs_in_range)
  `JH_ASSERT_KNOWN(ReadValidKnown_A, clk_i, rst_ni, rs_read_valid_o)

  // SECDED outcomes and erasure words
  `JH_COVER(EntryCorrected_C, clk_i, rst_ni,
            read_live && (low_result.corrected || high_result.corrected))
  `JH_COVER(EntryUncorrectable_C, clk_i, rst_ni,
            read_live && (low_result.uncorrectable || high_result.uncorrectable))
  `JH_COVER(ErasureWordRead_C, clk_i, rst_ni, read_live && read_erase_q)
  `JH_COVER(ErasureWordBlank_C, clk_i, rst_ni, read_q && read_blank_q)
  /* verilator lint_on SYNCASYNCNET */

  // Group and code counts follow from the widths
  if (GROUP_CODES != 4 || 2 * BANK_WORDS != ENTRY_WORDS) begin : g_shape_error
    $error("decision entry: a decoder group must be four codes and two RAM words");
  end

endmodule
