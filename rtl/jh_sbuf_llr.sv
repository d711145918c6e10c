// LLR context pool

module jh_sbuf_llr
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned R = dec_rows(BUILD),
    localparam int unsigned S = siso_lanes(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Pass starts, first pass of the sector when set
    input logic siso_start_i,
    input logic siso_first_i,
    input logic dec_start_i,
    input logic dec_first_i,

    // SISO prior reads, lanes placed in codeword order
    input  logic                        siso_read_i,
    input  jh_ctx_t                     siso_read_context_i,
    input  jh_index_t                   siso_read_position_i,
    input  logic      [S-1:0]           siso_read_codeword_i,
    input  jh_index_t                   siso_read_index_i   [S],
    output logic      [S-1:0][LS_W-1:0] siso_prior_o,
    input  logic      [S-1:0]           siso_read_asperity_i,

    // SISO extrinsic writes, one clock after the port
    input logic                        siso_write_i,
    input jh_ctx_t                     siso_write_context_i,
    input jh_index_t                   siso_write_position_i,
    input logic      [S-1:0]           siso_write_codeword_i,
    input logic      [S-1:0]           siso_write_parity_i,
    input jh_index_t                   siso_write_index_i    [S],
    input logic      [S-1:0][LS_W-1:0] siso_write_extrinsic_i,

    // Decoder port, codeword order by block column. An L_s-only read takes the
    // same column and answers on dec_extrinsic_o alone.
    input  logic                        dec_read_i,
    input  logic                        dec_ls_read_i,
    input  jh_ctx_t                     dec_context_i,
    input  jh_index_t                   dec_read_column_i,
    output logic                        dec_read_valid_o,
    output logic      [R-1:0][LS_W-1:0] dec_extrinsic_o,
    output logic      [R-1:0][LD_W-1:0] dec_message_sum_o,
    output logic      [R-1:0]           dec_asperity_o,
    input  logic                        dec_write_i,
    input  jh_index_t                   dec_write_column_i,
    input  logic      [R-1:0][LD_W-1:0] dec_write_message_sum_i,

    // Corrections by context
    output logic [CONTEXTS-1:0] corrected_o,
    output logic                uncorrectable_o
);

  `include "jh_assert.svh"

  localparam int unsigned COLUMNS = GROUPS * GROUP_BITS / R;
  localparam int unsigned INFO_COLUMNS = INFO_BITS / R;
  localparam int unsigned PARITY_COLUMNS = PARITY_BITS / R;
  // Split the large build's info columns four ways, so that each bank of 33
  // words fills a 64-word macro. The small build keeps two banks of 132 words,
  // because four banks of 66 would each need a second macro row.
  localparam int unsigned INFO_BANKS = (BUILD == BUILD_LARGE) ? 4 : 2;
  localparam int unsigned INFO_BANK_W = $clog2(INFO_BANKS);
  localparam int unsigned INFO_BANK_WORDS = INFO_COLUMNS / INFO_BANKS;
  localparam int unsigned PARITY_BANK_WORDS = PARITY_COLUMNS / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(INFO_BANK_WORDS);
  localparam int unsigned ROW_W = $clog2(R);
  localparam int unsigned LS_DATA_W = R * LS_W;
  localparam int unsigned LS_CODES = LS_DATA_W / SECDED_DATA_W;
  localparam int unsigned LS_RAM_W = LS_CODES * (SECDED_DATA_W + SECDED_CHECK_W);
  localparam int unsigned LS_ADDR_W = $clog2(COLUMNS);
  localparam int unsigned LD_PER_CODE = SECDED_DATA_W / LD_W;
  localparam int unsigned LS_MAX = (1 << (LS_W - 1)) - 1;
  localparam logic signed [LD_W-1:0] PRIOR_MAX = LD_W'(LS_MAX);
  localparam logic signed [LD_W-1:0] PRIOR_MIN = -PRIOR_MAX;
  localparam int unsigned HALF_W = SECDED_DATA_W + SECDED_CHECK_W;
  localparam int unsigned LD_WORDS = R * LD_W / SECDED_DATA_W;
  localparam int unsigned LD_RAM_W = LD_WORDS * HALF_W;
  localparam int unsigned BANKS = INFO_BANKS + 2;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE + 1);
  localparam int unsigned SLOT_INDEX_W = $clog2(QUEUE);
  localparam int unsigned FLAG_BLOCKS = 32;
  localparam int unsigned FLAG_INDEX_W = $clog2(FLAG_BLOCKS);
  localparam int unsigned LANE_SHIFT = $clog2(S);
  localparam int unsigned BLOCK_W = INDEX_W - LANE_SHIFT;
  localparam logic [LS_W-1:0] LS_ASPERITY = {1'b1, {(LS_W - 1) {1'b0}}};

  typedef logic [R*LD_W-1:0] ld_data_t;
  typedef logic [BANK_W-1:0] bank_t;

  // Info columns by their low bits, parity columns by parity in the last two banks
  function automatic bank_t column_bank(jh_index_t column);
    if (column >= jh_index_t'(INFO_COLUMNS)) return bank_t'(INFO_BANKS) + bank_t'(column[0]);
    return bank_t'(column[INFO_BANK_W-1:0]);
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] column_address(jh_index_t column);
    if (column >= jh_index_t'(INFO_COLUMNS)) begin
      return BANK_ADDR_W'((column - jh_index_t'(INFO_COLUMNS)) >> 1);
    end
    return BANK_ADDR_W'(column >> INFO_BANK_W);
  endfunction

  // Latch the first-pass flag of each pass
  // A context's L_d holds the previous sector or power-up contents until the first decoder pass
  // writes it. First-pass reads skip the banks and their check to avoid false SECDED events.
  logic siso_first_q;
  logic dec_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      siso_first_q <= 1'b0;
      dec_first_q  <= 1'b0;
    end else begin
      if (siso_start_i) siso_first_q <= siso_first_i;
      if (dec_start_i) dec_first_q <= dec_first_i;
    end
  end

  logic dec_ld_read;
  assign dec_ld_read = dec_read_i && !dec_first_q;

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
                column_bank(dec_read_column_i) == column_bank(write_column));
    end else if (dec_write_i) begin
      bypass = !(dec_read_i && column_bank(dec_read_column_i) == column_bank(dec_write_column_i));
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

  // L_d banks per context
  logic [LD_RAM_W-1:0] ld_read   [CONTEXTS][BANKS];
  logic [LD_RAM_W-1:0] ld_encoded;

  // Protect each 64-bit word of a circulant
  for (genvar word = 0; word < LD_WORDS; word++) begin : g_encode
    assign ld_encoded[word*HALF_W+:HALF_W] = {
      secded_check(write_data[word*SECDED_DATA_W+:SECDED_DATA_W]),
      write_data[word*SECDED_DATA_W+:SECDED_DATA_W]
    };
  end

  // SISO prior addresses, one column per bank
  // The lanes of a bank are merged by OR, so the AND of their addresses is kept beside it to
  // check that they name one column.
  logic [BANKS-1:0] siso_bank_read;
  logic [BANK_ADDR_W-1:0] siso_bank_address[BANKS];
  logic [BANK_ADDR_W-1:0] siso_bank_common[BANKS];
  logic siso_bank_clash;
  bank_t siso_lane_bank[S];
  logic [ROW_W-1:0] siso_lane_row[S];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      siso_bank_read[bank] = 1'b0;
      siso_bank_address[bank] = '0;
      siso_bank_common[bank] = '1;
    end
    for (int unsigned lane = 0; lane < S; lane++) begin
      jh_index_t column;
      column = siso_read_index_i[lane] >> ROW_W;
      siso_lane_bank[lane] = column_bank(column);
      siso_lane_row[lane] = siso_read_index_i[lane][ROW_W-1:0];
      if (siso_read_i && !siso_first_q && siso_read_codeword_i[lane]) begin
        siso_bank_read[siso_lane_bank[lane]] = 1'b1;
        siso_bank_address[siso_lane_bank[lane]] |= column_address(column);
        siso_bank_common[siso_lane_bank[lane]] &= column_address(column);
      end
    end
    siso_bank_clash = 1'b0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      siso_bank_clash |= siso_bank_read[bank] &&
          siso_bank_address[bank] != siso_bank_common[bank];
    end
  end

  for (genvar context_index = 0; context_index < CONTEXTS; context_index++) begin : g_context
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam int unsigned WORDS = bank < INFO_BANKS ? INFO_BANK_WORDS : PARITY_BANK_WORDS;
      localparam int unsigned ADDR_W = $clog2(WORDS);
      logic reading;
      logic writing;
      logic siso_reading;
      /* verilator lint_off UNUSEDSIGNAL */
      // Parity banks are shallower and use only the low address bits
      logic [BANK_ADDR_W-1:0] address;
      /* verilator lint_on UNUSEDSIGNAL */
      assign reading = dec_ld_read && dec_context_i == jh_ctx_t'(context_index) && column_bank(
          dec_read_column_i
      ) == bank_t'(bank);
      assign writing = write_go && write_context == jh_ctx_t'(context_index) && column_bank(
          write_column
      ) == bank_t'(bank);
      assign siso_reading = siso_bank_read[bank] && siso_read_context_i == jh_ctx_t'(context_index);
      assign address = writing ? column_address(
          write_column
      ) : siso_reading ? siso_bank_address[bank] : column_address(
          dec_read_column_i
      );

      jh_ram_sp #(
          .WORDS(WORDS),
          .WIDTH(LD_RAM_W)
      ) u_ld (
          .clk_i(clk_i),
          .enable_i(reading || writing || siso_reading),
          .write_i(writing),
          .address_i(ADDR_W'(address)),
          .write_data_i(ld_encoded),
          .read_data_o(ld_read[context_index][bank])
      );

      /* verilator lint_off SYNCASYNCNET */
      // Assertions are disabled by the same asynchronous reset that clears the flops
      `JH_ASSERT(BankOneAccess_A, clk_i, rst_ni, !(reading && writing))
      `JH_ASSERT(BankOneOwner_A, clk_i, rst_ni, !(siso_reading && (reading || writing)))
      /* verilator lint_on SYNCASYNCNET */
    end
  end

`ifndef SYNTHESIS
  // Flip one stored L_d bit of a column, for SECDED tests
  // Testbenches name the column, so that they do not depend on the bank layout of the build.
  function automatic void flip_ld_bit(int unsigned context_index, jh_index_t column,
                                      int unsigned bit_index);
    g_flip.flip(context_index * 8 + int'(column_bank(column)), int'(column_address(column)),
                bit_index);
  endfunction

  if (INFO_BANKS == 4) begin : g_flip
    function automatic void flip(int unsigned context_bank, int unsigned address,
                                 int unsigned bit_index);
      case (context_bank)
        0: g_context[0].g_bank[0].u_ld.flip_bit(address, bit_index);
        1: g_context[0].g_bank[1].u_ld.flip_bit(address, bit_index);
        2: g_context[0].g_bank[2].u_ld.flip_bit(address, bit_index);
        3: g_context[0].g_bank[3].u_ld.flip_bit(address, bit_index);
        4: g_context[0].g_bank[4].u_ld.flip_bit(address, bit_index);
        5: g_context[0].g_bank[5].u_ld.flip_bit(address, bit_index);
        8: g_context[1].g_bank[0].u_ld.flip_bit(address, bit_index);
        9: g_context[1].g_bank[1].u_ld.flip_bit(address, bit_index);
        10: g_context[1].g_bank[2].u_ld.flip_bit(address, bit_index);
        11: g_context[1].g_bank[3].u_ld.flip_bit(address, bit_index);
        12: g_context[1].g_bank[4].u_ld.flip_bit(address, bit_index);
        13: g_context[1].g_bank[5].u_ld.flip_bit(address, bit_index);
        default: $error("no L_d bank %0d", context_bank);
      endcase
    endfunction
  end else begin : g_flip
    function automatic void flip(int unsigned context_bank, int unsigned address,
                                 int unsigned bit_index);
      case (context_bank)
        0: g_context[0].g_bank[0].u_ld.flip_bit(address, bit_index);
        1: g_context[0].g_bank[1].u_ld.flip_bit(address, bit_index);
        2: g_context[0].g_bank[2].u_ld.flip_bit(address, bit_index);
        3: g_context[0].g_bank[3].u_ld.flip_bit(address, bit_index);
        8: g_context[1].g_bank[0].u_ld.flip_bit(address, bit_index);
        9: g_context[1].g_bank[1].u_ld.flip_bit(address, bit_index);
        10: g_context[1].g_bank[2].u_ld.flip_bit(address, bit_index);
        11: g_context[1].g_bank[3].u_ld.flip_bit(address, bit_index);
        default: $error("no L_d bank %0d", context_bank);
      endcase
    endfunction
  end
