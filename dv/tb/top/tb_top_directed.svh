// Directed top-level checks

  // Clocks from a split write's TLAST to its first gate, and between its fragments' gates
  localparam int unsigned SPLIT_WAIT_CLOCKS = 2200;
  localparam int unsigned SPLIT_GAP_CLOCKS = 40;

  // Clocks of a read gate that makes a gate error, and from a descriptor to that gate
  localparam int unsigned ERROR_GATE_CLOCKS = 20;
  localparam int unsigned ERROR_DELAY_CLOCKS = 20;
  localparam int unsigned GATE_ERROR_ROUNDS = 3;

  // Beat whose TUSER is wrong in the discarded packet
  localparam int unsigned BAD_TUSER_BEAT = 500;

  // Descriptors pushed at the FIFO with no gate, and the clocks one waits to be taken
  localparam int unsigned FIFO_PUSHES = 10;
  localparam int unsigned FIFO_WAIT_CLOCKS = 2000;

  // Power-up clocks with rst_ni low
  localparam int unsigned RESET_CLOCKS = 8;

  string directed_name;
  int write_compare[MAX_WRITES];

  // Read the sets and writes of a directed case
  task automatic load_directed();
    int fd;
    int count;
    fd = $fopen({case_dir, "/directed.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/directed.txt", case_dir);
    count = $fscanf(fd, "%d", pset_count);
    for (int s = 0; s < pset_count; s++) begin
      count = $fscanf(fd, "%d", pset_index[s]);
      for (int w = 0; w < PSET_WORDS; w++) count = $fscanf(fd, "%h", pset_words[s][w]);
    end
    count = $fscanf(fd, "%d", write_count);
    if (write_count > MAX_WRITES) $fatal(1, "directed case lists %0d writes", write_count);
    for (int k = 0; k < write_count; k++) begin
      count = $fscanf(fd, "%h %d %d %d %d %d %d %d", write_lba[k], write_pset[k], write_split[k],
                      write_split_bit[k], write_gate[k][0], write_gate[k][1], write_code[k],
                      write_compare[k]);
      $readmemh($sformatf("%s/w%0d_beats.hex", case_dir, k), beat_buffer);
      for (int b = 0; b < BEATS; b++) beats[k][b] = beat_buffer[b];
    end
    $fclose(fd);
    if (count != 8 && write_count > 0) $fatal(1, "directed case ends early");
  endtask

  // Program the case's sets and commit them
  task automatic commit_directed_psets();
    logic [31:0] mask;
    mask = '0;
    for (int k = 0; k < pset_count; k++) begin
      for (int w = 0; w < PSET_WORDS; w++)
        apb_write(REG_PSET_SHADOW + 12'(128 * pset_index[k] + 4 * w), pset_words[k][w]);
      mask |= 32'(1) << pset_index[k];
    end
    if (mask != 0) begin
      apb_write(REG_COMMIT, mask);
      idle(20);
      apb_expect(REG_COMMIT, 32'hF, 32'h0, "directed sets committed");
    end
  endtask

  // Every output is 0 while rst_ni is low from power-up
  task automatic directed_reset_outputs();
    int nonzero[string];
    repeat (RESET_CLOCKS) begin
      @(negedge clk_i);
      if (pi_code_o != '0) nonzero["pi_code_o"]++;
      if (nrz_o != '0 || nrz_enable_o) nonzero["nrz_o, nrz_enable_o"]++;
      if (desc_ready_o) nonzero["desc_ready_o"]++;
      if (fmt_status_valid_o || fmt_status_o != '0) nonzero["fmt_status_valid_o, fmt_status_o"]++;
      if (s_wr_tready_o) nonzero["s_wr_tready_o"]++;
      if (m_rd_tvalid_o || m_rd_tdata_o != '0 || m_rd_tlast_o || m_rd_tuser_o != '0)
        nonzero["m_rd_tvalid_o, m_rd_tdata_o, m_rd_tlast_o, m_rd_tuser_o"]++;
      if (m_st_tvalid_o) nonzero["m_st_tvalid_o"]++;
      if (m_st_tdata_o != '0) begin
        if (!nonzero.exists("m_st_tdata_o"))
          $display("[tb] m_st_tdata_o in reset: 0x%0h", m_st_tdata_o);
        nonzero["m_st_tdata_o"]++;
      end
      if (pready_o || prdata_o != '0 || pslverr_o || irq_o)
        nonzero["pready_o, prdata_o, pslverr_o, irq_o"]++;
    end
    check(nonzero.size() == 0, "every output 0 in reset");
    foreach (nonzero[name])
      check(1'b0, $sformatf("%s nonzero in %0d of %0d reset clocks", name, nonzero[name],
                            RESET_CLOCKS));
  endtask

  // Split writes with a one-bit second fragment, then ordinary writes
  task automatic directed_split_short();
    for (int k = 0; k < write_count; k++) begin
      if (write_split[k] == 0) begin
        write_sector(k, jh_tag_t'(k), 1'b1);
        continue;
      end
      push_write_desc(k);
      send_packet(k, write_lba[k][LBA_TAG_W-1:0], 0, BEATS - 1);
      idle(SPLIT_WAIT_CLOCKS);
      write_gate_pulse(k, 0, write_gate[k][0], write_compare[k] != 0);

      // Rise again SPLIT_GAP_CLOCKS after the fall
      idle(SPLIT_GAP_CLOCKS - T_WRITE - 4);
      write_gate_pulse(k, 1, write_gate[k][1], write_compare[k] != 0);
      expect_fmt(jh_tag_t'(k), OP_WRITE, jh_code_e'(write_code[k]), $sformatf("split write %0d", k));
    end
  endtask

  // Read gate with no read descriptor queued
  task automatic error_gate();
    @(negedge clk_i);
    rd_gate_i = 1'b1;
    idle(ERROR_GATE_CLOCKS);
    rd_gate_i = 1'b0;
    idle(20);
  endtask

  // A write descriptor discarded by a gate error, with its packet sent, then a rearm
  task automatic directed_gate_error_write();
    logic [31:0] data;
    for (int round = 0; round < GATE_ERROR_ROUNDS; round++) begin
      push_write_desc(round);
      send_packet(round, write_lba[round][LBA_TAG_W-1:0], 0, BEATS - 1);
      idle(ERROR_DELAY_CLOCKS);
      error_gate();
      apb_read(REG_STATUS, data);
      check((data & STATUS_ARMED) == 0, $sformatf("round %0d: gate error disarms", round));
      check(u_formatter.results() == 0, $sformatf(
            "round %0d: no formatter result for the discarded write (%0d seen)", round,
            u_formatter.results()));
      rearm();
    end

    // The write path still works, and the tags restart at 0 after the rearm
    write_sector(GATE_ERROR_ROUNDS, 8'd0, 1'b1);
    check(u_formatter.results() == 0, "one formatter result for the last write");
  endtask

  // A packet with a wrong TUSER late in it, its descriptor discarded by a gate error
  task automatic directed_gate_error_tuser();
    logic [31:0] data;
    apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));
    push_write_desc(0);
    fork
      begin
        send_packet(0, write_lba[0][LBA_TAG_W-1:0], 0, BAD_TUSER_BEAT - 1);
        send_packet(0, write_lba[0][LBA_TAG_W-1:0] ^ 16'h0001, BAD_TUSER_BEAT, BEATS - 1);
      end
      begin
        idle(ERROR_DELAY_CLOCKS);
        error_gate();
      end
    join
    idle(200);
    check(u_formatter.results() == 0, $sformatf(
          "no formatter result for the discarded write (%0d seen)", u_formatter.results()));
    apb_read(REG_IRQ_STATUS, data);
    check(data[EV_GATE_ERROR], $sformatf("EV_GATE_ERROR raised (0x%08h)", data));
    check(!data[EV_WRITE_ERROR], $sformatf("EV_WRITE_ERROR not raised (0x%08h)", data));
  endtask

  // desc_ready_o for a descriptor of either op on desc_i, with desc_valid_i low
  task automatic ready_for_ops(output bit for_read, output bit for_write);
    @(negedge clk_i);
    desc_i = make_desc(OP_READ, '0, 0, 0, 0);
    #1;
    for_read = desc_ready_o;
    desc_i = make_desc(OP_WRITE, '0, 0, 0, 0);
    #1;
    for_write = desc_ready_o;
    desc_i = '0;
  endtask

  // Offer a descriptor, and keep it offered when it is not taken, as a formatter must
  task automatic offer_desc(input jh_desc_t desc, output bit accepted);
    int waited;
    @(negedge clk_i);
    desc_valid_i = 1'b1;
    desc_i = desc;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!desc_ready_o && waited < FIFO_WAIT_CLOCKS);
    accepted = desc_ready_o;
    if (accepted) begin
      @(negedge clk_i);
      desc_valid_i = 1'b0;
      desc_i = '0;
    end
  endtask

  // Write descriptors pushed with no gate fill the FIFO of 8
  task automatic directed_desc_fifo();
    int accepted_count;
    bit accepted;
    bit for_read;
    bit for_write;
    accepted_count = 0;
    accepted = 1'b1;
    for (int k = 0; k < FIFO_PUSHES && accepted; k++) begin
      ready_for_ops(for_read, for_write);
      check(for_read == for_write, $sformatf(
            "%0d held: desc_ready_o %0d for a read and %0d for a write", accepted_count,
            for_read, for_write));
      if (accepted_count == DESC_DEPTH)
        check(!for_read && !for_write, $sformatf(
              "FIFO full: desc_ready_o %0d for a read and %0d for a write", for_read, for_write));
      offer_desc(make_desc(OP_WRITE, 48'(k), 0, 0, 0), accepted);
      if (accepted) accepted_count++;
    end
    check(accepted_count == DESC_DEPTH, $sformatf(
          "%0d write descriptors accepted before one waited %0d clocks, expected %0d",
          accepted_count, FIFO_WAIT_CLOCKS, DESC_DEPTH));
  endtask

  // Read sectors in flight that a read gate rise may find, and the clocks from a rise to the
  // check of its gate error
  localparam int unsigned LIMIT_READS_MAX = 16;
  localparam int unsigned LIMIT_CHECK_CLOCKS = 4;
  localparam int unsigned LIMIT_FLUSH_CLOCKS = 200;
  localparam int unsigned LIMIT_DRAIN_CLOCKS = 60000;

  int limit_old_reads;
  int limit_pset;

  // Read the reads and waveform of a read-limit check, and place the waveform
  task automatic load_limit();
    int fd;
    int count;
    fd = $fopen({case_dir, "/limit.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/limit.txt", case_dir);
    count = $fscanf(fd, "%d %d %d", limit_old_reads, read_count, limit_pset);
    if (read_count > MAX_READS) $fatal(1, "read-limit case lists %0d reads", read_count);
    for (int k = 0; k < read_count; k++) begin
      count = $fscanf(fd, "%h %d %d", read_lba[k], read_rise[k], read_gate[k]);
      read_pset[k] = limit_pset;
      read_split[k] = 0;
      read_split_bit[k] = 0;
      read_pulses[k] = 0;
    end
    count = $fscanf(fd, "%d", wave_points);
    $fclose(fd);
    if (count != 1) $fatal(1, "read-limit case ends early");
    u_adc.open_wave({case_dir, "/wave.bin"}, wave_points);
    wave_base_clock = adc_clock + 20;
    wave_base_points = wave_base_clock * L * OS;
  endtask

  // Raise read k's gate at its clock, read IRQ_STATUS and STATUS a few clocks after the rise, and
  // then let the status stream run until drain_to records have transferred in all
  task automatic limit_gate(input int k, input int drain_to, output logic [31:0] irq,
                            output logic [31:0] status);
    longint gate_clock;
    gate_clock = wave_base_clock + read_rise[k];
    check(adc_clock < gate_clock - 1, $sformatf("read %0d: gate clock %0d still ahead", k,
                                                read_rise[k]));
    adc_rise_clock = gate_clock;
    while (adc_clock < gate_clock - 1) @(negedge clk_i);
    @(negedge clk_i);
    raise_read_gate();
    fork
      begin
        repeat (read_gate[k]) @(negedge clk_i);
        rd_gate_i = 1'b0;
      end
      begin
        idle(LIMIT_CHECK_CLOCKS);
        apb_read(REG_IRQ_STATUS, irq);
        apb_read(REG_STATUS, status);
        if (drain_to > 0)
          limit_drain_records(drain_to, $sformatf("old records during read %0d", k));
      end
    join
  endtask

  // Let the status stream run until count records have transferred in all, then hold it again
  task automatic limit_drain_records(input int count, input string name);
    int waited;
    u_status_sink.hold = 1'b0;
    waited = 0;
    while (u_status_sink.records.size() < count && waited < LIMIT_DRAIN_CLOCKS) begin
      @(negedge clk_i);
      waited++;
    end
    u_status_sink.hold = 1'b1;
    check(u_status_sink.records.size() == count, $sformatf(
          "%s: %0d status records transferred, %0d expected", name,
          u_status_sink.records.size(), count));
  endtask

  // Reads whose records wait across a soft reset, then new reads up to the limit of 16 in flight
  task automatic directed_read_limit(input bit drain_first);
    logic [31:0] irq;
    logic [31:0] status;
    logic [31:0] data;
    int accepted;
    int waited;
    int owed;
    int open_reads;
    bit error_seen;
    load_limit();
    u_read_sink.ready_percent = 100;
    u_status_sink.ready_percent = 100;
    u_read_sink.hold = 1'b0;
    u_status_sink.hold = 1'b1;
    apb_write(REG_IRQ_STATUS, 32'((1 << EVENTS) - 1));

    // Gate the old reads, whose packets transfer while their records wait
    $display("[tb] read limit: %0d old reads, then %0d new reads", limit_old_reads,
             read_count - limit_old_reads);
    for (int k = 0; k < limit_old_reads; k++) begin
      push_read_desc(k);
      limit_gate(k, 0, irq, status);
      check(!irq[EV_GATE_ERROR], $sformatf("old read %0d: no gate error (0x%08h)", k, irq));
    end
    waited = 0;
    while (u_read_sink.packet_tag.size() < limit_old_reads && waited < LIMIT_DRAIN_CLOCKS) begin
      @(negedge clk_i);
      waited++;
    end
    check(u_read_sink.packet_tag.size() == limit_old_reads && u_status_sink.records.size() == 0 &&
          m_st_tvalid_o, $sformatf(
          "old reads: %0d packets transferred, %0d records transferred, a record waiting %0d",
          u_read_sink.packet_tag.size(), u_status_sink.records.size(), m_st_tvalid_o));
    for (int k = 0; k < limit_old_reads; k++)
      compare_packet(jh_tag_t'(k), k, 1'b0, BEATS, $sformatf("old read %0d", k), "");

    // Soft reset with the records still owed, then rearm once the flush is over
    $display("[tb] read limit: soft reset with %0d records owed", limit_old_reads);
    soft_reset();
    waited = 0;
    do begin
      apb_read(REG_STATUS, status);
      waited++;
    end while ((status & STATUS_FLUSHING) != 0 && waited < LIMIT_FLUSH_CLOCKS);
    apb_read(REG_IRQ_STATUS, irq);
    check(irq[EV_FLUSHED] && (status & (STATUS_FLUSHING | STATUS_ARMED)) == 0, $sformatf(
          "soft reset: EV_FLUSHED %0d, STATUS 0x%08h", irq[EV_FLUSHED], status));
    apb_expect(REG_FLUSH_RANGE, FLUSH_VALID, 32'h0, "soft reset discards no tag");
    apb_write(REG_CTRL, CTRL_READ_ENABLE | CTRL_REARM);
    apb_expect(REG_STATUS, STATUS_ARMED, STATUS_ARMED, "armed after the rearm");
    apb_write(REG_IRQ_STATUS, 32'((1 << EVENTS) - 1));
    u_read_sink.hold = 1'b1;
    u_formatter.clear();
    if (drain_first) limit_drain_records(limit_old_reads, "old records before the new reads");

    // New reads, each judged against the reads in flight at its rise
    accepted = 0;
    error_seen = 1'b0;
    for (int k = limit_old_reads; k < read_count && !error_seen; k++) begin
      automatic int number = k - limit_old_reads + 1;
      automatic int in_flight;
      automatic bit expect_error;
      owed = limit_old_reads - (u_status_sink.records.size() < limit_old_reads ?
                                u_status_sink.records.size() : limit_old_reads);
      open_reads = accepted - (u_status_sink.records.size() - (limit_old_reads - owed));
      in_flight = owed + open_reads;
      expect_error = in_flight >= int'(LIMIT_READS_MAX);
      push_read_desc(k);
      limit_gate(k, (!drain_first && number == 2) ? limit_old_reads : 0, irq, status);
      error_seen = irq[EV_GATE_ERROR];
      $display("[tb] new read %0d: %0d read sectors in flight at its rise, gate error %0d",
               number, in_flight, error_seen);
      check(error_seen == expect_error && ((status & STATUS_ARMED) != 0) == !expect_error,
            $sformatf({"new read %0d: %0d read sectors in flight at its rise, gate error %0d ",
                       "and STATUS.ARMED %0d, expected %0d and %0d"}, number, in_flight,
                      error_seen, (status & STATUS_ARMED) != 0, expect_error, !expect_error));
      if (!error_seen) begin
        accepted++;
        check(in_flight + 1 <= int'(LIMIT_READS_MAX), $sformatf(
              "new read %0d taken with %0d read sectors in flight after its rise, at most %0d",
              number, in_flight + 1, LIMIT_READS_MAX));
      end else begin
        apb_read(REG_FLUSH_RANGE, data);
        check(data[31] && data[15:8] == 8'(number - 1) && data[7:0] == 8'(number - 1),
              $sformatf("FLUSH_RANGE 0x%08h names the erring read's tag %0d", data, number - 1));
      end
    end
    check(error_seen, $sformatf("a gate error within %0d new reads", read_count - limit_old_reads));

    // Release both streams, and check that every read taken leaves in order, stored or overrun
    $display("[tb] read limit: %0d new reads taken, streams released", accepted);
    u_read_sink.hold = 1'b0;
    u_status_sink.hold = 1'b0;
    waited = 0;
    while ((u_read_sink.packet_tag.size() < accepted ||
            u_status_sink.records.size() < limit_old_reads + accepted) &&
           waited < LIMIT_DRAIN_CLOCKS) begin
      @(negedge clk_i);
      waited++;
    end
    idle(2000);
    check(u_read_sink.packet_tag.size() == accepted &&
          u_status_sink.records.size() == limit_old_reads + accepted, $sformatf(
          "%0d packets and %0d records after the rearm, %0d reads taken",
          u_read_sink.packet_tag.size(), u_status_sink.records.size() - limit_old_reads,
          accepted));
    for (int k = 0; k < limit_old_reads && u_status_sink.records.size() > 0; k++)
      limit_record(u_status_sink.records.pop_front(), jh_tag_t'(k), k, SC_OK,
                   $sformatf("old read %0d", k));
    for (int k = 0; k < accepted && u_status_sink.records.size() > 0; k++) begin
      automatic int index = limit_old_reads + k;
      automatic jh_status_t seen = u_status_sink.records.pop_front();
      automatic jh_code_e code = seen.code == SC_OVERRUN ? SC_OVERRUN : SC_OK;
      automatic string name = $sformatf("new read %0d", k + 1);
      limit_record(seen, jh_tag_t'(k), index, code, name);
      compare_packet(jh_tag_t'(k), index, code == SC_OVERRUN, BEATS, name, "");
      expect_fmt(jh_tag_t'(k), OP_READ, code, name);
    end
  endtask

  // A noise-free read decodes, or overruns behind a held read stream
  task automatic limit_record(input jh_status_t seen, input jh_tag_t tag, input int k,
                              input jh_code_e code, input string name);
    check(seen.tag == tag && seen.lba == read_lba[k] && seen.code == code && !seen.timing_lost,
          $sformatf("%s: record tag %0d, LBA %h, code %0d, timing_lost %0d, expected %0d, %h, %0d, 0",
                    name, seen.tag, seen.lba, seen.code, seen.timing_lost, tag, read_lba[k],
                    code));
  endtask

  task automatic run_directed();
    $display("[tb] directed check %s", directed_name);
    if (directed_name == "reset_outputs") begin
      directed_reset_outputs();
    end else begin
      load_directed();
      hardware_reset(5);
      apb_write(REG_IRQ_ENABLE, 32'((1 << EVENTS) - 1));
      commit_directed_psets();
      apb_write(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE);
      case (directed_name)
        "split_short": directed_split_short();
        "gate_error_write": directed_gate_error_write();
        "gate_error_tuser": directed_gate_error_tuser();
        "desc_fifo": directed_desc_fifo();
        "read_limit_owed": directed_read_limit(1'b0);
        "read_limit_drained": directed_read_limit(1'b1);
        default: $fatal(1, "unknown directed check %s", directed_name);
      endcase
    end
    $display("[tb] done at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  endtask
