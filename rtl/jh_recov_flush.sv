// Flush range report

module jh_recov_flush
  import jh_pkg::*;
#(
    localparam int unsigned TAGS = 1 << TAG_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Tag events from the queues and gates
    input logic    push_i,
    input jh_tag_t push_tag_i,
    input logic    rd_take_i,
    input jh_tag_t rd_tag_i,
    input logic    wr_take_i,
    input jh_tag_t wr_tag_i,
    input logic    gate_error_i,
    input logic    disarm_i,
    input logic    armed_i,

    // Sector results
    input logic    done_valid_i,
    input jh_tag_t done_tag_i,
    input logic    wr_done_valid_i,
    input jh_tag_t wr_done_tag_i,

    // Read stream, to find the packet that a soft reset closes
    input logic    rd_tvalid_i,
    input logic    rd_tready_i,
    input logic    rd_tlast_i,
    input jh_tag_t rd_tuser_i,

    output logic    [TAGS-1:0] discard_o,
    output logic               flush_range_valid_o,
    output jh_tag_t            flush_first_o,
    output jh_tag_t            flush_last_o,
    output logic               flush_quiet_o
);

  `include "jh_assert.svh"

  // Read packet on the stream
  logic               packet_open_q;
  jh_tag_t            packet_tag_q;
  logic               packet_handshake;
  logic               packet_closing;
  jh_tag_t            packet_tag;
  logic               flush_quiet_q;

  // Tags for the discard report
  logic    [TAGS-1:0] outstanding_q;
  logic    [TAGS-1:0] queued_q;
  logic    [TAGS-1:0] outstanding_d;
  logic    [TAGS-1:0] queued_d;
  logic    [TAGS-1:0] discard;
  logic    [TAGS-1:0] unfinished;
  logic    [TAGS-1:0] closed;
  logic    [TAGS-1:0] discard_rotated_q;
  logic               discard_stage_q;
  jh_tag_t            discard_base_q;
  jh_tag_t            discard_last_q;
  jh_tag_t            flush_first_q;
  jh_tag_t            flush_last_q;
  logic               flush_range_valid_q;
  logic               discard_found;
  jh_tag_t            discard_offset;
  jh_tag_t            discard_base;

  // Mark tags queued until their gate, and outstanding until their result
  always_comb begin
    unfinished = outstanding_q;
    if (done_valid_i) begin
      unfinished[done_tag_i] = 1'b0;
    end
    if (wr_done_valid_i) begin
      unfinished[wr_done_tag_i] = 1'b0;
    end
  end

  always_comb begin
    outstanding_d = unfinished;
    queued_d      = queued_q;
    if (push_i) begin
      outstanding_d[push_tag_i] = 1'b1;
      queued_d[push_tag_i]      = 1'b1;
    end
    if (rd_take_i) begin
      queued_d[rd_tag_i] = 1'b0;
    end
    if (wr_take_i) begin
      queued_d[wr_tag_i] = 1'b0;
    end
    if (flush_i) begin
      outstanding_d = '0;
      queued_d      = '0;
    end else if (gate_error_i) begin
      outstanding_d = outstanding_d & ~discard;
      queued_d      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      queued_q      <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      queued_q      <= queued_d;
    end
  end

  // Follow the read packet on the stream, as the read stream decides what a soft reset closes
  assign packet_handshake = rd_tvalid_i & rd_tready_i;
  assign packet_closing = ~(packet_handshake & rd_tlast_i) & (rd_tvalid_i | packet_open_q);
  assign packet_tag = rd_tvalid_i ? rd_tuser_i : packet_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_open_q <= 1'b0;
      packet_tag_q  <= '0;
      flush_quiet_q <= 1'b0;
    end else begin
      if (packet_handshake) begin
        packet_open_q <= ~rd_tlast_i;
        packet_tag_q  <= rd_tuser_i;
      end
      flush_quiet_q <= flush_i & ~packet_closing;
    end
  end

  // Choose what a disarm discards, leaving out a packet that the read stream closes
  always_comb begin
    closed = '0;
    if (packet_closing) begin
      closed[packet_tag] = 1'b1;
    end
    discard = flush_i ? (unfinished & ~closed) : queued_q;
    if (push_i) begin
      discard[push_tag_i] = 1'b1;
    end
  end

  // Find the oldest discarded tag over two clocks
  assign discard_base = push_tag_i + jh_tag_t'(push_i);

  always_comb begin
    discard_found  = 1'b0;
    discard_offset = '0;
    for (int unsigned index = 0; index < TAGS; index++) begin
      if (!discard_found && discard_rotated_q[index]) begin
        discard_found  = 1'b1;
        discard_offset = jh_tag_t'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_rotated_q   <= '0;
      discard_stage_q     <= 1'b0;
      discard_base_q      <= '0;
      discard_last_q      <= '0;
      flush_first_q       <= '0;
      flush_last_q        <= '0;
      flush_range_valid_q <= 1'b0;
    end else begin
      flush_range_valid_q <= 1'b0;
      discard_stage_q     <= disarm_i & armed_i;
      if (disarm_i && armed_i) begin
        // Rotate so that index 0 is the oldest tag that can still be live
        discard_base_q <= discard_base;
        discard_last_q <= discard_base - 1'b1;
        discard_rotated_q <= (discard >> discard_base) | (discard << (TAGS - int'(discard_base)));
      end
      if (discard_stage_q && discard_found) begin
        flush_range_valid_q <= 1'b1;
        flush_first_q       <= discard_base_q + discard_offset;
        flush_last_q        <= discard_last_q;
      end
    end
  end

  assign flush_range_valid_o = flush_range_valid_q;
  assign flush_first_o       = flush_first_q;
  assign flush_last_o        = flush_last_q;
  assign discard_o           = discard;
  assign flush_quiet_o       = flush_quiet_q;

  `JH_ASSERT(closed_packet_unfinished, clk_i, rst_ni,
             flush_i && packet_closing |-> unfinished[packet_tag])

endmodule
