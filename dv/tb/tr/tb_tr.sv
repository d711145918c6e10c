// Timing-recovery testbench

module tb_tr #(
    parameter jh_pkg::jh_build_e BUILD = jh_pkg::BUILD_LARGE,
    parameter bit FRONT_END = 1'b0
);
  import jh_pkg::*;

  localparam int L = lanes(BUILD);
  localparam int EARLY_LATENCY = (L == 8) ? 23 : 20;
  localparam int PI_LATENCY = 4;
  localparam int FE_LATENCY = 4;
  localparam int MAX_POINTS = 1 << 22;
  localparam int MAX_BITS = 1 << 16;
  localparam int MAX_CLOCKS = 1 << 15;
  localparam int CONFIG_WORDS = 64;
  localparam int WATCHDOG_CLOCKS = 100_000;
  localparam int EQ_SCALE = 4;

  // Case configuration words
  localparam int CFG_START = 0;
  localparam int CFG_GATE = 1;
  localparam int CFG_BLOCKS = 2;
  localparam int CFG_CLOCKS = 3;
  localparam int CFG_POINTS = 4;
  localparam int CFG_PREAMBLE = 5;
  localparam int CFG_WINDOW = 6;
  localparam int CFG_MARK_LEN = 7;
  localparam int CFG_PRIMARY = 8;
  localparam int CFG_SECONDARY = 9;
  localparam int CFG_TOLERANCE = 10;
  localparam int CFG_OFFSET = 11;
  localparam int CFG_PLANT = 12;
  localparam int CFG_KP_ACQ = 13;
  localparam int CFG_KI_ACQ = 14;
  localparam int CFG_KP_TRACK = 15;
  localparam int CFG_KI_TRACK = 16;
  localparam int CFG_KIND = 17;
  localparam int CFG_ORIGIN = 18;
  localparam int CFG_ADC_GAIN = 19;
  localparam int CFG_ADC_SHIFT = 20;
  localparam int CFG_TARGET = 21;
  localparam int CFG_TA_FIRST = CFG_TARGET + TARGET_TAPS;
  localparam int CFG_TA_LAST = CFG_TA_FIRST + 1;
  localparam int CFG_SPLIT_BIT = CFG_TA_LAST + 1;
  localparam int CFG_GATE2 = CFG_SPLIT_BIT + 1;
  localparam int CFG_BLOCKS2 = CFG_GATE2 + 1;
  localparam int CFG_PREAMBLE2 = CFG_BLOCKS2 + 1;
  localparam int CFG_KIND2 = CFG_PREAMBLE2 + 1;
  localparam int CFG_ORIGIN2 = CFG_KIND2 + 1;
  localparam int CFG_RESTART = CFG_ORIGIN2 + 1;
  localparam int CFG_FREQ_LIMIT = CFG_RESTART + 1;
  localparam int CFG_LOCK_THRESHOLD = CFG_FREQ_LIMIT + 1;
  localparam int CFG_LOCK_WINDOW = CFG_LOCK_THRESHOLD + 1;
  localparam int CFG_SYNCS = CFG_LOCK_WINDOW + 1;
  localparam int CFG_LMS = CFG_SYNCS + 1;
  localparam int CFG_GAIN_SHIFT = CFG_LMS + 1;
  localparam int CFG_BASE_SHIFT = CFG_GAIN_SHIFT + 1;
  localparam int CFG_TA_THRESHOLD = CFG_BASE_SHIFT + 1;
  localparam int CFG_TA_HOLD = CFG_TA_THRESHOLD + 1;
  localparam int CFG_TA_RUN = CFG_TA_HOLD + 1;
  localparam int CFG_FIR = CFG_TA_RUN + 1;
  localparam logic [31:0] CFG_ABSENT = '1;

  localparam int KIND_PRIMARY = 1;
  localparam int KIND_SECONDARY = 2;
  localparam int KIND_MISSED = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic rd_start;
  logic rd_fragment;
  logic rd_gate;
  jh_read_sector_t rd_sector;
  jh_pset_t pset;
  logic eq_valid;
  jh_eq_t [L-1:0] eq_sample;
  logic asperity;
  logic stand_valid;
  jh_eq_t [L-1:0] stand_sample;
  logic stand_asperity;
  jh_adc_t [L-1:0] adc_sample;
  logic early_valid;
  logic [L-1:0] early_bits;
  logic [PI_W-1:0] pi_code;
  logic hold;
  logic timing_lost;
  logic window_start;
  logic window_active;
  logic sync_valid;
  jh_sync_t sync;
  logic [EVENTS-1:0] events;

  // Samples from jh_fe, or from the stand-in of gain four
  if (FRONT_END) begin : g_front_end
    logic fe_valid;
    jh_eq_t [L-1:0] fe_sample;
    logic fe_asperity;
    logic [EVENTS-1:0] fe_events;

    jh_fe #(
        .BUILD(BUILD)
    ) u_fe (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .flush_i      (1'b0),
        .rd_start_i   (rd_start),
        .rd_gate_i    (rd_gate),
        .pset_i       (pset),
        .adc_sample_i (adc_sample),
        .eq_valid_o   (fe_valid),
        .eq_sample_o  (fe_sample),
        .asperity_o   (fe_asperity),
        .early_valid_i(early_valid),
        .early_bits_i (early_bits),
        .hold_i       (hold),
        .events_o     (fe_events)
    );

    assign eq_valid = fe_valid;
    assign eq_sample = fe_sample;
    assign asperity = fe_asperity;
  end else begin : g_stand_in
    assign eq_valid = stand_valid;
    assign eq_sample = stand_sample;
    assign asperity = stand_asperity;
  end

  jh_tr #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (1'b0),
      .rd_start_i     (rd_start),
      .rd_fragment_i  (rd_fragment),
      .rd_gate_i      (rd_gate),
      .rd_sector_i    (rd_sector),
      .pset_i         (pset),
      .eq_valid_i     (eq_valid),
      .eq_sample_i    (eq_sample),
      .asperity_i     (asperity),
      .early_valid_i  (early_valid),
      .early_bits_i   (early_bits),
      .pi_code_o      (pi_code),
      .hold_o         (hold),
      .window_start_o (window_start),
      .window_active_o(window_active),
      .sync_valid_o   (sync_valid),
      .sync_o         (sync),
      .timing_lost_o  (timing_lost),
      .events_o       (events)
  );

  logic [15:0] wave_mem[MAX_POINTS];
  logic [0:0] bit_mem[MAX_BITS];
  logic [8:0] expect_mem[MAX_CLOCKS];
  logic [31:0] config_mem[CONFIG_WORDS];
  int passed = 0;
  int failed = 0;

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("watchdog expired");
    $fatal(1, "0 passed, 1 failed");
  end

  // Waveform point, zero outside the stored range
  function automatic longint point(longint index);
    if (index < 0 || index >= longint'(config_mem[CFG_POINTS])) return 0;
    return longint'($signed(wave_mem[index]));
  endfunction

  // ADC model at the effective phase
  function automatic jh_adc_t adc_model(longint position);
    longint index;
    longint twice;
    longint code;
    longint gain;
    int shift;
    gain  = longint'(config_mem[CFG_ADC_GAIN]);
    shift = int'(config_mem[CFG_ADC_SHIFT]);
    index = position >>> 1;
    twice = position[0] ? point(index) + point(index + 1) : 2 * point(index);
    code  = (twice * gain + (longint'(1) <<< shift)) >>> (shift + 1);
    if (code > 31) code = 31;
    if (code < -32) code = -32;
    return jh_adc_t'(code);
  endfunction

  initial begin
    string folder;
    int code_file;
    int clocks;
    int blocks;
    int window_blocks;
    int syncs;
    int sync_file;
    int mismatches;
    logic split;
    logic restart;
    logic gate_before;
    int gate2;
    int blocks2;
    int early_block[int];
    logic [PI_W-1:0] code_history[$];
    jh_adc_t [L-1:0] adc_history[$];
    longint phase;
    int effective_before;

    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case= folder");
    foreach (config_mem[i]) config_mem[i] = CFG_ABSENT;
    $readmemh({folder, "/config.hex"}, config_mem);
    $readmemh({folder, "/wave.hex"}, wave_mem);
    $readmemh({folder, "/bits.hex"}, bit_mem);
    $readmemh({folder, "/expect_pi.hex"}, expect_mem);
    code_file = $fopen({folder, "/pi_out.hex"}, "w");
    sync_file = $fopen({folder, "/sync_out.txt"}, "w");
    clocks = int'(config_mem[CFG_CLOCKS]);
    blocks = int'(config_mem[CFG_BLOCKS]);
    $display("[tb_tr] L=%0d clocks=%0d case %s", L, clocks, folder);
    split   = (config_mem[CFG_SPLIT_BIT] != CFG_ABSENT);
    restart = split && config_mem[CFG_RESTART] != CFG_ABSENT && config_mem[CFG_RESTART] != 0;
    gate2   = split ? int'(config_mem[CFG_GATE2]) : -1;
    blocks2 = split ? int'(config_mem[CFG_BLOCKS2]) : 0;
    if (restart) begin
      $display("[tb_tr] second read of %0d blocks from clock %0d", blocks2, gate2);
    end else if (split) begin
      $display("[tb_tr] split at bit %0d, second gate %0d blocks from clock %0d",
               config_mem[CFG_SPLIT_BIT], blocks2, gate2);
    end
    if (config_mem[CFG_TA_FIRST] != CFG_ABSENT) begin
      $display("[tb_tr] asperity on blocks %0d to %0d", config_mem[CFG_TA_FIRST],
               config_mem[CFG_TA_LAST]);
    end

    // Load the parameter set
    pset = '0;
    rd_sector = '0;
    pset.preamble_bits = config_mem[CFG_PREAMBLE][11:0];
    pset.search_window = config_mem[CFG_WINDOW][11:0];
    pset.mark_len = config_mem[CFG_MARK_LEN][MARK_LEN_W-1:0];
    pset.mark_primary = config_mem[CFG_PRIMARY][MARK_MAX-1:0];
    pset.mark_secondary = config_mem[CFG_SECONDARY][MARK_MAX-1:0];
    pset.mark_tolerance = config_mem[CFG_TOLERANCE][2:0];
    pset.secondary_offset = config_mem[CFG_OFFSET][INDEX_W-1:0];
    pset.plant_delay = config_mem[CFG_PLANT][2:0];
    pset.timing_kp_acq = config_mem[CFG_KP_ACQ][3:0];
    pset.timing_ki_acq = config_mem[CFG_KI_ACQ][3:0];
    pset.timing_kp_track = config_mem[CFG_KP_TRACK][3:0];
    pset.timing_ki_track = config_mem[CFG_KI_TRACK][3:0];
    pset.timing_freq_limit = config_mem[CFG_FREQ_LIMIT][11:0];
    pset.timing_lock_threshold = config_mem[CFG_LOCK_THRESHOLD][7:0];
    pset.timing_lock_window = config_mem[CFG_LOCK_WINDOW][3:0];
    for (int i = 0; i < TARGET_TAPS; i++) pset.target[i] = config_mem[CFG_TARGET+i][TARGET_W-1:0];
    if (FRONT_END) begin
      pset.lms_shift = config_mem[CFG_LMS][3:0];
      pset.gain_shift = config_mem[CFG_GAIN_SHIFT][3:0];
      pset.baseline_shift = config_mem[CFG_BASE_SHIFT][3:0];
      pset.ta_threshold = config_mem[CFG_TA_THRESHOLD][5:0];
      pset.ta_hold = config_mem[CFG_TA_HOLD][7:0];
      pset.ta_run = config_mem[CFG_TA_RUN][1:0];
      for (int i = 0; i < FIR_TAPS; i++) pset.fir_init[i] = config_mem[CFG_FIR+i][FIR_COEF_W-1:0];
      $display("[tb_tr] jh_fe in front of the unit, lms_shift %0d", pset.lms_shift);
    end
    if (split && !restart) begin
      rd_sector.split = 1'b1;
      rd_sector.split_bit = config_mem[CFG_SPLIT_BIT][INDEX_W-1:0];
      pset.split_preamble_bits = config_mem[CFG_PREAMBLE2][7:0];
    end

    rd_start = 1'b0;
    rd_fragment = 1'b0;
    rd_gate = 1'b0;
    stand_valid = 1'b0;
    stand_sample = '0;
    stand_asperity = 1'b0;
    adc_sample = '0;
    early_valid = 1'b0;
    early_bits = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    phase = 0;
    effective_before = 0;
    gate_before = 1'b0;
    window_blocks = 0;
    syncs = 0;
    mismatches = 0;

    for (int n = 0; n < clocks; n++) begin
      int effective;
      int step;
      int gate_clock;
      jh_adc_t [L-1:0] adc_block;
      @(negedge clk);

      // Check the PI code, the hold and the lock flag of clock n
      $fwrite(code_file, "%03x\n", {timing_lost, hold, pi_code});
      if ({timing_lost, hold, pi_code} === expect_mem[n]) begin
        passed++;
      end else begin
        failed++;
        mismatches++;
        if (mismatches <= 5)
          $display("clock %0d: pi_code %0d hold %b lost %b, model %0h", n, pi_code, hold,
                   timing_lost, expect_mem[n]);
      end

      // Sample at the phase commanded PI_LATENCY clocks ago, from one bit period at a gate rise
      rd_gate = (n - int'(config_mem[CFG_GATE]) >= 0 && n - int'(config_mem[CFG_GATE]) < blocks) ||
          (split && n >= gate2 && n < gate2 + blocks2);
      code_history.push_back(pi_code);
      effective = (n >= PI_LATENCY) ? int'(code_history[n-PI_LATENCY]) : 0;
      step = ((effective - effective_before + 64) % 128 + 128) % 128 - 64;
      if (rd_gate && !gate_before) begin
        phase = longint'((effective + 64) % 128 - 64);
      end else begin
        phase += step;
      end
      effective_before = effective;
      gate_before = rd_gate;
      for (int k = 0; k < L; k++) adc_block[k] = adc_model((longint'(n) * L + k) * 128 + phase);
      adc_history.push_back(adc_block);
      adc_sample = adc_block;

      // Front-end stand-in: gain of four and FE_LATENCY clocks
      gate_clock = n - FE_LATENCY - int'(config_mem[CFG_GATE]);
      rd_start = (n == int'(config_mem[CFG_START])) || (restart && n == gate2);
      rd_fragment = !restart && n == gate2;
      stand_valid = (gate_clock >= 0 && gate_clock < blocks) ||
          (split && n - FE_LATENCY >= gate2 && n - FE_LATENCY < gate2 + blocks2);
      for (int k = 0; k < L; k++) begin
        stand_sample[k] = stand_valid ? jh_eq_t'(EQ_SCALE * int'(adc_history[n-FE_LATENCY][k]))
            : '0;
      end
      stand_asperity = stand_valid && config_mem[CFG_TA_FIRST] != CFG_ABSENT &&
          gate_clock >= int'(config_mem[CFG_TA_FIRST]) &&
          gate_clock <= int'(config_mem[CFG_TA_LAST]);

      // Early decisions of the window blocks
      early_valid = early_block.exists(n);
      early_bits = '0;
      if (early_valid) begin
        for (int k = 0; k < L; k++) early_bits[k] = bit_mem[early_block[n]*L+k][0];
      end
      #1;
      if (window_start || window_active) begin
        early_block[n+EARLY_LATENCY] = window_blocks;
        window_blocks++;
      end

      // Drop the decisions still due at a read start, as jh_vit does
      if (rd_start) begin
        int due[$];
        foreach (early_block[c]) if (c > n) due.push_back(c);
        foreach (due[i]) early_block.delete(due[i]);
      end

      // Sync result, one for each fragment
      if (sync_valid) begin
        int kind;
        int expect_kind;
        int expect_origin;
        kind = sync.found_primary ? KIND_PRIMARY : sync.found_secondary ? KIND_SECONDARY :
            sync.missed ? KIND_MISSED : 0;
        expect_kind = int'(config_mem[CFG_KIND]);
        expect_origin = int'(config_mem[CFG_ORIGIN]);
        if (syncs != 0) begin
          expect_kind   = int'(config_mem[CFG_KIND2]);
          expect_origin = int'(config_mem[CFG_ORIGIN2]);
        end
        $display("[tb_tr] clock %0d: sync kind %0d origin %0d", n, kind, sync.origin);
        $fwrite(sync_file, "%0d %0d %0d\n", n, kind, sync.origin);
        // A read cut short by the next start may lose its result, so such cases check the file
        if (config_mem[CFG_SYNCS] == CFG_ABSENT) begin
          if (kind == expect_kind &&
              (kind == KIND_MISSED || int'(sync.origin) == expect_origin)) begin
            passed++;
          end else begin
            failed++;
            $display("sync differs: expected kind %0d origin %0d", expect_kind, expect_origin);
          end
        end
        syncs++;
      end
      if (n % 1000 == 0) $display("[tb_tr] clock %0d, %0d mismatches", n, mismatches);
    end

    // Exactly one sync result a fragment
    if (config_mem[CFG_SYNCS] != CFG_ABSENT) begin
      $display("[tb_tr] %0d sync results left to the test", syncs);
    end else if (syncs == (split ? 2 : 1)) begin
      passed++;
    end else begin
      failed++;
      $display("%0d sync results", syncs);
    end
    $fclose(code_file);
    $fclose(sync_file);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "timing checks failed");
    $finish;
  end

endmodule
