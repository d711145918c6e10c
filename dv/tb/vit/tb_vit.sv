// Viterbi detector testbench

module tb_vit
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
);

  localparam int unsigned L = lanes(BUILD);
  localparam int unsigned MAX_BLOCKS = 16384;
  localparam int unsigned MAX_WORDS = 1024;
  localparam int unsigned WATCHDOG_SLACK = 4000;
  localparam int EARLY_LATENCY = (L == 8) ? 23 : 20;
  localparam int FINAL_LATENCY_MAX = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic rd_start = 1'b0;
  jh_pset_t pset;
  logic eq_valid = 1'b0;
  jh_eq_t [L-1:0] eq_sample;
  logic window_start = 1'b0;
  logic window_active = 1'b0;
  logic sync_valid = 1'b0;
  jh_sync_t sync;
  logic early_valid;
  logic [L-1:0] early_bits;
  logic hard_valid;
  logic [L-1:0] hard_bits;
  logic info_valid;
  jh_index_t info_index;
  logic [DATA_W-1:0] info_word;
  logic syndrome_valid;
  logic syndrome_zero;
  logic [EVENTS-1:0] events;

  always #1 clk = ~clk;

  jh_vit #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .rd_start_i      (rd_start),
      .pset_i          (pset),
      .eq_valid_i      (eq_valid),
      .eq_sample_i     (eq_sample),
      .window_start_i  (window_start),
      .window_active_i (window_active),
      .sync_valid_i    (sync_valid),
      .sync_i          (sync),
      .early_valid_o   (early_valid),
      .early_bits_o    (early_bits),
      .hard_valid_o    (hard_valid),
      .hard_bits_o     (hard_bits),
      .info_valid_o    (info_valid),
      .info_index_o    (info_index),
      .info_word_o     (info_word),
      .syndrome_valid_o(syndrome_valid),
      .syndrome_zero_o (syndrome_zero),
      .events_o        (events)
  );

  // Stimulus and expected values from the case files
  int blocks;
  int sync_block;
  int origin;
  int gap_percent;
  int expect_syndrome;
  int expect_words;
  int restart_block;
  int samples[MAX_BLOCKS][L];
  int expect_hard[MAX_BLOCKS];
  int expect_early[MAX_BLOCKS];
  logic [DATA_W-1:0] expect_info[MAX_WORDS];
  int expect_info_index[MAX_WORDS];

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint block_cycle[MAX_BLOCKS];
  int hard_count = 0;
  int early_count = 0;
  int info_count = 0;
  int syndrome_count = 0;
  int hard_latency_max = 0;
  int early_latency_max = 0;
  longint last_hard_cycle = -1;
  longint last_codeword_cycle = -1;
  int mismatch_reports = 0;
  bit running = 1'b0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (mismatch_reports < 20) begin
        $display("FAIL: %s", what);
        mismatch_reports++;
      end
    end
  endfunction

  task automatic load_case();
    string path;
    int file;
    int value;
    if (!$value$plusargs("case=%s", path)) begin
      $fatal(1, "no +case= given");
    end
    file = $fopen({path, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/config.txt", path);
    void'($fscanf(
        file,
        "%d %d %d %d %d %d %d",
        blocks,
        sync_block,
        origin,
        gap_percent,
        expect_syndrome,
        expect_words,
        restart_block
    ));
    for (int i = 0; i < TARGET_TAPS; i++) begin
      void'($fscanf(file, "%d", value));
      pset.target[i] = TARGET_W'(value);
    end
    void'($fscanf(file, "%d", value));
    pset.vit_a = 4'(value);
    void'($fscanf(file, "%d", value));
    pset.vit_b = 4'(value);
    void'($fscanf(file, "%d", value));
    pset.mark_len = MARK_LEN_W'(value);
    void'($fscanf(file, "%d", value));
    pset.secondary_offset = jh_index_t'(value);
    $fclose(file);
    if (blocks > MAX_BLOCKS) $fatal(1, "case too long");
    file = $fopen({path, "/samples.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open samples");
    for (int n = 0; n < blocks; n++) begin
      for (int lane = 0; lane < L; lane++) begin
        void'($fscanf(file, "%d", samples[n][lane]));
      end
    end
    $fclose(file);
    file = $fopen({path, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open expect");
    for (int n = 0; n < blocks; n++) begin
      void'($fscanf(file, "%d %d", expect_hard[n], expect_early[n]));
    end
    for (int w = 0; w < expect_words; w++) begin
      void'($fscanf(file, "%d %h", expect_info_index[w], expect_info[w]));
    end
    $fclose(file);
    $display("[tb] case %s: %0d blocks of %0d, sync at block %0d, origin %0d, gaps %0d%%", path,
             blocks, L, sync_block, origin, gap_percent);
  endtask

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  // Check the early decisions
  always @(posedge clk) begin
    if (running && early_valid) begin
      if (early_count < blocks) begin
        check(int'(early_bits) == expect_early[early_count], $sformatf(
              "early block %0d got %0h expected %0h",
              early_count,
              early_bits,
              expect_early[early_count]
              ));
        // Every block's decisions, not only the slowest, leave at the fixed latency
        if (gap_percent == 0) begin
          check(int'(cycle - block_cycle[early_count]) == EARLY_LATENCY, $sformatf(
                "early block %0d after %0d clocks, expected %0d", early_count,
                int'(cycle - block_cycle[early_count]), EARLY_LATENCY));
        end
        if (int'(cycle - block_cycle[early_count]) > early_latency_max) begin
          early_latency_max = int'(cycle - block_cycle[early_count]);
        end
      end else begin
        check(1'b0, $sformatf("early block %0d past the stream", early_count));
      end
      early_count++;
    end
  end

  // Check the final decisions
  always @(posedge clk) begin
    if (running && hard_valid) begin
      if (hard_count < blocks) begin
        check(int'(hard_bits) == expect_hard[hard_count], $sformatf(
              "hard block %0d got %0h expected %0h", hard_count, hard_bits, expect_hard[hard_count]
              ));
        if (int'(cycle - block_cycle[hard_count]) > hard_latency_max) begin
          hard_latency_max = int'(cycle - block_cycle[hard_count]);
        end
        if (origin >= 0 && (origin + CW_BITS - 1 + int'(pset.mark_len)) / L == hard_count) begin
          last_codeword_cycle = cycle;
        end
      end else begin
        check(1'b0, $sformatf("hard block %0d past the stream", hard_count));
      end
      last_hard_cycle = cycle;
      hard_count++;
    end
  end

  // Check info words and the syndrome
  always @(posedge clk) begin
    if (running && info_valid) begin
      if (info_count < expect_words) begin
        check(
            int'(info_index) == expect_info_index[info_count] &&
                  info_word == expect_info[info_count],
            $sformatf(
            "info word %0d got %0d:%016h expected %0d:%016h",
            info_count,
            info_index,
            info_word,
            expect_info_index[info_count],
            expect_info[info_count]
            ));
      end else begin
        check(1'b0, $sformatf("extra info word %0d", info_index));
      end
      info_count++;
    end
    if (running && syndrome_valid) begin
      syndrome_count++;
      check(int'(syndrome_zero) == expect_syndrome, $sformatf(
            "syndrome zero %0d expected %0d", syndrome_zero, expect_syndrome));
      if (expect_syndrome == 1) begin
        check(cycle == last_codeword_cycle + 1, $sformatf(
              "syndrome at cycle %0d, last codeword bit at %0d", cycle, last_codeword_cycle));
      end
    end
  end

  // Drive one window of blocks, with optional gaps and a restart
  task automatic drive_window(bit close);
    for (int n = 0; n < blocks; n++) begin
      while (gap_percent > 0 && $urandom_range(
          99
      ) < gap_percent) begin
        eq_valid <= 1'b0;
        window_start <= 1'b0;
        sync_valid <= 1'b0;
        @(posedge clk);
      end
      eq_valid <= 1'b1;
      window_start <= (n == 0);
      window_active <= 1'b1;
      for (int lane = 0; lane < L; lane++) begin
        eq_sample[lane] <= jh_eq_t'(samples[n][lane]);
      end
      sync_valid <= (n == sync_block);
      sync.missed <= (origin < 0);
      sync.found_primary <= (origin >= 0);
      sync.found_secondary <= 1'b0;
      sync.origin <= jh_index_t'((origin < 0) ? 0 : origin);
      block_cycle[n] = cycle + 1;
      @(posedge clk);
    end
    window_start <= 1'b0;
    sync_valid   <= 1'b0;
    if (close) begin
      eq_valid <= 1'b0;
      window_active <= 1'b0;
    end
  endtask

  initial begin
    int watchdog;
    pset = '0;
    eq_sample = '0;
    sync = '0;
    load_case();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Flush a partial window in mid-traffic when asked, to test the restart
    if (restart_block > 0) begin
      int saved;
      saved = blocks;
      rd_start <= 1'b1;
      @(posedge clk);
      rd_start <= 1'b0;
      blocks = restart_block;
      drive_window(1'b0);
      blocks = saved;
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      repeat (5) @(posedge clk);
      eq_valid <= 1'b0;
      window_active <= 1'b0;
      $display("[tb] flushed after %0d blocks", restart_block);
    end

    rd_start <= 1'b1;
    @(posedge clk);
    rd_start <= 1'b0;
    repeat (10) @(posedge clk);
    running = 1'b1;
    $display("[tb] driving %0d blocks", blocks);
    drive_window(1'b1);
    $display("[tb] stream ended at cycle %0d", cycle);

    // Wait for the syndrome pulse and the last decisions
    watchdog = 0;
    while ((syndrome_count == 0 || hard_count < blocks || early_count < blocks) &&
           watchdog < WATCHDOG_SLACK) begin
      @(posedge clk);
      watchdog++;
    end
    repeat (50) @(posedge clk);
    check(watchdog < WATCHDOG_SLACK, "watchdog expired before the window closed");
    check(hard_count == blocks, $sformatf("hard blocks %0d of %0d", hard_count, blocks));
    check(early_count == blocks, $sformatf("early blocks %0d of %0d", early_count, blocks));
    check(info_count == expect_words, $sformatf("info words %0d of %0d", info_count, expect_words));
    check(syndrome_count == 1, $sformatf("syndrome pulses %0d", syndrome_count));
    $display("[tb] latency: early %0d clocks, final %0d clocks", early_latency_max,
             hard_latency_max);
    check(hard_latency_max <= FINAL_LATENCY_MAX, "final decisions later than the budget");
    if (gap_percent == 0) begin
      check(early_latency_max == EARLY_LATENCY, $sformatf(
            "early latency %0d, expected %0d", early_latency_max, EARLY_LATENCY));
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_vit failed");
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(2 * (MAX_BLOCKS * 4 + 20000) * 4);
    $display("[tb] cycle watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_vit watchdog");
  end

endmodule
