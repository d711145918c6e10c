// Front-end testbench

module tb_fe #(
    parameter jh_pkg::jh_build_e BUILD = jh_pkg::BUILD_LARGE
);
  import jh_pkg::*;

  localparam int L = lanes(BUILD);
  localparam int EARLY_LATENCY = (L == 8) ? 23 : 20;
  localparam int MAX_SAMPLES = 1 << 16;
  localparam int CONFIG_WORDS = 32;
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

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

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
      .flush_i      (1'b0),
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
  int early_block[int];
  int passed = 0;
  int failed = 0;

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("watchdog expired");
    $fatal(1, "0 passed, 1 failed");
  end

  initial begin
    string folder;
    int output_file;
    int blocks;
    int out_block;
    int clocks;

    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case= folder");
    $readmemh({folder, "/adc.hex"}, adc_mem);
    $readmemh({folder, "/expect.hex"}, expect_mem);
    $readmemh({folder, "/bits.hex"}, bit_mem);
    $readmemh({folder, "/config.hex"}, config_mem);
    output_file = $fopen({folder, "/eq_out.hex"}, "w");
    blocks = int'(config_mem[CFG_BLOCKS]);
    clocks = int'(config_mem[CFG_GATE]) + blocks + EARLY_LATENCY + 16;
    $display("[tb_fe] L=%0d blocks=%0d case %s", L, blocks, folder);

    // Load the parameter set
    pset = '0;
    pset.lms_shift = config_mem[CFG_LMS][3:0];
    pset.gain_shift = config_mem[CFG_GAIN][3:0];
    pset.baseline_shift = config_mem[CFG_BASE][3:0];
    for (int i = 0; i < TARGET_TAPS; i++) pset.target[i] = config_mem[CFG_TARGET+i][TARGET_W-1:0];
    for (int i = 0; i < FIR_TAPS; i++) pset.fir_init[i] = config_mem[CFG_FIR+i][FIR_COEF_W-1:0];

    rd_start = 1'b0;
    rd_gate = 1'b0;
    adc_sample = '0;
    early_valid = 1'b0;
    early_bits = '0;
    hold = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    out_block = 0;

    for (int n = 0; n < clocks; n++) begin
      int block;
      @(negedge clk);

      // Drive the inputs of clock n
      block = n - int'(config_mem[CFG_GATE]);
      rd_start = (n == int'(config_mem[CFG_START]));
      rd_gate = (block >= 0 && block < blocks);
      for (int k = 0; k < L; k++) begin
        adc_sample[k] = rd_gate ? jh_adc_t'(adc_mem[block*L+k][ADC_W-1:0]) : '0;
      end
      hold = (n >= int'(config_mem[CFG_HOLD_FIRST]) && n <= int'(config_mem[CFG_HOLD_LAST]));
      early_valid = early_block.exists(n);
      early_bits = '0;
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
        if (match) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 5) begin
            $display("block %0d differs: got %h expected lane 0 %h", out_block, eq_sample,
                     expect_mem[out_block*L]);
          end
        end
        if (out_block >= int'(config_mem[CFG_WINDOW])) early_block[n+EARLY_LATENCY] = out_block;
        out_block++;
        if (out_block % 256 == 0) $display("[tb_fe] %0d blocks checked", out_block);
      end
      if (asperity !== 1'b0 || events !== '0) begin
        failed++;
      end
    end

    // Every block must have left
    if (out_block == blocks) begin
      passed++;
    end else begin
      failed++;
      $display("%0d blocks out, %0d expected", out_block, blocks);
    end
    $fclose(output_file);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "front-end checks failed");
    $finish;
  end

endmodule
