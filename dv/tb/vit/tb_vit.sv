// Viterbi detector testbench

module tb_vit
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
);

  localparam int unsigned L = lanes(BUILD);
  localparam int unsigned MAX_BLOCKS = 368640;
  localparam int unsigned MAX_WORDS = 24000;
  localparam int unsigned WINDOWS = 48;
  localparam int unsigned WATCHDOG_SLACK = 4000;
  localparam int EARLY_LATENCY = (L == 8) ? 23 : 20;
  localparam int FINAL_LATENCY = (L == 8) ? 78 : 75;
  localparam int FINAL_LATENCY_MAX = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic rd_start = 1'b0;
  logic rd_fragment = 1'b0;
  jh_read_sector_t rd_sector;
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
  logic hard_first;
  logic [L-1:0] hard_bits;
  logic info_valid;
  logic info_first;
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
      .rd_fragment_i   (rd_fragment),
      .rd_sector_i     (rd_sector),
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
      .hard_first_o    (hard_first),
      .hard_bits_o     (hard_bits),
      .info_valid_o    (info_valid),
      .info_first_o    (info_first),
      .info_index_o    (info_index),
      .info_word_o     (info_word),
      .syndrome_valid_o(syndrome_valid),
      .syndrome_zero_o (syndrome_zero),
      .events_o        (events)
  );

  // Stimulus and expected values from the case files, one row per window
  int windows;
  int blocks[WINDOWS];
  int sync_block[WINDOWS];
  int origin[WINDOWS];
  int expect_syndrome[WINDOWS];
  int expect_words[WINDOWS];
  int last_block[WINDOWS];
  int idle_clocks[WINDOWS];
  int start_clocks[WINDOWS];
  jh_pset_t window_pset[WINDOWS];
  int gap_percent;
  int restart_block;
  int split_bit;
  int split_window;
  int first_block[WINDOWS];
  int total_blocks;
  int total_words;
  int samples[MAX_BLOCKS][L];
  int expect_hard[MAX_BLOCKS];
  int expect_early[MAX_BLOCKS];
  logic [DATA_W-1:0] expect_info[MAX_WORDS];
  int expect_info_index[MAX_WORDS];

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint block_cycle[MAX_BLOCKS];
  longint rd_start_cycle[WINDOWS];
  longint start_cycle[WINDOWS];
  int hard_count[WINDOWS];
  int early_count[WINDOWS];
  int early_expected[WINDOWS];
  int info_count[WINDOWS];
  int hard_first_count[WINDOWS];
  int info_first_count[WINDOWS];
  int syndrome_count[WINDOWS];
  int hard_latency_max[WINDOWS];
  int early_latency_max = 0;
  longint last_codeword_cycle[WINDOWS];
  longint first_hard_cycle[WINDOWS];
  longint syndrome_cycle[WINDOWS];
  int mismatch_reports = 0;
  int driving = -1;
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

  // In a split case window split_window is the second fragment of the sector before it
  function automatic bit fragment_window(int w);
    return split_bit > 0 && w == split_window;
  endfunction

  function automatic bit first_fragment(int w);
    return split_bit > 0 && w == split_window - 1;
  endfunction

  function automatic int sector_info_count(int w);
    return fragment_window(w) ? info_count[w-1] + info_count[w] : info_count[w];
  endfunction

  // Outputs leave in stream order, so each belongs to the first window not yet complete
  function automatic int hard_window();
    int w;
    w = 0;
    while (w < windows - 1 && hard_count[w] >= blocks[w]) w++;
    return w;
  endfunction

  function automatic int info_window();
    int w;
    w = 0;
    while (w < windows - 1 && info_count[w] >= expect_words[w]) w++;
    return w;
  endfunction

  function automatic int syndrome_window();
    int w;
    w = 0;
    while (w < windows - 1 && (syndrome_count[w] > 0 || first_fragment(w))) w++;
    return w;
  endfunction

  function automatic int words_before(int w);
    int count;
    count = 0;
    for (int v = 0; v < w; v++) count += expect_words[v];
    return count;
  endfunction

  task automatic read_pset(int file, int w);
    int value;
    window_pset[w] = '0;
    for (int i = 0; i < TARGET_TAPS; i++) begin
      void'($fscanf(file, "%d", value));
      window_pset[w].target[i] = TARGET_W'(value);
    end
    void'($fscanf(file, "%d", value));
    window_pset[w].vit_a = 4'(value);
    void'($fscanf(file, "%d", value));
    window_pset[w].vit_b = 4'(value);
    void'($fscanf(file, "%d", value));
    window_pset[w].mark_len = MARK_LEN_W'(value);
    void'($fscanf(file, "%d", value));
    window_pset[w].secondary_offset = jh_index_t'(value);
  endtask

  task automatic load_case();
    string path;
    int file;
    if (!$value$plusargs("case=%s", path)) begin
      $fatal(1, "no +case= given");
    end
    file = $fopen({path, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/config.txt", path);
    void'($fscanf(file, "%d %d %d %d %d", windows, gap_percent, restart_block, split_bit,
                  split_window));
    if (windows < 1 || windows > WINDOWS) $fatal(1, "bad window count %0d", windows);
    total_blocks = 0;
    total_words  = 0;
    for (int w = 0; w < windows; w++) begin
      void'($fscanf(
          file,
          "%d %d %d %d %d %d %d %d",
          blocks[w],
          sync_block[w],
          origin[w],
          expect_syndrome[w],
          expect_words[w],
          last_block[w],
          idle_clocks[w],
          start_clocks[w]
      ));
      read_pset(file, w);
      first_block[w] = total_blocks;
      total_blocks += blocks[w];
      total_words += expect_words[w];
    end
    $fclose(file);
    if (total_blocks > MAX_BLOCKS || total_words > MAX_WORDS) $fatal(1, "case too long");
    file = $fopen({path, "/samples.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open samples");
    for (int n = 0; n < total_blocks; n++) begin
      for (int lane = 0; lane < L; lane++) begin
        void'($fscanf(file, "%d", samples[n][lane]));
      end
    end
    $fclose(file);
    file = $fopen({path, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open expect");
    for (int n = 0; n < total_blocks; n++) begin
      void'($fscanf(file, "%d %d", expect_hard[n], expect_early[n]));
    end
    for (int w = 0; w < total_words; w++) begin
      void'($fscanf(file, "%d %h", expect_info_index[w], expect_info[w]));
    end
    $fclose(file);
    for (int w = 0; w < windows; w++) begin
      $display("[tb] case %s window %0d: %0d blocks of %0d, sync at block %0d, origin %0d", path,
               w, blocks[w], L, sync_block[w], origin[w]);
      if (w > 0) begin
        $display("[tb] window %0d: its start %0d clocks after the previous end, window %0d later",
                 w, idle_clocks[w], start_clocks[w]);
      end
    end
    $display("[tb] gaps %0d%%", gap_percent);
    if (split_bit > 0) begin
      $display("[tb] one sector split at written bit %0d, window %0d its second fragment",
               split_bit, split_window);
    end
  endtask

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;


  // Check the early decisions, each at its block's fixed latency
  always @(posedge clk) begin
    if (running && early_valid) begin
      int w;
      int n;
      // A decision in or before the clock that clears the early path belongs to the window before
      w = (driving < 0) ? 0 : driving;
      while (w > 0 && (rd_start_cycle[w] < 0 || cycle <= (fragment_window(w) ? start_cycle[w] :
                                                          rd_start_cycle[w]))) begin
        w--;
      end
      n = first_block[w] + early_count[w];
      if (early_count[w] < blocks[w]) begin
        check(int'(early_bits) == expect_early[n], $sformatf(
              "early block %0d of window %0d got %0h expected %0h",
              early_count[w],
              w,
              early_bits,
              expect_early[n]
              ));
        // Every block's decisions, not only the slowest, leave at the fixed latency
        if (gap_percent == 0) begin
          check(int'(cycle - block_cycle[n]) == EARLY_LATENCY, $sformatf(
                "early block %0d of window %0d after %0d clocks, expected %0d", early_count[w], w,
                int'(cycle - block_cycle[n]), EARLY_LATENCY));
        end
        if (int'(cycle - block_cycle[n]) > early_latency_max) begin
          early_latency_max = int'(cycle - block_cycle[n]);
        end
      end else begin
        check(1'b0, $sformatf("early block %0d of window %0d past the stream", early_count[w], w));
      end
      early_count[w]++;
    end
  end

  // Check the final decisions
  always @(posedge clk) begin
    if (running && hard_valid) begin
      int w;
      w = hard_window();
      if (hard_count[w] < blocks[w]) begin
        int n;
        int latency;
        n = first_block[w] + hard_count[w];
        latency = int'(cycle - block_cycle[n]);
        if (hard_count[w] == 0) begin
          first_hard_cycle[w] = cycle;
        end
        check(hard_first == (hard_count[w] == 0 && !fragment_window(w)), $sformatf(
              "hard block %0d of window %0d with first flag %0d", hard_count[w], w, hard_first));
        if (hard_first) begin
          hard_first_count[w]++;
        end
        check(int'(hard_bits) == expect_hard[n], $sformatf(
              "hard block %0d of window %0d got %0h expected %0h",
              hard_count[w],
              w,
              hard_bits,
              expect_hard[n]
              ));
        if (latency > hard_latency_max[w]) begin
          hard_latency_max[w] = latency;
        end
        if (last_block[w] == hard_count[w]) begin
          last_codeword_cycle[w] = cycle;
        end
      end else begin
        check(1'b0, $sformatf("hard block %0d past window %0d", hard_count[w], w));
      end
      hard_count[w]++;
    end
  end

  // Check info words and the syndrome
  always @(posedge clk) begin
    if (running && info_valid) begin
      int w;
      w = info_window();
      if (info_count[w] < expect_words[w]) begin
        int k;
        k = words_before(w) + info_count[w];
        check(info_first == (sector_info_count(w) == 0), $sformatf(
              "info word %0d of window %0d with first flag %0d", info_count[w], w, info_first));
        if (info_first) begin
          info_first_count[w]++;
        end
        check(int'(info_index) == expect_info_index[k] && info_word == expect_info[k], $sformatf(
              "info word %0d of window %0d got %0d:%016h expected %0d:%016h",
              info_count[w],
              w,
              info_index,
              info_word,
              expect_info_index[k],
              expect_info[k]
              ));
      end else begin
        check(1'b0, $sformatf("extra info word %0d in window %0d", info_index, w));
      end
      info_count[w]++;
    end
    if (running && ((hard_first && !hard_valid) || (info_first && !info_valid))) begin
      check(1'b0, $sformatf("first flag without its valid at cycle %0d", cycle));
    end
    if (running && syndrome_valid) begin
      int w;
      w = syndrome_window();
      if (syndrome_count[w] == 0 && !first_fragment(w)) begin
        syndrome_cycle[w] = cycle;
        check(int'(syndrome_zero) == expect_syndrome[w], $sformatf(
              "window %0d syndrome zero %0d expected %0d", w, syndrome_zero, expect_syndrome[w]));
        if (expect_syndrome[w] == 1) begin
          check(cycle == last_codeword_cycle[w] + 1, $sformatf(
                "window %0d syndrome at cycle %0d, last codeword bit at %0d", w, cycle,
                last_codeword_cycle[w]));
        end
      end else begin
        check(1'b0, $sformatf("extra syndrome pulse in window %0d", w));
      end
      syndrome_count[w]++;
    end
  end

  // Drive one window of blocks, with optional gaps. The next read can start with
  // the last block, as it does when its gate rises soon after the fall.
  task automatic drive_window(int w, int count, bit close);
    if (!fragment_window(w)) begin
      pset = window_pset[w];
    end
    driving = w;
    for (int i = 0; i < count; i++) begin
      int n;
      n = first_block[w] + i;
      while (gap_percent > 0 && $urandom_range(
          99
      ) < gap_percent) begin
        eq_valid <= 1'b0;
        window_start <= 1'b0;
        sync_valid <= 1'b0;
        @(posedge clk);
      end
      eq_valid <= 1'b1;
      window_start <= (i == 0);
      window_active <= 1'b1;
      for (int lane = 0; lane < L; lane++) begin
        eq_sample[lane] <= jh_eq_t'(samples[n][lane]);
      end
      sync_valid <= (i == sync_block[w]);
      sync.missed <= (origin[w] < 0);
      sync.found_primary <= (origin[w] >= 0);
      sync.found_secondary <= 1'b0;
      sync.origin <= jh_index_t'((origin[w] < 0) ? 0 : origin[w]);
      block_cycle[n] = cycle + 1;
      if (i == 0) begin
        start_cycle[w] = cycle + 1;
      end
      if (close && i == count - 1 && w + 1 < windows && idle_clocks[w+1] < 0) begin
        begin_read(w + 1);
        @(posedge clk);
        rd_start <= 1'b0;
        rd_fragment <= 1'b0;
      end else begin
        @(posedge clk);
      end
    end
    window_start <= 1'b0;
    sync_valid   <= 1'b0;
    if (close) begin
      eq_valid <= 1'b0;
      window_active <= 1'b0;
    end
    if (close && sync_block[w] >= count) begin
      late_sync(w, sync_block[w] - count);
    end
  endtask

  // Pulse a sync result that comes after the last block, in the clock block
  // sync_block would have had
  task automatic late_sync(int w, int wait_clocks);
    fork
      begin
        repeat (wait_clocks) @(posedge clk);
        sync_valid <= 1'b1;
        sync.missed <= (origin[w] < 0);
        sync.found_primary <= (origin[w] >= 0);
        sync.found_secondary <= 1'b0;
        sync.origin <= jh_index_t'((origin[w] < 0) ? 0 : origin[w]);
        @(posedge clk);
        sync_valid <= 1'b0;
      end
    join_none
  endtask

  // Pulse the read start, which also brings the read's parameter set, or the
  // fragment start of a split sector
  task automatic begin_read(int w);
    rd_start_cycle[w] = cycle + 1;
    if (fragment_window(w)) begin
      rd_fragment <= 1'b1;
    end else begin
      rd_start <= 1'b1;
      pset <= window_pset[w];
      rd_sector.split <= (split_bit > 0 && w == split_window - 1);
      rd_sector.split_bit <= jh_index_t'(split_bit);
    end
  endtask

  task automatic start_read(int w);
    begin_read(w);
    @(posedge clk);
    rd_start <= 1'b0;
    rd_fragment <= 1'b0;
  endtask

  initial begin
    int watchdog;
    pset = '0;
    rd_sector = '0;
    eq_sample = '0;
    sync = '0;
    for (int w = 0; w < WINDOWS; w++) begin
      hard_count[w] = 0;
      early_count[w] = 0;
      early_expected[w] = 0;
      info_count[w] = 0;
      hard_first_count[w] = 0;
      info_first_count[w] = 0;
      syndrome_count[w] = 0;
      hard_latency_max[w] = 0;
      last_codeword_cycle[w] = -1;
      first_hard_cycle[w] = -1;
      syndrome_cycle[w] = -1;
      first_block[w] = 0;
      blocks[w] = 0;
      rd_start_cycle[w] = -1;
      start_cycle[w] = -1;
    end
    load_case();
    pset = window_pset[0];
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Flush a partial window in mid-traffic when asked, to test the restart
    if (restart_block > 0) begin
      start_read(0);
      drive_window(0, restart_block, 1'b0);
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      repeat (5) @(posedge clk);
      eq_valid <= 1'b0;
      window_active <= 1'b0;
      $display("[tb] flushed after %0d blocks", restart_block);
    end

    start_read(0);
    repeat (10) @(posedge clk);
    running = 1'b1;
    $display("[tb] driving %0d blocks", blocks[0]);
    drive_window(0, blocks[0], 1'b1);
    $display("[tb] stream ended at cycle %0d", cycle);

    // Start the next reads while the earlier windows drain
    for (int w = 1; w < windows; w++) begin
      if (idle_clocks[w] >= 0) begin
        repeat (idle_clocks[w]) @(posedge clk);
        start_read(w);
        repeat (start_clocks[w] - 1) @(posedge clk);
      end else begin
        repeat (start_clocks[w] - 1) @(posedge clk);
      end
      $display("[tb] window %0d starts at cycle %0d", w, cycle + 1);
      drive_window(w, blocks[w], 1'b1);
      $display("[tb] stream %0d ended at cycle %0d", w, cycle);
    end

    // Wait for the syndrome pulses and the last decisions
    watchdog = 0;
    while ((syndrome_count[windows-1] == 0 || hard_count[windows-1] < blocks[windows-1] ||
            early_count[windows-1] < blocks[windows-1]) && watchdog < WATCHDOG_SLACK) begin
      @(posedge clk);
      watchdog++;
    end
    repeat (50) @(posedge clk);

    // A window's early decisions stop at the next read start, or at the window
    // start of a second fragment
    for (int w = 0; w < windows; w++) begin
      early_expected[w] = 0;
      for (int n = first_block[w]; n < first_block[w] + blocks[w]; n++) begin
        if (w == windows - 1 ||
            block_cycle[n] + EARLY_LATENCY <= (fragment_window(w + 1) ? start_cycle[w+1] :
                                               rd_start_cycle[w+1])) begin
          early_expected[w]++;
        end
      end
    end

    check(watchdog < WATCHDOG_SLACK, "watchdog expired before the windows closed");
    for (int w = 0; w < windows; w++) begin
      $display("[tb] window %0d: %0d final and %0d early blocks, %0d info words, latency %0d",
               w, hard_count[w], early_count[w], info_count[w], hard_latency_max[w]);
      $display("[tb] window %0d: %0d first hard blocks, %0d first info words", w,
               hard_first_count[w], info_first_count[w]);
      check(hard_first_count[w] == ((hard_count[w] > 0 && !fragment_window(w)) ? 1 : 0),
            $sformatf("window %0d raised the first hard flag %0d times", w, hard_first_count[w]));
      check(info_first_count[w] == ((info_count[w] > 0 && sector_info_count(w) == info_count[w]) ?
                                    1 : 0), $sformatf(
            "window %0d raised the first info flag %0d times", w, info_first_count[w]));
      check(early_count[w] == early_expected[w], $sformatf(
            "window %0d early blocks %0d of %0d", w, early_count[w], early_expected[w]));
      // Every window leaves every decision, and only the last fragment closes its sector
      check(hard_count[w] == blocks[w], $sformatf(
            "window %0d hard blocks %0d of %0d", w, hard_count[w], blocks[w]));
      check(info_count[w] == expect_words[w], $sformatf(
            "window %0d info words %0d of %0d", w, info_count[w], expect_words[w]));
      check(syndrome_count[w] == (first_fragment(w) ? 0 : 1), $sformatf(
            "window %0d syndrome pulses %0d", w, syndrome_count[w]));
    end

    // A draining sector closes before the next one shows its first decision
    for (int w = 0; w + 1 < windows; w++) begin
      if (!first_fragment(w)) begin
        check(syndrome_cycle[w] >= 0 && syndrome_cycle[w] <= first_hard_cycle[w+1], $sformatf(
              "window %0d syndrome at cycle %0d, window %0d's first decision at %0d", w,
              syndrome_cycle[w], w + 1, first_hard_cycle[w+1]));
      end
    end
    $display("[tb] latency: early %0d clocks", early_latency_max);
    // Hold every stream to the table's final latency, whatever the gap before it
    for (int w = 0; w < windows; w++) begin
      check(hard_latency_max[w] <= FINAL_LATENCY_MAX, "final decisions later than the budget");
      if (gap_percent == 0) begin
        check(hard_latency_max[w] <= FINAL_LATENCY, $sformatf(
              "window %0d final latency %0d, at most %0d", w, hard_latency_max[w], FINAL_LATENCY));
      end
    end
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
    #(2 * (MAX_BLOCKS * 2 + 20000) * 4);
    $display("[tb] cycle watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_vit watchdog");
  end

endmodule
