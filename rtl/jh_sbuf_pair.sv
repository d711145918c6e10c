// Hard path write-back by lines

module jh_sbuf_pair
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned BANKS = 2,
    localparam int unsigned HARD_W = SECDED_DATA_W,
    localparam int unsigned HARD_LINE_W = 2 * (HARD_W + SECDED_CHECK_W),
    localparam int unsigned LINE_ADDR_W = $clog2(40960 / HARD_W / 4)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // SISO hard path, one clock after the port
    input logic              write_i,
    input jh_slot_t          write_slot_i,
    input jh_index_t         write_position_i,
    input logic      [S-1:0] write_hard_i,

    // Layout of the written slot
    input jh_index_t base_i,
    input jh_index_t second_base_i,
    input jh_index_t boundary_i,
    input jh_index_t second_start_i,
    input jh_index_t last_block_i,
    input logic      split_i,

    // Whole lines to the hard RAMs, in the clocks without a SISO fetch
    input  logic                       hard_fetch_i,
    output logic     [      BANKS-1:0] line_write_o,
    output jh_slot_t                   line_slot_o   [BANKS],
    output logic     [LINE_ADDR_W-1:0] line_address_o[BANKS],
    output logic     [HARD_LINE_W-1:0] line_data_o   [BANKS],

    // First words waiting for their partners
    output logic     [BANKS-1:0] held_valid_o,
    output jh_slot_t             held_slot_o [BANKS]
);

  `include "jh_assert.svh"

  typedef logic [HARD_W-1:0] hard_word_t;
  typedef logic [LINE_ADDR_W-1:0] line_t;

  // Hard line of two protected words, the lower word first
  function automatic logic [HARD_LINE_W-1:0] hard_line(hard_word_t upper, hard_word_t lower);
    return {secded_check(upper), upper, secded_check(lower), lower};
  endfunction

  // Hard path write-back
  logic       drain_pending;
  logic       drain;
  jh_slot_t   drain_slot;
  jh_index_t  drain_word;
  hard_word_t drain_data;
  logic       drain_last;
  logic       back_stall;

  jh_sbuf_back #(
      .BUILD(BUILD)
  ) u_back (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .write_i         (write_i),
      .write_slot_i    (write_slot_i),
      .write_position_i(write_position_i),
      .write_hard_i    (write_hard_i),
      .base_i          (base_i),
      .second_base_i   (second_base_i),
      .boundary_i      (boundary_i),
      .second_start_i  (second_start_i),
      .last_block_i    (last_block_i),
      .split_i         (split_i),
      .port_busy_i     (hard_fetch_i || back_stall),
      .pending_o       (drain_pending),
      .drain_o         (drain),
      .drain_slot_o    (drain_slot),
      .drain_word_o    (drain_word),
      .drain_data_o    (drain_data),
      .drain_last_o    (drain_last)
  );

  // Pair the written-back words into lines
  // A first word waits for its partner, two words later in the pass, because writing it alone
  // would clear a partner that the pass may not have read yet. A first word left open by a skip
  // is closed with a zero partner before the next word of its bank, and the last word of the
  // pass closes both banks.
  logic       [BANKS-1:0] held_valid_q;
  jh_slot_t               held_slot_q [BANKS];
  line_t                  held_line_q [BANKS];
  hard_word_t             held_data_q [BANKS];
  logic       [BANKS-1:0] held_take;
  logic       [BANKS-1:0] held_clear;
  logic       [BANKS-1:0] back_write;
  jh_slot_t               back_slot   [BANKS];
  line_t                  back_line   [BANKS];
  logic [HARD_LINE_W-1:0] back_data   [BANKS];

  always_comb begin
    logic  active;
    logic  head_bank;
    logic  head_second;
    line_t head_line;
    active = drain_pending && !hard_fetch_i;
    head_bank = drain_word[0];
    head_second = drain_word[1];
    head_line = line_t'(drain_word >> 2);
    back_stall = 1'b0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      logic match;
      logic stale;
      match = held_valid_q[bank] && held_slot_q[bank] == drain_slot &&
          held_line_q[bank] == head_line;
      stale = held_valid_q[bank] && !match;
      held_take[bank] = 1'b0;
      held_clear[bank] = 1'b0;
      back_write[bank] = 1'b0;
      back_slot[bank] = held_slot_q[bank];
      back_line[bank] = held_line_q[bank];
      back_data[bank] = hard_line('0, held_data_q[bank]);
      if (active && head_bank == 1'(bank)) begin
        if (stale && (head_second || drain_last)) begin
          // Close the open line first, and take the head in the next clock
          back_stall = 1'b1;
          back_write[bank] = 1'b1;
          held_clear[bank] = 1'b1;
        end else if (head_second || drain_last) begin
          back_write[bank] = 1'b1;
          back_slot[bank] = drain_slot;
          back_line[bank] = head_line;
          back_data[bank] = head_second ?
              hard_line(drain_data, match ? held_data_q[bank] : '0) : hard_line('0, drain_data);
          held_clear[bank] = 1'b1;
        end else begin
          back_write[bank] = stale;
          held_take[bank] = 1'b1;
        end
      end
    end

    // Close the other bank's open line with the last word of the pass
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (active && !back_stall && drain_last && head_bank != 1'(bank) && held_valid_q[bank]) begin
        back_write[bank] = 1'b1;
        held_clear[bank] = 1'b1;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(HardTakeOnDrain_A, clk_i, rst_ni, held_take != '0 |-> drain)
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        held_slot_q[bank] <= '0;
        held_line_q[bank] <= '0;
        held_data_q[bank] <= '0;
      end
    end else if (flush_i) begin
      held_valid_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (held_take[bank]) begin
          held_valid_q[bank] <= 1'b1;
          held_slot_q[bank]  <= drain_slot;
          held_line_q[bank]  <= line_t'(drain_word >> 2);
          held_data_q[bank]  <= drain_data;
        end else if (held_clear[bank]) begin
          held_valid_q[bank] <= 1'b0;
        end
      end
    end
  end

  assign line_write_o   = back_write;
  assign line_slot_o    = back_slot;
  assign line_address_o = back_line;
  assign line_data_o    = back_data;
  assign held_valid_o   = held_valid_q;
  assign held_slot_o    = held_slot_q;

endmodule
