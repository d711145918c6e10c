// Random run of the scheduler proof harness

module tb_isched_formal;

  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic [27:0] stimulus;
  int cycle = 0;
  int releases = 0;
  int longest = 0;

  always #5 clk = ~clk;

  jh_isched_formal harness (
      .clk_i           (clk),
      .flush_i         (stimulus[0]),
      .start_i         (stimulus[1]),
      .arrive_i        (stimulus[2]),
      .arrive_clean_i  (stimulus[3]),
      .hard_first_i    (stimulus[22]),
      .info_first_i    (stimulus[23]),
      .split_i         (stimulus[24]),
      .fragment_i      (stimulus[25]),
      .window_i        (stimulus[26]),
      .sync_valid_i    (stimulus[4]),
      .sync_missed_i   (stimulus[13]),
      .sync_secondary_i(stimulus[14]),
      .asperity_i      (stimulus[15]),
      .aborted_i       (stimulus[16]),
      .timing_lost_i   (stimulus[27]),
      .siso_ready_i    (stimulus[5]),
      .siso_finish_i   (stimulus[6]),
      .dec_ready_i     (stimulus[7]),
      .dec_finish_i    (stimulus[8]),
      .converged_i     (stimulus[9]),
      .stalled_i       (stimulus[10]),
      .release_ready_i (stimulus[11]),
      .free_now_i      (stimulus[12]),
      .combine_i       (stimulus[17]),
      .merge_i         (stimulus[18]),
      .merge_finish_i  (stimulus[19]),
      .release_held_i  (stimulus[20]),
      .rs_success_i    (stimulus[21])
  );

  // Draw new inputs after each rising edge; flush, sync results, aborts and lock losses are rare
  always @(negedge clk) begin
    stimulus <= 28'($urandom);
    stimulus[20] <= ($urandom_range(255, 0) == 0);
    stimulus[0] <= ($urandom_range(4095, 0) == 0);
    stimulus[1] <= ($urandom_range(7, 0) == 0);
    stimulus[4] <= ($urandom_range(7, 0) == 0);
    stimulus[9] <= ($urandom_range(5, 0) == 0);
    stimulus[10] <= ($urandom_range(15, 0) == 0);
    stimulus[16] <= ($urandom_range(31, 0) == 0);
    stimulus[25] <= ($urandom_range(15, 0) == 0);
    stimulus[27] <= ($urandom_range(63, 0) == 0);
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (harness.release_valid && harness.release_ready) releases <= releases + 1;
    if (harness.live && int'(harness.stuck_q) > longest) longest <= int'(harness.stuck_q);
  end

  initial begin
    $display("[tb_isched_formal] %0d random cycles on the proof harness", CYCLES);
    wait (cycle == CYCLES);
    $display("[tb_isched_formal] %0d sectors released", releases);
    $display("[tb_isched_formal] longest wait for a release %0d clocks, bound %0d", longest,
             harness.RELEASE_BOUND);
    if (releases < 100) begin
      $display("0 passed, 1 failed");
      $fatal(1, "too few releases");
    end
    $display("%0d passed, 0 failed", releases);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd10 * 64'd400_000);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog");
  end

endmodule
