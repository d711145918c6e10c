// SISO detector testbench

module tb_siso
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
);

  localparam int unsigned S = siso_lanes(BUILD);
  localparam int unsigned MAX_POSITIONS = 36864;
  localparam int unsigned MAX_CASES = 16;
  localparam int unsigned BUDGET = (BUILD == BUILD_LARGE) ? 1150 : 2300;
  localparam int unsigned WATCHDOG = 4 * BUDGET;
  localparam int unsigned FLUSH_QUIET = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  jh_pset_t psets[PSETS];
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  jh_siso_cmd_t cmd;
  logic done;
  logic read;
  jh_slot_t slot;
  jh_ctx_t llr_context;
  jh_index_t read_position;
  logic read_valid = 1'b0;
  logic [S-1:0][SUM_W-1:0] sample;
  logic [S-1:0][READ_COUNT_W-1:0] count;
  logic [S-1:0] asperity;
  logic [S-1:0] hard;
  logic [S-1:0][LS_W-1:0] prior;
  logic write;
  jh_index_t write_position;
  logic [S-1:0] write_hard;
  logic [S-1:0][LS_W-1:0] write_extrinsic;

  always #1 clk = ~clk;

  jh_siso #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .psets_i          (psets),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .done_o           (done),
      .read_o           (read),
      .slot_o           (slot),
      .context_o        (llr_context),
      .read_position_o  (read_position),
      .read_valid_i     (read_valid),
      .sample_i         (sample),
      .count_i          (count),
      .asperity_i       (asperity),
      .hard_i           (hard),
      .prior_i          (prior),
      .write_o          (write),
      .write_position_o (write_position),
      .write_hard_o     (write_hard),
      .write_extrinsic_o(write_extrinsic)
  );

  // Slot contents of the buffer model
  int positions;
  int blocks;
  int in_sample[MAX_POSITIONS];
  int in_count[MAX_POSITIONS];
  int in_asperity[MAX_POSITIONS];
  int in_hard[MAX_POSITIONS];
  int in_prior[MAX_POSITIONS];
  int expect_hard[MAX_POSITIONS];
  int expect_extrinsic[MAX_POSITIONS];
  int got_hard[MAX_POSITIONS];
  int got_extrinsic[MAX_POSITIONS];
  int write_count[MAX_POSITIONS];
  int iteration;
  int pset_index;
  int slot_index;
  int context_index;
  int flush_at;

  int passed = 0;
  int failed = 0;
  int reports = 0;
  longint cycle = 0;
  int done_count = 0;
  longint accept_seen = 0;
  longint done_seen = 0;
  int stray_count = 0;
  bit running = 1'b0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (reports < 20) begin
        $display("FAIL: %s", what);
        reports++;
      end
    end
  endfunction

  // Fill every parameter set with noise so that a wrong selection shows
  task automatic scramble_psets();
    for (int set = 0; set < PSETS; set++) begin
      psets[set] = jh_pset_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
    end
  endtask

  task automatic load_case(string path);
    int file;
    int value;
    jh_pset_t pset;
    file = $fopen({path, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/config.txt", path);
    void'($fscanf(
        file,
        "%d %d %d %d %d %d %d",
        iteration,
        pset_index,
        slot_index,
        context_index,
        flush_at,
        positions,
        blocks
    ));
    scramble_psets();
    pset = psets[pset_index];
    for (int tap = 0; tap < TARGET_TAPS; tap++) begin
      void'($fscanf(file, "%d", value));
      pset.target[tap] = TARGET_W'(value);
    end
    void'($fscanf(file, "%d", value));
    pset.event_enable = EVENT_FILTERS'(value);
    for (int e = 0; e < EVENT_FILTERS; e++) begin
      void'($fscanf(file, "%d", value));
      pset.event_bias[e] = 4'(value);
    end
    void'($fscanf(file, "%d", value));
    pset.long_filter_off = ITER_W'(value);
    void'($fscanf(file, "%d", value));
    pset.mark_primary = MARK_MAX'(value);
    void'($fscanf(file, "%d", value));
    pset.mark_secondary = MARK_MAX'(value);
    void'($fscanf(file, "%d", value));
    pset.mark_len = MARK_LEN_W'(value);
    void'($fscanf(file, "%d", value));
    pset.secondary_offset = jh_index_t'(value);
    void'($fscanf(file, "%d", value));
    pset.rs_parity = RS_PARITY_W'(value);
    psets[pset_index] = pset;
    $fclose(file);
    if (positions > MAX_POSITIONS || blocks * S > MAX_POSITIONS) $fatal(1, "case too long");
    file = $fopen({path, "/input.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/input.txt", path);
    for (int q = 0; q < positions; q++) begin
      void'($fscanf(file, "%d %d %d %d %d", in_sample[q], in_count[q], in_asperity[q], in_hard[q],
                    in_prior[q]));
    end
    $fclose(file);
    file = $fopen({path, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/expect.txt", path);
    for (int q = 0; q < blocks * S; q++) begin
      void'($fscanf(file, "%d %d", expect_hard[q], expect_extrinsic[q]));
    end
    $fclose(file);
    $display("[tb] case %s: iteration %0d, %0d positions, %0d blocks of %0d, flush at %0d", path,
             iteration, positions, blocks, S, flush_at);
  endtask

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  // Answer block reads two clocks later
  logic [1:0] read_pipe = '0;
  jh_index_t read_position_pipe[2];

  always @(posedge clk) begin
    read_pipe <= {read_pipe[0], read};
    read_position_pipe[0] <= read_position;
    read_position_pipe[1] <= read_position_pipe[0];
    read_valid <= read_pipe[0];
    if (read) begin
      if (running) begin
        check(slot == jh_slot_t'(slot_index) && llr_context == jh_ctx_t'(context_index), $sformatf(
              "read of slot %0d context %0d", slot, llr_context));
        check(read_position % S == 0 && int'(read_position) < blocks * S, $sformatf(
              "read at position %0d", read_position));
      end else begin
        stray_count++;
      end
    end
    for (int lane = 0; lane < S; lane++) begin
      int q;
      q = int'(read_position_pipe[0]) + lane;
      if (read_pipe[0] && q < positions) begin
        sample[lane]   <= SUM_W'(in_sample[q]);
        count[lane]    <= READ_COUNT_W'(in_count[q]);
        asperity[lane] <= 1'(in_asperity[q]);
        hard[lane]     <= 1'(in_hard[q]);
        prior[lane]    <= LS_W'(in_prior[q]);
      end else begin
        sample[lane]   <= SUM_W'($urandom);
        count[lane]    <= READ_COUNT_W'($urandom);
        asperity[lane] <= 1'($urandom);
        hard[lane]     <= 1'($urandom);
        prior[lane]    <= LS_W'($urandom);
      end
    end
  end

  // Record block writes
  always @(posedge clk) begin
    if (write) begin
      if (running && int'(write_position) % S == 0 && int'(write_position) < blocks * S) begin
        for (int lane = 0; lane < S; lane++) begin
          int q;
          q = int'(write_position) + lane;
          got_hard[q] = int'(write_hard[lane]);
          got_extrinsic[q] = int'($signed(write_extrinsic[lane]));
          write_count[q]++;
        end
      end else begin
        stray_count++;
      end
    end
    if (done) begin
      done_count++;
      done_seen = cycle;
    end
    if (cmd_valid && cmd_ready) begin
      accept_seen = cycle;
    end
  end

  // Run one pass and compare every block
  task automatic run_pass(string path);
    longint accept_cycle;
    longint done_cycle;
    int bad;
    for (int q = 0; q < blocks * S; q++) begin
      write_count[q] = 0;
    end
    done_count      = 0;
    stray_count     = 0;
    running         = 1'b1;
    cmd.slot        = jh_slot_t'(slot_index);
    cmd.llr_context = jh_ctx_t'(context_index);
    cmd.pset        = jh_pset_id_t'(pset_index);
    cmd.iteration   = jh_iter_t'(iteration);
    cmd_valid <= 1'b1;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    accept_cycle = cycle;
    cmd_valid <= 1'b0;
    cmd       <= jh_siso_cmd_t'($urandom);
    while (done_count == 0 && cycle - accept_cycle < WATCHDOG) @(posedge clk);
    if (done_count == 0) $fatal(1, "watchdog: no done after %0d clocks", WATCHDOG);
    accept_cycle = accept_seen;
    done_cycle   = done_seen;
    repeat (8) @(posedge clk);
    running = 1'b0;
    $display("[tb] %s: pass took %0d clocks (budget %0d)", path, done_cycle - accept_cycle, BUDGET);
    check(done_cycle - accept_cycle <= BUDGET - 1, "pass within its padded length");
    check(done_count == 1, $sformatf("%0d done pulses", done_count));
    check(stray_count == 0, $sformatf("%0d reads or writes outside the pass", stray_count));
    bad = 0;
    for (int q = 0; q < blocks * S; q++) begin
      if (write_count[q] != 1) bad++;
    end
    check(bad == 0, $sformatf("%0d positions not written exactly once", bad));
    for (int block = 0; block < blocks; block++) begin
      bad = 0;
      for (int lane = 0; lane < S; lane++) begin
        int q;
        q = block * S + lane;
        if (got_hard[q] != expect_hard[q] || got_extrinsic[q] != expect_extrinsic[q]) begin
          if (bad == 0 && reports < 20) begin
            $display("  position %0d: hard %0d L_s %0d, expected %0d %0d", q, got_hard[q],
                     got_extrinsic[q], expect_hard[q], expect_extrinsic[q]);
          end
          bad++;
        end
      end
      check(bad == 0, $sformatf("block %0d has %0d wrong positions", block, bad));
    end
  endtask

  // Abandon a pass partway and check the unit goes quiet
  task automatic flush_pass();
    cmd.slot        = jh_slot_t'(slot_index);
    cmd.llr_context = jh_ctx_t'(context_index);
    cmd.pset        = jh_pset_id_t'(pset_index);
    cmd.iteration   = jh_iter_t'(iteration);
    cmd_valid <= 1'b1;
    running = 1'b1;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    repeat (flush_at) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    running = 1'b0;
    @(posedge clk);
    done_count  = 0;
    stray_count = 0;
    repeat (FLUSH_QUIET) @(posedge clk);
    check(done_count == 0 && stray_count == 0 && cmd_ready, $sformatf(
          "flush at %0d left %0d done pulses and %0d accesses", flush_at, done_count, stray_count));
    $display("[tb] flushed %0d clocks into the pass, quiet for %0d clocks after", flush_at,
             FLUSH_QUIET);

    // Reset in the middle of a pass, then start the next one right after
    cmd_valid <= 1'b1;
    running = 1'b1;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    repeat (flush_at / 2) @(posedge clk);
    rst_n <= 1'b0;
    running = 1'b0;
    repeat (3) @(posedge clk);
    done_count  = 0;
    stray_count = 0;
    check(!cmd_ready && !read && !write && !done, "outputs idle in reset");
    rst_n <= 1'b1;
    $display("[tb] reset %0d clocks into a pass", flush_at / 2);
  endtask

  initial begin
    string list;
    string cases[MAX_CASES];
    int case_count;
    int file;
    if (!$value$plusargs("list=%s", list)) $fatal(1, "no +list= given");
    file = $fopen(list, "r");
    if (file == 0) $fatal(1, "cannot open %s", list);
    case_count = 0;
    while (case_count < MAX_CASES && $fscanf(
        file, "%s", cases[case_count]
    ) == 1) begin
      case_count++;
    end
    $fclose(file);
    scramble_psets();
    cmd = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int index = 0; index < case_count; index++) begin
      load_case(cases[index]);
      if (flush_at >= 0) begin
        flush_pass();
      end
      run_pass(cases[index]);
      $display("[tb] after case %0d: %0d passed, %0d failed so far", index, passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "SISO checks failed");
    $finish;
  end

endmodule
