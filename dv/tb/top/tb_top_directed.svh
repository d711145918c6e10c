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
        default: $fatal(1, "unknown directed check %s", directed_name);
      endcase
    end
    $display("[tb] done at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  endtask
