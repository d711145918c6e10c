// Write status queue

module jh_wenc_status
  import jh_pkg::*;
(
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // Gate side and stream side, which can push in the same clock
    input logic     push_gate_i,
    input jh_tag_t  gate_tag_i,
    input jh_code_e gate_code_i,
    input logic     push_stream_i,
    input jh_tag_t  stream_tag_i,
    input jh_code_e stream_code_i,

    output logic                        wr_done_valid_o,
    output jh_fmt_status_t              wr_done_o,
    output logic           [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    jh_tag_t  tag;
    jh_code_e code;
  } status_t;

  status_t status_q[DEPTH];
  logic [PTR_W:0] count_q;
  logic [PTR_W-1:0] read_q;
  logic [PTR_W-1:0] write_q;
  logic [1:0] push_count;
  logic pop;
  logic [PTR_W-1:0] second_write;
  status_t head;

  assign push_count = 2'(push_gate_i) + 2'(push_stream_i);
  assign pop = (count_q != '0);
  assign second_write = write_q + 1'b1;
  assign head = status_q[read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      read_q  <= '0;
      write_q <= '0;
      for (int unsigned index = 0; index < DEPTH; index++) status_q[index] <= '0;
      wr_done_valid_o <= 1'b0;
      wr_done_o <= '0;
      events_o <= '0;
    end else begin
      // Emit one status a clock with its event
      wr_done_valid_o <= pop && !flush_i;
      events_o <= '0;
      if (pop && !flush_i) begin
        wr_done_o.timing_lost <= 1'b0;
        wr_done_o.tag <= head.tag;
        wr_done_o.op <= OP_WRITE;
        wr_done_o.code <= head.code;
        wr_done_o.held <= 1'b0;
        events_o[EV_WRITE_DONE] <= (head.code == SC_WRITTEN);
        events_o[EV_UNDERRUN] <= (head.code == SC_UNDERRUN);
        events_o[EV_WRITE_ERROR] <= (head.code == SC_WRITE_ERROR);
      end

      // Queue the gate status ahead of the stream status
      if (flush_i) begin
        count_q <= '0;
        read_q  <= '0;
        write_q <= '0;
      end else begin
        if (push_gate_i) status_q[write_q] <= '{tag: gate_tag_i, code: gate_code_i};
        if (push_stream_i && !push_gate_i) begin
          status_q[write_q] <= '{tag: stream_tag_i, code: stream_code_i};
        end
        if (push_stream_i && push_gate_i) begin
          status_q[second_write] <= '{tag: stream_tag_i, code: stream_code_i};
        end
        write_q <= write_q + PTR_W'(push_count);
        if (pop) read_q <= read_q + 1'b1;
        count_q <= count_q + (PTR_W + 1)'(push_count) - (PTR_W + 1)'(pop);
      end
    end
  end

  `JH_ASSERT_NEVER(status_overflow_a, clk_i, rst_ni,
                   count_q + (PTR_W + 1)'(push_count) > (PTR_W + 1)'(DEPTH) + (PTR_W + 1)'(pop))
  `JH_ASSERT_KNOWN(done_valid_known_a, clk_i, rst_ni, wr_done_valid_o)

endmodule