`endif

  // Read stage one
  logic    read_q;
  logic    ls_read_q;
  logic    read_first_q;
  jh_ctx_t read_context_q;
  bank_t   read_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q         <= 1'b0;
      ls_read_q      <= 1'b0;
      read_first_q   <= 1'b0;
      read_context_q <= '0;
      read_bank_q    <= '0;
    end else begin
      read_q         <= dec_read_i && !flush_i;
      ls_read_q      <= dec_ls_read_i && !flush_i;
      read_first_q   <= dec_first_q;
      read_context_q <= dec_context_i;
      read_bank_q    <= column_bank(dec_read_column_i);
    end
  end

  // Asperity flags of the blocks read, by block number
  // The SISO writes block k about 18 clocks after the slot answers its read, so a ring of 32
  // blocks holds every flag until its write. Each entry keeps its block number, and a write that
  // finds another block there (a pass without write-back, or the block past the frame) takes no
  // flags.
  typedef logic [BLOCK_W-1:0] block_t;

  logic   [          S-1:0] flag_q         [FLAG_BLOCKS];
  block_t                   flag_block_q   [FLAG_BLOCKS];
  logic   [FLAG_BLOCKS-1:0] flag_valid_q;
  logic   [            1:0] flag_answer_q;
  block_t                   flag_read_q    [2];
  block_t                   write_block;
  logic   [FLAG_INDEX_W-1:0] write_slot;
  logic   [          S-1:0] write_flag;

  assign write_block = block_t'(siso_write_position_i >> LANE_SHIFT);
  assign write_slot  = FLAG_INDEX_W'(write_block);
  assign write_flag  = (flag_valid_q[write_slot] && flag_block_q[write_slot] == write_block) ?
      flag_q[write_slot] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_answer_q  <= '0;
      flag_valid_q   <= '0;
      flag_read_q[0] <= '0;
      flag_read_q[1] <= '0;
    end else if (flush_i) begin
      flag_answer_q <= '0;
      flag_valid_q  <= '0;
    end else begin
      flag_answer_q  <= {flag_answer_q[0], siso_read_i};
      flag_read_q[0] <= block_t'(siso_read_position_i >> LANE_SHIFT);
      flag_read_q[1] <= flag_read_q[0];
      if (flag_answer_q[1]) begin
        flag_valid_q[FLAG_INDEX_W'(flag_read_q[1])] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flag_answer_q[1]) begin
      flag_q[FLAG_INDEX_W'(flag_read_q[1])]       <= siso_read_asperity_i;
      flag_block_q[FLAG_INDEX_W'(flag_read_q[1])] <= flag_read_q[1];
    end
  end

  // Store the zero L_s of a flagged bit as the code the SISO never writes, which reads back as 0
  logic [S-1:0][LS_W-1:0] write_value;
  logic [S-1:0] reserved_value;

  always_comb begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      write_value[lane] = (write_flag[lane] && siso_write_extrinsic_i[lane] == '0) ? LS_ASPERITY :
          siso_write_extrinsic_i[lane];
      reserved_value[lane] = siso_write_extrinsic_i[lane] == LS_ASPERITY;
    end
  end

  // Extrinsic write combining, info and parity columns fill in codeword order
  typedef logic [R-1:0][LS_W-1:0] ls_column_t;

  ls_column_t info_acc_q;
  ls_column_t parity_acc_q;
  ls_column_t info_acc_next;
  ls_column_t parity_acc_next;
  ls_column_t info_column_data;
  ls_column_t parity_column_data;
  logic       info_complete;
  logic       parity_complete;
  /* verilator lint_off UNUSEDSIGNAL */
  // Column numbers stay in index width, the RAMs take their low bits
  jh_index_t  info_column;
  jh_index_t  parity_column;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gather the lanes of one class and place them at their rows
  function automatic void combine(input logic [S-1:0] member, input ls_column_t accumulator,
                                  output ls_column_t current, output ls_column_t following,
                                  output logic complete, output jh_index_t column);
    logic        [    S-1:0][LS_W-1:0] packed_values;
    int unsigned                       count;
    logic                              found;
    logic        [ROW_W-1:0]           first_row;
    packed_values = '0;
    count = 0;
    found = 1'b0;
    first_row = '0;
    column = '0;
    for (int unsigned lane = 0; lane < S; lane++) begin
      if (member[lane]) begin
        if (!found) begin
          found = 1'b1;
          first_row = siso_write_index_i[lane][ROW_W-1:0];
          column = siso_write_index_i[lane] >> ROW_W;
        end
        packed_values[count] = write_value[lane];
        count++;
      end
    end
    current   = accumulator;
    following = '0;
    for (int unsigned row = 0; row < R; row++) begin
      int unsigned distance;
      distance = (row + R - 32'(first_row)) % R;
      if (distance < count) begin
        if (row >= 32'(first_row)) current[row] = packed_values[distance];
        else following[row] = packed_values[distance];
      end
    end
    complete = found && 32'(first_row) + count >= R;
  endfunction

  always_comb begin
    ls_column_t following;
    combine(siso_write_codeword_i & ~siso_write_parity_i, info_acc_q, info_column_data, following,
            info_complete, info_column);
    info_complete = info_complete && siso_write_i;
    info_acc_next = info_complete ? following : info_column_data;
    combine(siso_write_codeword_i & siso_write_parity_i, parity_acc_q, parity_column_data,
            following, parity_complete, parity_column);
    parity_complete = parity_complete && siso_write_i;
    parity_acc_next = parity_complete ? following : parity_column_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_acc_q   <= '0;
      parity_acc_q <= '0;
    end else if (siso_write_i) begin
      info_acc_q   <= info_acc_next;
      parity_acc_q <= parity_acc_next;
    end
  end

  // Protect the extrinsic columns
  function automatic logic [LS_RAM_W-1:0] ls_encode(ls_column_t column);
    logic [ LS_RAM_W-1:0] encoded;
    logic [LS_DATA_W-1:0] data;
    data = column;
    for (int unsigned code = 0; code < LS_CODES; code++) begin
      encoded[code*HALF_W+:HALF_W] = {
        secded_check(data[code*SECDED_DATA_W+:SECDED_DATA_W]),
        data[code*SECDED_DATA_W+:SECDED_DATA_W]
      };
    end
    return encoded;
  endfunction

  logic [LS_RAM_W-1:0] info_encoded;
  logic [LS_RAM_W-1:0] parity_encoded;
  logic [LS_RAM_W-1:0] ls_read[CONTEXTS];

  assign info_encoded   = ls_encode(info_column_data);
  assign parity_encoded = ls_encode(parity_column_data);

  // Hold back a column that completes beside another
  // Info and parity columns share one RAM per context. Each completes at most once every R / S
  // clocks, so a column held back one clock always finds the RAM free.
  logic                          held_q;
  jh_ctx_t                       held_context_q;
  logic    [LS_ADDR_W-1:0]       held_column_q;
  logic    [ LS_RAM_W-1:0]       held_data_q;
  logic                          ls_write;
  jh_ctx_t                       ls_write_context;
  logic    [LS_ADDR_W-1:0]       ls_write_column;
  logic    [ LS_RAM_W-1:0]       ls_write_data;
  logic                          hold_info;
  logic                          hold_parity;

  always_comb begin
    ls_write = held_q || info_complete || parity_complete;
    ls_write_context = siso_write_context_i;
    ls_write_column = LS_ADDR_W'(info_column);
    ls_write_data = info_encoded;
    if (held_q) begin
      ls_write_context = held_context_q;
      ls_write_column = held_column_q;
      ls_write_data = held_data_q;
    end else if (!info_complete) begin
      ls_write_column = LS_ADDR_W'(parity_column);
      ls_write_data = parity_encoded;
    end
    hold_info = held_q && info_complete;
    hold_parity = (held_q || info_complete) && parity_complete;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= 1'b0;
      held_context_q <= '0;
      held_column_q  <= '0;
      held_data_q    <= '0;
    end else if (flush_i) begin
      held_q <= 1'b0;
    end else begin
      held_q <= hold_info || hold_parity;
      if (hold_info || hold_parity) held_context_q <= siso_write_context_i;
      if (hold_info) begin
        held_column_q <= LS_ADDR_W'(info_column);
        held_data_q   <= info_encoded;
      end else if (hold_parity) begin
        held_column_q <= LS_ADDR_W'(parity_column);
        held_data_q   <= parity_encoded;
      end
    end
  end

  // L_s RAM per context, info columns first
  for (genvar context_index = 0; context_index < CONTEXTS; context_index++) begin : g_ls
    logic writing;
    logic reading;
    assign writing = ls_write && ls_write_context == jh_ctx_t'(context_index);
    assign reading = (dec_read_i || dec_ls_read_i) && dec_context_i == jh_ctx_t'(context_index);

    jh_ram_sp #(
        .WORDS(COLUMNS),
        .WIDTH(LS_RAM_W)
    ) u_ls (
        .clk_i(clk_i),
        .enable_i(writing || reading),
        .write_i(writing),
        .address_i(writing ? ls_write_column : LS_ADDR_W'(dec_read_column_i)),
        .write_data_i(ls_write_data),
        .read_data_o(ls_read[context_index])
    );

    /* verilator lint_off SYNCASYNCNET */
    // Assertions are disabled by the same asynchronous reset that clears the flops
    `JH_ASSERT(ExtrinsicOneOwner_A, clk_i, rst_ni, !(writing && reading))
    /* verilator lint_on SYNCASYNCNET */
  end

  // Read stage two, correct or erase each word
  logic       [ LD_RAM_W-1:0] ld_word;
  ld_data_t                   ld_data;
  logic       [ LS_RAM_W-1:0] ls_word;
  ls_column_t                 ls_data;
  logic                       any_corrected;
  logic                       any_uncorrectable;

  logic       [ LD_WORDS-1:0] word_corrected;
  logic       [ LD_WORDS-1:0] word_uncorrectable;
  logic       [ LS_CODES-1:0] ls_corrected;
  logic       [ LS_CODES-1:0] ls_uncorrectable;
  logic       [LS_DATA_W-1:0] ls_flat;

  assign ld_word = ld_read[read_context_q][read_bank_q];
  assign ls_word = ls_read[read_context_q];

  for (genvar word = 0; word < LD_WORDS; word++) begin : g_decode
    jh_secded_result_t result;
    assign result = secded_decode(
        ld_word[word*HALF_W+:SECDED_DATA_W], ld_word[word*HALF_W+SECDED_DATA_W+:SECDED_CHECK_W]
    );
    assign ld_data[word*SECDED_DATA_W+:SECDED_DATA_W] =
        (read_first_q || result.uncorrectable) ? '0 : result.data;
    assign word_corrected[word] = !read_first_q && result.corrected;
    assign word_uncorrectable[word] = !read_first_q && result.uncorrectable;
  end

  for (genvar code = 0; code < LS_CODES; code++) begin : g_ls_decode
    jh_secded_result_t result;
    assign result = secded_decode(
        ls_word[code*HALF_W+:SECDED_DATA_W], ls_word[code*HALF_W+SECDED_DATA_W+:SECDED_CHECK_W]
    );
    assign ls_flat[code*SECDED_DATA_W+:SECDED_DATA_W] = result.data;
    assign ls_corrected[code] = result.corrected;
    assign ls_uncorrectable[code] = result.uncorrectable;
  end

  // A value that touches a failed code reads as zero, and the asperity code as zero with its flag
  logic [R-1:0] ls_asperity;

  for (genvar row = 0; row < R; row++) begin : g_ls_row
    localparam int unsigned FIRST = row * LS_W / SECDED_DATA_W;
    localparam int unsigned LAST = (row * LS_W + LS_W - 1) / SECDED_DATA_W;
    logic failed;
    logic flagged;
    assign failed = ls_uncorrectable[LAST:FIRST] != '0;
    assign flagged = ls_flat[row*LS_W+:LS_W] == LS_ASPERITY;
    assign ls_data[row] = (failed || flagged) ? '0 : ls_flat[row*LS_W+:LS_W];
    assign ls_asperity[row] = !failed && flagged;
  end

  assign any_corrected = |word_corrected || |ls_corrected;
  assign any_uncorrectable = |word_uncorrectable || |ls_uncorrectable;

  // SISO prior, one code per lane, saturated to the extrinsic width
  logic                          siso_read_q;
  logic                          siso_skip_q;
  jh_ctx_t                       siso_context_q;
  logic    [    S-1:0]           siso_codeword_q;
  bank_t                         siso_bank_q         [S];
  logic    [ROW_W-1:0]           siso_row_q          [S];
  logic    [    S-1:0][LS_W-1:0] siso_prior;
  logic    [    S-1:0]           siso_lane_corrected;
  logic    [    S-1:0]           siso_lane_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      siso_read_q     <= 1'b0;
      siso_skip_q     <= 1'b0;
      siso_context_q  <= '0;
      siso_codeword_q <= '0;
      for (int unsigned lane = 0; lane < S; lane++) begin
        siso_bank_q[lane] <= '0;
        siso_row_q[lane]  <= '0;
      end
    end else begin
      siso_read_q     <= siso_read_i && !flush_i;
      siso_skip_q     <= siso_first_q;
      siso_context_q  <= siso_read_context_i;
      siso_codeword_q <= siso_read_codeword_i;
      siso_bank_q     <= siso_lane_bank;
      siso_row_q      <= siso_lane_row;
    end
  end

  for (genvar lane = 0; lane < S; lane++) begin : g_prior
    logic [LD_RAM_W-1:0] bank_word;
    logic [HALF_W-1:0] code_word;
    jh_secded_result_t result;
    logic signed [LD_W-1:0] value;
    assign bank_word = ld_read[siso_context_q][siso_bank_q[lane]];
    assign code_word = bank_word[32'(siso_row_q[lane]/ROW_W'(LD_PER_CODE))*HALF_W+:HALF_W];
    assign result = secded_decode(
        code_word[SECDED_DATA_W-1:0], code_word[SECDED_DATA_W+:SECDED_CHECK_W]
    );
    assign value = result.uncorrectable ? '0 :
        result.data[32'(siso_row_q[lane]%ROW_W'(LD_PER_CODE))*LD_W+:LD_W];
    always_comb begin
      if (!siso_codeword_q[lane] || siso_skip_q) siso_prior[lane] = '0;
      else if (value > PRIOR_MAX) siso_prior[lane] = LS_W'(PRIOR_MAX);
      else if (value < PRIOR_MIN) siso_prior[lane] = LS_W'(PRIOR_MIN);
      else siso_prior[lane] = LS_W'(value);
    end
    assign siso_lane_corrected[lane] = siso_codeword_q[lane] && !siso_skip_q && result.corrected;
    assign siso_lane_failed[lane] = siso_codeword_q[lane] && !siso_skip_q && result.uncorrectable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_read_valid_o  <= 1'b0;
      dec_extrinsic_o   <= '0;
      dec_message_sum_o <= '0;
      dec_asperity_o    <= '0;
      siso_prior_o      <= '0;
      corrected_o       <= '0;
      uncorrectable_o   <= 1'b0;
    end else begin
      dec_read_valid_o <= read_q && !flush_i;
      if (read_q || ls_read_q) begin
        dec_extrinsic_o <= ls_data;
      end
      if (read_q) begin
        dec_message_sum_o <= ld_data;
        dec_asperity_o    <= ls_asperity;
      end
      if (siso_read_q) siso_prior_o <= siso_prior;
      for (int unsigned context_index = 0; context_index < CONTEXTS; context_index++) begin
        corrected_o[context_index] <=
            (read_q && any_corrected && read_context_q == jh_ctx_t'(context_index)) ||
            (ls_read_q && |ls_corrected && read_context_q == jh_ctx_t'(context_index)) ||
            (siso_read_q && siso_lane_corrected != '0 &&
             siso_context_q == jh_ctx_t'(context_index));
      end
      uncorrectable_o <= (read_q && any_uncorrectable) || (ls_read_q && |ls_uncorrectable) ||
          (siso_read_q && siso_lane_failed != '0);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(ExtrinsicNotAsperityCode_A, clk_i, rst_ni,
             siso_write_i |-> (siso_write_codeword_i & reserved_value) == '0)
  `JH_ASSERT(ExtrinsicHoldOne_A, clk_i, rst_ni, !(hold_info && hold_parity))
  `JH_ASSERT(QueueNoOverflow_A, clk_i, rst_ni,
             !(dec_write_i && !bypass && !drain && queue_count_q == QUEUE_W'(QUEUE)))
  `JH_ASSERT(SisoOneColumnPerBank_A, clk_i, rst_ni, !siso_bank_clash)
  `JH_ASSERT(ReadColumnRange_A, clk_i, rst_ni,
             (dec_read_i || dec_ls_read_i) |-> dec_read_column_i < jh_index_t'(COLUMNS))
  `JH_ASSERT(DecoderReadsApart_A, clk_i, rst_ni, !(dec_read_i && dec_ls_read_i))
  `JH_ASSERT(WriteColumnRange_A, clk_i, rst_ni,
             dec_write_i |-> dec_write_column_i < jh_index_t'(COLUMNS))

  // SECDED outcomes and asperity codes
  `JH_COVER(DecoderReadCorrected_C, clk_i, rst_ni, read_q && any_corrected)
  `JH_COVER(DecoderReadErased_C, clk_i, rst_ni, read_q && any_uncorrectable)
  `JH_COVER(ExtrinsicReadCorrected_C, clk_i, rst_ni, ls_read_q && |ls_corrected)
  `JH_COVER(PriorCorrected_C, clk_i, rst_ni, siso_read_q && siso_lane_corrected != '0)
  `JH_COVER(PriorErased_C, clk_i, rst_ni, siso_read_q && siso_lane_failed != '0)
  `JH_COVER(ExtrinsicHeld_C, clk_i, rst_ni, hold_info || hold_parity)
  `JH_COVER(AsperityToDecoder_C, clk_i, rst_ni, read_q && ls_asperity != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
