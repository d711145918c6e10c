// Decision store and entry writer

module jh_ldpc_decision
  import jh_pkg::*;
  import jh_ldpc_table_pkg::*;
#(
    parameter bit PROOF = 1'b0,
    localparam int unsigned Z = code_z(PROOF),
    localparam int unsigned NB = code_nb(PROOF),
    localparam int unsigned KB = code_kb(PROOF),
    localparam int unsigned COL_W = (NB > 1) ? $clog2(NB) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Decisions of one column at its last touch
    input logic             write_i,
    input logic [COL_W-1:0] column_i,
    input logic [    Z-1:0] bits_i,

    // Entry write after the pass
    input  logic                   start_i,
    input  jh_entry_t              entry_i,
    output logic                   done_o,
    output logic                   entry_write_o,
    output jh_entry_t              entry_o,
    output jh_index_t              entry_index_o,
    output logic      [DATA_W-1:0] entry_word_o
);

  `include "jh_assert.svh"

  localparam int unsigned INFO_BITS_TOTAL = KB * Z;
  localparam int unsigned WORDS = (INFO_BITS_TOTAL + DATA_W - 1) / DATA_W;
  localparam int unsigned WORD_W = $clog2(WORDS + 1);

  logic                   active_q;
  logic      [WORD_W-1:0] word_q;
  jh_entry_t              entry_q;
  logic                   info_write;

  assign info_write = write_i && (int'(column_i) < KB);

  // Step through the entry words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      word_q   <= '0;
      entry_q  <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      word_q   <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      word_q   <= '0;
      entry_q  <= entry_i;
    end else if (active_q) begin
      word_q <= word_q + 1'b1;
      if (word_q == WORD_W'(WORDS - 1)) begin
        active_q <= 1'b0;
      end
    end
  end

  // Output one word a clock after its read
  logic              out_valid_q;
  logic              out_last_q;
  logic [WORD_W-1:0] out_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_word_q  <= '0;
    end else begin
      out_valid_q <= active_q && !flush_i;
      out_last_q  <= active_q && !flush_i && (word_q == WORD_W'(WORDS - 1));
      out_word_q  <= word_q;
    end
  end

  if (Z >= DATA_W) begin : g_ram
    localparam int unsigned PARTS = Z / DATA_W;
    localparam int unsigned PART_SHIFT = $clog2(PARTS);
    localparam int unsigned PART_W = (PARTS > 1) ? PART_SHIFT : 1;
    localparam int unsigned ADDR_W = (KB > 1) ? $clog2(KB) : 1;

    logic              ram_enable;
    logic [ADDR_W-1:0] ram_address;
    logic [     Z-1:0] ram_read_data;
    logic [PART_W-1:0] part;

    // Read a column when its first word is due
    assign part = word_q[PART_W-1:0];
    always_comb begin
      ram_enable  = info_write || (active_q && part == '0);
      ram_address = info_write ? ADDR_W'(column_i) : ADDR_W'(word_q >> PART_SHIFT);
    end

    jh_ram_sp #(
        .WORDS(KB),
        .WIDTH(Z)
    ) u_ram (
        .clk_i       (clk_i),
        .enable_i    (ram_enable),
        .write_i     (info_write),
        .address_i   (ram_address),
        .write_data_i(bits_i),
        .read_data_o (ram_read_data)
    );

    assign entry_word_o = ram_read_data[int'(out_word_q[PART_W-1:0])*DATA_W+:DATA_W];

    `JH_ASSERT_NEVER(decision_write_during_entry, clk_i, rst_ni, info_write && active_q)
  end else begin : g_flops
    logic [KB-1:0][Z-1:0] bits_q;
    logic [WORDS*DATA_W-1:0] flat;

    always_ff @(posedge clk_i) begin
      if (info_write) begin
        bits_q[column_i] <= bits_i;
      end
    end

    assign flat = (WORDS * DATA_W)'(bits_q);
    assign entry_word_o = flat[out_word_q*DATA_W+:DATA_W];
  end

  assign entry_write_o = out_valid_q;
  assign entry_o       = entry_q;
  assign entry_index_o = jh_index_t'(out_word_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= out_valid_q && out_last_q && !flush_i;
    end
  end

  `JH_ASSERT_NEVER(decision_restart, clk_i, rst_ni, start_i && active_q)

endmodule
