// Register block testbench

`timescale 1ns / 1ps

module tb_regs
  import jh_pkg::*;
#(
    parameter int unsigned BUILD_ID = 0
);

  localparam time PERIOD = 10ns;
  localparam time SAMPLE = 4ns;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned FIELD_COUNT = 62;

  // Table line kinds and access codes written by test_regs.py
  localparam int LINE_REGISTER = 1;
  localparam int LINE_UNMAPPED = 2;
  localparam int LINE_FIELD = 3;
  localparam int LINE_MISALIGNED = 4;
  localparam int LINE_PARITY = 5;
  localparam int ACCESS_RO = 0;
  localparam int ACCESS_ACTIVE = 8;

  // Documented offsets and bits
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h00C;
  localparam logic [11:0] IRQ_ENABLE = 12'h010;
  localparam logic [11:0] FLUSH_RANGE = 12'h014;
  localparam logic [11:0] COMMIT = 12'h018;
  localparam logic [11:0] STAT_BASE = 12'h020;
  localparam int unsigned COUNTERS = 8;
  localparam logic [31:0] IRQ_ALL = 32'h1FFFF;
  localparam logic [11:0] SHADOW_BASE = 12'h200;
  localparam logic [11:0] ACTIVE_BASE = 12'h400;
  localparam int unsigned STRIDE = 'h80;
  localparam int unsigned SET_WORDS = 19;
  localparam int unsigned PARITY_WORD = 8;
  localparam int unsigned PARITY_LOW = 8;
  localparam int unsigned PARITY_LANE = 1;
  localparam logic [31:0] PARITY_MASK = 32'h7F << PARITY_LOW;
  localparam logic [31:0] PARITY_MAX = 32'd64;
  localparam logic [31:0] CTRL_READ_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_WRITE_ENABLE = 32'h2;
  localparam logic [31:0] CTRL_SOFT_RESET = 32'h4;
  localparam logic [31:0] CTRL_REARM = 32'h8;
  localparam logic [31:0] CTRL_RELEASE_HELD = 32'h10;
  localparam logic [31:0] STATUS_BUSY = 32'h1;
  localparam logic [31:0] STATUS_ARMED = 32'h2;
  localparam logic [31:0] STATUS_HELD = 32'h4;
  localparam logic [31:0] STATUS_FLUSHING = 32'h8;
  localparam int unsigned IRQ_COMMIT_DONE = 15;
  localparam int unsigned IRQ_FLUSHED = 8;
  localparam int unsigned IRQ_GATE_ERROR = 11;
  localparam logic [EVENTS-1:0] UNIT_EVENTS = EVENTS'((1 << EV_FLUSHED) |
      (1 << EV_SECDED_SINGLE) | (1 << EV_SECDED_DOUBLE) | (1 << EV_GATE_ERROR));

  logic rst_n_raw;
  bit   apb_in_use = 1'b0;

  `include "regs/tb_regs_dut.svh"

  // Expected map from the table file
  int unsigned                      reg_offset        [          $];
  int unsigned                      reg_access        [          $];
  logic            [          31:0] reg_reset         [          $];
  logic            [          31:0] reg_mask          [          $];
  int unsigned                      unmapped          [          $];
  int unsigned                      misaligned        [          $];
  int unsigned                      parity_written    [          $];
  int unsigned                      parity_expected   [          $];
  int unsigned                      field_word        [FIELD_COUNT];
  int unsigned                      field_low         [FIELD_COUNT];
  int unsigned                      field_width       [FIELD_COUNT];
  logic            [          31:0] field_reset       [FIELD_COUNT];
  logic            [          31:0] set_reset         [  SET_WORDS];
  logic            [          31:0] set_mask          [  SET_WORDS];

  int unsigned                      passed;
  int unsigned                      failed;
  longint unsigned                  cycle;
  int unsigned                      soft_reset_pulses;
  int unsigned                      rearm_pulses;
  int unsigned                      release_pulses;

  jh_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n_raw),
      .rst_no(rst_n)
  );

  tb_apb_master #(
      .READY_LIMIT(WATCHDOG)
  ) u_apb (
      .clk_i  (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .in_use (apb_in_use),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  // Count cycles and command pulses
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ctrl.soft_reset) begin
      soft_reset_pulses <= soft_reset_pulses + 1;
    end
    if (ctrl.rearm) begin
      rearm_pulses <= rearm_pulses + 1;
    end
    if (ctrl.release_held) begin
      release_pulses <= release_pulses + 1;
    end
    if (cycle > WATCHDOG) begin
      $display("watchdog: no progress after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Record one check
  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  task automatic check_value(input logic [31:0] actual, input logic [31:0] expected,
                             input string what);
    check(actual === expected, $sformatf("%s: got %08h, expected %08h", what, actual, expected));
  endtask

  // Read the expected map
  task automatic load_table(input string path);
    int handle;
    int count;
    int unsigned kind, first, second, third, fourth, fifth;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL cannot open table %s", path);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "no table");
    end
    while (!$feof(
        handle
    )) begin
      count = $fscanf(handle, "%h %h %h %h %h %h\n", kind, first, second, third, fourth, fifth);
      if (count != 6) begin
        break;
      end
      case (kind)
        LINE_REGISTER: begin
          reg_offset.push_back(first);
          reg_access.push_back(second);
          reg_reset.push_back(third);
          reg_mask.push_back(fourth);
        end
        LINE_UNMAPPED: unmapped.push_back(first);
        LINE_MISALIGNED: misaligned.push_back(first);
        LINE_PARITY: begin
          parity_written.push_back(first);
          parity_expected.push_back(second);
        end
        LINE_FIELD: begin
          field_word[first]  = second;
          field_low[first]   = third;
          field_width[first] = fourth;
          field_reset[first] = fifth;
        end
        default: check(1'b0, $sformatf("unknown table line kind %0d", kind));
      endcase
    end
    $fclose(handle);
    foreach (set_reset[word]) begin
      set_reset[word] = '0;
      set_mask[word]  = '0;
    end
    for (int index = 0; index < FIELD_COUNT; index++) begin
      set_reset[field_word[index]] |= field_reset[index] << field_low[index];
      set_mask[field_word[index]] |= ((32'h1 << field_width[index]) - 1) << field_low[index];
    end
    $display("[table] %0d registers, %0d unmapped, %0d misaligned, %0d fields", reg_offset.size(),
             unmapped.size(), misaligned.size(), FIELD_COUNT);
  endtask

  // Apply the documented rs_parity rule to the words of a committed set
  typedef logic [31:0] set_words_t[SET_WORDS];

  function automatic set_words_t committed_words(input logic [31:0] words[SET_WORDS]);
    set_words_t  result;
    logic [31:0] parity;
    result = words;
    parity = ((words[PARITY_WORD] & PARITY_MASK) >> PARITY_LOW) & ~32'h1;
    if (parity > PARITY_MAX) begin
      parity = PARITY_MAX;
    end
    result[PARITY_WORD] = (words[PARITY_WORD] & ~PARITY_MASK) | (parity << PARITY_LOW);
    return result;
  endfunction

  // Field of a set by its documented index
  function automatic logic [31:0] field_of(jh_pset_t set, int index);
    case (index)
      0: return 32'(set.preamble_bits);
      1: return 32'(set.split_preamble_bits);
      2: return 32'(set.postamble_bits);
      3: return 32'(set.mark_primary);
      4: return 32'(set.mark_len);
      5: return 32'(set.mark_secondary);
      6: return 32'(set.mark_tolerance);
      7: return 32'(set.secondary_offset);
      8: return 32'(set.search_window);
      9, 10, 11, 12, 13: return 32'(set.target[index-9]);
      14: return 32'(set.lms_shift);
      15: return 32'(set.gain_shift);
      16: return 32'(set.baseline_shift);
      17: return 32'(set.plant_delay);
      18: return 32'(set.ta_threshold);
      19: return 32'(set.ta_hold);
      20: return 32'(set.timing_kp_acq);
      21: return 32'(set.timing_ki_acq);
      22: return 32'(set.timing_kp_track);
      23: return 32'(set.timing_ki_track);
      24: return 32'(set.ta_run);
      25: return 32'($unsigned(set.vit_a));
      26: return 32'($unsigned(set.vit_b));
      27: return 32'(set.long_filter_off);
      28: return 32'(set.min_sum_offset);
      29: return 32'(set.max_iterations);
      30: return 32'(set.stall_iterations);
      31: return 32'(set.event_enable);
      32: return 32'(set.rs_parity);
      33: return 32'(set.erase_policy);
      34: return 32'(set.erase_cap);
      59: return 32'(set.timing_freq_limit);
      60: return 32'(set.timing_lock_threshold);
      61: return 32'(set.timing_lock_window);
      default: begin
        if (index < 43) begin
          return 32'(set.event_bias[index-35]);
        end
        return 32'(set.fir_init[index-43]);
      end
    endcase
  endfunction

  // Compare the fields of one set value with its documented words
  task automatic check_value_fields(input jh_pset_t value, input int set,
                                    input logic [31:0] words[SET_WORDS], input string what);
    int mismatches;
    logic [31:0] expected;
    mismatches = 0;
    for (int index = 0; index < FIELD_COUNT; index++) begin
      expected = (words[field_word[index]] >> field_low[index]) &
          ((32'h1 << field_width[index]) - 1);
      if (field_of(value, index) !== expected) begin
        mismatches++;
        $display("  set %0d field %0d: got %0h, expected %0h", set, index, field_of(value, index),
                 expected);
      end
    end
    check(mismatches == 0, $sformatf("%s: set %0d fields", what, set));
  endtask

  task automatic check_set_fields(input int set, input logic [31:0] words[SET_WORDS],
                                  input string what);
    check_value_fields(psets[set], set, words, what);
  endtask

  // APB transfers
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    bit ready;
    u_apb.access(write, address, data, strobe, read_data, error, ready);
    if (!ready) check(1'b0, $sformatf("access %03h completes", address));
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused_data;
    logic error;
    apb_access(1'b1, address, data, strobe, unused_data, error);
    check(error === expect_error, $sformatf("write %03h pslverr %b", address, error));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic error;
    apb_access(1'b0, address, '0, 4'h0, data, error);
    check(error === expect_error, $sformatf("read %03h pslverr %b", address, error));
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    apb_read(address, data);
    check_value(data, expected, what);
  endtask

  // Pulse inputs for one clock
  task automatic pulse_events(input logic [EVENTS-1:0] mask);
    @(negedge clk);
    events = mask;
    @(negedge clk);
    events = '0;
  endtask

  task automatic hardware_reset();
    @(negedge clk);
    rst_n_raw = 1'b0;
    repeat (3) @(negedge clk);
    rst_n_raw = 1'b1;
    wait (rst_n === 1'b1);
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    logic [31:0] data;
    for (int index = 0; index < reg_offset.size(); index++) begin
      apb_read(12'(reg_offset[index]), data);
      check_value(data, reg_reset[index], $sformatf("reset value of %03h", reg_offset[index]));
    end
    for (int set = 0; set < PSETS; set++) begin
      check_set_fields(set, set_reset, "reset outputs");
    end

    // Call each set's reset function at run time too. Its only other use is a constant
    // that Verilator folds while elaborating, which leaves the function's lines uncounted.
    check_value_fields(dut.g_pset[0].u_pset.reset_value(), 0, set_reset, "reset function");
    check_value_fields(dut.g_pset[1].u_pset.reset_value(), 1, set_reset, "reset function");
    check_value_fields(dut.g_pset[2].u_pset.reset_value(), 2, set_reset, "reset function");
    check_value_fields(dut.g_pset[3].u_pset.reset_value(), 3, set_reset, "reset function");
    check(ctrl === '0, "control outputs reset");
    check(irq === 1'b0, "irq reset");
    $display("[test] reset values of %0d registers checked", reg_offset.size());
  endtask

  // Unmapped, misaligned and read-only addresses
  task automatic test_errors();
    logic [31:0] data;
    logic error;
    foreach (unmapped[index]) begin
      apb_access(1'b0, 12'(unmapped[index]), '0, 4'h0, data, error);
      check(error === 1'b1 && data === '0, $sformatf("unmapped read %03h", unmapped[index]));
      apb_access(1'b1, 12'(unmapped[index]), $urandom, 4'hF, data, error);
      check(error === 1'b1, $sformatf("unmapped write %03h", unmapped[index]));
    end
    foreach (misaligned[index]) begin
      apb_access(1'b0, 12'(misaligned[index]), '0, 4'h0, data, error);
      check(error === 1'b1 && data === '0, $sformatf("misaligned read %03h", misaligned[index]));
      apb_access(1'b1, 12'(misaligned[index]), '1, 4'hF, data, error);
      check(error === 1'b1, $sformatf("misaligned write %03h", misaligned[index]));
    end
    for (int index = 0; index < reg_offset.size(); index++) begin
      if (reg_access[index] == ACCESS_RO || reg_access[index] == ACCESS_ACTIVE) begin
        apb_write(12'(reg_offset[index]), '1, 4'hF, 1'b1);
        expect_read(12'(reg_offset[index]), reg_reset[index], $sformatf(
                    "read-only %03h unchanged", reg_offset[index]));
      end
    end
    $display("[test] pslverr on %0d unmapped and %0d misaligned addresses, read-only writes",
             unmapped.size(), misaligned.size());
  endtask

  // Write and read back every shadow word
  task automatic test_shadow_words(output logic [31:0] shadow[PSETS][SET_WORDS]);
    logic [31:0] data;
    logic [31:0] merged;
    logic [ 3:0] strobe;
    logic [31:0] lanes;
    for (int set = 0; set < PSETS; set++) begin
      for (int word = 0; word < SET_WORDS; word++) begin
        shadow[set][word] = set_reset[word];
      end
    end
    for (int set = 0; set < PSETS; set++) begin
      for (int word = 0; word < SET_WORDS; word++) begin
        data = $urandom;
        apb_write(SHADOW_BASE + 12'(STRIDE * set + 4 * word), data);
        shadow[set][word] = data & set_mask[word];
        expect_read(SHADOW_BASE + 12'(STRIDE * set + 4 * word), shadow[set][word], $sformatf(
                    "shadow %0d word %0d", set, word));
        strobe = 4'($urandom_range(1, 14));
        data   = $urandom;
        for (int lane = 0; lane < 4; lane++) begin
          lanes[8*lane+:8] = {8{strobe[lane]}};
        end
        merged = ((shadow[set][word] & ~lanes) | (data & lanes)) & set_mask[word];
        apb_write(SHADOW_BASE + 12'(STRIDE * set + 4 * word), data, strobe);
        shadow[set][word] = merged;
        expect_read(SHADOW_BASE + 12'(STRIDE * set + 4 * word), merged, $sformatf(
                    "shadow %0d word %0d strobe %b", set, word, strobe));
        expect_read(ACTIVE_BASE + 12'(STRIDE * set + 4 * word), set_reset[word], $sformatf(
                    "active %0d word %0d before commit", set, word));
      end
      check_set_fields(set, set_reset, "outputs before commit");
    end
    $display("[test] %0d shadow words written and read back", PSETS * SET_WORDS);
  endtask

  // Commit waits for the set to go idle
  task automatic test_commit(input logic [31:0] shadow[PSETS][SET_WORDS]);
    logic [31:0] data;
    set_words_t  committed;
    for (int set = 0; set < PSETS; set++) begin
      apb_write(IRQ_STATUS, IRQ_ALL);
      @(negedge clk);
      pset_busy = 4'(1 << set);
      apb_write(COMMIT, 32'(1 << set));
      repeat (20) @(negedge clk);
      expect_read(COMMIT, 32'(1 << set), $sformatf("set %0d commit pending while busy", set));
      expect_read(STATUS, STATUS_ARMED | STATUS_BUSY, "busy shown while a set is busy");
      for (int word = 0; word < SET_WORDS; word++) begin
        expect_read(ACTIVE_BASE + 12'(STRIDE * set + 4 * word), set_reset[word], $sformatf(
                    "active %0d word %0d held while busy", set, word));
      end
      check_set_fields(set, set_reset, "outputs held while busy");
      apb_read(IRQ_STATUS, data);
      check(data[IRQ_COMMIT_DONE] === 1'b0, "no commit event while busy");
      @(negedge clk);
      pset_busy = '0;
      @(negedge clk);
      committed = committed_words(shadow[set]);
      check_set_fields(set, committed, "outputs one clock after busy drops");
      expect_read(COMMIT, 32'h0, $sformatf("set %0d commit done", set));
      apb_read(IRQ_STATUS, data);
      check(data[IRQ_COMMIT_DONE] === 1'b1, "commit event raised");
      for (int word = 0; word < SET_WORDS; word++) begin
        expect_read(ACTIVE_BASE + 12'(STRIDE * set + 4 * word), committed[word], $sformatf(
                    "active %0d word %0d after commit", set, word));
      end
    end
    $display("[test] commit blocked by pset_busy_i and done when it drops, all sets");
  endtask

  // Committed rs_parity of each written value in the table
  task automatic test_parity_rule();
    int unsigned set;
    logic [31:0] data;
    foreach (parity_written[index]) begin
      set = index % PSETS;
      apb_write(SHADOW_BASE + 12'(STRIDE * set + 4 * PARITY_WORD),
                parity_written[index] << PARITY_LOW, 4'(1 << PARITY_LANE));
      apb_write(COMMIT, 32'(1 << set));
      repeat (3) @(negedge clk);
      expect_read(COMMIT, 32'h0, $sformatf("set %0d committed", set));
      check_value(32'(psets[set].rs_parity), parity_expected[index], $sformatf(
                  "set %0d rs_parity %0d on psets_o", set, parity_written[index]));
      apb_read(SHADOW_BASE + 12'(STRIDE * set + 4 * PARITY_WORD), data);
      check_value((data & PARITY_MASK) >> PARITY_LOW, parity_written[index], $sformatf(
                  "set %0d shadow reads back rs_parity %0d", set, parity_written[index]));
      apb_read(ACTIVE_BASE + 12'(STRIDE * set + 4 * PARITY_WORD), data);
      check_value((data & PARITY_MASK) >> PARITY_LOW, parity_expected[index], $sformatf(
                  "set %0d active copy of rs_parity %0d", set, parity_written[index]));
    end
    $display("[test] %0d rs_parity values committed by the rule", parity_written.size());
  endtask

  // Commit copy against a shadow write and a new request
  task automatic test_commit_races(input logic [31:0] shadow[PSETS][SET_WORDS]);
    logic [31:0] old_word;
    logic [31:0] new_word;
    logic [11:0] address;
    old_word = shadow[2][7];
    new_word = $urandom & set_mask[7];
    address  = SHADOW_BASE + 12'(STRIDE * 2 + 4 * 7);
    @(negedge clk);
    pset_busy = 4'b0100;
    apb_write(COMMIT, 32'h4);

    // Drop busy in the access phase of the shadow write
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = address;
    pwdata  = new_word;
    pstrb   = 4'hF;
    @(negedge clk);
    penable   = 1'b1;
    pset_busy = '0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    expect_read(ACTIVE_BASE + 12'(STRIDE * 2 + 4 * 7), old_word, "copy takes the old shadow");
    expect_read(address, new_word, "shadow keeps the new write");
    expect_read(COMMIT, 32'h0, "commit cleared after the race");

    // Request again in the copy clock
    pset_busy = 4'b0100;
    apb_write(COMMIT, 32'h4);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = COMMIT;
    pwdata  = 32'h4;
    pstrb   = 4'hF;
    @(negedge clk);
    penable   = 1'b1;
    pset_busy = '0;
    @(negedge clk);
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    pset_busy = 4'b0100;
    expect_read(COMMIT, 32'h4, "request in the copy clock stays pending");
    expect_read(ACTIVE_BASE + 12'(STRIDE * 2 + 4 * 7), new_word, "first copy took the new word");
    @(negedge clk);
    pset_busy = '0;
    repeat (2) @(negedge clk);
    expect_read(COMMIT, 32'h0, "second copy done");
    $display("[test] commit races with a shadow write and a new request");
  endtask

  // Events each source raises, from the event table of the specification
  function automatic logic [EVENTS-1:0] record_events(jh_status_t record);
    logic [EVENTS-1:0] raised;
    raised                 = '0;
    raised[EV_READ_DONE]   = 1'b1;
    raised[EV_READ_FAILED] = (record.code != SC_OK) && (record.code != SC_FLUSHED);
    raised[EV_OVERRUN]     = (record.code == SC_OVERRUN);
    raised[EV_SYNC_MISSED] = (record.code == SC_SYNC_MISSED);
    raised[EV_ASPERITY]    = record.asperity;
    raised[EV_FORCED_STOP] = (record.exit_reason == EXIT_STOPPED);
    raised[EV_STALLED]     = (record.exit_reason == EXIT_STALLED);
    raised[EV_CORRECTED]   = (record.code == SC_OK) && (record.rs_errors != '0);
    raised[EV_TIMING_LOST] = record.timing_lost;
    return raised;
  endfunction

  function automatic logic [EVENTS-1:0] result_events(jh_fmt_status_t result);
    logic [EVENTS-1:0] raised;
    raised = '0;
    if (result.op == OP_WRITE) begin
      raised[EV_WRITE_DONE]  = (result.code == SC_WRITTEN);
      raised[EV_UNDERRUN]    = (result.code == SC_UNDERRUN);
      raised[EV_WRITE_ERROR] = (result.code == SC_WRITE_ERROR) || (result.code == SC_ABORTED);
    end
    return raised;
  endfunction

  // The source that raises event bit_index, as a record, a write result, a unit pulse or a commit
  jh_status_t     source_record;
  jh_fmt_status_t source_result;

  task automatic prepare_source(input int bit_index);
    source_record = '0;
    source_record.tag = 8'($urandom);
    source_record.lba = {16'h0, $urandom};
    source_result = '0;
    source_result.tag = 8'($urandom);
    source_result.op = OP_WRITE;
    case (bit_index)
      EV_READ_DONE: source_record.code = SC_OK;
      EV_READ_FAILED: source_record.code = SC_FAILED;
      EV_OVERRUN: source_record.code = SC_OVERRUN;
      EV_SYNC_MISSED: source_record.code = SC_SYNC_MISSED;
      EV_ASPERITY: source_record.asperity = 1'b1;
      EV_WRITE_DONE: source_result.code = SC_WRITTEN;
      EV_UNDERRUN: source_result.code = SC_UNDERRUN;
      EV_WRITE_ERROR:
      source_result.code = ($urandom_range(1, 0) == 0) ? SC_ABORTED : SC_WRITE_ERROR;
      EV_FORCED_STOP: source_record.exit_reason = EXIT_STOPPED;
      EV_STALLED: source_record.exit_reason = EXIT_STALLED;
      EV_CORRECTED: source_record.rs_errors = 6'd9;
      EV_TIMING_LOST: begin
        source_record.code = SC_FAILED;
        source_record.timing_lost = 1'b1;
      end
      EV_COMMIT_DONE: begin
        pset_busy = 4'b1000;
        apb_write(COMMIT, 32'h8);
      end
      default: ;
    endcase
  endtask

  function automatic logic [EVENTS-1:0] source_events(input int bit_index);
    case (bit_index)
      EV_READ_DONE, EV_READ_FAILED, EV_OVERRUN, EV_SYNC_MISSED, EV_ASPERITY, EV_FORCED_STOP,
          EV_STALLED, EV_CORRECTED, EV_TIMING_LOST:
      return record_events(source_record);
      EV_WRITE_DONE, EV_UNDERRUN, EV_WRITE_ERROR: return result_events(source_result);
      default: return EVENTS'(1 << bit_index);
    endcase
  endfunction

  task automatic drive_source(input int bit_index, input bit on);
    case (bit_index)
      EV_READ_DONE, EV_READ_FAILED, EV_OVERRUN, EV_SYNC_MISSED, EV_ASPERITY, EV_FORCED_STOP,
          EV_STALLED, EV_CORRECTED, EV_TIMING_LOST: begin
        status_valid = on;
        status = source_record;
      end
      EV_WRITE_DONE, EV_UNDERRUN, EV_WRITE_ERROR: begin
        fmt_status_valid = on;
        fmt_status = source_result;
      end
      EV_COMMIT_DONE: pset_busy = on ? 4'b0000 : 4'b1000;
      default: events = on ? EVENTS'(1 << bit_index) : '0;
    endcase
  endtask

  // Start an APB write and stop in its access phase
  task automatic begin_access_write(input logic [11:0] address, input logic [31:0] data,
                                    input logic [3:0] strobe = 4'hF);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = address;
    pwdata  = data;
    pstrb   = strobe;
    @(negedge clk);
    penable = 1'b1;
  endtask

  task automatic end_access();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
  endtask

  // Interrupt status, enables and irq_o, each event from its own source
  task automatic test_interrupts();
    logic [31:0] data;
    logic [EVENTS-1:0] raised;
    apb_write(IRQ_STATUS, IRQ_ALL);
    apb_write(IRQ_ENABLE, 32'h0);
    expect_read(IRQ_STATUS, 32'h0, "interrupts cleared");
    for (int bit_index = 0; bit_index < EVENTS; bit_index++) begin
      // The source sets its bit, and the enable masks it from irq_o
      prepare_source(bit_index);
      @(negedge clk);
      drive_source(bit_index, 1'b1);
      raised = source_events(bit_index);
      @(negedge clk);
      drive_source(bit_index, 1'b0);
      pset_busy = '0;
      check(raised[bit_index], $sformatf("event %0d source raises it", bit_index));
      expect_read(IRQ_STATUS, 32'(raised), $sformatf("event %0d sets its bits", bit_index));
      check(irq === 1'b0, $sformatf("event %0d masked", bit_index));
      apb_write(IRQ_ENABLE, 32'(1 << bit_index));
      @(negedge clk);
      check(irq === 1'b1, $sformatf("event %0d enabled raises irq", bit_index));
      apb_write(IRQ_ENABLE, 32'(~(1 << bit_index)) & IRQ_ALL);
      @(negedge clk);
      check(irq === |(raised & ~EVENTS'(1 << bit_index)), $sformatf(
            "event %0d disabled leaves irq to the others", bit_index));
      apb_write(IRQ_ENABLE, 32'(1 << bit_index));

      // A write of one clears only its bit
      apb_write(IRQ_STATUS, 32'(1 << bit_index));
      @(negedge clk);
      check(irq === 1'b0, $sformatf("event %0d cleared drops irq", bit_index));
      expect_read(IRQ_STATUS, 32'(raised & ~EVENTS'(1 << bit_index)), $sformatf(
                  "event %0d W1C clears its bit alone", bit_index));
      apb_write(IRQ_STATUS, IRQ_ALL);

      // A new event in the clock of the clear wins
      prepare_source(bit_index);
      apb_write(IRQ_STATUS, IRQ_ALL);
      begin_access_write(IRQ_STATUS, 32'(1 << bit_index));
      drive_source(bit_index, 1'b1);
      end_access();
      drive_source(bit_index, 1'b0);
      pset_busy = '0;
      apb_read(IRQ_STATUS, data);
      check(data[bit_index] === 1'b1, $sformatf("event %0d and W1C together leave it set", bit_index
            ));
      check(irq === 1'b1, $sformatf("event %0d raised with its clear still drives irq", bit_index));
      apb_write(IRQ_STATUS, IRQ_ALL);
      apb_write(IRQ_ENABLE, 32'h0);

      // Re-arm after the gate error
      if (bit_index == IRQ_GATE_ERROR) begin
        apb_write(CTRL, CTRL_REARM);
      end
    end

    // Unit pulses of record, result and commit events are not a second source
    pulse_events(~UNIT_EVENTS);
    expect_read(IRQ_STATUS, 32'h0, "unit pulses of per-record events ignored");

    // A read result to the formatter raises no write event
    @(negedge clk);
    fmt_status_valid = 1'b1;
    fmt_status = '{timing_lost: 1'b1, tag: 8'd3, op: OP_READ, code: SC_ABORTED, held: 1'b0};
    @(negedge clk);
    fmt_status_valid = 1'b0;
    expect_read(IRQ_STATUS, 32'h0, "read results raise no write event");

    // Strobes guard the enable bytes
    apb_write(IRQ_ENABLE, 32'h0000_A5A5);
    apb_write(IRQ_ENABLE, 32'h0000_3C3C, 4'b0010);
    expect_read(IRQ_ENABLE, 32'h0000_3CA5, "IRQ_ENABLE byte strobes");
    pulse_events(16'h0100);
    apb_write(IRQ_STATUS, 32'h0000_0100, 4'b0001);
    apb_read(IRQ_STATUS, data);
    check(data[8] === 1'b1, "W1C needs its byte strobe");
    apb_write(IRQ_STATUS, IRQ_ALL);
    apb_write(IRQ_ENABLE, 32'h0);
    $display("[test] %0d events from their sources: set, masked, W1C, and kept against a clear",
             EVENTS);
  endtask

  // A random status record
  function automatic jh_status_t random_record();
    jh_status_t record;
    jh_code_e codes[7] = '{
        SC_OK,
        SC_FAILED,
        SC_OVERRUN,
        SC_SYNC_MISSED,
        SC_ABORTED,
        SC_FLUSHED,
        SC_MEM_ERROR
    };
    record = '0;
    record.tag = 8'($urandom);
    record.code = codes[$urandom_range(6, 0)];
    record.exit_reason = jh_exit_e'($urandom_range(3, 0));
    record.asperity = 1'($urandom);
    record.iterations = ITER_W'($urandom);
    record.rs_errors = 6'($urandom);
    record.rs_erasures = RS_PARITY_W'($urandom);
    record.timing_lost = ($urandom_range(3, 0) == 0);
    return record;
  endfunction

  // Counter increments that a record and a unit pulse give, from the register table
  function automatic void add_increments(inout longint unsigned expected[COUNTERS], input bit record_valid,
                                         input jh_status_t record, input logic [EVENTS-1:0] unit);
    if (record_valid) begin
      expected[0] += 1;
      expected[1] += (record.code != SC_OK && record.code != SC_FLUSHED);
      expected[2] += record.rs_errors;
      expected[3] += (record.code == SC_OVERRUN);
      expected[6] += record.iterations;
      expected[7] += record.timing_lost;
    end
    expected[4] += unit[EV_SECDED_SINGLE];
    expected[5] += unit[EV_SECDED_DOUBLE];
  endfunction

  task automatic read_counters(input longint unsigned expected[COUNTERS], input string what);
    for (int index = 0; index < COUNTERS; index++) begin
      longint unsigned want;
      want = (expected[index] > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : expected[index];
      expect_read(STAT_BASE + 12'(4 * index), 32'(want), $sformatf("%s: counter %0d", what, index));
    end
  endtask

  // Statistics counters, every one against the events it defines
  task automatic test_counters();
    longint unsigned expected[COUNTERS];
    logic [EVENTS-1:0] irq_expected;
    int records;
    for (int index = 0; index < COUNTERS; index++) begin
      apb_write(STAT_BASE + 12'(4 * index), 32'h0);
      expected[index] = 0;
    end
    apb_write(IRQ_STATUS, IRQ_ALL);
    irq_expected = '0;
    records = 0;

    // Random records, results and unit pulses, sometimes in one clock
    for (int round = 0; round < 400; round++) begin
      bit record_valid;
      jh_status_t record;
      logic [EVENTS-1:0] unit;
      jh_fmt_status_t result;
      record_valid = ($urandom_range(2, 0) != 0);
      record = random_record();
      unit = EVENTS'($urandom) & ~EVENTS'(1 << EV_GATE_ERROR) & ~EVENTS'(1 << EV_FLUSHED);
      result = '{
          tag: 8'($urandom),
          op: jh_op_e'($urandom_range(1, 0)),
          code: jh_code_e'($urandom_range(10, 0)),
          held: 1'b0,
          timing_lost: 1'($urandom)
      };
      @(negedge clk);
      status_valid = record_valid;
      status = record;
      events = unit;
      fmt_status_valid = 1'b1;
      fmt_status = result;
      @(negedge clk);
      status_valid = 1'b0;
      events = '0;
      fmt_status_valid = 1'b0;
      add_increments(expected, record_valid, record, unit);
      records += record_valid;
      if (record_valid) irq_expected |= record_events(record);
      irq_expected |= result_events(result) | (unit & UNIT_EVENTS);
    end
    read_counters(expected, "400 rounds");
    expect_read(IRQ_STATUS, 32'(irq_expected), "events of 400 rounds");
    apb_write(IRQ_STATUS, IRQ_ALL);

    // A clear with an increment in the same clock keeps the increment alone
    for (int index = 0; index < COUNTERS; index++) begin
      jh_status_t record;
      record = '0;
      record.code = SC_OVERRUN;
      record.rs_errors = 6'd7;
      record.iterations = 4'd5;
      record.timing_lost = 1'b1;
      begin_access_write(STAT_BASE + 12'(4 * index), 32'h0, 4'h1);
      status_valid = 1'b1;
      status = record;
      events = EVENTS'((1 << EV_SECDED_SINGLE) | (1 << EV_SECDED_DOUBLE));
      end_access();
      status_valid = 1'b0;
      events = '0;
      expected[index] = 0;
      add_increments(expected, 1'b1, record,
                     EVENTS'((1 << EV_SECDED_SINGLE) | (1 << EV_SECDED_DOUBLE)));
      read_counters(expected, $sformatf("clear of counter %0d with an increment", index));
    end

    // A write without strobes keeps a counter
    apb_write(STAT_BASE + 12'h18, 32'h0, 4'h0);
    read_counters(expected, "write without strobes");

    // Every counter saturates and then clears
    for (int index = 0; index < COUNTERS; index++) begin
      jh_status_t record;
      logic [COUNTERS-1:0][31:0] preload;
      @(negedge clk);
      preload = dut.counter_q;
      preload[index] = 32'hFFFF_FFF0;
      force dut.counter_q = preload;
      #1ns;
      release dut.counter_q;
      expected[index] = 64'hFFFF_FFF0;
      for (int step = 0; step < 20; step++) begin
        record = '0;
        record.code = SC_OVERRUN;
        record.rs_errors = 6'd63;
        record.iterations = 4'd15;
        record.timing_lost = 1'b1;
        @(negedge clk);
        status_valid = 1'b1;
        status = record;
        events = EVENTS'((1 << EV_SECDED_SINGLE) | (1 << EV_SECDED_DOUBLE));
        @(negedge clk);
        status_valid = 1'b0;
        events = '0;
        add_increments(expected, 1'b1, record,
                       EVENTS'((1 << EV_SECDED_SINGLE) | (1 << EV_SECDED_DOUBLE)));
      end
      expect_read(STAT_BASE + 12'(4 * index), 32'hFFFF_FFFF, $sformatf(
                  "counter %0d saturates", index));
      apb_write(STAT_BASE + 12'(4 * index), 32'h0);
      expected[index] = 0;
      expect_read(STAT_BASE + 12'(4 * index), 32'h0, $sformatf("counter %0d clears", index));
    end
    for (int index = 0; index < COUNTERS; index++) begin
      apb_write(STAT_BASE + 12'(4 * index), 32'h0);
    end
    apb_write(IRQ_STATUS, IRQ_ALL);
    $display("[test] %0d counters over %0d records, clear races and saturation", COUNTERS,
             records);
  endtask

  // Control pulses, arming and flushing
  task automatic test_control();
    int unsigned pulses;
    int unsigned rearms;
    int unsigned releases;
    rearms   = rearm_pulses;
    releases = release_pulses;
    apb_write(CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE);
    expect_read(CTRL, 32'h3, "enables read back");
    @(negedge clk);
    check(ctrl.read_enable === 1'b1 && ctrl.write_enable === 1'b1, "enable outputs");
    apb_write(CTRL, 32'h0, 4'h0);
    expect_read(CTRL, 32'h3, "CTRL without strobe unchanged");
    expect_read(STATUS, STATUS_ARMED, "armed after reset");

    // Soft reset gives one pulse and starts a flush
    pulses = soft_reset_pulses;
    apb_write(CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE | CTRL_SOFT_RESET);
    repeat (3) @(negedge clk);
    check(soft_reset_pulses == pulses + 1, "soft reset is one pulse");
    expect_read(CTRL, 32'h3, "soft reset reads as 0, enables kept");
    expect_read(STATUS, STATUS_FLUSHING, "flushing and disarmed");

    // Commands during a flush are ignored
    pulses = soft_reset_pulses;
    apb_write(CTRL, 32'h3 | CTRL_SOFT_RESET);
    apb_write(CTRL, 32'h3 | CTRL_REARM);
    repeat (2) @(negedge clk);
    check(soft_reset_pulses == pulses, "soft reset ignored while flushing");
    check(rearm_pulses == rearms, "rearm ignored while flushing");
    pulse_events(EVENTS'(1 << IRQ_FLUSHED));
    expect_read(STATUS, 32'h0, "flush done, still disarmed");

    // Rearm once, then only when disarmed
    apb_write(CTRL, 32'h3 | CTRL_REARM);
    repeat (2) @(negedge clk);
    check(rearm_pulses == rearms + 1, "rearm taken when disarmed");
    expect_read(STATUS, STATUS_ARMED, "armed after rearm");
    apb_write(CTRL, 32'h3 | CTRL_REARM);
    repeat (2) @(negedge clk);
    check(rearm_pulses == rearms + 1, "rearm ignored while armed");
    pulse_events(EVENTS'(1 << IRQ_GATE_ERROR));
    expect_read(STATUS, 32'h0, "gate error disarms");

    // Soft reset and rearm together
    pulses = soft_reset_pulses;
    apb_write(CTRL, 32'h3 | CTRL_REARM | CTRL_SOFT_RESET);
    repeat (2) @(negedge clk);
    check(soft_reset_pulses == pulses + 1 && rearm_pulses == rearms + 1,
          "soft reset wins over rearm");
    pulse_events(EVENTS'(1 << IRQ_FLUSHED));
    apb_write(CTRL, 32'h3 | CTRL_REARM);
    repeat (2) @(negedge clk);
    check(rearm_pulses == rearms + 2, "rearm after the flush");

    // Release of the held slot and the held and busy status
    apb_write(CTRL, 32'h3 | CTRL_RELEASE_HELD);
    repeat (2) @(negedge clk);
    check(release_pulses == releases + 1, "release_held is one pulse");
    held_valid = 1'b1;
    pset_busy  = 4'b1000;
    expect_read(STATUS, STATUS_ARMED | STATUS_HELD | STATUS_BUSY, "held and busy shown");
    held_valid = 1'b0;
    pset_busy  = '0;
    apb_write(CTRL, 32'h0);
    apb_write(IRQ_STATUS, IRQ_ALL);
    $display("[test] control pulses, arming and flushing");
  endtask

  // Flush range capture
  task automatic test_flush_range();
    @(negedge clk);
    flush_range_valid = 1'b1;
    flush_first       = 8'hFE;
    flush_last        = 8'h03;
    @(negedge clk);
    flush_range_valid = 1'b0;
    expect_read(FLUSH_RANGE, 32'h8000_03FE, "flush range captured");
    apb_write(FLUSH_RANGE, 32'h8000_0000, 4'b0111);
    expect_read(FLUSH_RANGE, 32'h8000_03FE, "VALID needs its byte strobe");
    apb_write(FLUSH_RANGE, 32'hFFFF_FFFF);
    expect_read(FLUSH_RANGE, 32'h0000_03FE, "VALID cleared, range kept");

    // Report against a clear in the same clock
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = FLUSH_RANGE;
    pwdata  = 32'h8000_0000;
    pstrb   = 4'hF;
    @(negedge clk);
    penable           = 1'b1;
    flush_range_valid = 1'b1;
    flush_first       = 8'h10;
    flush_last        = 8'h12;
    @(negedge clk);
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    flush_range_valid = 1'b0;
    expect_read(FLUSH_RANGE, 32'h8000_1210, "report wins over a clear");
    apb_write(FLUSH_RANGE, 32'h8000_0000);
    $display("[test] flush range capture and W1C");
  endtask

  // Accesses around a hardware reset
  task automatic test_resets();
    logic [31:0] data;
    logic error;

    // Write in the first clock after reset
    @(negedge clk);
    rst_n_raw = 1'b0;
    repeat (3) @(negedge clk);
    rst_n_raw = 1'b1;
    wait (rst_n === 1'b1);
    check(pready === 1'b1, "pready high after reset");
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = IRQ_ENABLE;
    pwdata  = 32'h0000_1234;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #(SAMPLE);
    check(pready === 1'b1 && pslverr === 1'b0, "write in the first clock after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(IRQ_ENABLE, 32'h0000_1234, "first-clock write landed");

    // Read whose access phase is the first clock after reset
    @(negedge clk);
    rst_n_raw = 1'b0;
    @(negedge clk);
    rst_n_raw = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ID;
    @(negedge clk);
    check(rst_n === 1'b1, "reset has ended at the access phase");
    penable = 1'b1;
    #(SAMPLE);
    check(pready === 1'b1 && prdata === reg_reset[0], "read in the first clock after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(IRQ_ENABLE, 32'h0, "reset cleared IRQ_ENABLE");

    // Reset in the access phase stalls the write until reset ends
    apb_write(SHADOW_BASE, 32'h0102_0304);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = SHADOW_BASE + 12'h4;
    pwdata  = 32'h0011_2233;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #1ns;
    rst_n_raw = 1'b0;
    #1ns;
    check(pready === 1'b0, "pready low as reset asserts");
    repeat (3) @(negedge clk);
    check(pready === 1'b0, "pready low in reset");
    rst_n_raw = 1'b1;
    while (pready !== 1'b1) begin
      @(negedge clk);
    end
    #(SAMPLE);
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check(error === 1'b0, "stalled write completes after reset");
    expect_read(SHADOW_BASE, set_reset[0], "reset restored shadow word 0");
    expect_read(SHADOW_BASE + 12'h4, 32'h0011_2233 & set_mask[1], "stalled write landed");
    apb_read(STATUS, data);
    check_value(data, STATUS_ARMED, "status after reset");
    for (int set = 0; set < PSETS; set++) begin
      check_set_fields(set, set_reset, "outputs after reset");
    end
    $display("[test] access in the first clock after reset and reset in mid-access");
  endtask

  initial begin
    string path;
    logic [31:0] shadow[PSETS][SET_WORDS];
    passed            = 0;
    failed            = 0;
    cycle             = 0;
    soft_reset_pulses = 0;
    rearm_pulses      = 0;
    release_pulses    = 0;
    rst_n_raw         = 1'b1;
    quiet();
    if (!$value$plusargs("table=%s", path)) begin
      $display("FAIL no +table= given");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "no table");
    end
    load_table(path);

    // Give the asynchronous reset a falling edge over the random initial state
    rst_n_raw = 1'b1;
    #1ns;
    rst_n_raw = 1'b0;
    repeat (2) @(negedge clk);
    check(pready === 1'b0, "pready low in reset");
    rst_n_raw = 1'b1;
    wait (rst_n === 1'b1);

    test_reset_values();
    if ($test$plusargs("parity_only")) begin
      test_parity_rule();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) begin
        $fatal(1, "register test failed");
      end
      $finish;
    end
    test_errors();
    test_shadow_words(shadow);
    test_commit(shadow);
    test_commit_races(shadow);
    test_parity_rule();
    test_interrupts();
    test_counters();
    test_control();
    test_flush_range();
    test_resets();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "register test failed");
    end
    $finish;
  end

endmodule
