// Gate-level Viterbi window engine test

`timescale 1ns / 1ps

module tb_vit_engine_gate;

  // Large build, engine 0 of nine
  localparam int L = 8;
  localparam int ENGINES = 9;
  localparam int ENGINE_W = 4;
  localparam int STATES = 16;
  localparam int RADIX = 4;
  localparam int STREAMS = 4;
  localparam int STREAM_W = 2;
  localparam int M_W = 18;
  localparam int K_W = 21;
  localparam int POS_W = 20;
  localparam int WIN_DATA = 64;
  localparam int WIN_WARM = 32;
  localparam int WIN_TAIL = 32;
  localparam int POSITIONS = 640;
  localparam int DONE_WAIT = 200;

  logic                              clk;
  logic                              rst_n;
  logic                              clear;
  logic                              write_valid;
  logic [              STREAM_W-1:0] write_stream;
  logic [              ENGINE_W-1:0] write_owner;
  logic [              ENGINE_W-1:0] write_previous;
  logic [                 POS_W-1:0] write_block;
  logic [                 L*M_W-1:0] metric;
  logic [         STREAMS*POS_W-1:0] written;
  logic [               STREAMS-1:0] complete;
  logic [               STREAMS-1:0] ended;
  logic [         STREAMS*POS_W-1:0] stream_end;
  logic [STATES*RADIX*K_W-1:0]       k_live;
  logic [STATES*RADIX*K_W-1:0]       k_hold;
  logic [               STREAMS-1:0] hold;
  logic                              done_valid;
  logic [              STREAM_W-1:0] done_stream;
  logic [                 POS_W-1:0] done_window;
  logic [              WIN_DATA-1:0] done_bits;
  logic                              busy;
  logic [              STREAM_W-1:0] busy_stream;

  jh_vit_engine u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .write_valid_i (write_valid),
      .write_stream_i(write_stream),
      .write_owner_i   (write_owner),
      .write_previous_i(write_previous),
      .write_block_i   (write_block),
      .metric_i      (metric),
      .written_i     (written),
      .complete_i    (complete),
      .ended_i       (ended),
      .end_i         (stream_end),
      .k_i           (k_live),
      .k_hold_i      (k_hold),
      .hold_i        (hold),
      .done_valid_o  (done_valid),
      .done_stream_o (done_stream),
      .done_window_o (done_window),
      .done_bits_o   (done_bits),
      .busy_o        (busy),
      .busy_stream_o (busy_stream)
  );

  // Clock of 3.125 ns
  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  int unsigned errors;
  int unsigned checks;
  int unsigned seed;
  int unsigned clocks;

  // Metric inputs and correlation terms of the window under test
  int metric_at[POSITIONS];
  int correlation[4];

  // Model state
  longint path_metric[STATES];
  logic [WIN_WARM+WIN_DATA+WIN_TAIL-1:0] survivor[STATES];
  logic [WIN_DATA-1:0] expect_bits;

  always @(posedge clk) clocks++;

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
  function automatic int draw(input int range);
    seed = seed * 32'd1664525 + 32'd1013904223;
    return int'((seed >> 8) % range);
  endfunction

  // Q[s] of doc/detector.rst, with s = 8 b[p-1] + 4 b[p-2] + 2 b[p-3] + b[p-4]
  function automatic int state_term(input int state);
    int term;
    term = 0;
    for (int lag = 1; lag <= 4; lag++) begin
      term += state[4-lag] ? correlation[lag-1] : -correlation[lag-1];
    end
    return term;
  endfunction

  // Fold both positions' state terms into K[s'][j], which the engine adds to x[p] M[p] + x[p+1] M[p+1]
  function automatic logic [STATES*RADIX*K_W-1:0] k_table();
    logic [STATES*RADIX*K_W-1:0] table_bits;
    for (int next = 0; next < STATES; next++) begin
      for (int j = 0; j < RADIX; j++) begin
        int previous;
        int middle;
        int value;
        previous = RADIX * (next % RADIX) + j;
        middle = 8 * next[2] + 2 * (next % RADIX) + j / 2;
        value = (next[2] ? -state_term(previous) : state_term(previous)) +
            (next[3] ? -state_term(middle) : state_term(middle));
        table_bits[(next*RADIX+j)*K_W+:K_W] = K_W'(value);
      end
    end
    return table_bits;
  endfunction

  // Run the radix-4 trellis of doc/detector.rst from position first to last
  task automatic model_window(input int first, input int last, input int decided);
    longint next_metric[STATES];
    logic [WIN_WARM+WIN_DATA+WIN_TAIL-1:0] next_survivor[STATES];
    int best;
    for (int state = 0; state < STATES; state++) begin
      path_metric[state] = 0;
      survivor[state] = '0;
    end
    for (int position = first; position < last; position += 2) begin
      for (int next = 0; next < STATES; next++) begin
        int bit_now;
        int bit_after;
        int sign_now;
        int sign_after;
        longint best_candidate;
        int best_j;
        bit_now = next[2];
        bit_after = next[3];
        sign_now = bit_now ? 1 : -1;
        sign_after = bit_after ? 1 : -1;
        best_j = 0;
        best_candidate = 0;
        for (int j = 0; j < RADIX; j++) begin
          int previous;
          int middle;
          longint candidate;
          previous = RADIX * (next % RADIX) + j;
          middle = 8 * bit_now + 2 * (next % RADIX) + j / 2;
          candidate = path_metric[previous] +
              sign_now * (metric_at[position] - state_term(previous)) +
              sign_after * (metric_at[position+1] - state_term(middle));
          if (j == 0 || candidate > best_candidate) begin
            best_candidate = candidate;
            best_j = j;
          end
        end
        next_metric[next] = best_candidate;
        next_survivor[next] = survivor[RADIX*(next%RADIX)+best_j];
        next_survivor[next][position-first] = bit_now[0];
        next_survivor[next][position-first+1] = bit_after[0];
      end
      for (int state = 0; state < STATES; state++) begin
        path_metric[state] = next_metric[state];
        survivor[state] = next_survivor[state];
      end
    end
    best = 0;
    for (int state = 1; state < STATES; state++) begin
      if (path_metric[state] > path_metric[best]) best = state;
    end
    for (int offset = 0; offset < WIN_DATA; offset++) begin
      expect_bits[offset] = survivor[best][decided-first+offset];
    end
  endtask

  // Draw the metrics and correlation terms of one window
  task automatic draw_window(input int first, input int last);
    for (int lag = 0; lag < 4; lag++) correlation[lag] = draw(1201) - 600;
    for (int position = first; position < last; position++) begin
      metric_at[position] = draw(8001) - 4000;
    end
  endtask

  // Write metric blocks first to last of one stream, raising its written count. Window k
  // of a stream whose first engine is base belongs to engine (base + k) mod ENGINES.
  task automatic write_blocks(input logic [STREAM_W-1:0] stream, input int base, input int first,
                              input int last);
    for (int block = first; block <= last; block++) begin
      int covering;
      covering = (block * L + WIN_WARM) / WIN_DATA;
      @(negedge clk);
      write_valid = 1'b1;
      write_stream = stream;
      write_owner = ENGINE_W'((base + covering) % ENGINES);
      write_previous = ENGINE_W'((base + covering + ENGINES - 1) % ENGINES);
      write_block = POS_W'(block);
      for (int lane = 0; lane < L; lane++) begin
        metric[lane*M_W+:M_W] = M_W'(metric_at[block*L+lane]);
      end
      @(negedge clk);
      write_valid = 1'b0;
      written[stream*POS_W+:POS_W] = POS_W'((block + 1) * L);
    end
  endtask

  // Wait for the decided window and compare it with the model
  task automatic check_done(input string name, input logic [STREAM_W-1:0] stream,
                            input int window);
    int waited;
    waited = 0;
    while (done_valid !== 1'b1 && waited < DONE_WAIT) begin
      @(posedge clk);
      #0.1;
      waited++;
    end
    check($sformatf("%s decided within %0d clocks", name, DONE_WAIT), done_valid === 1'b1);
    $display("[gate] %s bits 0x%016x, expected 0x%016x", name, done_bits, expect_bits);
    check($sformatf("%s decisions", name), done_bits === expect_bits);
    check($sformatf("%s window and stream", name),
          done_window === POS_W'(window) && done_stream === stream);
    @(posedge clk);
    #0.1;
    check($sformatf("%s decided once", name), done_valid === 1'b0);
    waited = 0;
    while (busy !== 1'b0 && waited < DONE_WAIT) begin
      @(posedge clk);
      #0.1;
      waited++;
    end
    check($sformatf("%s engine idle after it", name), busy === 1'b0);
  endtask

  initial begin
    logic [STATES*RADIX*K_W-1:0] held_table;
    errors = 0;
    checks = 0;
    clocks = 0;
    seed = 32'd1222;

    // Hold every input at 0 and run two clocks before the first reset. The engine's
    // state keeps itself, so busy stays unknown until the reset.
    rst_n = 1'b1;
    clear = 1'b0;
    write_valid = 1'b0;
    write_stream = '0;
    write_owner = '0;
    write_previous = '0;
    write_block = '0;
    metric = '0;
    written = '0;
    complete = '0;
    ended = '0;
    stream_end = '0;
    k_live = '0;
    k_hold = '0;
    hold = '0;
    #0.1;
`ifdef VERILATOR
    $display("[gate] skip outputs unknown before the first reset, because Verilator has no X");
