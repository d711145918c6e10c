// Gate-level decoder slice test

`timescale 1ns / 1ps

module tb_ldpc_slice_gate;

  localparam int LANES = 64;
  localparam int SHIFT_W = 6;
  localparam int POST_W = 9;
  localparam int POS_W = 7;
  localparam int OUT_W = 5;
  localparam int MSG_MAX = 31;
  localparam int ROTATE_LATENCY = 2;
  localparam int LAYERS = 12;
  localparam int ENTRIES_MAX = 69;

  logic                           clk;
  logic                           rst_n;
  logic                           flush;
  logic [                    2:0] offset;
  logic [            SHIFT_W-1:0] shift;
  logic [       LANES*POST_W-1:0] data;
  logic                           valid;
  logic                           first;
  logic                           last;
  logic [              POS_W-1:0] index;
  logic                           record_valid;
  logic [        LANES*OUT_W-1:0] min1;
  logic [        LANES*OUT_W-1:0] min2;
  logic [        LANES*POS_W-1:0] min_index;
  logic [              LANES-1:0] parity;

  jh_ldpc_slice u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .offset_i      (offset),
      .shift_i       (shift),
      .data_i        (data),
      .valid_i       (valid),
      .first_i       (first),
      .last_i        (last),
      .index_i       (index),
      .record_valid_o(record_valid),
      .min1_o        (min1),
      .min2_o        (min2),
      .index_o       (min_index),
      .parity_o      (parity)
  );

  // Clock of 3.125 ns
  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  int unsigned errors;
  int unsigned checks;
  int unsigned seed;

  // Check values of one layer, per lane
  int q_value[ENTRIES_MAX][LANES];
  int expect_min1[LANES];
  int expect_min2[LANES];
  int expect_index[LANES];
  int expect_parity[LANES];

  task automatic check(input string name, input logic ok);
    checks++;
    if (!ok) begin
      errors++;
      $display("[gate] FAIL %s", name);
    end else begin
      $display("[gate] ok   %s", name);
    end
  endtask

  // Draw from a 32-bit LCG, so that Icarus and Verilator see the same values
  function automatic int unsigned draw(input int unsigned range);
    seed = seed * 32'd1664525 + 32'd1013904223;
    return (seed >> 8) % range;
  endfunction

  // Draw a check value, often small so that the minima and the offset matter
  function automatic int draw_q(input int kind);
    int magnitude;
    case (kind)
      0: magnitude = draw(256);
      1: magnitude = draw(12);
      default: magnitude = 5;
    endcase
    return (draw(2) == 1) ? -magnitude : magnitude;
  endfunction

  // Apply the min-sum rules of doc/decoder.rst to one layer
  task automatic model_layer(input int entries, input int offset_value);
    for (int lane = 0; lane < LANES; lane++) begin
      int m1;
      int m2;
      int position;
      int sign;
      m1 = 1 << 30;
      m2 = 1 << 30;
      position = 0;
      sign = 0;
      for (int entry = 0; entry < entries; entry++) begin
        int magnitude;
        magnitude = (q_value[entry][lane] < 0) ? -q_value[entry][lane] : q_value[entry][lane];
        if (q_value[entry][lane] < 0) sign ^= 1;
        if (magnitude < m1) begin
          m2 = m1;
          m1 = magnitude;
          position = entry;
        end else if (magnitude < m2) begin
          m2 = magnitude;
        end
      end
      m1 = (m1 > offset_value) ? m1 - offset_value : 0;
      m2 = (m2 > offset_value) ? m2 - offset_value : 0;
      expect_min1[lane] = (m1 > MSG_MAX) ? MSG_MAX : m1;
      expect_min2[lane] = (m2 > MSG_MAX) ? MSG_MAX : m2;
      expect_index[lane] = position;
      expect_parity[lane] = sign;
    end
  endtask

  // Compare the record with the model
  task automatic check_record(input int layer);
    int wrong;
    wrong = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (min1[lane*OUT_W+:OUT_W] !== OUT_W'(expect_min1[lane]) ||
          min2[lane*OUT_W+:OUT_W] !== OUT_W'(expect_min2[lane]) ||
          min_index[lane*POS_W+:POS_W] !== POS_W'(expect_index[lane]) ||
          parity[lane] !== expect_parity[lane][0]) begin
        if (wrong < 4) begin
          $display("[gate] layer %0d lane %0d: min1 %0d min2 %0d index %0d parity %b, expected %0d %0d %0d %0d",
                   layer, lane, min1[lane*OUT_W+:OUT_W], min2[lane*OUT_W+:OUT_W],
                   min_index[lane*POS_W+:POS_W], parity[lane], expect_min1[lane],
                   expect_min2[lane], expect_index[lane], expect_parity[lane]);
        end
        wrong++;
      end
    end
    check($sformatf("layer %0d record in all %0d lanes", layer, LANES), wrong == 0);
  endtask

  // Stream one layer: each column enters the rotator, and its edge reaches the
  // check nodes two clocks later
  task automatic run_layer(input int layer, input int entries, input int offset_value,
                           input int kind);
    int shifts[ENTRIES_MAX];
    for (int entry = 0; entry < entries; entry++) begin
      shifts[entry] = draw(LANES);
      for (int lane = 0; lane < LANES; lane++) begin
        q_value[entry][lane] = draw_q((kind == 2) ? 2 : draw(2));
      end
    end
    model_layer(entries, offset_value);

    for (int clock = 0; clock < entries + ROTATE_LATENCY; clock++) begin
      @(negedge clk);
      offset = 3'(offset_value);
      if (clock < entries) begin
        shift = SHIFT_W'(shifts[clock]);
        for (int lane = 0; lane < LANES; lane++) begin
          data[lane*POST_W+:POST_W] = POST_W'(q_value[clock][(lane+LANES-shifts[clock])%LANES]);
        end
      end else begin
        shift = '0;
        data = '0;
      end
      if (clock >= ROTATE_LATENCY) begin
        valid = 1'b1;
        first = (clock == ROTATE_LATENCY);
        last = (clock == entries + ROTATE_LATENCY - 1);
        index = POS_W'(clock - ROTATE_LATENCY);
      end else begin
        valid = 1'b0;
        first = 1'b0;
        last = 1'b0;
        index = '0;
      end
    end

    @(negedge clk);
    valid = 1'b0;
    first = 1'b0;
    last = 1'b0;
    check($sformatf("layer %0d record flag", layer), record_valid === 1'b1);
    check_record(layer);
    @(negedge clk);
    check($sformatf("layer %0d record flag for one clock", layer), record_valid === 1'b0);
  endtask

  initial begin
    int entries;
    errors = 0;
    checks = 0;
    seed = 32'd20261222;

    // Hold every input at 0 and run two clocks before the first reset. The record
    // flag loads a known 0 at the first edge, so it is checked before that edge.
    rst_n = 1'b1;
    flush = 1'b0;
    offset = '0;
    shift = '0;
    data = '0;
    valid = 1'b0;
    first = 1'b0;
    last = 1'b0;
    index = '0;
    #0.1;
`ifdef VERILATOR
    $display("[gate] skip outputs unknown before the first reset, because Verilator has no X");
