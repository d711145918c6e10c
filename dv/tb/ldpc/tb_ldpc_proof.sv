// Random run of the decoder proof harness

module tb_ldpc_proof;
  import jh_pkg::*;

  localparam int unsigned Z = jh_code_proof_pkg::Z;
  localparam int unsigned PASSES = 400;
  localparam int unsigned WATCHDOG = 200000;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          flush = 1'b0;
  logic        [  2:0]           offset = '0;
  logic                          cmd_valid = 1'b0;
  jh_dec_cmd_t                   cmd = '0;
  logic        [Z-1:0][LS_W-1:0] extrinsic = '0;
  logic        [Z-1:0][LD_W-1:0] message_sum = '0;
  logic                          done;
  logic                          converged;

  always #5 clk = ~clk;

  jh_ldpc_dec_proof dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .offset_i     (offset),
      .cmd_valid_i  (cmd_valid),
      .cmd_i        (cmd),
      .extrinsic_i  (extrinsic),
      .message_sum_i(message_sum),
      .done_o       (done),
      .converged_o  (converged)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycles = 0;
  int unsigned converged_count = 0;
  int unsigned bias = 0;

  // Drive fresh soft values every clock, mostly near the zero codeword
  always @(negedge clk) begin
    for (int unsigned row = 0; row < Z; row++) begin
      if ($urandom_range(0, 3) < bias) begin
        extrinsic[row] = LS_W'($urandom_range(8, 31));
      end else begin
        extrinsic[row] = LS_W'($urandom);
      end
      message_sum[row] = LD_W'($urandom);
    end
  end

  // Check the property on every finished pass
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("FAIL: watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    if (rst_n && done) begin
      if (!converged || dut.syndrome == '0) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL: converged with a nonzero syndrome at cycle %0d", cycles);
      end
      if (converged) begin
        converged_count++;
      end
    end
  end

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned pass = 0; pass < PASSES; pass++) begin
      @(negedge clk);
      bias = $urandom_range(0, 4);
      offset = 3'($urandom);
      cmd = jh_dec_cmd_t'($urandom);
      cmd_valid = 1'b1;
      while (!dut.cmd_ready) @(negedge clk);
      @(negedge clk);
      cmd_valid = 1'b0;

      // Flush one pass in twenty part way through
      if ($urandom_range(0, 19) == 0) begin
        repeat ($urandom_range(1, 40)) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end else begin
        while (!done) @(negedge clk);
      end
      if (pass % 100 == 99) begin
        $display("[tb] %0d passes, %0d converged", pass + 1, converged_count);
      end
    end
    if (converged_count == 0) begin
      failed++;
      $display("FAIL: no pass converged");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "proof harness run failed");
    end
    $finish;
  end

endmodule
