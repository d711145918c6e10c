// Write encoder testbench

module tb_wenc
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
);

  localparam int unsigned L = lanes(BUILD);
  localparam int unsigned MAX_GATES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  jh_pset_t psets[PSETS];
  logic s_valid = 1'b0;
  logic s_ready;
  logic [DATA_W-1:0] s_data = '0;
  logic s_last = 1'b0;
  logic [LBA_TAG_W-1:0] s_user = '0;
  logic desc_valid = 1'b0;
  jh_write_sector_t desc = '0;
  logic wr_start = 1'b0;
  logic wr_fragment = 1'b0;
  jh_tag_t wr_tag = '0;
  logic wr_gate = 1'b0;
  logic done_valid;
  jh_fmt_status_t done;
  logic [L-1:0] nrz;
  logic nrz_enable;
  logic [EVENTS-1:0] events;

  jh_wenc #(
      .BUILD(BUILD)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .psets_i        (psets),
      .s_wr_tvalid_i  (s_valid),
      .s_wr_tready_o  (s_ready),
      .s_wr_tdata_i   (s_data),
      .s_wr_tlast_i   (s_last),
      .s_wr_tuser_i   (s_user),
      .wdesc_valid_i  (desc_valid),
      .wdesc_i        (desc),
      .wr_start_i     (wr_start),
      .wr_fragment_i  (wr_fragment),
      .wr_discard_i   (1'b0),
      .wr_tag_i       (wr_tag),
      .wr_gate_i      (wr_gate),
      .wr_done_valid_o(done_valid),
      .wr_done_o      (done),
      .nrz_o          (nrz),
      .nrz_enable_o   (nrz_enable),
      .events_o       (events)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  string folder;
  int unsigned max_cycles = 2000000;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Open a case file or stop
  function automatic int open_file(string name, string mode);
    int handle;
    handle = $fopen({folder, "/", name}, mode);
    if (handle == 0) $fatal(1, "cannot open %s/%s", folder, name);
    return handle;
  endfunction

  // Parameter sets
  task automatic load_psets();
    int handle;
    int unsigned index, preamble, split_preamble, postamble, primary, secondary, length, offset;
    int unsigned parity;
    handle = open_file("psets.txt", "r");
    for (int unsigned set = 0; set < PSETS; set++) psets[set] = '0;
    while ($fscanf(
        handle,
        "%d %d %d %d %h %h %d %d %d",
        index,
        preamble,
        split_preamble,
        postamble,
        primary,
        secondary,
        length,
        offset,
        parity
    ) == 9) begin
      psets[index].preamble_bits = 12'(preamble);
      psets[index].split_preamble_bits = 8'(split_preamble);
      psets[index].postamble_bits = 8'(postamble);
      psets[index].mark_primary = MARK_MAX'(primary);
      psets[index].mark_secondary = MARK_MAX'(secondary);
      psets[index].mark_len = MARK_LEN_W'(length);
      psets[index].secondary_offset = INDEX_W'(offset);
      psets[index].rs_parity = RS_PARITY_W'(parity);
    end
    $fclose(handle);
  endtask

  // Inputs change at the falling edge, so a ready seen just after it holds at the next rising edge
  task automatic wait_handshake(ref logic ready);
    bit taken;
    do begin
      #1;
      taken = ready;
      @(negedge clk);
    end while (!taken);
  endtask

  // Descriptors, each not before its clock and for one clock, as the write path takes every one
  task automatic drive_descriptors();
    int handle;
    int unsigned not_before, tag, pset, split, split_bit;
    longint unsigned lba;
    handle = open_file("descs.txt", "r");
    while ($fscanf(
        handle, "%d %d %h %d %d %d", not_before, tag, lba, pset, split, split_bit
    ) == 6) begin
      while (cycle < not_before) @(negedge clk);
      desc_valid = 1'b1;
      desc.tag = jh_tag_t'(tag);
      desc.lba = LBA_W'(lba);
      desc.pset = jh_pset_id_t'(pset);
      desc.split = split[0];
      desc.split_bit = jh_index_t'(split_bit);
      @(negedge clk);
      desc_valid = 1'b0;
    end
    $fclose(handle);
  endtask

  // Host beats, each after its idle clocks
  task automatic drive_stream();
    int handle;
    int unsigned not_before, idle, last, user;
    logic [DATA_W-1:0] data;
    handle = open_file("beats.txt", "r");
    while ($fscanf(
        handle, "%d %d %d %h %h", not_before, idle, last, user, data
    ) == 5) begin
      while (cycle < not_before) @(negedge clk);
      repeat (idle) @(negedge clk);
      s_valid = 1'b1;
      s_data  = data;
      s_last  = last[0];
      s_user  = LBA_TAG_W'(user);
      wait_handshake(s_ready);
      s_valid = 1'b0;
    end
    $fclose(handle);
  endtask

  // Gates: absolute start or a gap after the previous gate
  int unsigned gate_count = 0;
  bit gates_finished = 1'b0;

  task automatic drive_gates();
    int handle;
    int unsigned relative, start, tag, length, fragment;
    handle = open_file("gates.txt", "r");
    while ($fscanf(
        handle, "%d %d %d %d %d", relative, start, tag, length, fragment
    ) == 5) begin
      if (relative != 0) begin
        repeat (start) @(negedge clk);
      end else begin
        while (cycle < start) @(negedge clk);
      end
      wr_gate  = 1'b1;
      wr_start = 1'b1;
      wr_fragment = fragment[0];
      wr_tag   = jh_tag_t'(tag);
      @(negedge clk);
      wr_start = 1'b0;
      wr_fragment = 1'b0;
      repeat (length - 1) @(negedge clk);
      wr_gate = 1'b0;
      @(negedge clk);
      gate_count++;
    end
    $fclose(handle);
    gates_finished = 1'b1;
  endtask

  // Soft resets
  task automatic drive_flushes();
    int handle;
    int unsigned at;
    handle = open_file("flushes.txt", "r");
    while ($fscanf(
        handle, "%d", at
    ) == 1) begin
      while (cycle < at) @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;

      // Check the first clock after the pulse
      #1;
      check(!nrz_enable, "nrz_enable_o low in the first clock after a soft reset");
    end
    $fclose(handle);
  endtask

  // Hard resets, each three clocks long
  task automatic drive_resets();
    int handle;
    int unsigned at;
    handle = open_file("resets.txt", "r");
    while ($fscanf(
        handle, "%d", at
    ) == 1) begin
      while (cycle < at) @(negedge clk);
      rst_n = 1'b0;
      // No port takes a transfer while the unit is in reset
      repeat (3) begin
        #1;
        check(!s_ready && !done_valid && !nrz_enable, "ports quiet in reset");
        @(negedge clk);
      end
      rst_n = 1'b1;
      #1;
      check(!s_ready, "stream not ready before a descriptor is taken");
    end
    $fclose(handle);
  endtask

  // Compare every enabled NRZ word with the model and keep a copy
  int expect_handle;
  int output_handle;
  int unsigned words_seen = 0;
  int unsigned word_errors = 0;

  always @(negedge clk) begin
    int unsigned expected;
    if (rst_n && nrz_enable) begin
      if ($fscanf(expect_handle, "%h", expected) != 1) begin
        check(1'b0, "more NRZ words than expected");
      end else begin
        if (nrz != L'(expected)) begin
          word_errors++;
          if (word_errors < 10) begin
            $display("NRZ word %0d: got %h expected %h", words_seen, nrz, L'(expected));
          end
        end
        check(nrz == L'(expected), "NRZ word");
      end
      $fwrite(output_handle, "%h\n", nrz);
      words_seen++;
    end
  end

  // Compare statuses and their events in order
  int status_handle;
  int unsigned statuses_seen = 0;

  always @(negedge clk) begin
    int unsigned tag, code;
    if (rst_n && done_valid) begin
      if ($fscanf(status_handle, "%d %d", tag, code) != 2) begin
        check(1'b0, $sformatf("unexpected status tag %0d code %0d", done.tag, done.code));
      end else begin
        check(done.tag == jh_tag_t'(tag) && done.code == jh_code_e'(code) && done.op == OP_WRITE,
              $sformatf(
              "status tag %0d code %0d, expected tag %0d code %0d", done.tag, done.code, tag, code
              ));
      end
      check(
          events[EV_WRITE_DONE] == (done.code == SC_WRITTEN) &&
                events[EV_UNDERRUN] == (done.code == SC_UNDERRUN) &&
                events[EV_WRITE_ERROR] == (done.code == SC_WRITE_ERROR),
          "status event");
      statuses_seen++;
    end else if (rst_n) begin
      if (events[EV_WRITE_DONE] || events[EV_UNDERRUN] || events[EV_WRITE_ERROR]) begin
        check(1'b0, "write event without a status");
      end
    end
  end

  // Trace the unit's internal steps when asked
  bit trace = 1'b0;

  always @(negedge clk) begin
    if (trace && rst_n) begin
      if (dut.arm)
        $display("[trace] %0d arm buffer %0d entry %0d", cycle, dut.free_buffer, dut.packet_q);
      if (dut.encoder_done) $display("[trace] %0d encode done", cycle);
      if (dut.beat_take && (dut.beat_q < 2 || dut.beat_bad)) begin
        $display("[trace] %0d beat %0d bad %0d owed %0d drop %0d encode %0d", cycle, dut.beat_q,
                 dut.beat_bad, dut.owed_mode, dut.packet_drop, dut.packet_encode);
      end
      if (dut.u_enc.u_mod.write_end)
        $display("[trace] %0d superblock written bank %0d", cycle, dut.u_enc.u_mod.write_bank_q);
      if (dut.u_enc.u_mod.read_last)
        $display("[trace] %0d superblock read, %0d chunks", cycle, dut.u_enc.u_mod.chunk_count_q);
      if (dut.u_enc.state_q != dut.u_enc.state_d) begin
        $display("[trace] %0d encoder state %0d", cycle, dut.u_enc.state_d);
      end
      if (dut.gate_rise) begin
        $display("[trace] %0d gate tag %0d take %0d second %0d write %0d primed %0d", cycle,
                 wr_tag, dut.gate_take, dut.gate_second, dut.gate_write, dut.primed);
      end
    end
  end

  // Ready and flush rules at the ports, and one beat a clock inside every packet
  int unsigned packet_beat = 0;
  int unsigned inner_stalls = 0;

  always @(negedge clk) begin
    if (rst_n && flush) begin
      check(!s_ready, "stream ready low during flush");
    end
    if (rst_n && !flush && s_valid && !s_ready && packet_beat != 0) begin
      inner_stalls++;
      check(1'b0, $sformatf("stream stalled inside a packet at beat %0d", packet_beat));
    end
    if (rst_n && s_valid && s_ready && !flush) begin
      packet_beat = s_last ? 0 : packet_beat + 1;
    end
    if (!rst_n) packet_beat = 0;
  end

  initial begin
    int unsigned expected_statuses;
    int unsigned expected_words;
    int handle;
    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case=folder");
    void'($value$plusargs("max_cycles=%d", max_cycles));
    trace = $test$plusargs("trace");
    load_psets();
    handle = open_file("counts.txt", "r");
    if ($fscanf(handle, "%d %d", expected_words, expected_statuses) != 2) $fatal(1, "bad counts");
    $fclose(handle);
    expect_handle = open_file("expect_nrz.txt", "r");
    status_handle = open_file("expect_status.txt", "r");
    output_handle = open_file("out_nrz.txt", "w");
    $display("[tb_wenc] case %s, L=%0d, %0d words and %0d statuses expected", folder, L,
             expected_words, expected_statuses);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    fork
      drive_descriptors();
      drive_stream();
      drive_gates();
      drive_flushes();
      drive_resets();
    join_none

    // Wait for the last gate and its status, with a watchdog
    while (!gates_finished && cycle < max_cycles) begin
      @(negedge clk);
      if (cycle % 20000 == 0) begin
        $display("[tb_wenc] cycle %0d: %0d gates, %0d words, %0d statuses", cycle, gate_count,
                 words_seen, statuses_seen);
      end
    end
    repeat (50) @(negedge clk);
    check(cycle < max_cycles, "watchdog");
    check(words_seen == expected_words, $sformatf(
          "NRZ words %0d, expected %0d", words_seen, expected_words));
    check(statuses_seen == expected_statuses, $sformatf(
          "statuses %0d, expected %0d", statuses_seen, expected_statuses));
    $fclose(output_handle);
    $display("[tb_wenc] %0d word mismatches", word_errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wenc failed");
    $finish;
  end

endmodule