`else
    check("record flag unknown before the first edge", record_valid === 1'bx);
`endif
    repeat (2) @(posedge clk);
    #0.1;
`ifndef VERILATOR
    check("record unknown before the first layer", (^{min1, min2, min_index, parity}) === 1'bx);
`endif

    // Enter and leave reset
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1;
    check("record flag low in reset", record_valid === 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.1;
    check("record flag low after reset", record_valid === 1'b0);

    // Run layers of the product's degree, of two edges and of ties
    for (int layer = 0; layer < LAYERS; layer++) begin
      case (layer)
        0: entries = ENTRIES_MAX;
        1: entries = 2;
        2: entries = 3;
        default: entries = 2 + draw(ENTRIES_MAX - 1);
      endcase
      $display("[gate] layer %0d, %0d edges, offset %0d", layer, entries, layer % 8);
      run_layer(layer, entries, layer % 8, (layer == 3) ? 2 : 0);
    end

    // Drop the record of a layer flushed at its last edge
    @(negedge clk);
    valid = 1'b1;
    first = 1'b1;
    last = 1'b1;
    flush = 1'b1;
    @(negedge clk);
    valid = 1'b0;
    first = 1'b0;
    last = 1'b0;
    flush = 1'b0;
    check("no record flag after a flush", record_valid === 1'b0);

    $display("gate: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "[gate] FAIL with %0d errors", errors);
    $display("[gate] PASS, %0d checks", checks);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #20000;
    $display("gate: 0 passed, 1 failed");
    $fatal(1, "[gate] FAIL watchdog");
  end

endmodule