`else
    check("decision flag and busy unknown before the first edge", (^{done_valid, busy}) === 1'bx);
`endif
    repeat (2) @(posedge clk);
    #0.1;
`ifndef VERILATOR
    check("busy unknown two clocks later", busy === 1'bx);
`endif

    // Enter and leave reset
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1;
    check("decision flag and busy low in reset", done_valid === 1'b0 && busy === 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.1;
    check("decision flag and busy low after reset",
          done_valid === 1'b0 && busy === 1'b0 && busy_stream === '0);

    // Decide window 0 of stream 0, positions 0 to 95, with no warm-up
    $display("[gate] window 0 of stream 0");
    draw_window(0, WIN_DATA + WIN_TAIL);
    model_window(0, WIN_DATA + WIN_TAIL, 0);
    k_live = k_table();
    write_blocks(2'd0, 0, 0, (WIN_DATA + WIN_TAIL) / L - 1);
    check_done("window 0", 2'd0, 0);

    // Decide window 8 of stream 1, positions 480 to 607, from the held terms, with
    // the stream's first engine 1 so that window 8 is engine 0's
    $display("[gate] window 8 of stream 1 on held terms");
    draw_window(8 * WIN_DATA - WIN_WARM, 9 * WIN_DATA + WIN_TAIL);
    model_window(8 * WIN_DATA - WIN_WARM, 9 * WIN_DATA + WIN_TAIL, 8 * WIN_DATA);
    held_table = k_table();
    k_hold = held_table;
    k_live = ~held_table;
    hold = 4'b0010;
    write_blocks(2'd1, 1, (8 * WIN_DATA - WIN_WARM) / L, (9 * WIN_DATA + WIN_TAIL) / L - 1);
    check_done("window 8", 2'd1, 8);

    $display("gate: %0d passed, %0d failed over %0d clocks", checks - errors, errors, clocks);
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
