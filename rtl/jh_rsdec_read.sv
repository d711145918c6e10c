// RS entry reader and erasure scan

module jh_rsdec_read
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
  import jh_rsdec_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Sector set-up
    input logic                   start_i,
    input logic [RS_PARITY_W-1:0] parity_i,
    input logic                   erase_enable_i,
    input logic [RS_PARITY_W-1:0] erase_cap_i,

    // Entry reads
    output logic                   rs_read_o,
    output jh_index_t              rs_read_index_o,
    input  logic                   rs_read_valid_i,
    input  logic      [WORD_W-1:0] rs_read_data_i,
    input  logic      [WORD_W-1:0] rs_read_erase_i,
    input  logic                   rs_read_error_i,
    input  logic                   rs_read_corrected_i,

    // Codeword buffer lines
    output logic                          line_write_o,
    output logic [$clog2(BANK_LINES)-1:0] line_index_o,
    output logic [            LINE_W-1:0] line_data_o,

    // Results
    output logic                   done_o,
    output gf_t  [    SYN_MAX-1:0] syndromes_o,
    output gf_t  [    SYN_MAX-1:0] erasures_o,
    output logic [RS_PARITY_W-1:0] erase_count_o,
    output logic                   erase_use_o,
    output logic                   mem_error_o,
    output logic                   mem_corrected_o
);

  `include "jh_assert.svh"

  localparam int unsigned ERASE_COUNT_W = 5;
  localparam int unsigned FLAG_COUNT_W = 12;
  localparam int unsigned FLAG_FIFO_DEPTH = 4;
  localparam int unsigned FLAG_FIFO_W = $clog2(FLAG_FIFO_DEPTH);
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned BIT_INDEX_W = $clog2(WORD_W);

  typedef logic [FLAG_COUNT_W-1:0] flag_count_t;

  // Locator of the first flag word, alpha^-offset, for every parity count
  gf_t [RS_PARITY_MAX/2:0] first_base_table;
  for (genvar half = 0; half <= RS_PARITY_MAX / 2; half++) begin : g_first_base
    assign first_base_table[half] = ALPHA_POWER[power_index(-int'(frame_offset(2*half)))];
  end

  function automatic gf_t first_base(gf_t [RS_PARITY_MAX/2:0] table_value,
                                     logic [RS_PARITY_W-2:0] half_parity);
    gf_t value;
    value = '0;
    for (int unsigned half = 0; half <= RS_PARITY_MAX / 2; half++) begin
      if (half_parity == (RS_PARITY_W - 1)'(half)) begin
        value = table_value[half];
      end
    end
    return value;
  endfunction

  localparam gf_matrix_t WORD_STEP = gf_const_matrix(ALPHA_POWER[power_index(-int'(WORD_W))]);

  // Sector sizes
  logic running_q;
  logic [WORD_COUNT_W-1:0] data_total_q;
  logic [ERASE_COUNT_W-1:0] erase_total_q;
  flag_count_t symbol_total_q;
  logic [RS_PARITY_W-1:0] erase_cap_q;
  gf_t first_base_q;

  flag_count_t symbol_total;
  logic [15:0] bit_total;
  logic [WORD_COUNT_W-1:0] word_total;
  assign symbol_total = flag_count_t'(RS_K) + flag_count_t'(parity_i);
  assign bit_total = 16'(symbol_total) * 16'(GF_W);
  assign word_total = WORD_COUNT_W'((bit_total + 16'(WORD_W - 1)) >> BIT_INDEX_W);

  // Read issue
  logic [WORD_COUNT_W-1:0] data_issued_q;
  logic [WORD_COUNT_W-1:0] data_received_q;
  logic [ERASE_COUNT_W-1:0] erase_issued_q;
  logic [ERASE_COUNT_W-1:0] erase_received_q;
  logic [READ_LATENCY-1:0] pending_data_q;
  logic [READ_LATENCY-1:0] pending_erase_q;
  logic issue_data;
  logic issue_erase;
  logic over_cap_q;

  // Flag words waiting for the scan
  logic [FLAG_FIFO_DEPTH-1:0][WORD_W-1:0] flag_fifo_q;
  logic [FLAG_FIFO_W-1:0] flag_read_q;
  logic [FLAG_FIFO_W-1:0] flag_write_q;
  logic [FLAG_FIFO_W:0] flag_count_q;
  logic flag_push;
  logic flag_pop;

  logic [FLAG_FIFO_W:0] erase_inflight;
  assign erase_inflight = (FLAG_FIFO_W + 1)'(pending_erase_q[0]) +
      (FLAG_FIFO_W + 1)'(pending_erase_q[1]);

  // Prefer a flag word while there is room for it
  assign issue_erase = running_q && !over_cap_q && erase_issued_q != erase_total_q &&
      (flag_count_q + erase_inflight) < (FLAG_FIFO_W + 1)'(FLAG_FIFO_DEPTH);
  assign issue_data = running_q && !issue_erase && data_issued_q != data_total_q;

  assign rs_read_o = issue_erase || issue_data;
  assign rs_read_index_o = issue_erase ? jh_index_t'(ERASE_BASE) + jh_index_t'(erase_issued_q) :
      jh_index_t'(data_issued_q);

  // Sort the returns by the kind that was issued
  logic data_return;
  logic erase_return;
  assign data_return  = rs_read_valid_i && pending_data_q[READ_LATENCY-1];
  assign erase_return = rs_read_valid_i && pending_erase_q[READ_LATENCY-1];

  // Keep the low word of each buffer line
  logic [WORD_W-1:0] low_word_q;

  assign line_write_o = data_return && data_received_q[0] &&
      data_received_q < WORD_COUNT_W'(DATA_WORDS_MAX);
  assign line_index_o = ($clog2(BANK_LINES))'(data_received_q >> 1);
  assign line_data_o = {rs_read_data_i, low_word_q};

  // Syndromes
  logic syndrome_done;

  jh_rsdec_syndrome u_syndrome (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .length_i    (FRAME_W'(symbol_total)),
      .words_i     (word_total),
      .word_valid_i(data_return && running_q),
      .word_i      (rs_read_data_i),
      .done_o      (syndrome_done),
      .syndromes_o (syndromes_o)
  );

  // Scan flags one per clock
  logic [WORD_W-1:0] scan_flags_q, scan_flags_d;
  logic scan_busy;
  gf_t scan_base_q, scan_base_d;
  logic scan_first_q;
  logic [ERASE_COUNT_W-1:0] scan_word_q;
  flag_count_t flag_total_q, flag_total_d;
  logic over_cap_d;
  logic hit_valid_q, hit_valid_d;
  logic [BIT_INDEX_W-1:0] hit_index_q, hit_index_d;
  gf_t hit_base_q;
  gf_t hit_locator;
  logic [RS_PARITY_W-1:0] list_count_q;
  gf_t [SYN_MAX-1:0] list_q;

  assign scan_busy = (scan_flags_q != '0);
  assign flag_pop  = !scan_busy && flag_count_q != '0;
  assign flag_push = erase_return && running_q && !over_cap_q;

  // Mask flags past the codeword and count them
  logic [WORD_W-1:0] loaded_flags;
  flag_count_t loaded_count;
  flag_count_t symbols_left;
  assign symbols_left = symbol_total_q - flag_count_t'(scan_word_q) * flag_count_t'(WORD_W);
  always_comb begin
    loaded_flags = flag_fifo_q[flag_read_q];
    if (symbols_left < flag_count_t'(WORD_W)) begin
      loaded_flags &= (WORD_W'(1) << symbols_left[BIT_INDEX_W-1:0]) - 1'b1;
    end
    loaded_count = flag_count_t'($countones(loaded_flags));
  end

  // Bit b of a position index, as a mask over the word
  function automatic logic [WORD_W-1:0] index_mask(int unsigned b);
    logic [WORD_W-1:0] value;
    for (int unsigned j = 0; j < WORD_W; j++) begin
      value[j] = ((j >> b) & 1) != 0;
    end
    return value;
  endfunction

  // Isolate the lowest flag and encode its position
  logic [WORD_W-1:0] lowest_flag;
  logic [BIT_INDEX_W-1:0] lowest_index;
  assign lowest_flag = scan_flags_q & (~scan_flags_q + 1'b1);
  for (genvar b = 0; b < BIT_INDEX_W; b++) begin : g_index
    localparam logic [WORD_W-1:0] IndexMask = index_mask(b);
    assign lowest_index[b] = |(lowest_flag & IndexMask);
  end

  always_comb begin
    scan_flags_d = scan_flags_q;
    scan_base_d  = scan_base_q;
    flag_total_d = flag_total_q;
    over_cap_d   = over_cap_q;
    hit_valid_d  = 1'b0;
    hit_index_d  = hit_index_q;

    // Take the lowest flag of the word
    if (scan_busy) begin
      hit_index_d  = lowest_index;
      hit_valid_d  = 1'b1;
      scan_flags_d = scan_flags_q & ~lowest_flag;
    end

    // Load the next word, or drop it past the cap
    if (flag_pop && !over_cap_q) begin
      scan_base_d  = scan_first_q ? first_base_q : gf_apply(WORD_STEP, scan_base_q);
      flag_total_d = flag_total_q + loaded_count;
      if (flag_total_d > flag_count_t'(erase_cap_q)) begin
        over_cap_d = 1'b1;
      end else begin
        scan_flags_d = loaded_flags;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q        <= 1'b0;
      data_total_q     <= '0;
      erase_total_q    <= '0;
      symbol_total_q   <= '0;
      erase_cap_q      <= '0;
      first_base_q     <= '0;
      data_issued_q    <= '0;
      data_received_q  <= '0;
      erase_issued_q   <= '0;
      erase_received_q <= '0;
      pending_data_q   <= '0;
      pending_erase_q  <= '0;
      over_cap_q       <= 1'b0;
      flag_fifo_q      <= '0;
      flag_read_q      <= '0;
      flag_write_q     <= '0;
      flag_count_q     <= '0;
      low_word_q       <= '0;
      scan_flags_q     <= '0;
      scan_base_q      <= '0;
      scan_first_q     <= 1'b1;
      scan_word_q      <= '0;
      flag_total_q     <= '0;
      hit_valid_q      <= 1'b0;
      hit_index_q      <= '0;
      hit_base_q       <= '0;
      list_count_q     <= '0;
      list_q           <= '0;
      mem_error_o      <= 1'b0;
      mem_corrected_o  <= 1'b0;
    end else if (flush_i) begin
      running_q       <= 1'b0;
      pending_data_q  <= '0;
      pending_erase_q <= '0;
      flag_count_q    <= '0;
      scan_flags_q    <= '0;
      hit_valid_q     <= 1'b0;
    end else if (start_i) begin
      running_q <= 1'b1;
      data_total_q <= word_total;
      erase_total_q    <= erase_enable_i ?
          ERASE_COUNT_W'((symbol_total + flag_count_t'(WORD_W - 1)) >> BIT_INDEX_W) : '0;
      symbol_total_q <= symbol_total;
      erase_cap_q <= erase_cap_i;
      first_base_q <= first_base(first_base_table, parity_i[RS_PARITY_W-1:1]);
      data_issued_q <= '0;
      data_received_q <= '0;
      erase_issued_q <= '0;
      erase_received_q <= '0;
      pending_data_q <= '0;
      pending_erase_q <= '0;
      over_cap_q <= 1'b0;
      flag_read_q <= '0;
      flag_write_q <= '0;
      flag_count_q <= '0;
      scan_flags_q <= '0;
      scan_first_q <= 1'b1;
      scan_word_q <= '0;
      flag_total_q <= '0;
      hit_valid_q <= 1'b0;
      list_count_q <= '0;
      mem_error_o <= 1'b0;
      mem_corrected_o <= 1'b0;
    end else begin
      // Issue and return bookkeeping
      pending_data_q  <= {pending_data_q[0], issue_data};
      pending_erase_q <= {pending_erase_q[0], issue_erase};
      if (issue_data) begin
        data_issued_q <= data_issued_q + 1'b1;
      end
      if (issue_erase) begin
        erase_issued_q <= erase_issued_q + 1'b1;
      end
      if (data_return) begin
        data_received_q <= data_received_q + 1'b1;
        low_word_q      <= rs_read_data_i;
      end
      if (erase_return) begin
        erase_received_q <= erase_received_q + 1'b1;
      end
      if (rs_read_valid_i && rs_read_error_i && running_q) begin
        mem_error_o <= 1'b1;
      end
      if (rs_read_valid_i && rs_read_corrected_i && running_q) begin
        mem_corrected_o <= 1'b1;
      end

      // Flag word FIFO
      if (flag_push) begin
        flag_fifo_q[flag_write_q] <= rs_read_erase_i;
        flag_write_q <= flag_write_q + 1'b1;
      end
      if (flag_pop) begin
        flag_read_q  <= flag_read_q + 1'b1;
        scan_first_q <= 1'b0;
        scan_word_q  <= scan_word_q + 1'b1;
      end
      if (over_cap_d) begin
        flag_count_q <= '0;
      end else begin
        flag_count_q <= flag_count_q + (FLAG_FIFO_W + 1)'(flag_push) - (FLAG_FIFO_W + 1)'(flag_pop);
      end

      // Scan and form each erasure locator
      scan_flags_q <= scan_flags_d;
      scan_base_q  <= scan_base_d;
      flag_total_q <= flag_total_d;
      over_cap_q   <= over_cap_d;
      hit_valid_q  <= hit_valid_d && !over_cap_d;
      hit_index_q  <= hit_index_d;
      hit_base_q   <= scan_base_q;
      if (hit_valid_q && !over_cap_q && list_count_q < RS_PARITY_W'(SYN_MAX)) begin
        list_q       <= {list_q[SYN_MAX-2:0], hit_locator};
        list_count_q <= list_count_q + 1'b1;
      end
    end
  end

  // Locator alpha^-(p + offset) of the flag at this index, one index bit a step
  gf_t [BIT_INDEX_W:0] hit_chain;
  assign hit_chain[0] = hit_base_q;
  for (genvar b = 0; b < BIT_INDEX_W; b++) begin : g_locator
    localparam gf_matrix_t Step = gf_const_matrix(ALPHA_POWER[power_index(-(1<<b))]);
    assign hit_chain[b+1] = hit_index_q[b] ? gf_apply(Step, hit_chain[b]) : hit_chain[b];
  end
  assign hit_locator = hit_chain[BIT_INDEX_W];

  // Finished when every word is in and the scan is empty
  logic erase_done;
  assign erase_done = over_cap_q ||
      (erase_received_q == erase_total_q && flag_count_q == '0 && !scan_busy && !hit_valid_q);
  assign done_o = running_q && syndrome_done && data_received_q == data_total_q && erase_done &&
      pending_erase_q == '0;

  assign erasures_o = list_q;
  assign erase_count_o = list_count_q;
  assign erase_use_o = !over_cap_q && list_count_q != '0;

  `JH_ASSERT_NEVER(
      read_return_unexpected, clk_i, rst_ni,
      rs_read_valid_i && running_q && !(pending_data_q[READ_LATENCY-1] || pending_erase_q[READ_LATENCY-1]))
  `JH_ASSERT_NEVER(
      read_return_missing, clk_i, rst_ni,
      !rs_read_valid_i && running_q && !flush_i && !start_i && (pending_data_q[READ_LATENCY-1] || pending_erase_q[READ_LATENCY-1]))
  `JH_ASSERT_NEVER(read_flag_fifo_overflow, clk_i, rst_ni,
                   flag_push && flag_count_q == (FLAG_FIFO_W + 1)'(FLAG_FIFO_DEPTH))

endmodule
