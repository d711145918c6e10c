// Front-end testbench

module tb_fe #(
    parameter jh_pkg::jh_build_e BUILD = jh_pkg::BUILD_LARGE
);
  import jh_pkg::*;

  localparam int L = lanes(BUILD);
  localparam int EARLY_LATENCY = (L == 8) ? 23 : 20;
  localparam int MAX_SAMPLES = 1 << 16;
  localparam int CONFIG_WORDS = 48;
  localparam int WATCHDOG_CLOCKS = 200_000;

  // Case configuration words
  localparam int CFG_BLOCKS = 0;
  localparam int CFG_START = 1;
  localparam int CFG_GATE = 2;
  localparam int CFG_WINDOW = 3;
  localparam int CFG_HOLD_FIRST = 4;
  localparam int CFG_HOLD_LAST = 5;
  localparam int CFG_LMS = 6;
  localparam int CFG_GAIN = 7;
  localparam int CFG_BASE = 8;
  localparam int CFG_TARGET = 9;
  localparam int CFG_FIR = CFG_TARGET + TARGET_TAPS;
  localparam int CFG_TA_THRESHOLD = CFG_FIR + FIR_TAPS;
  localparam int CFG_TA_HOLD = CFG_TA_THRESHOLD + 1;
  localparam int CFG_RESTART = CFG_TA_HOLD + 1;
  localparam int CFG_HOLD_FLAGS = CFG_RESTART + 1;
  localparam int CFG_SPLIT_BLOCK = CFG_HOLD_FLAGS + 1;
  localparam int CFG_WEDGE = CFG_SPLIT_BLOCK + 1;
  localparam int CFG_FLUSH = CFG_WEDGE + 1;
  localparam int CFG_OUT_BLOCKS = CFG_FLUSH + 1;
  localparam int CFG_SCRIPT_CLOCKS = CFG_OUT_BLOCKS + 1;
  localparam int UPDATE_DELAY = 3;
  localparam int CFG_TA_OFF = 63;
  localparam logic [31:0] CFG_ABSENT = '1;

  // Clock script words
  localparam int MAX_CLOCKS = 1 << 14;
  localparam int TAP_W = FIR_COEF_W + 12;
  localparam int DRIVE_W = 16 + 8 * L;
  localparam int OUT_W = 2 + 8 * L;
  localparam int STATE_W = OUT_W + 32 + FIR_TAPS * TAP_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic flush;
  logic rd_start;
  logic rd_gate;
  jh_pset_t pset;
  jh_adc_t [L-1:0] adc_sample;
  logic eq_valid;
  jh_eq_t [L-1:0] eq_sample;
  logic asperity;
  logic early_valid;
  logic [L-1:0] early_bits;
  logic hold;
  logic [EVENTS-1:0] events;

  jh_fe #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .rd_start_i   (rd_start),
      .rd_gate_i    (rd_gate),
      .pset_i       (pset),
      .adc_sample_i (adc_sample),
      .eq_valid_o   (eq_valid),
      .eq_sample_o  (eq_sample),
      .asperity_o   (asperity),
      .early_valid_i(early_valid),
      .early_bits_i (early_bits),
      .hold_i       (hold),
      .events_o     (events)
  );

  logic [7:0] adc_mem[MAX_SAMPLES];
  logic [7:0] expect_mem[MAX_SAMPLES];
  logic [0:0] bit_mem[MAX_SAMPLES];
  logic [31:0] config_mem[CONFIG_WORDS];
  logic [0:0] flag_mem[MAX_SAMPLES];
  logic [DRIVE_W-1:0] drive_mem[MAX_CLOCKS];
  logic [STATE_W-1:0] state_mem[MAX_CLOCKS];
  logic check_flags;
  logic hold_flags;
  logic [EARLY_LATENCY+UPDATE_DELAY-1:0] flag_line;
  int early_block[int];
  int ta_run = 2;
  int passed = 0;
  int failed = 0;

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("watchdog expired");
    $fatal(1, "0 passed, 1 failed");
  end

  // Configuration word, or a default when the case leaves it out
  function automatic int config_word(int index, int default_value);
    if (config_mem[index] == CFG_ABSENT) return default_value;
    return int'(config_mem[index]);
  endfunction

  // Drive every input from a script and check the outputs and loop registers of every clock.
  // A drive word holds rd_start_i, rd_gate_i, flush_i, hold_i, early_valid_i and a
  // check-registers bit in bits 0 to 5, early_bits_i from bit 8 and the ADC lanes from bit 16.
  // Bits 7:6 are always 0, so a word left at all ones marks a script that ends early.
  task automatic run_script(input string folder, input int clocks);
    foreach (drive_mem[i]) drive_mem[i] = '1;
    foreach (state_mem[i]) state_mem[i] = '1;
    $readmemh({folder, "/drive.hex"}, drive_mem);
    $readmemh({folder, "/state.hex"}, state_mem);
    $display("[tb_fe] clock script of %0d clocks", clocks);
    if (clocks > MAX_CLOCKS || drive_mem[clocks-1][7:6] != 2'b00 || state_mem[clocks-1] === '1)
      $fatal(1, "clock script shorter than %0d clocks", clocks);

    for (int n = 0; n < clocks; n++) begin
      logic [DRIVE_W-1:0] drive;
      logic [STATE_W-1:0] seen;
      logic [STATE_W-1:0] want;
      @(negedge clk);

      // Drive the inputs of clock n
      drive = drive_mem[n];
      rd_start = drive[0];
      rd_gate = drive[1];
      flush = drive[2];
      hold = drive[3];
      early_valid = drive[4];
      early_bits = drive[8+:L];
      for (int k = 0; k < L; k++) adc_sample[k] = drive[16+8*k+:ADC_W];

      // Pack the outputs of clock n and the loop registers it starts from
      seen = '0;
      seen[0] = eq_valid;
      seen[1] = asperity;
      for (int k = 0; k < L; k++) if (eq_valid) seen[2+8*k+:8] = eq_sample[k];
      seen[OUT_W+:16] = u_dut.base_q;
      seen[OUT_W+16+:16] = u_dut.gain_q;
      seen[OUT_W+32+:FIR_TAPS*TAP_W] = u_dut.tap_q;
      want = state_mem[n];
      if (!drive[5]) begin
        seen[STATE_W-1:OUT_W] = '0;
        want[STATE_W-1:OUT_W] = '0;
      end

      // Compare, naming the first group that differs
      if (seen === want && events === '0) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 5) begin
          if (seen[OUT_W-1:0] !== want[OUT_W-1:0]) begin
            $display("clock %0d: outputs %h, expected %h", n, seen[OUT_W-1:0], want[OUT_W-1:0]);
          end
          if (seen[OUT_W+:32] !== want[OUT_W+:32]) begin
            $display("clock %0d: gain and baseline %h, expected %h", n, seen[OUT_W+:32],
                     want[OUT_W+:32]);
          end
          for (int tap = 0; tap < FIR_TAPS; tap++) begin
            logic signed [TAP_W-1:0] seen_tap;
            logic signed [TAP_W-1:0] want_tap;
            seen_tap = seen[OUT_W+32+TAP_W*tap+:TAP_W];
            want_tap = want[OUT_W+32+TAP_W*tap+:TAP_W];
            if (seen_tap !== want_tap) begin
              $display("clock %0d: tap %0d is %0d, expected %0d", n, tap, seen_tap, want_tap);
              break;
            end
          end
        end
      end
      if (n % 1024 == 1023) $display("[tb_fe] %0d clocks checked", n + 1);
    end
  endtask

  initial begin
    string folder;
    int output_file;
    int flag_file;
    int blocks;
    int out_block;
    int clocks;
    int restart;
    int split_block;
    int wedge;
    int flush_clock;
    int script_clocks;

    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case= folder");
    foreach (config_mem[i]) config_mem[i] = CFG_ABSENT;
    $readmemh({folder, "/config.hex"}, config_mem);
    script_clocks = config_word(CFG_SCRIPT_CLOCKS, -1);
    if (script_clocks < 0) begin
      $readmemh({folder, "/adc.hex"}, adc_mem);
      $readmemh({folder, "/expect.hex"}, expect_mem);
      $readmemh({folder, "/bits.hex"}, bit_mem);
    end
    output_file = $fopen({folder, "/eq_out.hex"}, "w");
    flag_file   = $fopen({folder, "/flags.hex"}, "r");
    check_flags = (flag_file != 0);
    if (check_flags) begin
      $fclose(flag_file);
      $readmemh({folder, "/flags.hex"}, flag_mem);
    end
    flag_file = $fopen({folder, "/flag_out.hex"}, "w");
    blocks = int'(config_mem[CFG_BLOCKS]);
    split_block = config_word(CFG_SPLIT_BLOCK, blocks);
    wedge = config_word(CFG_WEDGE, 0);
    clocks = int'(config_mem[CFG_GATE]) + blocks + wedge + EARLY_LATENCY + 16;
    $display("[tb_fe] L=%0d blocks=%0d case %s", L, blocks, folder);

    // Load the parameter set
    pset = '0;
    pset.lms_shift = config_mem[CFG_LMS][3:0];
    pset.gain_shift = config_mem[CFG_GAIN][3:0];
    pset.baseline_shift = config_mem[CFG_BASE][3:0];
    for (int i = 0; i < TARGET_TAPS; i++) pset.target[i] = config_mem[CFG_TARGET+i][TARGET_W-1:0];
    for (int i = 0; i < FIR_TAPS; i++) pset.fir_init[i] = config_mem[CFG_FIR+i][FIR_COEF_W-1:0];
    pset.ta_threshold = 6'(config_word(CFG_TA_THRESHOLD, CFG_TA_OFF));
    pset.ta_hold = 8'(config_word(CFG_TA_HOLD, 0));
    // Take the asperity run from the plusargs, the reset run when absent
    void'($value$plusargs("ta_run=%d", ta_run));
    pset.ta_run = 2'(ta_run);
    $display("[tb_fe] asperity run %0d", pset.ta_run);
    restart = config_word(CFG_RESTART, -1);
    hold_flags = config_word(CFG_HOLD_FLAGS, 0) != 0;
    flush_clock = config_word(CFG_FLUSH, -1);
    flag_line = '0;
    $display("[tb_fe] asperity threshold %0d, tail %0d, restart at clock %0d, flags %s",
             pset.ta_threshold, pset.ta_hold, restart, check_flags ? "checked" : "not checked");
    if (wedge != 0)
      $display("[tb_fe] gate low for %0d clocks before block %0d", wedge, split_block);
    if (flush_clock >= 0) $display("[tb_fe] flush in clock %0d", flush_clock);

    flush = 1'b0;
    rd_start = 1'b0;
    rd_gate = 1'b0;
    adc_sample = '0;
    early_valid = 1'b0;
    early_bits = '0;
    hold = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    out_block = 0;

    // Run a clock script in place of the gated stream
    if (script_clocks >= 0) begin
      run_script(folder, script_clocks);
      $fclose(output_file);
      $fclose(flag_file);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "front-end checks failed");
      $finish;
    end

    for (int n = 0; n < clocks; n++) begin
      int block;
      @(negedge clk);

      // Drive the inputs of clock n
      // The gate falls for the wedge before the second fragment's first block
      block = n - int'(config_mem[CFG_GATE]);
      if (block >= split_block) block = (block < split_block + wedge) ? -1 : block - wedge;
      rd_start = (n == int'(config_mem[CFG_START])) || (n == restart);
      // A read start or a flush clears jh_vit, so no decision of an earlier block arrives
      // after it, and a flush also takes the decisions of its own clock
      flush = (n == flush_clock);
      if (flush) begin
        int stale[$];
        foreach (early_block[clock]) if (clock >= n) stale.push_back(clock);
        foreach (stale[i]) early_block.delete(stale[i]);
      end
      if (n == restart) begin
        int stale[$];
        foreach (early_block[clock]) if (clock > n) stale.push_back(clock);
        foreach (stale[i]) early_block.delete(stale[i]);
      end
      rd_gate = (block >= 0 && block < blocks);
      for (int k = 0; k < L; k++) begin
        adc_sample[k] = rd_gate ? jh_adc_t'(adc_mem[block*L+k][ADC_W-1:0]) : '0;
      end
      // Hold in a window, or in the update clock of each flagged block as jh_tr does
      hold = (n >= int'(config_mem[CFG_HOLD_FIRST]) && n <= int'(config_mem[CFG_HOLD_LAST]));
      if (hold_flags) hold = hold | flag_line[EARLY_LATENCY+UPDATE_DELAY-1];
      early_valid = early_block.exists(n);
      early_bits  = '0;
      if (early_valid) begin
        for (int k = 0; k < L; k++) early_bits[k] = bit_mem[early_block[n]*L+k][0];
      end

      // Check the outputs of clock n
      if (eq_valid) begin
        logic match;
        match = 1'b1;
        for (int k = 0; k < L; k++) begin
          logic [EQ_W-1:0] value;
          value = eq_sample[k];
          $fwrite(output_file, "%02x\n", value);
          if (eq_sample[k] !== jh_eq_t'(expect_mem[out_block*L+k])) match = 1'b0;
        end
        $fwrite(flag_file, "%0d\n", asperity);
        if (check_flags && asperity !== flag_mem[out_block][0]) begin
          match = 1'b0;
          if (failed < 5) $display("block %0d: asperity %b", out_block, asperity);
        end
        if (match) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 5) begin
            $display("block %0d differs: got %h expected lane 0 %h", out_block, eq_sample,
                     expect_mem[out_block*L]);
          end
        end
        // jh_tr drops the blocks that leave in a restart clock or the three after it, which
        // were gated before the restart, so jh_vit returns no decisions for them
        if (out_block - ((out_block >= split_block) ? split_block : 0) >=
            int'(config_mem[CFG_WINDOW]) && (restart < 0 || n < restart || n > restart + 3) &&
            (flush_clock < 0 || n < flush_clock)) begin
          early_block[n+EARLY_LATENCY] = out_block;
        end
        out_block++;
        if (out_block % 256 == 0) $display("[tb_fe] %0d blocks checked", out_block);
      end
      if ((!eq_valid && asperity !== 1'b0) || events !== '0) begin
        failed++;
      end
      flag_line = {flag_line[EARLY_LATENCY+UPDATE_DELAY-2:0], eq_valid & asperity};
    end

    // Every block must have left, less those that a flush dropped
    if (out_block == config_word(CFG_OUT_BLOCKS, blocks)) begin
      passed++;
    end else begin
      failed++;
      $display("%0d blocks out, %0d expected", out_block, config_word(CFG_OUT_BLOCKS, blocks));
    end
    $fclose(output_file);
    $fclose(flag_file);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "front-end checks failed");
    $finish;
  end

endmodule
