// LLR context pool

module jh_sbuf_llr
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned R = dec_rows(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Decoder port, codeword order by block column
    input  logic                        dec_read_i,
    input  jh_ctx_t                     dec_context_i,
    input  jh_index_t                   dec_read_column_i,
    output logic                        dec_read_valid_o,
    output logic      [R-1:0][LS_W-1:0] dec_extrinsic_o,
    output logic      [R-1:0][LD_W-1:0] dec_message_sum_o,
    input  logic                        dec_write_i,
    input  jh_index_t                   dec_write_column_i,
    input  logic      [R-1:0][LD_W-1:0] dec_write_message_sum_i,

    output logic corrected_o,
    output logic uncorrectable_o
);

  `include "jh_assert.svh"

  localparam int unsigned COLUMNS = GROUPS * GROUP_BITS / R;
  localparam int unsigned BANK_WORDS = COLUMNS / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned HALF_W = SECDED_DATA_W + SECDED_CHECK_W;
  localparam int unsigned LD_WORDS = R * LD_W / SECDED_DATA_W;
  localparam int unsigned LD_RAM_W = LD_WORDS * HALF_W;
  localparam int unsigned BANKS = 2;
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE + 1);
  localparam int unsigned SLOT_INDEX_W = $clog2(QUEUE);

  typedef logic [R*LD_W-1:0] ld_data_t;

  // Pending L_d writes, drained into a bank that is not being read
  logic      [QUEUE_W-1:0] queue_count_q;
  jh_ctx_t                 queue_context_q[QUEUE];
  jh_index_t               queue_column_q [QUEUE];
  ld_data_t                queue_data_q   [QUEUE];
  logic                    drain;
  logic                    bypass;
  logic                    write_go;
  jh_ctx_t                 write_context;
  jh_index_t               write_column;
  ld_data_t                write_data;

  always_comb begin
    write_context = dec_context_i;
    write_column = dec_write_column_i;
    write_data = dec_write_message_sum_i;
    drain = 1'b0;
    bypass = 1'b0;
    if (queue_count_q != '0) begin
      write_context = queue_context_q[0];
      write_column = queue_column_q[0];
      write_data = queue_data_q[0];
      drain = !(dec_read_i && dec_context_i == write_context &&
                dec_read_column_i[0] == write_column[0]);
    end else if (dec_write_i) begin
      bypass = !(dec_read_i && dec_read_column_i[0] == dec_write_column_i[0]);
    end
    write_go = drain || bypass;
  end

  logic [QUEUE_W-1:0] queue_after_drain;
  assign queue_after_drain = drain ? queue_count_q - 1'b1 : queue_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      for (int unsigned index = 0; index < QUEUE; index++) begin
        queue_context_q[index] <= '0;
        queue_column_q[index]  <= '0;
        queue_data_q[index]    <= '0;
      end
    end else if (flush_i) begin
      queue_count_q <= '0;
    end else begin
      if (drain) begin
        for (int unsigned index = 0; index + 1 < QUEUE; index++) begin
          queue_context_q[index] <= queue_context_q[index+1];
          queue_column_q[index]  <= queue_column_q[index+1];
          queue_data_q[index]    <= queue_data_q[index+1];
        end
      end
      if (dec_write_i && !bypass) begin
        queue_context_q[SLOT_INDEX_W'(queue_after_drain)] <= dec_context_i;
        queue_column_q[SLOT_INDEX_W'(queue_after_drain)]  <= dec_write_column_i;
        queue_data_q[SLOT_INDEX_W'(queue_after_drain)]    <= dec_write_message_sum_i;
      end
      queue_count_q <= queue_after_drain + QUEUE_W'(dec_write_i && !bypass);
    end
  end

  // L_d banks by column parity, per context
  logic [LD_RAM_W-1:0] ld_read   [CONTEXTS][BANKS];
  logic [LD_RAM_W-1:0] ld_encoded;

  // Protect each 64-bit word of a circulant
  for (genvar word = 0; word < LD_WORDS; word++) begin : g_encode
    assign ld_encoded[word*HALF_W+:HALF_W] = {
      secded_check(write_data[word*SECDED_DATA_W+:SECDED_DATA_W]),
      write_data[word*SECDED_DATA_W+:SECDED_DATA_W]
    };
  end

  for (genvar context_index = 0; context_index < CONTEXTS; context_index++) begin : g_context
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic reading;
      logic writing;
      assign reading = dec_read_i && dec_context_i == jh_ctx_t'(context_index) &&
          dec_read_column_i[0] == 1'(bank);
      assign writing = write_go && write_context == jh_ctx_t'(context_index) &&
          write_column[0] == 1'(bank);

      jh_ram_sp #(
          .WORDS(BANK_WORDS),
          .WIDTH(LD_RAM_W)
      ) u_ld (
          .clk_i(clk_i),
          .enable_i(reading || writing),
          .write_i(writing),
          .address_i   (writing ? BANK_ADDR_W'(write_column >> 1) :
                                  BANK_ADDR_W'(dec_read_column_i >> 1)),
          .write_data_i(ld_encoded),
          .read_data_o(ld_read[context_index][bank])
      );

      `JH_ASSERT(BankOneAccess_A, clk_i, rst_ni, !(reading && writing))
    end
  end

  // Read stage one
  logic    read_q;
  jh_ctx_t read_context_q;
  logic    read_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q         <= 1'b0;
      read_context_q <= '0;
      read_bank_q    <= 1'b0;
    end else begin
      read_q         <= dec_read_i && !flush_i;
      read_context_q <= dec_context_i;
      read_bank_q    <= dec_read_column_i[0];
    end
  end

  // Read stage two, correct or erase each word
  logic     [LD_RAM_W-1:0] ld_word;
  ld_data_t                ld_data;
  logic                    any_corrected;
  logic                    any_uncorrectable;

  logic     [LD_WORDS-1:0] word_corrected;
  logic     [LD_WORDS-1:0] word_uncorrectable;

  assign ld_word = ld_read[read_context_q][read_bank_q];

  for (genvar word = 0; word < LD_WORDS; word++) begin : g_decode
    jh_secded_result_t result;
    assign result = secded_decode(
        ld_word[word*HALF_W+:SECDED_DATA_W], ld_word[word*HALF_W+SECDED_DATA_W+:SECDED_CHECK_W]
    );
    assign ld_data[word*SECDED_DATA_W+:SECDED_DATA_W] = result.uncorrectable ? '0 : result.data;
    assign word_corrected[word] = result.corrected;
    assign word_uncorrectable[word] = result.uncorrectable;
  end

  assign any_corrected = |word_corrected;
  assign any_uncorrectable = |word_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_read_valid_o  <= 1'b0;
      dec_extrinsic_o   <= '0;
      dec_message_sum_o <= '0;
      corrected_o       <= 1'b0;
      uncorrectable_o   <= 1'b0;
    end else begin
      dec_read_valid_o <= read_q && !flush_i;

      // L_s arrives through the SISO port, which is not built, so it reads as zero
      if (read_q) begin
        dec_extrinsic_o   <= '0;
        dec_message_sum_o <= ld_data;
      end
      corrected_o     <= read_q && any_corrected;
      uncorrectable_o <= read_q && any_uncorrectable;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(QueueNoOverflow_A, clk_i, rst_ni,
             !(dec_write_i && !bypass && !drain && queue_count_q == QUEUE_W'(QUEUE)))
  `JH_ASSERT(ReadColumnRange_A, clk_i, rst_ni,
             dec_read_i |-> dec_read_column_i < jh_index_t'(COLUMNS))
  `JH_ASSERT(WriteColumnRange_A, clk_i, rst_ni,
             dec_write_i |-> dec_write_column_i < jh_index_t'(COLUMNS))
  /* verilator lint_on SYNCASYNCNET */

endmodule
