// Early-decision release

module jh_vit_release
  import jh_pkg::*;
  import jh_vit_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic rd_start_i,

    // Window start and taken blocks of the current stream
    input logic        start_i,
    input logic        take_i,
    input logic        ended_i,
    input jh_vit_pos_t blocks_i,

    // Metric blocks of the current stream
    input logic                    valid_i,
    input jh_vit_m_t       [L-1:0] metric_i,
    input jh_vit_k_table_t         k_i,

    output logic                early_valid_o,
    output logic        [L-1:0] early_bits_o,
    output logic                on_o,
    output jh_vit_pos_t         count_o
);

  `include "jh_assert.svh"

  localparam int unsigned EARLY_DUE_DEPTH = early_latency(BUILD) - 1;
  localparam int unsigned EARLY_QUEUE = 4;
  localparam int unsigned EARLY_QUEUE_W = $clog2(EARLY_QUEUE + 1);
  localparam int unsigned EARLY_OWED_W = 6;

  // Restart on every read and window start
  logic early_clear;
  logic early_on_q;
  jh_vit_pos_t early_count_q;

  assign early_clear = flush_i || rd_start_i || start_i;

  // Run the early pipeline while the stream is on
  logic early_in_valid;
  logic early_valid;
  logic [L-1:0] early_bits;
  logic early_valid_q;
  logic [L-1:0] early_bits_q;

  assign early_in_valid = valid_i && early_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_on_q <= 1'b0;
    end else if (start_i && !flush_i) begin
      early_on_q <= 1'b1;
    end else if (flush_i || rd_start_i) begin
      early_on_q <= 1'b0;
    end
  end

  jh_vit_early #(
      .L(L)
  ) u_early (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (early_clear),
      .valid_i (early_in_valid),
      .metric_i(metric_i),
      .k_i     (k_i),
      .valid_o (early_valid),
      .bits_o  (early_bits)
  );

  // Keep the decisions of received blocks, drop those of pad blocks
  logic early_push;
  assign early_push = early_valid && early_on_q && (!ended_i || (early_count_q < blocks_i));

  // Mark each block when its decisions are due
  // Inside the stream a window's decisions are ready a clock before they are
  // due and at the end of the stream only when due, so they wait in a small
  // queue to leave exactly EARLY_LATENCY clocks after their block.
  logic [EARLY_DUE_DEPTH-1:0] early_due_q;
  logic [EARLY_OWED_W-1:0] early_owed_q;
  logic [EARLY_OWED_W-1:0] early_owed;
  logic [EARLY_QUEUE-1:0][L-1:0] early_queue_q;
  logic [EARLY_QUEUE_W-1:0] early_queue_count_q;
  logic early_pop;
  logic [L-1:0] early_head;

  assign early_owed = early_owed_q + EARLY_OWED_W'(early_due_q[EARLY_DUE_DEPTH-1]);
  assign early_pop  = (early_owed != '0) && ((early_queue_count_q != '0) || early_push);
  assign early_head = (early_queue_count_q != '0) ? early_queue_q[0] : early_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_due_q  <= '0;
      early_owed_q <= '0;
    end else if (early_clear) begin
      early_due_q  <= EARLY_DUE_DEPTH'(start_i && !flush_i);
      early_owed_q <= '0;
    end else begin
      early_due_q  <= {early_due_q[EARLY_DUE_DEPTH-2:0], take_i};
      early_owed_q <= early_owed - EARLY_OWED_W'(early_pop);
    end
  end

  // Queue the decisions until due
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_queue_q       <= '0;
      early_queue_count_q <= '0;
    end else if (early_clear) begin
      early_queue_count_q <= '0;
    end else begin
      case ({
        early_push, early_pop
      })
        2'b10: begin
          early_queue_q[early_queue_count_q] <= early_bits;
          early_queue_count_q <= early_queue_count_q + 1'b1;
        end
        2'b01: begin
          early_queue_q <= early_queue_q >> L;
          early_queue_count_q <= early_queue_count_q - 1'b1;
        end
        2'b11: begin
          if (early_queue_count_q != '0) begin
            early_queue_q <= early_queue_q >> L;
            early_queue_q[early_queue_count_q-1'b1] <= early_bits;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q <= 1'b0;
      early_bits_q  <= '0;
      early_count_q <= '0;
    end else if (early_clear) begin
      early_valid_q <= 1'b0;
      early_count_q <= '0;
    end else begin
      early_valid_q <= early_pop;
      early_bits_q  <= early_head;
      if (early_push) begin
        early_count_q <= early_count_q + 1'b1;
      end
    end
  end

  assign early_valid_o = early_valid_q;
  assign early_bits_o = early_bits_q;

  assign on_o = early_on_q;
  assign count_o = early_count_q;

  `JH_ASSERT_NEVER(a_early_queue_overflow, clk_i, rst_ni,
                   early_push && !early_pop && (early_queue_count_q == EARLY_QUEUE_W'(EARLY_QUEUE)))
  `JH_ASSERT_NEVER(a_early_owed_overflow, clk_i, rst_ni, early_owed_q == '1)

endmodule
