// Write path with the recovery unit

module tb_wenc_recov
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
);

  localparam int unsigned L = lanes(BUILD);
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned T_READY = 2048;
  localparam int unsigned PREAMBLE = 320;
  localparam int unsigned SPLIT_PREAMBLE = 64;
  localparam int unsigned POSTAMBLE = 32;
  localparam int unsigned MARK_LEN = 16;
  localparam int unsigned SECTOR_CLOCKS = (PREAMBLE + 2 * MARK_LEN + CW_BITS + POSTAMBLE) / L + 64;
  localparam int unsigned WATCHDOG = 3000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic flush = 1'b0;
  jh_ctrl_t ctrl = '0;
  jh_pset_t psets[PSETS];
  logic [PSETS-1:0] pset_busy;
  logic rd_gate = 1'b0;
  logic wr_gate = 1'b0;
  logic desc_valid = 1'b0;
  logic desc_ready;
  jh_desc_t desc = '0;
  logic fmt_status_valid;
  jh_fmt_status_t fmt_status;
  logic flush_range_valid;
  jh_tag_t flush_first;
  jh_tag_t flush_last;
  logic [EVENTS-1:0] events_recov;
  logic [EVENTS-1:0] events_wenc;

  logic s_valid = 1'b0;
  logic s_ready;
  logic [DATA_W-1:0] s_data = '0;
  logic s_last = 1'b0;
  logic [LBA_TAG_W-1:0] s_user = '0;
  logic [L-1:0] nrz;
  logic nrz_enable;

  // Links between the two units, as in the top
  logic wdesc_valid;
  jh_write_sector_t wdesc;
  logic wr_start;
  logic wr_fragment;
  logic wr_discard;
  jh_tag_t wr_tag;
  logic wr_gate_inner;
  logic wr_done_valid;
  jh_fmt_status_t wr_done;

  // Read side, idle
  logic rd_start;
  logic rd_fragment;
  logic rd_gate_inner;
  jh_read_sector_t rd_sector;
  jh_pset_t rd_pset;
  logic rd_aborted;
  logic combine_valid;
  jh_slot_t combine_source;
  jh_slot_t combine_target;

  jh_recov #(
      .BUILD(BUILD)
  ) u_recov (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .ctrl_i             (ctrl),
      .psets_i            (psets),
      .pset_busy_o        (pset_busy),
      .rd_gate_i          (rd_gate),
      .wr_gate_i          (wr_gate),
      .servo_gate_i       (1'b0),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_i             (desc),
      .fmt_status_valid_o (fmt_status_valid),
      .fmt_status_o       (fmt_status),
      .wdesc_valid_o      (wdesc_valid),
      .wdesc_o            (wdesc),
      .wr_start_o         (wr_start),
      .wr_fragment_o      (wr_fragment),
      .wr_discard_o       (wr_discard),
      .wr_tag_o           (wr_tag),
      .wr_gate_o          (wr_gate_inner),
      .wr_done_valid_i    (wr_done_valid),
      .wr_done_i          (wr_done),
      .rd_start_o         (rd_start),
      .rd_fragment_o      (rd_fragment),
      .rd_gate_o          (rd_gate_inner),
      .rd_sector_o        (rd_sector),
      .rd_pset_o          (rd_pset),
      .rd_aborted_o       (rd_aborted),
      .fe_store_i         (1'b0),
      .fe_slot_i          ('0),
      .sync_valid_i       (1'b0),
      .sync_missed_i      (1'b0),
      .sync_origin_i      ('0),
      .rd_tvalid_i        (1'b0),
      .rd_tready_i        (1'b0),
      .rd_tlast_i         (1'b0),
      .rd_tuser_i         ('0),
      .done_valid_i       (1'b0),
      .done_i             ('0),
      .status_done_i      (1'b0),
      .status_owed_i      ('0),
      .held_valid_i       (1'b0),
      .held_slot_i        ('0),
      .combine_valid_o    (combine_valid),
      .combine_source_o   (combine_source),
      .combine_target_o   (combine_target),
      .combine_done_i     (1'b0),
      .flush_range_valid_o(flush_range_valid),
      .flush_first_o      (flush_first),
      .flush_last_o       (flush_last),
      .events_o           (events_recov)
  );

  jh_wenc #(
      .BUILD(BUILD)
  ) u_wenc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .psets_i        (psets),
      .s_wr_tvalid_i  (s_valid),
      .s_wr_tready_o  (s_ready),
      .s_wr_tdata_i   (s_data),
      .s_wr_tlast_i   (s_last),
      .s_wr_tuser_i   (s_user),
      .wdesc_valid_i  (wdesc_valid),
      .wdesc_i        (wdesc),
      .wr_start_i     (wr_start),
      .wr_fragment_i  (wr_fragment),
      .wr_discard_i   (wr_discard),
      .wr_tag_i       (wr_tag),
      .wr_gate_i      (wr_gate_inner),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done),
      .nrz_o          (nrz),
      .nrz_enable_o   (nrz_enable),
      .events_o       (events_wenc)
  );

  // Tie the two verdicts on every split write's first fragment
  tb_wenc_cut_check u_cut_check (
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

  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Formatter results and events
  jh_fmt_status_t results[$];
  int unsigned write_errors = 0;
  int unsigned gate_errors = 0;
  int unsigned flush_ranges = 0;

  // Clocks from the last enabled NRZ word to the newest result
  int unsigned enable_last = 0;
  int unsigned last_delay = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (nrz_enable) enable_last = cycle;
      if (fmt_status_valid) begin
        results.push_back(fmt_status);
        last_delay = cycle - enable_last;
      end
      if (events_wenc[EV_WRITE_ERROR] || events_recov[EV_WRITE_ERROR]) write_errors++;
      if (events_recov[EV_GATE_ERROR]) gate_errors++;
      if (flush_range_valid) flush_ranges++;
    end
  end

  // Host packets, one after another with no idle beat
  typedef struct {
    logic [LBA_W-1:0] lba;
    int bad_at;
  } packet_t;

  packet_t packets[$];
  int unsigned packets_sent = 0;
  int unsigned packets_taken = 0;
  int unsigned last_tlast_cycle = 0;

  initial begin
    forever begin
      @(negedge clk);
      if (packets.size() != 0) begin
        packet_t packet;
        packet = packets.pop_front();
        for (int beat = 0; beat < BEATS; beat++) begin
          s_valid = 1'b1;
          s_data = {packet.lba[31:0], 16'(beat), 16'(cycle)};
          s_last = (beat == BEATS - 1);
          s_user = (beat == packet.bad_at) ? ~packet.lba[LBA_TAG_W-1:0] :
              packet.lba[LBA_TAG_W-1:0];
          do begin
            #1;
            if (!rst_n) break;
            if (s_ready) break;
            @(negedge clk);
          end while (1);
          if (!rst_n) break;
          @(negedge clk);
        end
        s_valid = 1'b0;
        s_last  = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && s_valid && s_ready && s_last) begin
      packets_taken++;
      last_tlast_cycle = cycle;
    end
  end

  task automatic send_packet(logic [LBA_W-1:0] lba, int bad_at = -1);
    packets.push_back('{lba: lba, bad_at: bad_at});
    packets_sent++;
  endtask

  // Wait for every packet sent so far to transfer, with a limit
  task automatic wait_packets(int unsigned limit, string what);
    int unsigned start;
    start = cycle;
    while (packets_taken < packets_sent && cycle - start < limit) @(negedge clk);
    check(packets_taken == packets_sent, $sformatf(
          "%s: %0d of %0d packets taken", what, packets_taken, packets_sent));
  endtask

  // Offer one descriptor for a few clocks and give its tag, or -1 if it was refused
  jh_tag_t next_tag = '0;

  task automatic push(jh_op_e op, logic [LBA_W-1:0] lba, output int tag, input bit split = 1'b0,
                      input int unsigned split_bit = 0);
    desc_valid = 1'b1;
    desc = '0;
    desc.op = op;
    desc.lba = lba;
    desc.split = split;
    desc.split_bit = jh_index_t'(split_bit);
    tag = -1;
    for (int attempt = 0; attempt < 4; attempt++) begin
      #1;
      if (desc_ready) begin
        tag = int'(next_tag);
        next_tag++;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    desc_valid = 1'b0;
  endtask

  task automatic push_write(logic [LBA_W-1:0] lba, output int tag, input bit split = 1'b0,
                            input int unsigned split_bit = 0);
    push(OP_WRITE, lba, tag, split, split_bit);
    check(tag >= 0, $sformatf("write descriptor %h accepted", lba));
  endtask

  task automatic gate(ref logic line, input int unsigned length);
    line = 1'b1;
    repeat (length) @(negedge clk);
    line = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // A read gate with no read queued is a gate error and disarms the block
  task automatic gate_error();
    int unsigned errors_before;
    errors_before = gate_errors;
    gate(rd_gate, 20);
    check(gate_errors == errors_before + 1, "read gate with no read queued is a gate error");
  endtask

  task automatic rearm();
    ctrl.rearm = 1'b1;
    @(negedge clk);
    ctrl.rearm = 1'b0;
    repeat (2) @(negedge clk);
    next_tag = '0;
    check(desc_ready, "ready after rearm");
  endtask

  task automatic soft_reset();
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    repeat (4) @(negedge clk);
    rearm();
  endtask

  task automatic hard_reset();
    rst_n = 1'b0;
    packets.delete();
    s_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    packets_sent = 0;
    packets_taken = 0;
    next_tag = '0;
    results.delete();
    write_errors = 0;
    gate_errors = 0;
    flush_ranges = 0;
    @(negedge clk);
  endtask

  // Wait until the last packet is T_READY clocks old
  task automatic wait_ready();
    wait_packets(40000, "packets before the gate");
    while (cycle < last_tlast_cycle + T_READY + 50) @(negedge clk);
  endtask

  task automatic expect_results(int tags[$], jh_code_e codes[$], string what);
    repeat (20) @(negedge clk);
    check(results.size() == tags.size(), $sformatf(
          "%s: %0d results, expected %0d", what, results.size(), tags.size()));
    for (int index = 0; index < results.size() && index < tags.size(); index++) begin
      check(results[index].tag == jh_tag_t'(tags[index]) && results[index].code == codes[index],
            $sformatf(
            "%s: result %0d tag %0d code %0d, expected tag %0d code %0d", what, index,
            results[index].tag, results[index].code, tags[index], codes[index]));
    end
    results.delete();
  endtask

  // Write one whole sector after its packet is ready, and check its result
  task automatic write_sector(logic [LBA_W-1:0] lba, string what);
    int tag;
    push_write(lba, tag);
    send_packet(lba);
    wait_ready();
    gate(wr_gate, SECTOR_CLOCKS);
    expect_results('{tag}, '{SC_WRITTEN}, what);
    check(write_errors == 0, $sformatf("%s: no write error", what));
  endtask

  // Descriptor FIFO depth and ready
  task automatic scenario_fifo();
    int tag;
    int unsigned accepted;
    bit ready_before;
    $display("[wenc_recov] FIFO of 8 write descriptors");
    accepted = 0;
    for (int index = 0; index < 10; index++) begin
      push(OP_WRITE, 48'h1000 + 48'(index), tag);
      if (tag >= 0) accepted++;
      // Ready must not follow the op offered on desc_i
      if (index == 3) begin
        desc.op = OP_READ;
        #1;
        ready_before = desc_ready;
        desc.op = OP_WRITE;
        #1;
        check(ready_before && desc_ready, "ready with 4 writes held, whatever desc_i.op is");
      end
    end
    check(accepted == FIFO_DEPTH, $sformatf("%0d write descriptors accepted, expected 8",
                                           accepted));
    desc.op = OP_READ;
    #1;
    check(!desc_ready, "not ready with 8 held, offering a read");
    desc.op = OP_WRITE;
    #1;
    check(!desc_ready, "not ready with 8 held, offering a write");

    // Every held write is written in turn, with its packet
    for (int index = 0; index < 8; index++) send_packet(48'h1000 + 48'(index));
    for (int index = 0; index < 8; index++) begin
      int unsigned start;
      start = cycle;
      while (packets_taken < index + 1 && cycle - start < 40000) @(negedge clk);
      start = cycle;
      while (cycle < start + T_READY + 50) @(negedge clk);
      gate(wr_gate, SECTOR_CLOCKS);
      expect_results('{index}, '{SC_WRITTEN}, $sformatf("held write %0d", index));
    end
    wait_packets(1000, "held writes");

    // A mix of 4 writes and 4 reads fills the FIFO
    hard_reset();
    ctrl.read_enable  = 1'b1;
    ctrl.write_enable = 1'b1;
    accepted = 0;
    for (int index = 0; index < 10; index++) begin
      push((index % 2 == 0) ? OP_WRITE : OP_READ, 48'h2000 + 48'(index), tag);
      if (tag >= 0) accepted++;
    end
    check(accepted == FIFO_DEPTH, $sformatf("%0d mixed descriptors accepted, expected 8",
                                           accepted));
  endtask

  // Underruns free FIFO places while their packets are still owed, and the write path keeps up
  task automatic scenario_underrun_refill();
    int tag;
    int tags[$];
    jh_code_e codes[$];
    $display("[wenc_recov] underruns refill the FIFO before their packets come");
    for (int index = 0; index < 8; index++) push_write(48'h3000 + 48'(index), tag);
    // Each underrun frees a place that a new write takes at once
    for (int index = 0; index < 8; index++) begin
      gate(wr_gate, 200);
      push_write(48'h3100 + 48'(index), tag);
      tags.push_back(index);
      codes.push_back(SC_UNDERRUN);
    end
    expect_results(tags, codes, "underruns");
    // The owed packets are dropped, then the queued writes are written
    for (int index = 0; index < 8; index++) send_packet(48'h3000 + 48'(index));
    wait_packets(20000, "owed packets");
    for (int index = 0; index < 8; index++) send_packet(48'h3100 + 48'(index));
    for (int index = 0; index < 8; index++) begin
      int unsigned start;
      start = cycle;
      while (packets_taken < 9 + index && cycle - start < 40000) @(negedge clk);
      start = cycle;
      while (cycle < start + T_READY + 50) @(negedge clk);
      gate(wr_gate, SECTOR_CLOCKS);
      expect_results('{8 + index}, '{SC_WRITTEN}, $sformatf("refilled write %0d", index));
    end
    wait_packets(1000, "refilled writes");
    check(write_errors == 0, "no write error");
  endtask

  // A gate error after the packet, three times over (each discards the queued write)
  task automatic scenario_gate_error_repeat();
    int tag;
    int tags[$];
    jh_code_e codes[$];
    $display("[wenc_recov] gate error after the packet, three times");
    for (int round = 0; round < 3; round++) begin
      push_write(48'h4000 + 48'(round), tag);
      send_packet(48'h4000 + 48'(round));
      wait_packets(20000, $sformatf("round %0d", round));
      gate_error();
      rearm();
    end
    expect_results(tags, codes, "discarded writes");
    write_sector(48'h4100, "write after three discards");
  endtask

  // A bad packet of a discarded write gives no result
  task automatic scenario_gate_error_bad_packet();
    int tag;
    int tags[$];
    jh_code_e codes[$];
    $display("[wenc_recov] gate error before a bad beat");
    push_write(48'h5000, tag);
    send_packet(48'h5000, 500);
    repeat (20) @(negedge clk);
    gate_error();
    wait_packets(2000, "discarded bad packet");
    expect_results(tags, codes, "discarded bad packet");
    check(write_errors == 0, "no write error for a discarded write");
    rearm();
    write_sector(48'h5100, "write after a discarded bad packet");
  endtask

  // A gate error or a soft reset in each state of the write pipeline
  task automatic discard_in_state(string state, bit by_flush);
    int tag;
    int tags[$];
    jh_code_e codes[$];
    string what;
    what = $sformatf("%s in state %s", by_flush ? "soft reset" : "gate error", state);
    $display("[wenc_recov] %s", what);
    // Two writes, so that both buffers are in use where the state allows
    push_write(48'h6000, tag);
    push_write(48'h6001, tag);
    if (state != "queued") begin
      send_packet(48'h6000);
      send_packet(48'h6001);
    end
    case (state)
      "mid-packet": repeat (600) @(negedge clk);
      "encoding": begin
        while (packets_taken < packets_sent) @(negedge clk);
        repeat (100) @(negedge clk);
      end
      "ready": wait_ready();
      default: repeat (20) @(negedge clk);
    endcase
    if (by_flush) begin
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      repeat (4) @(negedge clk);
    end else begin
      gate_error();
    end
    if (state == "queued") begin
      send_packet(48'h6000);
      send_packet(48'h6001);
    end
    wait_packets(4000, what);
    expect_results(tags, codes, what);
    check(write_errors == 0, $sformatf("%s: no write error", what));
    rearm();
    write_sector(48'h6100, {"write after ", what});
    write_sector(48'h6101, {"second write after ", what});
  endtask

  // A gate error while a sector is being written or between its fragments spares that sector
  task automatic scenario_gate_error_started();
    int tag;
    int first;
    $display("[wenc_recov] gate error while a write is in progress");
    push_write(48'h7000, first, 1'b1, 20000);
    send_packet(48'h7000);
    push_write(48'h7001, tag);
    send_packet(48'h7001);
    wait_ready();
    gate(wr_gate, (PREAMBLE + 2 * MARK_LEN + 20000) / L + 16);
    gate_error();
    gate(wr_gate, SECTOR_CLOCKS);
    wait_packets(4000, "packets around a split sector");
    expect_results('{first}, '{SC_WRITTEN}, "split sector across a gate error");
    rearm();
    write_sector(48'h7100, "write after a gate error between fragments");
  endtask

  // A split write whose first gate falls before bit split_bit-1 is written ends at that fall
  task automatic scenario_split_cut();
    localparam int unsigned SPLIT_BIT = 20001;
    localparam int unsigned FIRST_BITS = PREAMBLE + 2 * MARK_LEN + SPLIT_BIT;
    localparam int unsigned FIRST_CLOCKS = (FIRST_BITS + L - 1) / L;
    int tag;
    int cut;
    int whole;
    int none[$];
    jh_code_e no_codes[$];
    int unsigned written_delay;
    int unsigned errors_before;
    $display("[wenc_recov] split writes whose first gate falls before the split");
    check(FIRST_BITS % L == 1, "bit split_bit-1 starts a clock of the first fragment");

    // Take the result delay of a whole sector
    write_sector(48'h8000, "write before the cut fragments");
    written_delay = last_delay;

    // Cut the first fragment far from its split
    push_write(48'h8100, cut, 1'b1, 20000);
    send_packet(48'h8100);
    push_write(48'h8101, whole);
    send_packet(48'h8101);
    wait_ready();
    gate(wr_gate, 1000);
    expect_results('{cut}, '{SC_ABORTED}, "first gate of 1,000 clocks");
    check(last_delay == written_delay, $sformatf(
          "abort %0d clocks after the last word, a written result %0d", last_delay, written_delay
          ));
    gate(wr_gate, SECTOR_CLOCKS);
    expect_results('{whole}, '{SC_WRITTEN}, "whole write after a cut first fragment");

    // Fall just after bit split_bit-1, which is a split
    push_write(48'h8200, tag, 1'b1, SPLIT_BIT);
    send_packet(48'h8200);
    wait_ready();
    gate(wr_gate, FIRST_CLOCKS);
    expect_results(none, no_codes, "first fragment up to bit split_bit-1");
    gate(wr_gate, SECTOR_CLOCKS);
    expect_results('{tag}, '{SC_WRITTEN}, "split after bit split_bit-1");

    // Fall one bit before it, with no write queued behind
    push_write(48'h8300, tag, 1'b1, SPLIT_BIT);
    send_packet(48'h8300);
    wait_ready();
    gate(wr_gate, FIRST_CLOCKS - 1);
    expect_results('{tag}, '{SC_ABORTED}, "first gate one bit short of the split");
    errors_before = gate_errors;
    gate(wr_gate, 20);
    check(gate_errors == errors_before + 1, "next write gate with no write queued is a gate error");
    expect_results(none, no_codes, "gate error behind a cut first fragment");
    rearm();
    write_sector(48'h8400, "write after a cut first fragment and a gate error");

    // Fall just after bit split_bit-1 where that bit is the last of a clock
    push_write(48'h8500, tag, 1'b1, SPLIT_BIT - 1);
    send_packet(48'h8500);
    wait_ready();
    gate(wr_gate, (FIRST_BITS - 1) / L);
    expect_results(none, no_codes, "first fragment ending on bit split_bit-1");
    gate(wr_gate, SECTOR_CLOCKS);
    expect_results('{tag}, '{SC_WRITTEN}, "split where bit split_bit-1 ends a clock");

    // Check that both units judged each of the four split sectors, two of them cut
    check(u_cut_check.agreed == 4 && u_cut_check.agreed_cut == 2, $sformatf(
          "%0d first fragments judged alike, %0d of them cut, expected 4 and 2",
          u_cut_check.agreed, u_cut_check.agreed_cut));
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    for (int set = 0; set < PSETS; set++) begin
      psets[set] = '0;
      psets[set].preamble_bits = 12'(PREAMBLE);
      psets[set].split_preamble_bits = 8'(SPLIT_PREAMBLE);
      psets[set].postamble_bits = 8'(POSTAMBLE);
      psets[set].mark_len = MARK_LEN_W'(MARK_LEN);
      psets[set].mark_primary = MARK_MAX'(24'h00A3C5);
      psets[set].mark_secondary = MARK_MAX'(24'h005C3A);
      psets[set].secondary_offset = INDEX_W'(17664);
      psets[set].rs_parity = RS_PARITY_W'(16);
    end
    $display("[wenc_recov] scenario %s, L=%0d", scenario, L);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    ctrl.read_enable  = 1'b1;
    ctrl.write_enable = 1'b1;

    if (scenario == "fifo") scenario_fifo();
    if (scenario == "underrun_refill") scenario_underrun_refill();
    if (scenario == "gate_error_repeat") scenario_gate_error_repeat();
    if (scenario == "gate_error_bad_packet") scenario_gate_error_bad_packet();
    if (scenario == "gate_error_started") scenario_gate_error_started();
    if (scenario == "split_cut") scenario_split_cut();
    if (scenario == "discard_states") begin
      string states[4] = '{"queued", "mid-packet", "encoding", "ready"};
      for (int by_flush = 0; by_flush < 2; by_flush++) begin
        foreach (states[index]) begin
          discard_in_state(states[index], by_flush[0]);
          hard_reset();
          ctrl.read_enable  = 1'b1;
          ctrl.write_enable = 1'b1;
        end
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wenc_recov failed");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

endmodule
