// Decision entry pool

module jh_sbuf_entry
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    // Viterbi info bits of the stored sector
    input logic                   fe_store_i,
    input jh_entry_t              fe_entry_i,
    input logic                   info_valid_i,
    input jh_index_t              info_index_i,
    input logic      [DATA_W-1:0] info_word_i,

    // Decoder info bits and erasure flags
    input logic                   dec_entry_write_i,
    input jh_entry_t              dec_entry_i,
    input jh_index_t              dec_entry_index_i,
    input logic      [DATA_W-1:0] dec_entry_word_i,
    input logic                   dec_erase_write_i,
    input jh_index_t              dec_erase_index_i,
    input logic      [DATA_W-1:0] dec_erase_word_i,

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
  localparam int unsigned MAIN_WORDS = 256;
  localparam int unsigned TAIL_WORDS = 64;
  localparam int unsigned MAIN_ADDR_W = $clog2(MAIN_WORDS);
  localparam int unsigned TAIL_ADDR_W = $clog2(TAIL_WORDS);
  localparam int unsigned INFO_WORDS = INFO_BITS / (2 * DATA_W);
  localparam int unsigned ERASE_WORDS = 22;
  localparam int unsigned ERASE_W = $clog2(ERASE_WORDS + 1);
  localparam int unsigned ENTRY_WORDS = INFO_WORDS + ERASE_WORDS;
  localparam int unsigned WORD_INDEX_W = $clog2(ENTRY_WORDS);
  localparam int unsigned WRITERS = 3;
  localparam int unsigned WRITER_FE = 0;
  localparam int unsigned WRITER_DEC = 1;
  localparam int unsigned WRITER_ERASE = 2;

  typedef logic [WORD_INDEX_W-1:0] word_index_t;

  // Writers pair 64-bit words into one 128-bit RAM word
  logic        [WRITERS-1:0] write_valid;
  jh_entry_t                 write_entry  [WRITERS];
  word_index_t               write_index  [WRITERS];
  logic        [WRITERS-1:0] write_odd;
  logic        [ DATA_W-1:0] write_data   [WRITERS];
  logic        [WRITERS-1:0] even_valid_q;
  logic        [ DATA_W-1:0] even_data_q  [WRITERS];
  word_index_t               even_index_q [WRITERS];
  logic        [WRITERS-1:0] commit;
  logic        [ WORD_W-1:0] commit_word  [WRITERS];

  always_comb begin
    write_valid[WRITER_FE] = info_valid_i && fe_store_i;
    write_entry[WRITER_FE] = fe_entry_i;
    write_index[WRITER_FE] = word_index_t'(info_index_i >> 1);
    write_odd[WRITER_FE] = info_index_i[0];
    write_data[WRITER_FE] = info_word_i;

    write_valid[WRITER_DEC] = dec_entry_write_i;
    write_entry[WRITER_DEC] = dec_entry_i;
    write_index[WRITER_DEC] = word_index_t'(dec_entry_index_i >> 1);
    write_odd[WRITER_DEC] = dec_entry_index_i[0];
    write_data[WRITER_DEC] = dec_entry_word_i;

    write_valid[WRITER_ERASE] = dec_erase_write_i;
    write_entry[WRITER_ERASE] = dec_entry_i;
    write_index[WRITER_ERASE] = word_index_t'(INFO_WORDS) + word_index_t'(dec_erase_index_i >> 1);
    write_odd[WRITER_ERASE] = dec_erase_index_i[0];
    write_data[WRITER_ERASE] = dec_erase_word_i;

    for (int unsigned writer = 0; writer < WRITERS; writer++) begin
      commit[writer] = write_valid[writer] && write_odd[writer];
      commit_word[writer] = {
        secded_check(write_data[writer]),
        write_data[writer],
        secded_check(even_data_q[writer]),
        even_data_q[writer]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_valid_q <= '0;
      for (int unsigned writer = 0; writer < WRITERS; writer++) begin
        even_data_q[writer]  <= '0;
        even_index_q[writer] <= '0;
      end
    end else begin
      for (int unsigned writer = 0; writer < WRITERS; writer++) begin
        if (write_valid[writer]) begin
          even_valid_q[writer] <= !write_odd[writer];
          if (!write_odd[writer]) begin
            even_data_q[writer]  <= write_data[writer];
            even_index_q[writer] <= write_index[writer];
          end
        end
      end
    end
  end

  // Erasure words read as zero until the decoder writes them
  logic [ERASE_WORDS-1:0] erase_written_q[ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        erase_written_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (write_valid[WRITER_FE] && write_entry[WRITER_FE] == jh_entry_t'(entry) &&
            info_index_i == '0) begin
          erase_written_q[entry] <= '0;
        end else if (commit[WRITER_ERASE] && write_entry[WRITER_ERASE] == jh_entry_t'(entry)) begin
          erase_written_q[entry][ERASE_W'(write_index[WRITER_ERASE]-word_index_t'(INFO_WORDS))]
              <= 1'b1;
        end
      end
    end
  end

  // Per-entry RAMs, each used by its one owner
  logic        [ENTRIES-1:0] main_enable;
  logic        [ENTRIES-1:0] tail_enable;
  logic        [ENTRIES-1:0] ram_write;
  word_index_t               ram_index   [ENTRIES];
  logic        [ WORD_W-1:0] ram_data    [ENTRIES];
  logic        [ WORD_W-1:0] main_read   [ENTRIES];
  logic        [ WORD_W-1:0] tail_read   [ENTRIES];
  logic        [        2:0] users       [ENTRIES];
  logic                      rs_in_range;

  assign rs_in_range = (rs_read_index_i < jh_index_t'(ENTRY_WORDS));

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      logic access;
      access = 1'b0;
      ram_write[entry] = 1'b0;
      ram_index[entry] = '0;
      ram_data[entry] = '0;
      users[entry] = '0;
      for (int unsigned writer = 0; writer < WRITERS; writer++) begin
        if (commit[writer] && write_entry[writer] == jh_entry_t'(entry)) begin
          access = 1'b1;
          ram_write[entry] = 1'b1;
          ram_index[entry] = write_index[writer];
          ram_data[entry] = commit_word[writer];
          users[entry] = users[entry] + 1'b1;
        end
      end
      if (rs_read_i && rs_in_range && rs_entry_i == jh_entry_t'(entry)) begin
        access = 1'b1;
        ram_index[entry] = word_index_t'(rs_read_index_i);
        users[entry] = users[entry] + 1'b1;
      end
      main_enable[entry] = access && (ram_index[entry] < word_index_t'(MAIN_WORDS));
      tail_enable[entry] = access && (ram_index[entry] >= word_index_t'(MAIN_WORDS));
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    jh_ram_sp #(
        .WORDS(MAIN_WORDS),
        .WIDTH(WORD_W)
    ) u_main (
        .clk_i       (clk_i),
        .enable_i    (main_enable[entry]),
        .write_i     (ram_write[entry]),
        .address_i   (MAIN_ADDR_W'(ram_index[entry])),
        .write_data_i(ram_data[entry]),
        .read_data_o (main_read[entry])
    );

    jh_ram_sp #(
        .WORDS(TAIL_WORDS),
        .WIDTH(WORD_W)
    ) u_tail (
        .clk_i       (clk_i),
        .enable_i    (tail_enable[entry]),
        .write_i     (ram_write[entry]),
        .address_i   (TAIL_ADDR_W'(ram_index[entry] - word_index_t'(MAIN_WORDS))),
        .write_data_i(ram_data[entry]),
        .read_data_o (tail_read[entry])
    );
  end

  // Read stage one, RAM access
  logic      read_q;
  jh_entry_t read_entry_q;
  logic      read_tail_q;
  logic      read_erase_q;
  logic      read_blank_q;
  logic      read_range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_entry_q <= '0;
      read_tail_q  <= 1'b0;
      read_erase_q <= 1'b0;
      read_blank_q <= 1'b0;
      read_range_q <= 1'b0;
    end else begin
      read_q <= rs_read_i;
      read_entry_q <= rs_entry_i;
      read_tail_q <= (rs_read_index_i >= jh_index_t'(MAIN_WORDS));
      read_erase_q <= (rs_read_index_i >= jh_index_t'(INFO_WORDS));
      read_range_q <= rs_in_range;
      read_blank_q <= rs_in_range && (rs_read_index_i >= jh_index_t'(INFO_WORDS)) &&
          !erase_written_q[rs_entry_i][ERASE_W'(rs_read_index_i - jh_index_t'(INFO_WORDS))];
    end
  end

  // Read stage two, correct and register
  logic              [WORD_W-1:0] stored_word;
  jh_secded_result_t              low_result;
  jh_secded_result_t              high_result;
  logic                           read_live;

  assign stored_word = read_tail_q ? tail_read[read_entry_q] : main_read[read_entry_q];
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
    `JH_ASSERT(OnePortPerEntry_A, clk_i, rst_ni, users[entry] <= 3'd1)
  end
  for (genvar writer = 0; writer < WRITERS; writer++) begin : g_pair
    `JH_ASSERT(
        EvenBeforeOdd_A, clk_i, rst_ni,
        commit[writer] |-> even_valid_q[writer] && even_index_q[writer] == write_index[writer])
  end
  `JH_ASSERT(ReadInRange_A, clk_i, rst_ni, rs_read_i |-> rs_in_range)
  `JH_ASSERT_KNOWN(ReadValidKnown_A, clk_i, rst_ni, rs_read_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
