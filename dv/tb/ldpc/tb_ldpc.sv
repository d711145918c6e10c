// Decoder unit testbench

module tb_ldpc;
  import jh_pkg::*;

  parameter int unsigned BUILD_SEL = 0;
  parameter int unsigned PASS_BUDGET = 520;

  localparam jh_build_e BUILD = jh_build_e'(BUILD_SEL);
  localparam int unsigned R = dec_rows(BUILD);
  localparam int unsigned Z = jh_code_main_pkg::Z;
  localparam int unsigned NB = jh_code_main_pkg::NB;
  localparam int unsigned HALVES = Z / R;
  localparam int unsigned BITS = Z * NB;
  localparam int unsigned KB = jh_code_main_pkg::KB;
  localparam int unsigned ENTRY_GROUPS = KB + 11;
  localparam int unsigned MAX_COMMANDS = 48;
  localparam int unsigned MAX_IMAGES = 16;
  localparam int unsigned MAX_OVERRIDES = 16384;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned ASPERITY_BIT = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = ~clk;

  // Device under test
  jh_pset_t                                  psets             [PSETS];
  logic                                      cmd_valid = 1'b0;
  logic                                      cmd_ready;
  jh_dec_cmd_t                               cmd = '0;
  logic                                      done;
  jh_dec_result_t                            result;
  logic                                      read;
  logic                                      ls_read;
  jh_ctx_t                                   read_context;
  jh_index_t                                 read_column;
  logic                                      read_valid;
  logic           [         R-1:0][LS_W-1:0] extrinsic;
  logic           [         R-1:0][LD_W-1:0] message_sum;
  logic           [         R-1:0]           asperity;
  logic                                      write;
  jh_index_t                                 write_column;
  logic           [         R-1:0][LD_W-1:0] write_message_sum;
  logic                                      entry_write;
  jh_entry_t                                 entry;
  jh_index_t                                 entry_index;
  logic           [GROUP_BITS-1:0]           entry_word;

  jh_ldpc #(
      .BUILD(BUILD)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .psets_i            (psets),
      .cmd_valid_i        (cmd_valid),
      .cmd_ready_o        (cmd_ready),
      .cmd_i              (cmd),
      .done_o             (done),
      .result_o           (result),
      .read_o             (read),
      .ls_read_o          (ls_read),
      .context_o          (read_context),
      .read_column_o      (read_column),
      .read_valid_i       (read_valid),
      .extrinsic_i        (extrinsic),
      .message_sum_i      (message_sum),
      .asperity_i         (asperity),
      .write_o            (write),
      .write_column_o     (write_column),
      .write_message_sum_o(write_message_sum),
      .entry_write_o      (entry_write),
      .entry_o            (entry),
      .entry_index_o      (entry_index),
      .entry_word_o       (entry_word)
  );

  // Scenario files
  logic        [          31:0] commands          [               MAX_COMMANDS];
  logic        [          31:0] expected          [               MAX_COMMANDS];
  logic        [           7:0] images            [          MAX_IMAGES * BITS];
  logic        [           7:0] expected_sums     [        MAX_COMMANDS * BITS];
  logic        [GROUP_BITS-1:0] expected_groups   [MAX_COMMANDS * ENTRY_GROUPS];
  logic        [          31:0] pset_words        [                      PSETS];
  logic        [          31:0] overrides         [              MAX_OVERRIDES];
  int unsigned                  command_count;
  int unsigned                  override_count;
  int                           out_file;

  // Buffer model of the decoder port
  logic        [           7:0] extrinsic_mem     [                   CONTEXTS] [BITS];
  logic        [           7:0] sum_mem           [                   CONTEXTS] [BITS];
  jh_ctx_t                      active_context;
  logic        [           1:0] read_pipe;
  logic        [           1:0] ls_read_pipe;
  logic        [R-1:0][LS_W-1:0] noise;
  jh_ctx_t                      read_context_pipe [                          2];
  jh_index_t                    read_column_pipe  [                          2];
  int unsigned                  column_writes;
  int unsigned                  ls_reads;
  int unsigned                  read_clashes;
  int unsigned                  ls_half_reads     [             NB * HALVES];
  int unsigned                  entry_writes;
  int unsigned                  entry_errors;
  int unsigned                  group_writes      [               ENTRY_GROUPS];
  logic        [GROUP_BITS-1:0] group_words       [               ENTRY_GROUPS];
  int unsigned                  last_column_cycle;
  int unsigned                  last_info_cycle;
  int unsigned                  done_count;

  // Drop the answers in flight on a flush, as the sample buffer does
  always_ff @(posedge clk) begin
    read_pipe            <= flush ? '0 : {read_pipe[0], read};
    ls_read_pipe         <= {ls_read_pipe[0], ls_read};
    for (int unsigned row = 0; row < R; row++) begin
      noise[row] <= LS_W'($urandom);
    end
    read_context_pipe[0] <= read_context;
    read_context_pipe[1] <= read_context_pipe[0];
    read_column_pipe[0]  <= read_column;
    read_column_pipe[1]  <= read_column_pipe[0];
  end

  assign read_valid = read_pipe[1];

  // L_s answers both reads and carries noise in every other clock
  always_comb begin
    for (int unsigned row = 0; row < R; row++) begin
      int unsigned bit_index;
      bit_index = int'(read_column_pipe[1]) * R + row;
      extrinsic[row] = (read_pipe[1] || ls_read_pipe[1]) ?
          extrinsic_mem[read_context_pipe[1]][bit_index][LS_W-1:0] : noise[row];
      asperity[row] = extrinsic_mem[read_context_pipe[1]][bit_index][ASPERITY_BIT];
      message_sum[row] = sum_mem[read_context_pipe[1]][bit_index];
    end
  end

  always @(posedge clk) begin
    if (ls_read) begin
      ls_reads++;
      if (read_column < jh_index_t'(NB * HALVES)) begin
        ls_half_reads[read_column]++;
      end
    end
    if (read && ls_read) begin
      read_clashes++;
    end
    if (write) begin
      for (int unsigned row = 0; row < R; row++) begin
        sum_mem[active_context][int'(write_column)*R+row] = write_message_sum[row];
      end
      column_writes++;
      last_column_cycle = cycles;
    end
    if (entry_write) begin
      if (entry != cmd.entry || entry_index >= jh_index_t'(ENTRY_GROUPS)) begin
        entry_errors++;
      end else begin
        group_writes[entry_index]++;
        group_words[entry_index] = entry_word;
        if (entry_index < jh_index_t'(KB)) begin
          last_info_cycle = cycles;
        end
      end
      entry_writes++;
    end
    if (done) begin
      done_count++;
    end
  end

  // Checks and counts
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycles = 0;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic logic [31:0] fold(logic [31:0] hash, logic [31:0] value);
    return (hash * 32'd16777619) ^ value;
  endfunction

  // Run one command of the scenario
  task automatic run_command(input int unsigned number);
    logic        [31:0] word;
    logic        [31:0] want;
    int unsigned        image;
    int unsigned        start;
    int unsigned        clocks;
    int unsigned        result_clocks;
    int unsigned        mismatches;
    int unsigned        stalls;
    int unsigned        group_errors;
    int unsigned        ls_unread;
    int unsigned        map_flags;
    logic        [31:0] sum_hash;
    logic               abort;
    int unsigned        abort_delay;
    word = commands[number];
    want = expected[number];
    image = int'(word[15:8]);
    abort = word[16];
    abort_delay = int'(word[31:17]);

    // Load the extrinsic image and scramble L_d before a first pass
    active_context = jh_ctx_t'(word[0]);
    for (int unsigned index = 0; index < BITS; index++) begin
      extrinsic_mem[active_context][index] = images[image*BITS+index];
      if (word[1]) begin
        sum_mem[active_context][index] = 8'($urandom);
      end
    end

    // Force the listed L_d values of this command into the buffer
    for (int unsigned index = 0; index < override_count; index++) begin
      if (int'(overrides[index][31:24]) == number) begin
        sum_mem[active_context][overrides[index][15:0]] = overrides[index][23:16];
      end
    end
    column_writes = 0;
    ls_reads = 0;
    read_clashes = 0;
    for (int unsigned column = 0; column < NB * HALVES; column++) begin
      ls_half_reads[column] = 0;
    end
    entry_writes = 0;
    entry_errors = 0;
    done_count = 0;
    last_column_cycle = 0;
    last_info_cycle = 0;
    for (int unsigned group = 0; group < ENTRY_GROUPS; group++) begin
      group_writes[group] = 0;
    end

    // Drive on the falling edge to stay clear of the sampling edge
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd.llr_context = jh_ctx_t'(word[0]);
    cmd.first = word[1];
    cmd.final_pass = word[2];
    cmd.pset = jh_pset_id_t'(word[4:3]);
    cmd.entry = jh_entry_t'(word[7:5]);
    cmd.iteration = jh_iter_t'(number);
    while (!cmd_ready) @(negedge clk);
    @(posedge clk);
    start = cycles;
    @(negedge clk);
    cmd_valid = 1'b0;

    if (abort) begin
      repeat (abort_delay) @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      repeat (PASS_BUDGET) @(negedge clk);
      check(done_count == 0, $sformatf("command %0d: no done after flush", number));
      check(cmd_ready, $sformatf("command %0d: idle after flush", number));
      check(entry_errors == 0, $sformatf("command %0d: stray entry write", number));
      $display("[tb] command %0d flushed after %0d clocks", number, abort_delay);
      $fwrite(out_file, "command %0d flushed\n", number);
      return;
    end

    // The result is known when the count ends, the map follows
    result_clocks = 0;
    do begin
      @(negedge clk);
      if (dut.u_core.count_done) begin
        result_clocks = cycles - start + 2;
      end
    end while (!done);
    clocks = cycles - start;
    stalls = int'(dut.u_core.stalls_o);
    repeat (4) @(negedge clk);

    // Compare the pass result and every message sum
    check(
        result.converged == want[11] && result.unsatisfied == want[10:0] &&
          result.stalled == want[13],
        $sformatf(
        "command %0d: converged %0d unsatisfied %0d stalled %0d, expected %0d %0d %0d",
        number,
        result.converged,
        result.unsatisfied,
        result.stalled,
        want[11],
        want[10:0],
        want[13]
        ));
    check(done_count == 1, $sformatf("command %0d: %0d done pulses", number, done_count));
    check(column_writes == NB * HALVES, $sformatf(
          "command %0d: %0d column writes", number, column_writes));
    ls_unread = 0;
    for (int unsigned column = 0; column < NB * HALVES; column++) begin
      if (ls_half_reads[column] != 1) begin
        ls_unread++;
      end
    end
    check(ls_reads == NB * HALVES && ls_unread == 0, $sformatf(
          "command %0d: %0d L_s reads, %0d column halves not read exactly once", number, ls_reads,
          ls_unread));
    check(read_clashes == 0, $sformatf(
          "command %0d: %0d clocks with both buffer reads", number, read_clashes));
    mismatches = 0;
    sum_hash   = 32'h811c9dc5;
    for (int unsigned index = 0; index < BITS; index++) begin
      if (sum_mem[active_context][index] != expected_sums[number*BITS+index]) begin
        if (mismatches < 4) begin
          $display("  L_d of bit %0d is %0d, expected %0d", index,
                   $signed(sum_mem[active_context][index]), $signed(
                                                                expected_sums[number*BITS+index]));
        end
        mismatches++;
      end
      sum_hash = fold(sum_hash, 32'(sum_mem[active_context][index]));
    end
    check(mismatches == 0, $sformatf("command %0d: %0d L_d mismatches", number, mismatches));

    // Every info column and map group exactly once, with its expected bits
    group_errors = 0;
    map_flags = 0;
    for (int unsigned group = 0; group < ENTRY_GROUPS; group++) begin
      if (group_writes[group] != 1 ||
          group_words[group] != expected_groups[number*ENTRY_GROUPS+group]) begin
        if (group_errors < 4) begin
          $display(
              "  entry group %0d written %0d times, bits %0s", group, group_writes[group],
              group_writes[group] == 0 ? "missing" : (group_words[group] == expected_groups[number*ENTRY_GROUPS+group] ? "match" : "differ"));
        end
        group_errors++;
      end
      if (group >= KB) begin
        map_flags += $countones(group_words[group]);
      end
    end
    check(entry_errors == 0 && group_errors == 0 && entry_writes == ENTRY_GROUPS, $sformatf(
          "command %0d: %0d entry writes, %0d to the wrong entry, %0d groups wrong",
          number,
          entry_writes,
          entry_errors,
          group_errors
          ));
    check(last_info_cycle <= last_column_cycle + 2, $sformatf(
          "command %0d: info bits written after the pass", number));
    check(clocks < PASS_BUDGET, $sformatf(
          "command %0d: pass took %0d clocks, limit %0d", number, clocks, PASS_BUDGET - 1));

    $display(
        "[tb] command %0d context %0d first %0d: converged %0d stalled %0d unsatisfied %0d, %0d erasures, result at %0d, done at %0d clocks, %0d stalls",
        number, word[0], word[1], result.converged, result.stalled, result.unsatisfied, map_flags,
        result_clocks, clocks, stalls);
    $fwrite(
        out_file,
        "command %0d converged %0d stalled %0d unsatisfied %0d sums %08x erasures %0d clocks %0d %0d stalls %0d\n",
        number, result.converged, result.stalled, result.unsatisfied, sum_hash, map_flags,
        result_clocks, clocks, stalls);
  endtask

  initial begin
    string folder;
    string out_name;
    if (!$value$plusargs("cases=%s", folder)) begin
      $display("FAIL: no +cases folder");
      $display("0 passed, 1 failed");
      $fatal(1, "no cases");
    end
    if (!$value$plusargs("out=%s", out_name)) begin
      out_name = {folder, "/observed.txt"};
    end
    $readmemh({folder, "/commands.hex"}, commands);
    $readmemh({folder, "/expected.hex"}, expected);
    $readmemh({folder, "/images.hex"}, images);
    $readmemh({folder, "/sums.hex"}, expected_sums);
    $readmemh({folder, "/entry.hex"}, expected_groups);
    $readmemh({folder, "/psets.hex"}, pset_words);
    if (!$value$plusargs("commands=%d", command_count)) begin
      command_count = 0;
    end
    if (!$value$plusargs("overrides=%d", override_count)) begin
      override_count = 0;
    end
    if (override_count > MAX_OVERRIDES) begin
      $display("FAIL: %0d overrides, at most %0d", override_count, MAX_OVERRIDES);
      $display("0 passed, 1 failed");
      $fatal(1, "overrides");
    end
    if (override_count != 0) begin
      $readmemh({folder, "/overrides.hex"}, overrides);
    end
    out_file = $fopen(out_name, "w");

    // Give each parameter set its own decoder and erasure fields
    for (int unsigned index = 0; index < PSETS; index++) begin
      psets[index] = '0;
      psets[index].min_sum_offset = pset_words[index][2:0];
      psets[index].stall_iterations = pset_words[index][6:3];
      psets[index].rs_parity = pset_words[index][13:7];
      psets[index].erase_policy = jh_erase_policy_e'(pset_words[index][15:14]);
      psets[index].erase_cap = pset_words[index][22:16];
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    $display("[tb] build %0d, %0d rows a clock, %0d commands", BUILD_SEL, R, command_count);
    for (int unsigned number = 0; number < command_count; number++) begin
      run_command(number);
    end

    $fclose(out_file);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "decoder test failed");
    end
    $finish;
  end

endmodule
