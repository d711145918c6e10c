// Window queue and serializer

module jh_vit_serial
  import jh_vit_pkg::*;
#(
    parameter int unsigned L = 8,
    parameter int unsigned ENGINES = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Finished windows, at most one engine a clock
    input logic           [ENGINES-1:0]               done_valid_i,
    input jh_vit_stream_t [ENGINES-1:0]               done_stream_i,
    input jh_vit_pos_t    [ENGINES-1:0]               done_window_i,
    input logic           [ENGINES-1:0][WIN_DATA-1:0] done_bits_i,

    // The beat on the outputs holds the last block of its stream
    input logic stream_end_i,

    // Window leaving the queue
    output logic           pop_o,
    output jh_vit_stream_t pop_stream_o,
    output jh_vit_pos_t    pop_window_o,

    // Decisions, L a clock
    output logic                   active_o,
    output jh_vit_stream_t         stream_o,
    output logic           [L-1:0] bits_o,
    output jh_vit_pos_t            block_o,
    output logic                   last_beat_o
);

  `include "jh_assert.svh"

  localparam int unsigned LANE_SHIFT = $clog2(L);
  localparam int unsigned WIN_SHIFT = $clog2(WIN_DATA);
  localparam int unsigned BEATS_PER_WINDOW = WIN_DATA / L;
  localparam int unsigned SERIAL_W = $clog2(BEATS_PER_WINDOW);
  localparam int unsigned RESULTS = 2;
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULTS + 1);

  // Queue finished windows in order
  logic result_push;
  jh_vit_stream_t result_stream;
  jh_vit_pos_t result_window;
  logic [WIN_DATA-1:0] result_bits;

  always_comb begin
    result_push   = 1'b0;
    result_stream = '0;
    result_window = '0;
    result_bits   = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (done_valid_i[engine]) begin
        result_push   = 1'b1;
        result_stream = done_stream_i[engine];
        result_window = done_window_i[engine];
        result_bits   = done_bits_i[engine];
      end
    end
  end

  logic [RESULTS-1:0][WIN_DATA-1:0] result_bits_q;
  jh_vit_stream_t [RESULTS-1:0] result_stream_q;
  jh_vit_pos_t [RESULTS-1:0] result_window_q;
  logic [RESULT_COUNT_W-1:0] result_count_q;
  logic result_read_q;
  logic result_write_q;
  logic result_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_count_q  <= '0;
      result_read_q   <= 1'b0;
      result_write_q  <= 1'b0;
      result_bits_q   <= '0;
      result_stream_q <= '0;
      result_window_q <= '0;
    end else if (clear_i) begin
      result_count_q <= '0;
      result_read_q  <= 1'b0;
      result_write_q <= 1'b0;
    end else begin
      if (result_push) begin
        result_bits_q[result_write_q]   <= result_bits;
        result_stream_q[result_write_q] <= result_stream;
        result_window_q[result_write_q] <= result_window;
        result_write_q                  <= ~result_write_q;
      end
      if (result_pop) begin
        result_read_q <= ~result_read_q;
      end
      result_count_q <= result_count_q + RESULT_COUNT_W'(result_push) - RESULT_COUNT_W'(result_pop);
    end
  end

  // Serialize L decisions a clock. Stop the last window of a stream at the
  // stream's last block, because beats past it would be dropped anyway, and at
  // full rate they would delay the next stream's windows at every read.
  logic serial_active_q;
  jh_vit_stream_t serial_stream_q;
  logic [WIN_DATA-1:0] serial_bits_q;
  logic [SERIAL_W-1:0] serial_beat_q;
  jh_vit_pos_t serial_block_q;
  logic serial_last_beat;
  jh_vit_stream_t pop_stream;

  assign serial_last_beat = serial_active_q &&
      ((serial_beat_q == SERIAL_W'(BEATS_PER_WINDOW - 1)) || stream_end_i);
  assign result_pop = (result_count_q != '0) && (!serial_active_q || serial_last_beat);
  assign pop_stream = result_stream_q[result_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_active_q <= 1'b0;
      serial_stream_q <= '0;
      serial_bits_q   <= '0;
      serial_beat_q   <= '0;
      serial_block_q  <= '0;
    end else if (clear_i) begin
      serial_active_q <= 1'b0;
      serial_beat_q   <= '0;
    end else if (result_pop) begin
      serial_active_q <= 1'b1;
      serial_stream_q <= pop_stream;
      serial_bits_q   <= result_bits_q[result_read_q];
      serial_beat_q   <= '0;
      serial_block_q  <= result_window_q[result_read_q] << (WIN_SHIFT - LANE_SHIFT);
    end else if (serial_active_q) begin
      serial_bits_q  <= serial_bits_q >> L;
      serial_beat_q  <= serial_beat_q + 1'b1;
      serial_block_q <= serial_block_q + 1'b1;
      if (serial_last_beat) begin
        serial_active_q <= 1'b0;
      end
    end
  end

  assign pop_o = result_pop;
  assign pop_stream_o = pop_stream;
  assign pop_window_o = result_window_q[result_read_q];
  assign active_o = serial_active_q;
  assign stream_o = serial_stream_q;
  assign bits_o = serial_bits_q[L-1:0];
  assign block_o = serial_block_q;
  assign last_beat_o = serial_last_beat;

  `JH_ASSERT_NEVER(a_engine_collision, clk_i, rst_ni, !$onehot0(done_valid_i))
  `JH_ASSERT_NEVER(a_result_overflow, clk_i, rst_ni,
                   result_push && !result_pop && (result_count_q == RESULT_COUNT_W'(RESULTS)))

endmodule
