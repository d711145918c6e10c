// Jinghu-RDC top-level testbench

// Leave the testbench out of line and branch coverage, which counts only the RTL and
// costs simulation time on every testbench statement
/* verilator coverage_off */

// Behavioural models below use blocking assignments inside clocked processes on purpose
/* verilator lint_off BLKSEQ */
// Monitor counters start from their declaration value and are then updated by their process
/* verilator lint_off PROCASSINIT */
// The ADC model samples the reset on the clock, the block takes it asynchronously
/* verilator lint_off SYNCASYNCNET */
module tb_top
  import jh_pkg::*;
#(
    parameter int unsigned BUILD_ID = 0
);

  localparam jh_build_e BUILD = jh_build_e'(BUILD_ID);
  localparam int unsigned L = lanes(BUILD);
  localparam int unsigned PSET_WORDS = 19;
  localparam int unsigned MAX_WRITES = 8;
  localparam int unsigned MAX_READS = 256;
  localparam int unsigned EXPECT_SLOTS = 16;
  localparam int unsigned MAX_PULSES = 10240;
  localparam int unsigned MAX_FRAG_BITS = 40000;
  localparam int unsigned OS = 64;
  localparam int unsigned PI_LATENCY = 4;
  localparam int unsigned T_WRITE = 2;
  localparam int unsigned T_READY = 2048;
  localparam longint unsigned WATCHDOG_CYCLES = (BUILD == BUILD_LARGE) ? 400000 : 700000;
  localparam int unsigned LATENCY_LIMIT = 1500;
  localparam int unsigned DESC_DEPTH = 8;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_FLUSH_RANGE = 12'h014;
  localparam logic [11:0] REG_COMMIT = 12'h018;
  localparam logic [11:0] REG_STAT_READS = 12'h020;
  localparam logic [11:0] REG_STAT_FAILED = 12'h024;
  localparam logic [11:0] REG_STAT_ITERATIONS = 12'h038;
  localparam logic [11:0] REG_STAT_TIMING_LOST = 12'h03C;
  localparam logic [11:0] REG_PSET_SHADOW = 12'h200;
  localparam logic [11:0] REG_PSET_ACTIVE = 12'h400;

  localparam logic [31:0] CTRL_READ_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_WRITE_ENABLE = 32'h2;
  localparam logic [31:0] CTRL_SOFT_RESET = 32'h4;
  localparam logic [31:0] CTRL_REARM = 32'h8;
  localparam logic [31:0] STATUS_ARMED = 32'h2;
  localparam logic [31:0] STATUS_FLUSHING = 32'h8;
  localparam logic [31:0] STATUS_HELD = 32'h4;
  localparam logic [31:0] FLUSH_VALID = 32'h8000_0000;

  // Write modes of the scenario file
  localparam int MODE_NORMAL = 0;
  localparam int MODE_UNDERRUN = 1;
  localparam int MODE_BAD_TAG = 2;

  // DUT ports
  logic                            clk_i;
  logic                            rst_ni;
  jh_adc_t        [         L-1:0] adc_sample_i;
  logic           [      PI_W-1:0] pi_code_o;
  logic           [         L-1:0] nrz_o;
  logic                            nrz_enable_o;
  logic                            rd_gate_i;
  logic                            wr_gate_i;
  logic                            servo_gate_i;
  logic                            desc_valid_i;
  logic                            desc_ready_o;
  jh_desc_t                        desc_i;
  logic                            fmt_status_valid_o;
  jh_fmt_status_t                  fmt_status_o;
  logic                            s_wr_tvalid_i;
  logic                            s_wr_tready_o;
  logic           [    DATA_W-1:0] s_wr_tdata_i;
  logic                            s_wr_tlast_i;
  logic           [ LBA_TAG_W-1:0] s_wr_tuser_i;
  logic                            m_rd_tvalid_o;
  logic                            m_rd_tready_i;
  logic           [    DATA_W-1:0] m_rd_tdata_o;
  logic                            m_rd_tlast_o;
  jh_tag_t                         m_rd_tuser_o;
  logic                            m_st_tvalid_o;
  logic                            m_st_tready_i;
  logic           [  STATUS_W-1:0] m_st_tdata_o;
  logic                            psel_i;
  logic                            penable_i;
  logic                            pwrite_i;
  logic           [APB_ADDR_W-1:0] paddr_i;
  logic           [APB_DATA_W-1:0] pwdata_i;
  logic           [           3:0] pstrb_i;
  logic           [           2:0] pprot_i;
  logic                            pready_o;
  logic           [APB_DATA_W-1:0] prdata_o;
  logic                            pslverr_o;
  logic                            irq_o;

  jh_rdc #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .adc_sample_i      (adc_sample_i),
      .pi_code_o         (pi_code_o),
      .nrz_o             (nrz_o),
      .nrz_enable_o      (nrz_enable_o),
      .rd_gate_i         (rd_gate_i),
      .wr_gate_i         (wr_gate_i),
      .servo_gate_i      (servo_gate_i),
      .desc_valid_i      (desc_valid_i),
      .desc_ready_o      (desc_ready_o),
      .desc_i            (desc_i),
      .fmt_status_valid_o(fmt_status_valid_o),
      .fmt_status_o      (fmt_status_o),
      .s_wr_tvalid_i     (s_wr_tvalid_i),
      .s_wr_tready_o     (s_wr_tready_o),
      .s_wr_tdata_i      (s_wr_tdata_i),
      .s_wr_tlast_i      (s_wr_tlast_i),
      .s_wr_tuser_i      (s_wr_tuser_i),
      .m_rd_tvalid_o     (m_rd_tvalid_o),
      .m_rd_tready_i     (m_rd_tready_i),
      .m_rd_tdata_o      (m_rd_tdata_o),
      .m_rd_tlast_o      (m_rd_tlast_o),
      .m_rd_tuser_o      (m_rd_tuser_o),
      .m_st_tvalid_o     (m_st_tvalid_o),
      .m_st_tready_i     (m_st_tready_i),
      .m_st_tdata_o      (m_st_tdata_o),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .pready_o          (pready_o),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o)
  );

  // Tie the two verdicts on every split write's first fragment
  bind jh_rdc tb_wenc_cut_check u_cut_check (
      .clk_i        (u_recov.clk_i),
      .rst_ni       (u_recov.rst_ni),
      .flush_i      (u_recov.flush_i),
      .take_i       (u_recov.wr_start_o && !u_recov.wr_fragment_o),
      .take_tag_i   (u_recov.wr_tag_o),
      .recov_judge_i(u_recov.wr_fall && u_recov.wr_split_q && !u_recov.wr_fragment_seen_q),
      .recov_cut_i  (u_recov.wr_first_cut),
      .recov_tag_i  (u_recov.wr_tag_q),
      .wenc_judge_i (u_wenc.end_first || u_wenc.first_cut),
      .wenc_cut_i   (u_wenc.first_cut),
      .wenc_tag_i   (u_wenc.gate_tag_q)
  );

  int passed = 0;
  int failed = 0;

  // Clock, cycle count and watchdog
  longint unsigned cycle;
  longint unsigned watchdog_limit = WATCHDOG_CYCLES;
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("[tb] watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // Check bookkeeping

  function automatic void check(bit condition, string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[tb] FAIL at cycle %0d: %s", cycle, name);
    end
  endfunction

  // Stop the run when a stream is stuck, because its protocol state is lost
  task automatic abort_test(input string reason);
    failed++;
    $display("[tb] FAIL at cycle %0d: %s, run aborted", cycle, reason);
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "aborted: %s", reason);
  endtask

  // Scenario from the model
  string case_dir;
  int lanes_in_case;
  bit run_writes;
  bit run_soft_reset_read;
  int ready_percent_in_case;
  int status_percent_in_case;
  logic [31:0] pset_reset_words[PSET_WORDS];
  int pset_count;
  int pset_index[PSETS];
  logic [31:0] pset_words[PSETS][PSET_WORDS];
  int write_count;
  logic [LBA_W-1:0] write_lba[MAX_WRITES];
  int write_pset[MAX_WRITES];
  int write_split[MAX_WRITES];
  int write_split_bit[MAX_WRITES];
  int write_mode[MAX_WRITES];
  int write_frags[MAX_WRITES];
  int write_gate[MAX_WRITES][2];
  int write_code[MAX_WRITES];
  int read_count;
  logic [LBA_W-1:0] read_lba[MAX_READS];
  int read_pset[MAX_READS];
  longint read_rise[MAX_READS];
  int read_gate[MAX_READS];
  jh_tag_t read_tag[MAX_READS];
  int read_code[MAX_READS];
  jh_status_t read_status[MAX_READS];
  int read_split[MAX_READS];
  int read_split_bit[MAX_READS];
  longint read_rise2[MAX_READS];
  int read_gate2[MAX_READS];
  int read_pulses[MAX_READS];
  bit read_latency[MAX_READS];
  longint read_last_sample[MAX_READS];
  bit read_combine[MAX_READS];
  bit read_extended[MAX_READS];
  bit read_held[MAX_READS];
  bit expect_held_after_reads;
  int expect_stat_reads;
  int expect_stat_failed;
  int expect_stat_iterations;
  int expect_stat_timing_lost;
  longint wave_points;

  logic [DATA_W-1:0] beats[MAX_WRITES][BEATS];
  logic [DATA_W-1:0] beat_buffer[BEATS];
  logic [L-1:0] pulse_buffer[MAX_PULSES];
  logic nrz_expect[MAX_FRAG_BITS];

  // Expected read results, one read a slot, loaded when the read is first checked
  int expect_read[EXPECT_SLOTS];
  logic [DATA_W-1:0] read_beats[EXPECT_SLOTS][BEATS];
  logic [L-1:0] hard_expect[EXPECT_SLOTS][MAX_PULSES];
  logic [L-1:0] early_expect[EXPECT_SLOTS][MAX_PULSES];

  initial for (int slot = 0; slot < EXPECT_SLOTS; slot++) expect_read[slot] = -1;

  function automatic int expect_slot(input int k);
    automatic int slot = k % EXPECT_SLOTS;
    string path;
    if (expect_read[slot] == k) return slot;
    path = $sformatf("%s/r%0d_beats.hex", case_dir, k);
    $readmemh(path, beat_buffer);
    for (int b = 0; b < BEATS; b++) read_beats[slot][b] = beat_buffer[b];

    // Skip the files of a gate that fell before its search window opened
    path = $sformatf("%s/r%0d_hard.hex", case_dir, k);
    if (read_pulses[k] > 0) $readmemh(path, pulse_buffer, 0, read_pulses[k] - 1);
    for (int i = 0; i < read_pulses[k]; i++) hard_expect[slot][i] = pulse_buffer[i];
    path = $sformatf("%s/r%0d_early.hex", case_dir, k);
    for (int i = 0; i < MAX_PULSES; i++) pulse_buffer[i] = 'x;
    if (read_pulses[k] > 0) $readmemh(path, pulse_buffer);
    for (int i = 0; i < MAX_PULSES; i++) early_expect[slot][i] = pulse_buffer[i];
    expect_read[slot] = k;
    return slot;
  endfunction

  task automatic load_case();
    int fd;
    int count;
    int flag_writes;
    int flag_soft_reset;
    int latency_flag;
    string path;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case= directory");
    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/case.txt", case_dir);
    count = $fscanf(fd, "%d", lanes_in_case);
    count = $fscanf(fd, "%d %d %d %d", flag_writes, flag_soft_reset, ready_percent_in_case,
                    status_percent_in_case);
    run_writes = flag_writes != 0;
    run_soft_reset_read = flag_soft_reset != 0;
    for (int w = 0; w < PSET_WORDS; w++) count = $fscanf(fd, "%h", pset_reset_words[w]);
    count = $fscanf(fd, "%d", pset_count);
    if (pset_count > PSETS) $fatal(1, "case lists %0d parameter sets", pset_count);
    for (int s = 0; s < pset_count; s++) begin
      count = $fscanf(fd, "%d", pset_index[s]);
      for (int w = 0; w < PSET_WORDS; w++) count = $fscanf(fd, "%h", pset_words[s][w]);
    end
    count = $fscanf(fd, "%d", write_count);
    for (int k = 0; k < write_count; k++) begin
      count = $fscanf(
          fd,
          "%h %d %d %d %d %d %d %d %d",
          write_lba[k],
          write_pset[k],
          write_split[k],
          write_split_bit[k],
          write_mode[k],
          write_frags[k],
          write_gate[k][0],
          write_gate[k][1],
          write_code[k]
      );
      path = $sformatf("%s/w%0d_beats.hex", case_dir, k);
      $readmemh(path, beat_buffer);
      for (int b = 0; b < BEATS; b++) beats[k][b] = beat_buffer[b];
    end
    count = $fscanf(fd, "%d", read_count);
    if (read_count > MAX_READS) $fatal(1, "case lists %0d reads", read_count);
    for (int k = 0; k < read_count; k++) begin
      count = $fscanf(fd, "%h %d %d %d %d %d %h %d %d %d", read_lba[k], read_pset[k], read_rise[k],
                      read_gate[k], read_tag[k], read_code[k], read_status[k], read_pulses[k],
                      latency_flag, read_last_sample[k]);
      count = $fscanf(fd, "%d %d %d %d", read_split[k], read_split_bit[k], read_rise2[k],
                      read_gate2[k]);
      read_latency[k] = latency_flag != 0;
      if (read_pulses[k] > MAX_PULSES) $fatal(1, "read %0d has %0d decision pulses", k, read_pulses[k]);
    end
    count = $fscanf(fd, "%d %d %d %d", expect_stat_reads, expect_stat_failed, expect_stat_iterations,
                    expect_stat_timing_lost);
    if (count != 4) $fatal(1, "case file has no statistics line");
    count = $fscanf(fd, "%d", wave_points);
    load_recovery_bits(fd);
    $fclose(fd);
    if (lanes_in_case != L) $fatal(1, "case is for %0d lanes, build has %0d", lanes_in_case, L);
    if (count != 1) $fatal(1, "case file ends early");
    if (run_writes && (write_count < 5 || write_mode[0] != MODE_NORMAL || write_frags[2] != 2 ||
        write_mode[3] != MODE_UNDERRUN || write_mode[4] != MODE_BAD_TAG))
      $fatal(1, "case file does not hold the expected write scenario");
    watchdog_limit = WATCHDOG_CYCLES + longint'(wave_points) / longint'(L * OS) +
        longint'(read_count) * 30000;
    $display("[tb] case %s: %0d writes, %0d reads, %0d waveform points", case_dir, write_count,
             read_count, wave_points);
  endtask

  // ADC model
  longint wave_base_points;
  int edges_since_reset;
  longint adc_clock;
  longint adc_rise_clock = -1;
  int adc_log;
  bit adc_logging;

  tb_adc_model #(
      .L         (L),
      .OS        (OS),
      .PI_LATENCY(PI_LATENCY)
  ) u_adc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pi_code_i         (pi_code_o),
      .wave_base_points_i(wave_base_points),
      .rise_clock_i      (adc_rise_clock),
      .logging_i         (adc_logging),
      .log_fd_i          (adc_log),
      .adc_sample_o      (adc_sample_i),
      .clock_o           (adc_clock),
      .edges_o           (edges_since_reset)
  );

  // APB4 master, one access at a time across the test's processes
  bit apb_in_use = 1'b0;

  tb_apb_master u_apb (
      .clk_i  (clk_i),
      .psel   (psel_i),
      .penable(penable_i),
      .pwrite (pwrite_i),
      .paddr  (paddr_i),
      .pwdata (pwdata_i),
      .pstrb  (pstrb_i),
      .pprot  (pprot_i),
      .in_use (apb_in_use),
      .pready (pready_o),
      .prdata (prdata_o),
      .pslverr(pslverr_o)
  );

  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata,
                            output logic error);
    bit ready;
    u_apb.access(write, address, data, strobe, rdata, error, ready);
    check(ready, $sformatf("APB access to 0x%03h completes", address));
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, address, data, 4'hF, unused, error);
    check(!error, $sformatf("APB write 0x%03h without error", address));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, '0, 4'h0, data, error);
    check(!error, $sformatf("APB read 0x%03h without error", address));
  endtask

  task automatic apb_expect(input logic [11:0] address, input logic [31:0] mask,
                            input logic [31:0] expected, input string name);
    logic [31:0] data;
    apb_read(address, data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s: read 0x%08h, expected 0x%08h under mask 0x%08h", name, data, expected, mask));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  // Read descriptor bits and formatter held bits, one line per read after the waveform size
  task automatic load_recovery_bits(input int fd);
    int count;
    int combine;
    int extended;
    int held;
    int held_after;
    for (int k = 0; k < read_count; k++) begin
      count = $fscanf(fd, "%d %d %d", combine, extended, held);
      if (count != 3) $fatal(1, "case file has no recovery bits for read %0d", k);
      read_combine[k] = combine != 0;
      read_extended[k] = extended != 0;
      read_held[k] = held != 0;
    end
    count = $fscanf(fd, "%d", held_after);
    if (count != 1) $fatal(1, "case file has no held slot state after the reads");
    expect_held_after_reads = held_after != 0;
  endtask

  // Descriptor source

  // Scenario integers are narrowed to their descriptor fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic jh_desc_t make_desc(input jh_op_e op, input logic [LBA_W-1:0] lba,
                                         input int pset, input int split, input int split_bit);
    jh_desc_t desc;
    desc = '0;
    desc.op = op;
    desc.lba = lba;
    desc.pset = jh_pset_id_t'(pset);
    desc.split = split != 0;
    desc.split_bit = jh_index_t'(split_bit);
    return desc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  tb_formatter u_formatter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cycle_i         (cycle),
      .desc_valid      (desc_valid_i),
      .desc            (desc_i),
      .desc_ready      (desc_ready_o),
      .rd_gate         (rd_gate_i),
      .wr_gate         (wr_gate_i),
      .servo_gate      (servo_gate_i),
      .fmt_status_valid(fmt_status_valid_o),
      .fmt_status      (fmt_status_o)
  );

  task automatic push_desc(input jh_desc_t desc, output bit accepted);
    u_formatter.push_desc(desc, accepted);
  endtask

  task automatic push_write_desc(input int k);
    bit accepted;
    push_desc(make_desc(OP_WRITE, write_lba[k], write_pset[k], write_split[k], write_split_bit[k]),
              accepted);
    check(accepted, $sformatf("write descriptor %0d accepted", k));
  endtask

  task automatic push_read_desc(input int k);
    bit accepted;
    push_desc(make_read_desc(k), accepted);
    check(accepted, $sformatf("read descriptor %0d accepted", k));
  endtask

  // Set the recovery bits of a scenario read, in the read phase only
  bit recovery_descs = 1'b1;

  function automatic jh_desc_t make_read_desc(input int k);
    jh_desc_t desc;
    desc = make_desc(OP_READ, read_lba[k], read_pset[k], read_split[k], read_split_bit[k]);
    desc.combine = recovery_descs && read_combine[k];
    desc.extended = recovery_descs && read_extended[k];
    return desc;
  endfunction

  // Write stream source with random idle beats
  tb_axis_source #(
      .DATA_W(DATA_W),
      .USER_W(LBA_TAG_W)
  ) u_write_source (
      .clk_i (clk_i),
      .tvalid(s_wr_tvalid_i),
      .tdata (s_wr_tdata_i),
      .tlast (s_wr_tlast_i),
      .tuser (s_wr_tuser_i),
      .tready(s_wr_tready_o)
  );

  task automatic send_packet(input int k, input logic [LBA_TAG_W-1:0] tuser, input int first_beat,
                             input int last_beat);
    bit accepted;
    for (int b = first_beat; b <= last_beat; b++) begin
      u_write_source.send_beat(beats[k][b], b == BEATS - 1, tuser, accepted);
      if (!accepted)
        abort_test($sformatf("write stream never accepts beat %0d of sector %0d", b, k));
    end
    u_write_source.finish();
  endtask

  // NRZ capture
  localparam int unsigned CAPTURE_MASK = (1 << 18) - 1;
  logic nrz_capture[CAPTURE_MASK+1];
  int nrz_count = 0;
  int nrz_idle_violations = 0;
  longint unsigned enable_rise_cycle;
  longint unsigned enable_fall_cycle;
  bit nrz_enable_seen = 1'b0;

  always @(posedge clk_i) begin
    nrz_enable_seen <= nrz_enable_o;
    if (nrz_enable_o && !nrz_enable_seen) enable_rise_cycle <= cycle;
    if (!nrz_enable_o && nrz_enable_seen) enable_fall_cycle <= cycle;
    if (nrz_enable_o) begin
      for (int k = 0; k < L; k++) begin
        nrz_capture[(nrz_count+k)&CAPTURE_MASK] = nrz_o[k];
      end
      nrz_count <= nrz_count + L;
    end else if (nrz_o != '0) begin
      nrz_idle_violations <= nrz_idle_violations + 1;
    end
  end

  task automatic compare_fragment(input int k, input int frag, input int bits, input int start);
    string path;
    int mismatches;
    int first_bad;
    path = $sformatf("%s/w%0d_f%0d.bin", case_dir, k, frag);
    for (int i = 0; i < MAX_FRAG_BITS; i++) nrz_expect[i] = 1'b0;
    $readmemb(path, nrz_expect, 0, bits - 1);
    mismatches = 0;
    first_bad  = -1;
    for (int i = 0; i < bits; i++) begin
      if (nrz_capture[(start+i)&CAPTURE_MASK] !== nrz_expect[i]) begin
        mismatches++;
        if (first_bad < 0) first_bad = i;
      end
    end
    check(nrz_count - start == bits, $sformatf(
          "sector %0d fragment %0d: %0d NRZ bits captured, %0d expected",
          k,
          frag,
          nrz_count - start,
          bits
          ));
    check(
        mismatches == 0, $sformatf(
        "sector %0d fragment %0d: %0d NRZ bits differ, first at %0d", k, frag, mismatches, first_bad
        ));
    $display("[tb] write %0d fragment %0d: %0d bits, %0d mismatches", k, frag, bits, mismatches);
  endtask

  // Drive one write gate pulse and compare the NRZ it produced
  task automatic write_gate_pulse(input int k, input int frag, input int clocks, input bit compare);
    longint unsigned rise;
    int start;
    @(negedge clk_i);
    start = nrz_count;
    wr_gate_i = 1'b1;
    rise = cycle;
    repeat (clocks) @(negedge clk_i);
    wr_gate_i = 1'b0;
    repeat (T_WRITE + 3) @(negedge clk_i);
    if (compare) begin
      check(
          enable_rise_cycle == rise + longint'(T_WRITE), $sformatf(
          "sector %0d: nrz_enable_o rose in cycle %0d, gate rose in %0d", k, enable_rise_cycle, rise
          ));
      check(enable_fall_cycle == rise + longint'(clocks) + longint'(T_WRITE), $sformatf(
            "sector %0d: nrz_enable_o fell in cycle %0d, gate fell in %0d",
            k,
            enable_fall_cycle,
            rise + longint'(clocks)
            ));
      compare_fragment(k, frag, clocks * L, start);
    end
  endtask

  // Formatter results
  task automatic expect_fmt(input jh_tag_t tag, input jh_op_e op, input jh_code_e code,
                            input string name);
    expect_fmt_held(tag, op, code, 1'b0, 1'b0, name);
  endtask

  task automatic expect_fmt_held(input jh_tag_t tag, input jh_op_e op, input jh_code_e code,
                                 input bit held, input bit timing_lost, input string name);
    bit found;
    jh_fmt_status_t seen;
    u_formatter.wait_result(20000, found, seen);
    if (!found) begin
      check(1'b0, $sformatf("%s: formatter result arrives", name));
    end else begin
      check(seen.tag == tag && seen.op == op && seen.code == code && seen.held == held &&
                seen.timing_lost == timing_lost, $sformatf(
            "%s: formatter result tag %0d op %0d code %0d held %0d timing_lost %0d, expected %0d %0d %0d %0d %0d",
            name,
            seen.tag,
            seen.op,
            seen.code,
            seen.held,
            seen.timing_lost,
            tag,
            op,
            code,
            held,
            timing_lost
            ));
    end
  endtask

  // Read and status stream sinks
  tb_axis_sink #(
      .DATA_W(DATA_W),
      .USER_W($bits(jh_tag_t)),
      .BEATS (BEATS)
  ) u_read_sink (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tvalid(m_rd_tvalid_o),
      .tdata (m_rd_tdata_o),
      .tlast (m_rd_tlast_o),
      .tuser (m_rd_tuser_o),
      .tready(m_rd_tready_i)
  );

  tb_status_sink u_status_sink (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tvalid(m_st_tvalid_o),
      .tdata (m_st_tdata_o),
      .tready(m_st_tready_i)
  );

  // Record when each status record is first offered and each read result reaches the formatter
  longint unsigned status_offer_cycle[$];
  longint unsigned read_fmt_cycle[$];
  bit status_offered = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      status_offered <= 1'b0;
    end else begin
      if (m_st_tvalid_o && !status_offered) status_offer_cycle.push_back(cycle);
      status_offered <= m_st_tvalid_o && !m_st_tready_i;
      if (fmt_status_valid_o && fmt_status_o.op == OP_READ) read_fmt_cycle.push_back(cycle);
    end
  end

  task automatic wait_packets(input int count, input int limit, input string name);
    int waited;
    waited = 0;
    while ((u_read_sink.packet_tag.size() < count || u_status_sink.records.size() < count) && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    check(u_read_sink.packet_tag.size() >= count && u_status_sink.records.size() >= count, $sformatf(
          "%s: %0d packets and %0d status records of %0d arrive",
          name,
          u_read_sink.packet_tag.size(),
          u_status_sink.records.size(),
          count
          ));
  endtask

  // Read phase probes: decisions against the model, and a trace of every unit's results
  bit reads_active = 1'b0;
  longint wave_base_clock = 0;
  int trace_fd;
  int gate_read = -1;
  int window_read = -1;
  int window_queued = -1;
  int hard_seen[MAX_READS];
  int hard_bad[MAX_READS];
  int hard_first_bad[MAX_READS];
  int hard_read = 0;
  int window_reads[$];
  int hard_extra = 0;
  int early_seen[MAX_READS];
  int early_bad[MAX_READS];
  int early_first_bad[MAX_READS];
  longint read_tlast[MAX_READS];
  longint unsigned read_tlast_cycle[$];
  int read_packets_done = 0;
  jh_index_t siso_read_positions[$];
  bit timing_lost_before = 1'b0;
  bit held_before = 1'b0;

  initial begin
    for (int k = 0; k < MAX_READS; k++) begin
      hard_seen[k] = 0;
      hard_bad[k] = 0;
      hard_first_bad[k] = -1;
      early_seen[k] = 0;
      early_bad[k] = 0;
      early_first_bad[k] = -1;
      read_tlast[k] = -1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && reads_active) begin
      automatic longint now = longint'(edges_since_reset) - 2 - wave_base_clock;

      // Front end, timing loop and sync
      if (u_dut.u_recov.rd_start_o) $fwrite(trace_fd, "R %0d\n", now);
      if (u_dut.u_fe.eq_valid_o) $fwrite(trace_fd, "Q %0d %h\n", now, u_dut.u_fe.eq_sample_o);
      if (u_dut.u_tr.sync_valid_o) $fwrite(trace_fd, "S %0d %h\n", now, u_dut.u_tr.sync_o);

      // Log each rise of the lock flag, which stays high until the clock after the next read start
      if (u_dut.u_tr.timing_lost_o && !timing_lost_before) $fwrite(trace_fd, "J %0d\n", now);
      timing_lost_before = u_dut.u_tr.timing_lost_o;

      // Log each change of the held slot
      if (u_dut.u_isched.held_valid_o != held_before)
        $fwrite(trace_fd, "O %0d %0d\n", now, u_dut.u_isched.held_valid_o);
      held_before = u_dut.u_isched.held_valid_o;

      // Decisions of the window that belongs to each read
      if (u_dut.u_vit.eq_valid_i && u_dut.u_vit.window_start_i) begin
        window_read = gate_read;
        // Queue each read once, since a split read opens a window for each fragment
        if (window_read != window_queued) begin
          window_reads.push_back(window_read);
          window_queued = window_read;
        end
        $fwrite(trace_fd, "W %0d %0d\n", now, window_read);
      end
      if (u_dut.u_vit.early_valid_o && window_read >= 0 && window_read < int'(read_count)) begin
        automatic int index = early_seen[window_read];
        if (u_dut.u_vit.early_bits_o !== early_expect[expect_slot(window_read)][index]) begin
          early_bad[window_read]++;
          if (early_first_bad[window_read] < 0) early_first_bad[window_read] = index;
        end
        early_seen[window_read]++;
        $fwrite(trace_fd, "E %0d %0d %h\n", now, window_read, u_dut.u_vit.early_bits_o);
      end
      // Give each sector's hard pulses to the read whose window they follow, because a window
      // drains after the next one starts and a cut read can leave another count than the model's
      if (u_dut.u_vit.hard_valid_o && u_dut.u_vit.hard_first_o) begin
        hard_read = window_reads.size() > 0 ? window_reads.pop_front() : int'(read_count);
      end
      if (u_dut.u_vit.hard_valid_o && hard_read < int'(read_count)) begin
        automatic int index = hard_seen[hard_read];
        if (u_dut.u_vit.hard_bits_o !== hard_expect[expect_slot(hard_read)][index]) begin
          hard_bad[hard_read]++;
          if (hard_first_bad[hard_read] < 0) hard_first_bad[hard_read] = index;
        end
        hard_seen[hard_read]++;
        $fwrite(trace_fd, "H %0d %0d %h\n", now, hard_read, u_dut.u_vit.hard_bits_o);
      end else if (u_dut.u_vit.hard_valid_o) begin
        hard_extra++;
      end
      if (u_dut.u_vit.syndrome_valid_o)
        $fwrite(trace_fd, "Y %0d %0d\n", now, u_dut.u_vit.syndrome_zero_o);

      // Scheduler
      if (u_dut.u_isched.arrival_valid_i)
        $fwrite(trace_fd, "A %0d %0d\n", now, u_dut.u_isched.arrival_clean_i);
      if (u_dut.u_isched.siso_cmd_valid_o && u_dut.u_isched.siso_cmd_ready_i)
        $fwrite(trace_fd, "C %0d %0d %0d %0d %0d\n", now, u_dut.u_isched.siso_cmd_o.slot,
                u_dut.u_isched.siso_cmd_o.llr_context, u_dut.u_isched.siso_cmd_o.pset,
                u_dut.u_isched.siso_cmd_o.iteration);
      if (u_dut.u_isched.dec_cmd_valid_o && u_dut.u_isched.dec_cmd_ready_i)
        $fwrite(trace_fd, "D %0d %0d %0d %0d %0d %0d %0d\n", now,
                u_dut.u_isched.dec_cmd_o.llr_context, u_dut.u_isched.dec_cmd_o.entry,
                u_dut.u_isched.dec_cmd_o.pset, u_dut.u_isched.dec_cmd_o.iteration,
                u_dut.u_isched.dec_cmd_o.first, u_dut.u_isched.dec_cmd_o.final_pass);
      if (u_dut.u_isched.siso_done_i) $fwrite(trace_fd, "G %0d\n", now);
      if (u_dut.u_isched.dec_done_i)
        $fwrite(trace_fd, "F %0d %0d %0d %0d\n", now, u_dut.u_isched.dec_result_i.converged,
                u_dut.u_isched.dec_result_i.stalled, u_dut.u_isched.dec_result_i.unsatisfied);
      if (u_dut.u_isched.release_valid_o && u_dut.u_isched.release_ready_i)
        $fwrite(trace_fd, "V %0d %h\n", now, u_dut.u_isched.release_o);
      if (u_dut.u_isched.entry_free_valid_i)
        $fwrite(trace_fd, "Z %0d %0d\n", now, u_dut.u_isched.entry_free_i);

      // Soft values at the end of every pass, and what the SISO read from the buffer
      if (u_dut.u_siso.read_o) siso_read_positions.push_back(u_dut.u_siso.read_position_o);
      if (u_dut.u_siso.read_valid_i && siso_read_positions.size() > 0)
        $fwrite(trace_fd, "K %0d %0d %h %h\n", now, siso_read_positions.pop_front(),
                u_dut.u_siso.hard_i, u_dut.u_siso.prior_i);
      if (u_dut.u_siso.write_o)
        $fwrite(trace_fd, "X %0d %0d %h %h\n", now, u_dut.u_siso.write_position_o,
                u_dut.u_siso.write_hard_o, u_dut.u_siso.write_extrinsic_o);
      if (u_dut.u_ldpc.write_o)
        $fwrite(trace_fd, "L %0d %0d %h\n", now, u_dut.u_ldpc.write_column_o,
                u_dut.u_ldpc.write_message_sum_o);
      if (u_dut.u_ldpc.entry_write_o)
        $fwrite(trace_fd, "N %0d %0d %0d %h\n", now, u_dut.u_ldpc.entry_o,
                u_dut.u_ldpc.entry_index_o, u_dut.u_ldpc.entry_word_o);

      // Streams
      if (m_rd_tvalid_o && m_rd_tready_i && m_rd_tlast_o) begin
        $fwrite(trace_fd, "B %0d %0d\n", now, m_rd_tuser_o);
        if (read_packets_done < int'(MAX_READS)) read_tlast[read_packets_done] = now;
        read_tlast_cycle.push_back(cycle);
        read_packets_done++;
      end
      if (m_st_tvalid_o && m_st_tready_i)
        $fwrite(trace_fd, "T %0d %h\n", now, m_st_tdata_o[STATUS_BITS-1:0]);
      if (fmt_status_valid_o) $fwrite(trace_fd, "M %0d %h\n", now, fmt_status_o);
    end
  end

  function automatic jh_status_t expected_status(input jh_tag_t tag, input logic [LBA_W-1:0] lba,
                                                 input jh_pset_id_t pset, input jh_code_e code);
    jh_status_t status;
    status = '0;
    status.tag = tag;
    status.lba = lba;
    status.pset = pset;
    status.code = code;
    return status;
  endfunction

  task automatic compare_status(input jh_status_t seen, input jh_status_t want, input string name);
    check(seen.timing_lost == want.timing_lost, $sformatf(
          "%s: timing_lost %0d, expected %0d", name, seen.timing_lost, want.timing_lost));
    check(seen.tag == want.tag, $sformatf(
          "%s: status tag %0d, expected %0d", name, seen.tag, want.tag));
    check(seen.lba == want.lba, $sformatf("%s: status lba %h, expected %h", name, seen.lba, want.lba
          ));
    check(seen.pset == want.pset, $sformatf(
          "%s: status pset %0d, expected %0d", name, seen.pset, want.pset));
    check(seen.code == want.code, $sformatf(
          "%s: status code %0d, expected %0d", name, seen.code, want.code));
    check(seen.cause == want.cause, $sformatf(
          "%s: status cause %0d, expected %0d", name, seen.cause, want.cause));
    check(seen.exit_reason == want.exit_reason, $sformatf(
          "%s: exit_reason %0d, expected %0d", name, seen.exit_reason, want.exit_reason));
    check(seen.budget_hit == want.budget_hit, $sformatf("%s: budget_hit %0d", name, seen.budget_hit
          ));
    check(seen.secondary_sync == want.secondary_sync, $sformatf(
          "%s: secondary_sync %0d", name, seen.secondary_sync));
    check(seen.asperity == want.asperity, $sformatf("%s: asperity %0d", name, seen.asperity));
    check(seen.memory_corrected == want.memory_corrected, $sformatf(
          "%s: memory_corrected %0d", name, seen.memory_corrected));
    check(seen.reads == want.reads, $sformatf(
          "%s: reads %0d, expected %0d", name, seen.reads, want.reads));
    check(seen.iterations == want.iterations, $sformatf(
          "%s: iterations %0d, expected %0d", name, seen.iterations, want.iterations));
    check(seen.rs_errors == want.rs_errors, $sformatf(
          "%s: rs_errors %0d, expected %0d", name, seen.rs_errors, want.rs_errors));
    check(seen.rs_erasures == want.rs_erasures, $sformatf(
          "%s: rs_erasures %0d, expected %0d", name, seen.rs_erasures, want.rs_erasures));
    check(seen.unsatisfied == want.unsatisfied, $sformatf(
          "%s: unsatisfied %0d, expected %0d", name, seen.unsatisfied, want.unsatisfied));
  endtask

  // Compare the oldest received packet against expected data
  task automatic compare_packet(input jh_tag_t tag, input int read_index, input bit zero_data,
                                input int zero_from, input string name, input string dump_name);
    logic [DATA_W-1:0] data[BEATS];
    int errors;
    int mismatches;
    int first_bad;
    int slot;
    if (u_read_sink.packet_tag.size() == 0) begin
      check(1'b0, $sformatf("%s: packet present", name));
      return;
    end
    data   = u_read_sink.packet_data.pop_front();
    errors = u_read_sink.packet_errors.pop_front();
    check(u_read_sink.packet_tag.pop_front() == tag, $sformatf("%s: packet TUSER is tag %0d", name, tag));
    check(errors == 0, $sformatf("%s: TUSER constant and TLAST only on beat 511", name));
    mismatches = 0;
    first_bad  = -1;
    slot = zero_data ? 0 : expect_slot(read_index);
    for (int b = 0; b < BEATS; b++) begin
      logic [DATA_W-1:0] want;
      want = (zero_data || b >= zero_from) ? '0 : read_beats[slot][b];
      if (data[b] !== want) begin
        mismatches++;
        if (first_bad < 0) first_bad = b;
      end
    end
    check(mismatches == 0, $sformatf(
          "%s: %0d data beats differ, first at %0d", name, mismatches, first_bad));

    // Keep what the read stream delivered next to the model's beats
    if (dump_name != "") begin
      int fd;
      fd = $fopen($sformatf("%s/%s", case_dir, dump_name), "w");
      for (int b = 0; b < BEATS; b++) $fwrite(fd, "%016h\n", data[b]);
      $fclose(fd);
    end
  endtask

  // Reset helpers
  task automatic drive_idle();
    u_apb.drive_idle();
    u_formatter.drive_idle();
    u_write_source.drive_idle();
  endtask

  // Hold reset and check that no port offers or accepts a transfer
  task automatic hardware_reset(input int cycles);
    int quiet;
    @(negedge clk_i);
    rst_ni = 1'b0;
    wr_gate_i = 1'b0;
    rd_gate_i = 1'b0;
    quiet = 0;
    repeat (cycles) begin
      @(negedge clk_i);
      if (!pready_o && !desc_ready_o && !s_wr_tready_o && !m_rd_tvalid_o && !m_st_tvalid_o &&
          !fmt_status_valid_o && !nrz_enable_o && nrz_o == '0 && pi_code_o == '0 && !irq_o)
        quiet++;
    end
    check(quiet == cycles, $sformatf("outputs idle in %0d of %0d reset cycles", quiet, cycles));
    rst_ni = 1'b1;
    // The block leaves reset on the second rising edge, the next negedge is in its first cycle
    @(negedge clk_i);
    u_formatter.clear();
  endtask

  // APB read and descriptor push together in the first cycle after a reset
  task automatic first_cycle_access(input logic [11:0] address, input logic [31:0] expected,
                                    input jh_desc_t desc, input string name);
    logic [31:0] data;
    bit accepted;
    longint unsigned start;
    start = cycle + 1;
    fork
      apb_read(address, data);
      push_desc(desc, accepted);
    join
    check(
        data == expected, $sformatf(
        "%s: first-cycle read of 0x%03h gave 0x%08h, expected 0x%08h", name, address, data, expected
        ));
    check(accepted && u_formatter.last_desc_cycle == start, $sformatf(
          "%s: descriptor taken in the first cycle (cycle %0d, first %0d)",
          name,
          u_formatter.last_desc_cycle,
          start
          ));
  endtask

  // Soft reset through CTRL; returns in the first cycle after the pulse
  task automatic soft_reset();
    apb_write(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE | CTRL_SOFT_RESET);
  endtask

  // Rearm, or recover through a hardware reset so that later phases still run
  task automatic rearm();
    logic [31:0] data;
    apb_write(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE | CTRL_REARM);
    apb_read(REG_STATUS, data);
    check((data & STATUS_ARMED) != 0, $sformatf("armed after rearm (STATUS 0x%08h)", data));
    if ((data & STATUS_ARMED) == 0) begin
      $display("[tb] recovering through a hardware reset");
      hardware_reset(5);
      apb_write(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE);
    end
    u_read_sink.packet_data.delete();
    u_read_sink.packet_tag.delete();
    u_read_sink.packet_errors.delete();
    u_status_sink.records.delete();
    u_formatter.clear();
  endtask

  // Full write of one sector from the scenario
  task automatic write_sector(input int k, input jh_tag_t tag, input bit push);
    if (push) push_write_desc(k);
    send_packet(k, write_lba[k][LBA_TAG_W-1:0], 0, BEATS - 1);
    idle(T_READY + 16);
    write_gate_pulse(k, 0, write_gate[k][0], 1'b1);
    expect_fmt(tag, OP_WRITE, jh_code_e'(write_code[k]), $sformatf("write %0d", k));
  endtask

  // Phases of the test

  task automatic phase_registers();
    logic [31:0] data;
    logic [31:0] commit_mask;
    logic error;
    commit_mask = '0;
    $display("[tb] registers");
    apb_expect(REG_ID, 32'hFFFF_FF03, {16'h4A48, 8'h01, 6'b0, 2'(BUILD_ID)}, "ID");
    apb_expect(REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL reset value");
    apb_expect(REG_STATUS, STATUS_ARMED, STATUS_ARMED, "STATUS.ARMED after reset");
    for (int w = 0; w < PSET_WORDS; w++) begin
      apb_expect(REG_PSET_SHADOW + 12'(4 * w), 32'hFFFF_FFFF, pset_reset_words[w], $sformatf(
                 "PSET_SHADOW[0] word %0d reset", w));
      apb_expect(REG_PSET_ACTIVE + 12'h180 + 12'(4 * w), 32'hFFFF_FFFF, pset_reset_words[w],
                 $sformatf("PSET_ACTIVE[3] word %0d reset", w));
    end
    apb_access(1'b0, 12'h0FC, '0, 4'h0, data, error);
    check(error && data == 0, "unmapped read gives PSLVERR and zero");
    apb_access(1'b1, REG_ID, 32'h1234_5678, 4'hF, data, error);
    check(error, "write to ID gives PSLVERR");
    apb_access(1'b0, 12'h201, '0, 4'h0, data, error);
    check(error, "unaligned read gives PSLVERR");

    // Program the scenario's sets and commit them together, reading back the active copies
    // with rs_parity under its rule
    apb_write(REG_IRQ_ENABLE, 32'((1 << EVENTS) - 1));
    for (int k = 0; k < pset_count; k++) begin
      for (int w = 0; w < PSET_WORDS; w++)
        apb_write(REG_PSET_SHADOW + 12'(128 * pset_index[k] + 4 * w), pset_words[k][w]);
      commit_mask |= 32'(1) << pset_index[k];
    end
    apb_write(REG_COMMIT, commit_mask);
    idle(20);
    apb_expect(REG_IRQ_STATUS, 32'h0000_8000, 32'h0000_8000, "EV_COMMIT_DONE after commit");
    apb_expect(REG_COMMIT, 32'hF, 32'h0, "no commit pending");
    for (int k = 0; k < pset_count; k++) begin
      for (int w = 0; w < PSET_WORDS; w++) begin
        apb_expect(REG_PSET_ACTIVE + 12'(128 * pset_index[k] + 4 * w), 32'hFFFF_FFFF,
                   active_word(w, pset_words[k][w]), $sformatf(
                   "PSET_ACTIVE[%0d] word %0d after commit", pset_index[k], w));
      end
    end
    check(irq_o, "irq_o high with EV_COMMIT_DONE enabled");
    apb_write(REG_IRQ_STATUS, 32'((1 << EVENTS) - 1));
    idle(2);
    check(!irq_o, "irq_o low after W1C");

    // Byte strobes keep the other lanes
    apb_access(1'b1, REG_PSET_SHADOW + 12'h100, 32'hFFFF_FFFF, 4'h1, data, error);
    apb_expect(REG_PSET_SHADOW + 12'h100, 32'hFFFF_FFFF, pset_reset_words[0] | 32'h0000_00FF,
               "PSET_SHADOW[2] word 0 after a one-byte write");
    apb_access(1'b1, REG_PSET_SHADOW + 12'h100, pset_reset_words[0], 4'hF, data, error);

    apb_write(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE);
    apb_expect(REG_CTRL, 32'h3, 32'h3, "CTRL enables");
    check_statistics("registers");
    check_interrupts("registers");
  endtask

  task automatic phase_writes();
    $display("[tb] writes");
    // Sector 0's descriptor was taken in the first cycle after reset
    write_sector(0, 8'd0, 1'b0);
    write_sector(1, 8'd1, 1'b1);

    // Split sector with a servo wedge between its fragments
    push_write_desc(2);
    send_packet(2, write_lba[2][LBA_TAG_W-1:0], 0, BEATS - 1);
    idle(T_READY + 16);
    write_gate_pulse(2, 0, write_gate[2][0], 1'b1);
    servo_gate_i = 1'b1;
    idle(40);
    servo_gate_i = 1'b0;
    idle(10);
    write_gate_pulse(2, 1, write_gate[2][1], 1'b1);
    expect_fmt(8'd2, OP_WRITE, SC_WRITTEN, "split write 2");

    // Underrun: the gate rises before the packet is sent
    push_write_desc(3);
    idle(10);
    write_gate_pulse(3, 0, write_gate[3][0], 1'b1);
    expect_fmt(8'd3, OP_WRITE, SC_UNDERRUN, "underrun write 3");
    send_packet(3, write_lba[3][LBA_TAG_W-1:0], 0, BEATS - 1);

    // Packet with the wrong LBA tag
    push_write_desc(4);
    send_packet(4, write_lba[4][LBA_TAG_W-1:0] ^ 16'h0001, 0, BEATS - 1);
    idle(T_READY + 16);
    write_gate_pulse(4, 0, write_gate[4][0], 1'b1);
    expect_fmt(8'd4, OP_WRITE, SC_WRITE_ERROR, "tag mismatch write 4");
    check(u_formatter.results() == 0, "one formatter result per write descriptor");
    check(nrz_idle_violations == 0, $sformatf(
          "nrz_o is 0 while disabled (%0d violations)", nrz_idle_violations));
    apb_expect(REG_IRQ_STATUS, 32'h0000_00E0, 32'h0000_00E0,
               "EV_WRITE_DONE, EV_UNDERRUN and EV_WRITE_ERROR raised");
    check_statistics("writes");
    check_interrupts("writes");
  endtask

  // Raise the read gate in the clock that the ADC model restarted its phase in
  task automatic raise_read_gate();
    check(adc_clock == adc_rise_clock, $sformatf("ADC phase restart in clock %0d, gate in %0d",
                                                 adc_rise_clock, adc_clock));
    rd_gate_i = 1'b1;
  endtask

  // Gate every read at its clock from the waveform base
  int gates_risen = 0;

  task automatic gate_reads();
    longint gate_clock;
    for (int k = 0; k < read_count; k++) begin
      gate_clock = wave_base_clock + read_rise[k];
      adc_rise_clock = gate_clock;
      while (adc_clock < gate_clock - 1) @(negedge clk_i);
      @(negedge clk_i);
      raise_read_gate();
      gates_risen++;
      gate_read = k;
      repeat (read_gate[k]) @(negedge clk_i);
      rd_gate_i = 1'b0;
      if (read_split[k] != 0) second_fragment(k);
    end
  endtask

  // Servo gate over the wedge, clear of both read gate edges
  localparam int SERVO_GUARD_CLOCKS = 4;

  task automatic second_fragment(input int k);
    longint gate_clock;
    gate_clock = wave_base_clock + read_rise2[k];

    // Raise the servo gate in the wedge
    repeat (SERVO_GUARD_CLOCKS) @(negedge clk_i);
    servo_gate_i = 1'b1;
    while (adc_clock < gate_clock - 1 - SERVO_GUARD_CLOCKS) @(negedge clk_i);
    servo_gate_i = 1'b0;

    // Read the second fragment with no descriptor of its own
    adc_rise_clock = gate_clock;
    while (adc_clock < gate_clock - 1) @(negedge clk_i);
    @(negedge clk_i);
    raise_read_gate();
    repeat (read_gate2[k]) @(negedge clk_i);
    rd_gate_i = 1'b0;
  endtask

  // Keep the descriptor FIFO ahead of the gates without overfilling it
  bit first_read_desc_pushed = 1'b0;

  task automatic feed_read_descs();
    for (int k = first_read_desc_pushed ? 1 : 0; k < read_count; k++) begin
      while (k >= DESC_DEPTH && gates_risen <= k - DESC_DEPTH) @(negedge clk_i);
      push_read_desc(k);
    end
  endtask

  // Reads given SECDED errors, and whether the traffic commit runs in this scenario
  bit secded_mode = 1'b0;
  int secded_loop_read = -1;
  int secded_clean_read = -1;
  bit traffic_commit = 1'b0;

  // Zone commits from the case, and counters preloaded near saturation
  bit zone_mode = 1'b0;
  bit saturate_mode = 1'b0;

  // Runs whose checks all fall in the read phase end after it
  bit stop_after_reads = 1'b0;

  // Host hold on the read stream, in clocks from the waveform base
  bit read_hold_mode = 1'b0;
  longint read_hold_first;
  longint read_hold_last;

  function automatic bit load_read_hold();
    int fd;
    int count;
    fd = $fopen({case_dir, "/read_hold.txt"}, "r");
    if (fd == 0) return 1'b0;
    count = $fscanf(fd, "%d %d", read_hold_first, read_hold_last);
    $fclose(fd);
    if (count != 2) $fatal(1, "read_hold.txt gives %0d of its 2 clocks", count);
    $display("[tb] host holds the read stream from clock %0d to %0d", read_hold_first,
             read_hold_last);
    return 1'b1;
  endfunction

  task automatic hold_read_stream();
    while (adc_clock < wave_base_clock + read_hold_first) @(negedge clk_i);
    u_read_sink.hold = 1'b1;
    while (adc_clock < wave_base_clock + read_hold_last) @(negedge clk_i);
    u_read_sink.hold = 1'b0;
    $display("[tb] read stream released at clock %0d", adc_clock - wave_base_clock);
  endtask

  task automatic phase_reads();
    int adc_log_base;
    int limit;
    $display("[tb] reads");
    u_read_sink.ready_percent = ready_percent_in_case;
    u_status_sink.ready_percent = status_percent_in_case;

    // Place the waveform a few clocks ahead and log the ADC and the probes from here
    wave_base_clock = adc_clock + 20;
    wave_base_points = wave_base_clock * L * OS;
    adc_log_base = $fopen({case_dir, "/adc_base.txt"}, "w");
    $fwrite(adc_log_base, "%0d\n", wave_base_clock);
    $fclose(adc_log_base);
    $display("[tb] waveform base is clock %0d, cycle %0d", wave_base_clock,
             cycle + longint'(wave_base_clock - adc_clock));
    trace_fd = $fopen({case_dir, "/dut_trace.txt"}, "w");
    held_before = 1'b0;
    reads_active = 1'b1;
    gates_risen = 0;
    u_status_sink.hold = 1'b1;
    fork
      gate_reads();
      feed_read_descs();
      clear_on_transfer();
      if (traffic_commit) commit_under_reads();
      if (secded_mode) secded_injections();
      if (zone_mode) zone_commits();
      if (read_hold_mode) hold_read_stream();
    join
    limit = 40000 + 30000 * read_count;
    wait_packets(read_count, limit, "reads");
    idle(20);
    reads_active = 1'b0;
    $fclose(trace_fd);
    check(hard_extra == 0, $sformatf("%0d Viterbi decision pulses past the last read", hard_extra));

    for (int k = 0; k < read_count; k++) begin
      string name;
      name = $sformatf("read %0d (tag %0d)", k, read_tag[k]);
      if (secded_mode && (k == secded_loop_read || k == secded_clean_read)) begin
        if (u_status_sink.records.size() > 0) secded_compare(k, u_status_sink.records.pop_front(), name);
        continue;
      end
      compare_packet(read_tag[k], k, 1'b0, BEATS, name, $sformatf("r%0d_dut_beats.hex", k));
      if (u_status_sink.records.size() > 0) compare_status(u_status_sink.records.pop_front(), read_status[k], name);
      expect_fmt_held(read_tag[k], OP_READ, jh_code_e'(read_code[k]), read_held[k],
                      read_status[k].timing_lost, name);
      check(hard_seen[k] == read_pulses[k] && hard_bad[k] == 0, $sformatf(
            "%s: %0d of %0d Viterbi decision pulses, %0d differ, first at pulse %0d",
            name,
            hard_seen[k],
            read_pulses[k],
            hard_bad[k],
            hard_first_bad[k]
            ));
      check(early_bad[k] == 0, $sformatf(
            "%s: %0d early decision pulses, %0d differ, first at pulse %0d",
            name,
            early_seen[k],
            early_bad[k],
            early_first_bad[k]
            ));
    end

    // Latency of clean sectors whose predecessors have left
    for (int k = 0; k < read_count; k++) begin
      if (read_latency[k] && !read_hold_mode && ready_percent_in_case == 100 &&
          status_percent_in_case == 100) begin
        if (k == 0 || read_tlast[k-1] < read_last_sample[k]) begin
          $display("[tb] latency of read %0d: %0d clocks from its last sample to its last beat (limit %0d)",
                   k, read_tlast[k] - read_last_sample[k], LATENCY_LIMIT);
          check(read_tlast[k] - read_last_sample[k] <= longint'(LATENCY_LIMIT), $sformatf(
                "read %0d: latency %0d clocks within %0d", k, read_tlast[k] - read_last_sample[k],
                LATENCY_LIMIT));
        end else begin
          $display("[tb] latency of read %0d not measured, read %0d left after its last sample",
                   k, k - 1);
        end
      end
    end
    check(status_offer_cycle.size() == read_fmt_cycle.size(),
          "one formatter read result per status record");
    for (int k = 0; k < status_offer_cycle.size() && k < read_fmt_cycle.size(); k++) begin
      check(k < read_tlast_cycle.size() && read_fmt_cycle[k] >= read_tlast_cycle[k] &&
                read_fmt_cycle[k] <= read_tlast_cycle[k] + 2, $sformatf(
            "read result %0d within 2 clocks after its TLAST", k));
    end
    status_offer_cycle.delete();
    read_fmt_cycle.delete();
    read_tlast_cycle.delete();
    check(u_read_sink.violations == 0, $sformatf(
          "read stream held steady (%0d violations)", u_read_sink.violations));
    if (!secded_mode) check_held_slot(expect_held_after_reads, "after the reads");
    recovery_descs = 1'b0;
    check(u_status_sink.upper_nonzero == 0, "status record upper bits zero");
    if (saturate_mode) begin
      saturation_counts();
    end else if (!secded_mode) begin
      apb_expect(REG_STAT_READS, 32'hFFFF_FFFF, expect_stat_reads, "STAT_READS");
      apb_expect(REG_STAT_FAILED, 32'hFFFF_FFFF, expect_stat_failed, "STAT_FAILED");
      apb_expect(REG_STAT_ITERATIONS, 32'hFFFF_FFFF, expect_stat_iterations, "STAT_ITERATIONS");
      apb_expect(REG_STAT_TIMING_LOST, 32'hFFFF_FFFF, expect_stat_timing_lost, "STAT_TIMING_LOST");
      secded_quiet();
    end else begin
      secded_counts();
    end
    check_statistics("reads");
    check_interrupts("reads");
    u_read_sink.ready_percent = 70;
    u_status_sink.ready_percent = 70;
  endtask

  // Give a shadow word as the active copy holds it, rs_parity as min(rs_parity & ~1, 64)
  function automatic logic [31:0] active_word(int unsigned index, logic [31:0] word);
    logic [6:0] parity;
    active_word = word;
    if (index == 8) begin
      parity = word[14:8] & 7'h7E;
      active_word[14:8] = (parity > 7'd64) ? 7'd64 : parity;
    end
  endfunction

  // Compare STATUS.HELD with the model
  task automatic check_held_slot(input bit expected, input string name);
    logic [31:0] data;
    apb_read(REG_STATUS, data);
    check(((data & STATUS_HELD) != 0) == expected, $sformatf(
          "%s: STATUS.HELD %0d, expected %0d", name, (data & STATUS_HELD) != 0, expected));
  endtask

  // Soft reset while the host holds the read stream at beat 200 (DR-09)
  task automatic phase_soft_reset_read(input jh_tag_t first_tag);
    logic [31:0] data;
    int waited;
    $display("[tb] soft reset during a read packet");
    push_read_desc(read_count - 1);
    push_read_desc(read_count - 1);
    idle(L == 8 ? 4600 : 9200);
    u_read_sink.ready_percent = 100;
    @(negedge clk_i);
    adc_rise_clock = adc_clock + 1;
    @(negedge clk_i);
    raise_read_gate();
    repeat (read_gate[read_count-1]) @(negedge clk_i);
    rd_gate_i = 1'b0;

    // Stop the host at beat 200
    waited = 0;
    while (!(u_read_sink.current_beats == 200 && m_rd_tvalid_o) && waited < 60000) begin
      u_read_sink.hold = (u_read_sink.current_beats >= 200);
      @(negedge clk_i);
      waited++;
    end
    u_read_sink.hold = 1'b1;
    check(u_read_sink.current_beats == 200 && m_rd_tvalid_o, "read packet held at beat 200");
    idle(5);
    soft_reset();

    // First cycle after the pulse: release the host and read STATUS
    fork
      apb_read(REG_STATUS, data);
      begin
        @(negedge clk_i);
        u_read_sink.hold = 1'b0;
      end
    join
    check((data & STATUS_ARMED) == 0, "soft reset disarms the block");
    check((data & STATUS_HELD) == 0, "soft reset releases the held slot");
    wait_packets(1, 20000, "flushed packet");
    compare_packet(first_tag, read_count - 1, 1'b1, 0, "flushed read", "");
    if (u_status_sink.records.size() > 0) begin
      compare_status(
          u_status_sink.records.pop_front(), expected_status(
          first_tag, read_lba[read_count-1], jh_pset_id_t'(read_pset[read_count-1]), SC_FLUSHED),
          "flushed read");
    end
    idle(20);
    check(u_read_sink.packet_tag.size() == 0 && u_status_sink.records.size() == 0, "queued read discarded");
    apb_expect(REG_FLUSH_RANGE, 32'h8000_FFFF, {16'h8000, first_tag + 8'd1, first_tag + 8'd1},
               "FLUSH_RANGE names the discarded tag");
    apb_expect(REG_IRQ_STATUS, 32'h0000_0100, 32'h0000_0100, "EV_FLUSHED raised");
    apb_expect(REG_STATUS, STATUS_FLUSHING, 32'h0, "flush complete");
    expect_fmt(first_tag, OP_READ, SC_FLUSHED, "flushed read");
    check_statistics("soft reset read");
    check_interrupts("soft reset read");
    apb_write(REG_FLUSH_RANGE, FLUSH_VALID);
    u_formatter.clear();
    u_read_sink.ready_percent = 70;
    rearm();
  endtask

  // Soft reset in mid-packet and in mid-sector on the write side
  task automatic phase_soft_reset_write();
    $display("[tb] soft reset during writes");
    push_write_desc(0);
    send_packet(0, write_lba[0][LBA_TAG_W-1:0], 0, 299);
    soft_reset();
    @(negedge clk_i);
    check(!desc_ready_o, "no descriptor accepted while disarmed");
    // The owed packet is still taken and discarded
    send_packet(0, write_lba[0][LBA_TAG_W-1:0], 300, BEATS - 1);
    idle(20);
    apb_expect(REG_FLUSH_RANGE, 32'h8000_FFFF, 32'h8000_0000, "FLUSH_RANGE after a write flush");
    apb_write(REG_FLUSH_RANGE, FLUSH_VALID);
    rearm();

    // A fresh sector after the flush must not pair with the discarded packet
    write_sector(0, 8'd0, 1'b1);

    // Soft reset while the NRZ is going out
    push_write_desc(0);
    send_packet(0, write_lba[0][LBA_TAG_W-1:0], 0, BEATS - 1);
    idle(T_READY + 16);
    @(negedge clk_i);
    wr_gate_i = 1'b1;
    idle(1000);
    soft_reset();
    @(negedge clk_i);
    begin
      longint unsigned first_after;
      first_after = cycle;
      check(!nrz_enable_o, "nrz_enable_o low in the first cycle after the pulse");
      idle(20);
      check(!nrz_enable_o, "nrz_enable_o stays low after a soft reset with the gate high");
      wr_gate_i = 1'b0;
      if (enable_fall_cycle != first_after) begin
        $display("[tb] nrz_enable_o fell in cycle %0d, first cycle after the pulse is %0d",
                 enable_fall_cycle, first_after);
      end
    end
    check(u_formatter.results() == 0, "flushed write has no formatter result");
    apb_write(REG_FLUSH_RANGE, FLUSH_VALID);
    rearm();
  endtask

  // Hardware reset in mid-sector, then traffic from the first cycle
  task automatic phase_hardware_reset();
    $display("[tb] hardware reset during a write");
    push_write_desc(1);
    send_packet(1, write_lba[1][LBA_TAG_W-1:0], 0, BEATS - 1);
    idle(T_READY + 16);
    @(negedge clk_i);
    wr_gate_i = 1'b1;
    idle(500);
    hardware_reset(6);
    first_cycle_access(REG_CTRL, 32'h0, make_desc(OP_WRITE, write_lba[0], write_pset[0], 0, 0),
                       "hardware reset");
    apb_write(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE);
    write_sector(0, 8'd0, 1'b0);
  endtask

`include "top/tb_top_score.svh"
`include "top/tb_top_directed.svh"

  // Directed register checks once the scenario's traffic is done
  task automatic phase_scoreboard();
    $display("[tb] statistics, interrupts and commits");
    check_statistics("traffic done");
    check_interrupts("traffic done");
    flush_clear_race(0, 1'b1);
    flush_clear_race(1, 1'b0);
    gate_error_events();
    commit_directed();
    commit_clear_race();
    clear_statistics("end");
    commit_after_hardware_reset();
    check_statistics("end");
    check_interrupts("end");
  endtask

  initial begin
    drive_idle();
    rst_ni = 1'b0;
    u_read_sink.hold = 1'b0;
    adc_logging = 1'b0;
    // Keep the waveform away until the read phase places it
    wave_base_points = 64'sh4000_0000_0000_0000;

    // A directed check runs alone, on a case folder of its own
    if ($value$plusargs("directed=%s", directed_name)) begin
      if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case= directory");
      run_directed();
    end else begin
      run_case();
    end
  end

  task automatic run_case();
    load_case();
    u_adc.open_wave({case_dir, "/wave.bin"}, wave_points);
    secded_mode = $test$plusargs("secded");
    traffic_commit = run_writes && !secded_mode;
    saturate_mode = $test$plusargs("saturate");
    stop_after_reads = $test$plusargs("stop_after_reads");
    zone_mode = load_zones();
    read_hold_mode = load_read_hold();
    score_open();
    shadow_reset();
    track_psets = 1'b1;
    adc_log = $fopen({case_dir, "/adc.log"}, "w");
    adc_logging = 1'b1;

    $display("[tb] reset, first-cycle accesses");
    hardware_reset(5);
    // Without writes the first-cycle descriptor is the first read's own
    if (run_writes) begin
      first_cycle_access(REG_ID, {16'h4A48, 8'h01, 6'b0, 2'(BUILD_ID)}, make_desc(
                         OP_WRITE, write_lba[0], write_pset[0], 0, 0), "power-on reset");
    end else begin
      first_cycle_access(REG_ID, {16'h4A48, 8'h01, 6'b0, 2'(BUILD_ID)}, make_read_desc(0),
                         "power-on reset");
      first_read_desc_pushed = 1'b1;
    end

    phase_registers();
    if (run_writes) phase_writes();
    // A triage run can leave out the read phases with +skip_reads
    if (!$test$plusargs("skip_reads")) begin
      phase_reads();
      adc_logging = 1'b0;
      $fclose(adc_log);
      if (run_soft_reset_read && !stop_after_reads)
        phase_soft_reset_read(read_tag[read_count-1] + 8'd1);
    end else begin
      $display("[tb] read phases left out");
      adc_logging = 1'b0;
      $fclose(adc_log);
      // Flush the queued tags so the next phase starts from a rearm
      soft_reset();
      idle(20);
      apb_write(REG_FLUSH_RANGE, FLUSH_VALID);
      rearm();
    end
    if (stop_after_reads) begin
      $display("[tb] reset phases and directed register checks left out");
    end else begin
      if (run_writes) begin
        phase_soft_reset_write();
        phase_hardware_reset();
      end
      phase_scoreboard();
    end
    score_close();
    u_adc.close_wave();
    $display("[tb] done at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  endtask

endmodule
/* verilator coverage_on */
