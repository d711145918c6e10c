// LDPC encoder core testbench

module tb_ldpc_enc #(
    parameter bit PROOF = 1'b1
);

  localparam int unsigned Z = PROOF ? jh_code_proof_pkg::Z : jh_code_main_pkg::Z;
  localparam int unsigned KB = PROOF ? jh_code_proof_pkg::KB : jh_code_main_pkg::KB;
  localparam int unsigned CHUNK_W = PROOF ? Z : 64;
  localparam int unsigned INFO_CHUNKS = KB * Z / CHUNK_W;
  localparam int unsigned WORDS = PROOF ? 200 : 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic info_valid = 1'b0;
  logic [CHUNK_W-1:0] info = '0;
  logic corrupt = 1'b0;
  logic done;
  logic zero;

  jh_ldpc_enc_proof #(
      .PROOF(PROOF)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .info_valid_i(info_valid),
      .info_i      (info),
      .corrupt_i   (corrupt),
      .done_o      (done),
      .zero_o      (zero)
  );

  always #5 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  always @(negedge clk) begin
    if (cycle > 200000) begin
      $display("FAIL: watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_ldpc_enc watchdog");
    end
  end

  // Encode one random word with random gaps, and check the syndrome when it is done
  task automatic encode_word(int unsigned word);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    for (int unsigned chunk = 0; chunk < INFO_CHUNKS; chunk++) begin
      while ($urandom_range(3) == 0) @(negedge clk);
      info_valid = 1'b1;
      for (int unsigned part = 0; part < CHUNK_W; part += 32) begin
        info[part+:32] = $urandom();
      end
      if (word % 7 == 3) info = '0;
      @(negedge clk);
      info_valid = 1'b0;
    end
    while (!done) @(negedge clk);
    if (zero) passed++;
    else begin
      failed++;
      $display("FAIL: word %0d has a nonzero syndrome", word);
    end

    // Show that the checker sees one flipped parity bit
    corrupt = 1'b1;
    #1;
    if (!zero) passed++;
    else begin
      failed++;
      $display("FAIL: word %0d, flipped parity bit not seen", word);
    end
    corrupt = 1'b0;
  endtask

  initial begin
    $display("[tb_ldpc_enc] PROOF=%0d, %0d words", PROOF, WORDS);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned word = 0; word < WORDS; word++) begin
      encode_word(word);
      if (word % 50 == 0) $display("[tb_ldpc_enc] word %0d at cycle %0d", word, cycle);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ldpc_enc failed");
    $finish;
  end

endmodule
