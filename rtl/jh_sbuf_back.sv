// Hard path write-back queue

module jh_sbuf_back
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned HARD_W = SECDED_DATA_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // SISO hard path, one block a clock in frame order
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

    // Whole words to the hard RAM of the slot, taken when the port is free
    input  logic              port_busy_i,
    output logic              pending_o,
    output logic              drain_o,
    output jh_slot_t          drain_slot_o,
    output jh_index_t         drain_word_o,
    output logic [HARD_W-1:0] drain_data_o,
    output logic              drain_last_o
);

  `include "jh_assert.svh"

  localparam int unsigned OFFSET_W = $clog2(HARD_W);
  localparam int unsigned SHIFT_W = $clog2(2 * HARD_W);
  localparam int unsigned LANE_W = $clog2(S);
  localparam int unsigned QUEUE = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned PUSHES = 4;
  localparam int unsigned PUSH_W = $clog2(PUSHES + 1);

  typedef logic [HARD_W-1:0] hard_word_t;
  typedef logic [2*HARD_W-1:0] hard_window_t;

  typedef struct packed {
    jh_slot_t   slot;
    jh_index_t  word;
    hard_word_t data;
  } hard_write_t;

  // Place a block's lanes into a two-word window
  function automatic hard_window_t place(hard_window_t window, logic [S-1:0] bits,
                                         logic [OFFSET_W-1:0] offset);
    return window | (hard_window_t'(bits) << SHIFT_W'(offset));
  endfunction

  hard_word_t                 back_acc_q;
  jh_index_t                  back_word_q;
  logic        [ QUEUE_W:0]   queue_count_q;
  logic        [QUEUE_W-1:0]  queue_head_q;
  hard_write_t                queue_q       [QUEUE];
  logic        [  QUEUE-1:0]  queue_last_q;
  logic        [ PUSH_W-1:0]  push_count;
  hard_write_t                push          [PUSHES];
  logic        [ PUSHES-1:0]  push_last;
  hard_word_t                 back_acc_next;
  jh_index_t                  back_word_next;

  always_comb begin
    logic                     second;
    logic                     seam;
    logic      [  LANE_W-1:0] first_lanes;
    logic      [       S-1:0] first_mask;
    jh_index_t                stream;
    jh_index_t                word;
    logic      [OFFSET_W-1:0] offset;
    hard_window_t             window;
    jh_index_t                second_stream;
    jh_index_t                second_word;
    logic      [OFFSET_W-1:0] second_offset;
    hard_window_t             second_window;
    logic                     complete;
    logic                     spill;
    logic                     last;
    logic      [PUSHES-1:0]   want;
    hard_write_t              candidate     [PUSHES];
    logic      [PUSHES-1:0]   second_push;

    // Route the block to its fragment
    second = split_i && write_position_i >= boundary_i;
    seam = split_i && write_position_i == (boundary_i & ~jh_index_t'(S - 1));
    first_lanes = boundary_i[LANE_W-1:0];
    first_mask = (S'(1) << first_lanes) - 1'b1;
    last = write_position_i == last_block_i;

    // Lanes of the written fragment, or of the first one at a seam
    stream = ((second && !seam) ? second_base_i : base_i) + write_position_i;
    word = stream >> OFFSET_W;
    offset = stream[OFFSET_W-1:0];
    window = {HARD_W'(0), (write_position_i == '0) ? '0 : back_acc_q};
    window = place(window, seam ? (write_hard_i & first_mask) : write_hard_i, offset);
    complete = 32'(offset) + S >= HARD_W;
    spill = 32'(offset) + S > HARD_W;

    // Second fragment lanes of a seam start a word of their own
    second_stream = second_base_i + write_position_i;
    second_word = second_stream >> OFFSET_W;
    second_offset = second_stream[OFFSET_W-1:0];
    second_window = place('0, write_hard_i & ~first_mask, second_offset);

    want = '0;
    second_push = '0;
    for (int unsigned index = 0; index < PUSHES; index++) candidate[index] = '0;
    back_acc_next = back_acc_q;
    back_word_next = back_word_q;
    if (seam) begin
      // Close the first fragment, both words where its lanes spill
      candidate[0] = '{slot: write_slot_i, word: word, data: window[HARD_W-1:0]};
      want[0] = 1'b1;
      candidate[1] = '{slot: write_slot_i, word: word + 1'b1, data: window[2*HARD_W-1:HARD_W]};
      want[1] = 32'(offset) + 32'(first_lanes) > HARD_W;
      second_push[3:2] = 2'b11;
      if (32'(second_offset) + S >= HARD_W) begin
        candidate[2] = '{slot: write_slot_i, word: second_word,
                         data: second_window[HARD_W-1:0]};
        want[2] = 32'(second_offset) + 32'(first_lanes) < HARD_W;
        back_acc_next = second_window[2*HARD_W-1:HARD_W];
        back_word_next = second_word + 1'b1;
      end else begin
        back_acc_next  = second_window[HARD_W-1:0];
        back_word_next = second_word;
      end
    end else if (complete) begin
      candidate[0] = '{slot: write_slot_i, word: word, data: window[HARD_W-1:0]};
      want[0] = 1'b1;
      second_push[0] = second;
      back_acc_next = window[2*HARD_W-1:HARD_W];
      back_word_next = word + 1'b1;
    end else begin
      back_acc_next  = window[HARD_W-1:0];
      back_word_next = word;
    end

    // Flush the open word after the last block of the pass
    if (last && (spill || !complete || seam)) begin
      candidate[3] = '{slot: write_slot_i, word: back_word_next, data: back_acc_next};
      want[3] = 1'b1;
      second_push[3] = second || seam;
    end

    // Drop first fragment words that reach the second fragment's samples
    for (int unsigned index = 0; index < PUSHES; index++) begin
      if (!second_push[index] && split_i) begin
        want[index] &= candidate[index].word < (second_start_i >> OFFSET_W);
      end
    end

    // Pack the kept words, marking the last word of the pass
    push_count = '0;
    push_last = '0;
    for (int unsigned index = 0; index < PUSHES; index++) push[index] = '0;
    if (write_i) begin
      for (int unsigned index = 0; index < PUSHES; index++) begin
        if (want[index]) begin
          push[push_count[PUSH_W-2:0]] = candidate[index];
          push_count = push_count + 1'b1;
        end
      end
      if (last && push_count != '0) push_last[push_count[PUSH_W-2:0]-1'b1] = 1'b1;
    end else begin
      back_acc_next  = back_acc_q;
      back_word_next = back_word_q;
    end
  end

  assign pending_o = queue_count_q != '0;
  assign drain_o   = pending_o && !port_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_acc_q <= '0;
      back_word_q <= '0;
      queue_count_q <= '0;
      queue_head_q <= '0;
      queue_last_q <= '0;
      for (int unsigned index = 0; index < QUEUE; index++) queue_q[index] <= '0;
    end else if (flush_i) begin
      queue_count_q <= '0;
      queue_head_q  <= '0;
    end else begin
      back_acc_q  <= back_acc_next;
      back_word_q <= back_word_next;
      for (int unsigned index = 0; index < PUSHES; index++) begin
        if (index < 32'(push_count)) begin
          queue_q[QUEUE_W'(queue_head_q+QUEUE_W'(queue_count_q)+QUEUE_W'(index))] <= push[index];
          queue_last_q[QUEUE_W'(queue_head_q+QUEUE_W'(queue_count_q)+QUEUE_W'(index))] <=
              push_last[index];
        end
      end
      if (drain_o) queue_head_q <= queue_head_q + 1'b1;
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(push_count) - (QUEUE_W + 1)'(drain_o);
    end
  end

  assign drain_slot_o = queue_q[queue_head_q].slot;
  assign drain_word_o = queue_q[queue_head_q].word;
  assign drain_data_o = queue_q[queue_head_q].data;
  assign drain_last_o = queue_last_q[queue_head_q];

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(QueueNoOverflow_A, clk_i, rst_ni,
             32'(queue_count_q) + 32'(push_count) <= QUEUE + 32'(drain_o))
  `JH_ASSERT(PassEndPushed_A, clk_i, rst_ni,
             write_i && write_position_i == last_block_i |-> push_count != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
