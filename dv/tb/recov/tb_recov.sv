// Sequencing unit testbench

module tb_recov;
  import jh_pkg::*;

  localparam jh_build_e BUILD = BUILD_LARGE;
  localparam int WATCHDOG = 200000;

  `include "recov/tb_recov_dut.svh"

  int                gate_errors = 0;
  int                read_aborts = 0;
  int                flushed_events = 0;
  int                flushed_cycle = -1;
  int                flush_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && events[EV_GATE_ERROR]) gate_errors++;
    if (rst_n && rd_aborted) read_aborts++;
    if (rst_n && events[EV_FLUSHED]) begin
      flushed_events++;
      flushed_cycle = cycle;
    end
    if (rst_n && flush) flush_cycle = cycle;
  end

  // Capture starts and formatter status
  int               read_starts = 0;
  jh_tag_t          started_writes[$];
  jh_write_sector_t forwarded[$];
  jh_fmt_status_t   statuses[$];
  int               fragments = 0;
  bit               flush_range_valid_seen = 1'b0;

  always @(posedge clk) if (rst_n && flush_range_valid) flush_range_valid_seen = 1'b1;

  // Count reads in flight as the interface defines them, for the transfers before the read limit
  int reads_in_flight = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_in_flight <= 0;
    end else if (flush) begin
      reads_in_flight <= int'(status_owed);
    end else begin
      reads_in_flight <= reads_in_flight + int'(rd_start) - int'(status_done);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_start) read_starts++;
      if (rd_fragment) fragments++;
      if (wr_start) started_writes.push_back(wr_tag);
      if (wdesc_valid) forwarded.push_back(wdesc);
      if (fmt_status_valid) statuses.push_back(fmt_status);
    end
  end

  // Expected pairing: every accepted descriptor by op, with the tag it was given
  typedef struct {
    jh_tag_t  tag;
    jh_desc_t desc;
  } accepted_t;

  accepted_t reads_queued[$];
  accepted_t writes_queued[$];
  jh_tag_t   expected_tag = '0;
  jh_tag_t   last_write_tag = '0;
  bit        armed = 1'b1;
  int        start_checks = 0;
  int        start_errors = 0;

  // Check what the datapath sees in the clock of each gate rise
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_queued.delete();
      writes_queued.delete();
      expected_tag = '0;
      armed = 1'b1;
    end else begin
      if (rd_start) begin
        start_checks++;
        if (reads_queued.size() == 0) begin
          start_errors++;
          $display("FAIL at cycle %0d: read start with no read queued", cycle);
        end else begin
          accepted_t want;
          want = reads_queued.pop_front();
          if (rd_sector.tag !== want.tag || rd_sector.lba !== want.desc.lba ||
              rd_sector.pset !== want.desc.pset || rd_sector.split !== want.desc.split ||
              rd_sector.split_bit !== want.desc.split_bit || rd_pset !== psets[want.desc.pset]) begin
            start_errors++;
            $display("FAIL at cycle %0d: read start shows tag %0d LBA %0h set %0d, paired tag %0d LBA %0h set %0d",
                     cycle, rd_sector.tag, rd_sector.lba, rd_sector.pset, want.tag, want.desc.lba,
                     want.desc.pset);
          end
        end
      end
      if (wr_start) begin
        start_checks++;
        if (writes_queued.size() != 0 && wr_tag === writes_queued[0].tag) begin
          last_write_tag = wr_tag;
          void'(writes_queued.pop_front());
        end else if (wr_tag !== last_write_tag) begin
          start_errors++;
          $display("FAIL at cycle %0d: write start with tag %0d", cycle, wr_tag);
        end
      end
      if (desc_valid && desc_ready) begin
        if (desc.op == OP_READ) reads_queued.push_back('{tag: expected_tag, desc: desc});
        else writes_queued.push_back('{tag: expected_tag, desc: desc});
        expected_tag++;
      end
      if (flush || events[EV_GATE_ERROR]) begin
        reads_queued.delete();
        writes_queued.delete();
        armed = 1'b0;
      end else if (ctrl.rearm && !armed) begin
        armed = 1'b1;
        expected_tag = '0;
      end
    end
  end

  // Scheduler and buffer stand-ins for combining
  bit              grant_store = 1'b1;
  jh_slot_t        grant_slot = '0;
  int              merge_delay = 4;
  int              merges = 0;
  int              merge_errors = 0;
  int              merges_ignored = 0;
  int              merges_unheld = 0;
  int              merge_wait = 0;
  bit              merge_ignored = 1'b0;
  bit              release_at_rise = 1'b0;
  bit              store_hold = 1'b0;
  int              sync_cycle = -1;
  int              request_cycle = -1;
  logic            combine_valid_q;
  jh_slot_t        merge_source;
  jh_slot_t        merge_target;
  jh_read_sector_t start_sector;
  bit              start_seen = 1'b0;
  jh_pset_t        start_set;

  // Pulse RELEASE_HELD in the clock a merge command rises, when asked
  always_comb begin
    ctrl_dut              = ctrl;
    ctrl_dut.release_held = ctrl.release_held | (release_at_rise && combine_valid && !combine_valid_q);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_store        <= 1'b0;
      combine_done    <= 1'b0;
      combine_valid_q <= 1'b0;
      merge_wait = 0;
      merge_ignored = 1'b0;
    end else begin
      fe_store        <= (rd_start && grant_store) || (store_hold && fe_store && !rd_start);
      if (sync_valid) sync_cycle = cycle;
      if (combine_valid && !combine_valid_q) request_cycle = cycle;
      combine_valid_q <= combine_valid;
      fe_slot  <= grant_slot;
      // Take the combine flag in the clock after the gate rise, where jh_recov gives it
      if (start_seen) start_sector.combine = rd_sector.combine;
      start_seen = rd_start;
      if (rd_start) begin
        start_sector = rd_sector;
        start_set    = rd_pset;
      end

      // Flag a merge command that rises while no slot is held
      if (combine_valid && !combine_valid_q && !held_valid) begin
        merges_unheld++;
        $display("FAIL at cycle %0d: merge command rose with no slot held", cycle);
      end

      // Answer a merge after a few clocks and check that its command holds still
      // A request whose first clock meets a release is ignored and never answered, as the
      // scheduler frees the slot in that clock.
      combine_done <= 1'b0;
      if (combine_valid && !combine_done) begin
        if (merge_wait == 0 && (ctrl_dut.release_held || !held_valid)) begin
          merge_ignored = 1'b1;
          merges_ignored++;
        end else if (merge_wait == 0) begin
          merges++;
          merge_source = combine_source;
          merge_target = combine_target;
        end else if (!merge_ignored &&
                     (combine_source !== merge_source || combine_target !== merge_target)) begin
          merge_errors++;
          $display("FAIL at cycle %0d: merge command changed while waiting", cycle);
        end
        merge_wait++;
        if (merge_wait == merge_delay && !merge_ignored) combine_done <= 1'b1;
      end else begin
        merge_wait = 0;
        merge_ignored = 1'b0;
      end
    end
  end

  // Push one descriptor through the formatter port
  task automatic push(input jh_op_e op, input logic [LBA_W-1:0] lba, input logic split = 1'b0,
                      input jh_pset_id_t set = '0);
    desc_valid     <= 1'b1;
    desc           <= '0;
    desc.op        <= op;
    desc.lba       <= lba;
    desc.pset      <= set;
    desc.split     <= split;
    desc.split_bit <= 16'd1000;
    @(posedge clk);
    while (!desc_ready) @(posedge clk);
    desc_valid <= 1'b0;
  endtask

  // Send read beats, ending with TLAST and the sector's result unless told otherwise
  task automatic stream_packet(input jh_tag_t tag, input int beats, input bit finish = 1'b1);
    for (int beat = 0; beat < beats; beat++) begin
      rd_tvalid   <= 1'b1;
      rd_tready   <= 1'b1;
      rd_tuser    <= tag;
      rd_tlast    <= finish && (beat == beats - 1);
      done_valid  <= finish && (beat == beats - 1);
      done        <= '{tag: tag, op: OP_READ, code: SC_OK, held: 1'b0, timing_lost: 1'b0};
      @(posedge clk);
    end
    rd_tvalid  <= 1'b0;
    rd_tlast   <= 1'b0;
    done_valid <= 1'b0;
  endtask

  // Pulse the soft reset and return the range reported for it
  task automatic soft_reset(output bit reported, output int quiet_event);
    int events_before;
    events_before = flushed_events;
    flush_range_valid_seen = 1'b0;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    repeat (6) @(posedge clk);
    reported = flush_range_valid_seen;
    quiet_event = (flushed_events == events_before) ? -1 : flushed_cycle - flush_cycle;
  endtask

  // Finish a write gate with the write path's result a few clocks later
  task automatic write_sector(input int length, input jh_code_e code, output jh_fmt_status_t seen);
    jh_tag_t tag;
    statuses.delete();
    wr_gate <= 1'b1;
    @(posedge clk);
    tag = wr_tag;
    repeat (length - 1) @(posedge clk);
    wr_gate <= 1'b0;
    repeat (3) @(posedge clk);
    wr_done_valid <= 1'b1;
    wr_done       <= '{tag: tag, op: OP_WRITE, code: code, held: 1'b0, timing_lost: 1'b0};
    @(posedge clk);
    wr_done_valid <= 1'b0;
    repeat (4) @(posedge clk);
    seen = (statuses.size() == 1) ? statuses[0] :
        '{tag: '1, op: OP_READ, code: SC_OK, held: 1'b1, timing_lost: 1'b0};
  endtask

  // Raise and drop one gate
  task automatic gate(input bit write, input int length);
    if (write) wr_gate <= 1'b1;
    else rd_gate <= 1'b1;
    repeat (length) @(posedge clk);
    wr_gate <= 1'b0;
    rd_gate <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Raise and drop the read gate with a found sync result at the given origin in its clock 50
  task automatic read_gate(input int length, input int origin);
    for (int clock = 0; clock < length; clock++) begin
      rd_gate     <= 1'b1;
      sync_valid  <= (clock == 50);
      sync_missed <= 1'b0;
      sync_origin <= jh_index_t'(origin);
      @(posedge clk);
    end
    rd_gate    <= 1'b0;
    sync_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Read one sector through its gate and sync result, with the combine flag and set given
  jh_tag_t next_read_tag = '0;

  task automatic combine_read(input logic [LBA_W-1:0] lba, input jh_pset_id_t set,
                              input bit combine, input jh_slot_t slot, input bit missed = 1'b0,
                              input bit stored = 1'b1, input bit split = 1'b0);
    desc_valid     <= 1'b1;
    desc           <= '0;
    desc.op        <= OP_READ;
    desc.lba       <= lba;
    desc.pset      <= set;
    desc.combine   <= combine;
    desc.split     <= split;
    desc.split_bit <= 16'd1000;
    @(posedge clk);
    while (!desc_ready) @(posedge clk);
    desc_valid  <= 1'b0;
    grant_slot  <= slot;
    grant_store <= stored;
    @(posedge clk);
    rd_gate <= 1'b1;
    repeat (8) @(posedge clk);
    if (split) begin
      rd_gate     <= 1'b0;
      sync_valid  <= 1'b1;
      sync_missed <= 1'b0;
      @(posedge clk);
      sync_valid <= 1'b0;
      repeat (3) @(posedge clk);
      rd_gate <= 1'b1;
      repeat (8) @(posedge clk);
    end
    sync_valid  <= 1'b1;
    sync_missed <= missed;
    @(posedge clk);
    sync_valid  <= 1'b0;
    sync_missed <= 1'b0;
    rd_gate     <= 1'b0;
    repeat (12) @(posedge clk);
  endtask

  // Give a read result and return what the formatter saw for it
  task automatic finish_read(input jh_tag_t tag, input jh_code_e code,
                             output jh_fmt_status_t seen);
    statuses.delete();
    done_valid  <= 1'b1;
    done        <= '{tag: tag, op: OP_READ, code: code, held: 1'b0, timing_lost: 1'b0};
    status_done <= 1'b1;
    @(posedge clk);
    done_valid  <= 1'b0;
    status_done <= 1'b0;
    repeat (3) @(posedge clk);
    seen = (statuses.size() == 1) ? statuses[0] :
        '{tag: ~tag, op: OP_WRITE, code: SC_OK, held: 1'b0, timing_lost: 1'b0};
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    flush         = 1'b0;
    ctrl          = '0;
    rd_gate       = 1'b0;
    wr_gate       = 1'b0;
    servo_gate    = 1'b0;
    desc_valid    = 1'b0;
    desc          = '0;
    wr_done_valid = 1'b0;
    wr_done       = '0;
    done_valid    = 1'b0;
    done          = '0;
    status_done   = 1'b0;
    rd_tvalid     = 1'b0;
    rd_tready     = 1'b0;
    rd_tlast      = 1'b0;
    rd_tuser      = '0;
    held_valid    = 1'b0;
    held_slot     = '0;
    sync_valid    = 1'b0;
    sync_missed   = 1'b0;
    sync_origin   = '0;
    fe_slot       = '0;
    for (int set = 0; set < PSETS; set++) begin
      psets[set] = '0;
      psets[set].max_iterations = jh_iter_t'(set + 4);
    end
    // Set 1 frames with the reset values, set 2 with a shorter preamble and longer marks
    psets[1].preamble_bits       = 12'd320;
    psets[1].split_preamble_bits = 8'd64;
    psets[1].postamble_bits      = 8'd32;
    psets[1].mark_len            = 5'd16;
    psets[1].secondary_offset    = 16'd17664;
    psets[2].preamble_bits       = 12'd160;
    psets[2].split_preamble_bits = 8'd64;
    psets[2].postamble_bits      = 8'd40;
    psets[2].mark_len            = 5'd20;
    psets[2].secondary_offset    = 16'd20000;
    reset_all();
    ctrl.read_enable  = 1'b1;
    ctrl.write_enable = 1'b1;

    // Tags follow acceptance order and writes are forwarded
    $display("[recov] tags and forwarding");
    push(OP_WRITE, 48'h100);
    push(OP_READ, 48'h101);
    push(OP_READ, 48'h102, 1'b0, 2'd2);
    repeat (2) @(posedge clk);
    check(forwarded.size() == 1, "one write descriptor forwarded");
    if (forwarded.size() == 1) begin
      check(forwarded[0].tag == 8'd0 && forwarded[0].lba == 48'h100, "forwarded tag and LBA");
    end
    check(pset_busy == 4'b0001, "a queued write holds its set, queued reads do not");

    // A gate pairs with the oldest descriptor of its own op
    $display("[recov] gate pairing");
    gate(0, 20);
    check(read_starts == 1, "one read start");
    check(rd_sector.tag == 8'd1 && rd_sector.lba == 48'h101, "read skips the older write");
    gate(0, 20);
    check(rd_sector.tag == 8'd2 && rd_pset.max_iterations == 4'd6, "second read takes set 2");
    check(pset_busy == 4'b0101, "started read holds its set");
    gate(1, 20);
    check(started_writes.size() == 1 && started_writes[0] == 8'd0, "write gate takes tag 0");
    check(gate_errors == 0, "no gate error in normal pairing");

    // Completions reach the formatter, two in one clock
    $display("[recov] formatter status");
    statuses.delete();
    @(posedge clk);
    wr_done_valid <= 1'b1;
    wr_done       <= '{tag: 8'd0, op: OP_WRITE, code: SC_WRITTEN, held: 1'b0, timing_lost: 1'b0};
    done_valid    <= 1'b1;
    done          <= '{tag: 8'd1, op: OP_READ, code: SC_OK, held: 1'b0, timing_lost: 1'b0};
    @(posedge clk);
    wr_done_valid <= 1'b0;
    done          <= '{tag: 8'd2, op: OP_READ, code: SC_FAILED, held: 1'b0, timing_lost: 1'b0};
    @(posedge clk);
    done_valid <= 1'b0;
    repeat (6) @(posedge clk);
    check(statuses.size() == 3, "three formatter records");
    if (statuses.size() == 3) begin
      check(statuses[0].tag == 8'd0 && statuses[1].tag == 8'd1 && statuses[2].tag == 8'd2,
            "formatter records in arrival order");
    end
    check(pset_busy == 4'b0000, "no set busy after results");

    // A gate with no descriptor disarms and discards the queue
    $display("[recov] gate error and rearm");
    push(OP_WRITE, 48'h180);
    gate(0, 10);
    check(gate_errors == 1, "read gate with only a write queued is an error");
    check(pset_busy == 4'b0000, "a write discarded by a gate error frees its set");
    check(flush_range_valid_seen && flush_first == 8'd3 && flush_last == 8'd3,
          $sformatf("queued write reported, range %0d..%0d", flush_first, flush_last));
    desc_valid <= 1'b1;
    desc       <= '0;
    repeat (5) @(posedge clk);
    check(!desc_ready, "no descriptor accepted while disarmed");
    desc_valid <= 1'b0;
    gate(0, 10);
    check(gate_errors == 1, "gates ignored without further errors while disarmed");
    ctrl.rearm <= 1'b1;
    @(posedge clk);
    ctrl.rearm <= 1'b0;
    @(posedge clk);
    push(OP_READ, 48'h200);
    gate(0, 10);
    check(rd_sector.tag == 8'd0 && rd_sector.lba == 48'h200, "tags restart after rearm");

    // Disabled op, other gate high and servo gate are errors
    $display("[recov] gate error conditions");
    ctrl.read_enable = 1'b0;
    push(OP_READ, 48'h210);
    gate(0, 10);
    check(gate_errors == 2, "read gate with reads disabled is an error");
    ctrl.read_enable = 1'b1;
    ctrl.rearm <= 1'b1;
    @(posedge clk);
    ctrl.rearm <= 1'b0;
    @(posedge clk);
    push(OP_READ, 48'h220);
    servo_gate <= 1'b1;
    gate(0, 10);
    servo_gate <= 1'b0;
    check(gate_errors == 3, "read gate during the servo gate is an error");
    ctrl.rearm <= 1'b1;
    @(posedge clk);
    ctrl.rearm <= 1'b0;
    @(posedge clk);
    push(OP_READ, 48'h230);
    push(OP_WRITE, 48'h231);
    rd_gate <= 1'b1;
    wr_gate <= 1'b1;
    @(posedge clk);
    rd_gate <= 1'b0;
    wr_gate <= 1'b0;
    repeat (3) @(posedge clk);
    check(gate_errors == 4, "gates rising together are errors");
    check(flush_first == 8'd0 && flush_last == 8'd1, "both queued descriptors reported");

    // A soft reset flushes sectors in flight and queued descriptors
    $display("[recov] soft reset");
    ctrl.rearm <= 1'b1;
    @(posedge clk);
    ctrl.rearm <= 1'b0;
    @(posedge clk);
    push(OP_READ, 48'h300);
    gate(0, 10);
    push(OP_WRITE, 48'h301);
    push(OP_READ, 48'h302);
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    check(!desc_ready, "descriptor port closed in the soft reset pulse");
    repeat (3) @(posedge clk);
    check(flush_first == 8'd0 && flush_last == 8'd2, $sformatf(
          "flush range %0d..%0d", flush_first, flush_last));
    check(pset_busy == 4'b0000, "no set busy after a soft reset");
    gate(0, 10);
    check(!rd_gate_q, "gates ignored until rearm");
    ctrl.rearm <= 1'b1;
    @(posedge clk);
    ctrl.rearm <= 1'b0;
    push(OP_READ, 48'h400);
    gate(0, 10);
    check(rd_sector.tag == 8'd0 && rd_sector.lba == 48'h400, "tags restart after the rearm");

    // A split sector keeps its descriptor across the wedge
    $display("[recov] split sector");
    fragments = 0;
    push(OP_READ, 48'h500, 1'b1);
    push(OP_READ, 48'h501);
    gate(0, 10);
    gate(0, 10);
    check(fragments == 1, "second fragment continues the sector");
    check(rd_sector.lba == 48'h500, "split sector keeps its descriptor");
    gate(0, 10);
    check(rd_sector.lba == 48'h501, "next gate takes the next descriptor");

    // Sixteen reads without status records block the next read gate
    $display("[recov] read limit");
    ctrl.rearm <= 1'b1;
    @(posedge clk);
    ctrl.rearm <= 1'b0;
    @(posedge clk);
    begin
      int records;
      records = reads_in_flight;
      $display("[recov] %0d status records transferred first", records);
      status_done <= 1'b1;
      repeat (records) @(posedge clk);
      status_done <= 1'b0;
    end
    for (int index = 0; index < 16; index++) begin
      push(OP_READ, 48'h600 + index);
      gate(0, 5);
    end
    check(gate_errors == 4, "sixteen reads in flight are allowed");
    push(OP_READ, 48'h700);
    gate(0, 5);
    check(gate_errors == 5, "the seventeenth read in flight is an error");

    // Hardware reset in the middle of a gate
    $display("[recov] hardware reset mid-gate");
    rd_gate <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    #1;
    check(!desc_ready && !rd_gate_q, "ports closed in reset");
    rst_n <= 1'b1;
    rd_gate <= 1'b0;
    @(posedge clk);
    #1;
    check(desc_ready, "descriptor port open from the first clock after reset");
    push(OP_READ, 48'h800);
    gate(0, 10);
    check(rd_sector.tag == 8'd0 && rd_sector.lba == 48'h800, "fresh tags after reset");

    // Close that read with a missed sync result, or the next read start would abort it
    sync_valid  <= 1'b1;
    sync_missed <= 1'b1;
    @(posedge clk);
    sync_valid  <= 1'b0;
    sync_missed <= 1'b0;

    // Read gates against the codeword placed at its nominal origin
    $display("[recov] read gate abort at the nominal origin");
    begin
      // With no search window, b_W L is the preamble and the origin is mark_len.
      // Set 1: 320 + 16 + 35,328 + 16 = 35,680 bits, 4,460 clocks of 8 bits
      // Set 2: 160 + 20 + 35,328 + 20 = 35,528 bits, 4,441 clocks
      // Split at 1,000, set 1: 64 + 16 + 34,328 + 16 = 34,424 bits, 4,303 clocks
      int aborts;
      aborts = read_aborts;
      push(OP_READ, 48'h900, 1'b0, 2'd1);
      read_gate(4460, 16);
      check(read_aborts == aborts, "a set 1 read gate of 4,460 clocks covers the codeword");
      push(OP_READ, 48'h901, 1'b0, 2'd1);
      read_gate(4459, 16);
      check(read_aborts == aborts + 1, "a set 1 read gate of 4,459 clocks is an abort");
      push(OP_READ, 48'h902, 1'b0, 2'd2);
      read_gate(4441, 20);
      check(read_aborts == aborts + 1, "a set 2 read gate of 4,441 clocks covers the codeword");
      push(OP_READ, 48'h903, 1'b0, 2'd2);
      read_gate(4440, 20);
      check(read_aborts == aborts + 2, "a set 2 read gate of 4,440 clocks is an abort");
      push(OP_READ, 48'h904, 1'b1, 2'd1);
      gate(0, 100);
      check(read_aborts == aborts + 2, "the gate fall at a split is not an abort");
      read_gate(4303, 16);
      check(read_aborts == aborts + 2, "a second fragment of 4,303 clocks covers the codeword");
      push(OP_READ, 48'h905, 1'b1, 2'd1);
      gate(0, 100);
      read_gate(4302, 16);
      check(read_aborts == aborts + 3, "a second fragment of 4,302 clocks is an abort");

      // Start the next read before the short read's sync result, which then never comes
      push(OP_READ, 48'h906, 1'b0, 2'd1);
      push(OP_READ, 48'h907, 1'b0, 2'd1);
      rd_gate <= 1'b1;
      repeat (100) @(posedge clk);
      rd_gate <= 1'b0;
      repeat (3) @(posedge clk);
      read_gate(4460, 16);
      check(read_aborts == aborts + 4, "a read start before the sync result aborts the read");
    end

    // Write gates against the sector span, postamble included
    $display("[recov] write gate abort");
    begin
      // Set 1: 35,680 + 32 = 35,712 bits, 4,464 clocks
      // Set 2: 35,528 + 40 = 35,568 bits, 4,446 clocks
      // Split at 1,000, set 1: 34,424 + 32 = 34,456 bits, 4,307 clocks, after a first gate of
      // 1,336 bits, 167 clocks
      jh_fmt_status_t seen;
      push(OP_WRITE, 48'hA00, 1'b0, 2'd1);
      write_sector(4464, SC_WRITTEN, seen);
      check(seen.op == OP_WRITE && seen.code == SC_WRITTEN, $sformatf(
            "a set 1 write gate of 4,464 clocks is written (code %0d)", seen.code));
      push(OP_WRITE, 48'hA01, 1'b0, 2'd1);
      write_sector(4463, SC_WRITTEN, seen);
      check(seen.code == SC_ABORTED, $sformatf(
            "a set 1 write gate of 4,463 clocks is aborted (code %0d)", seen.code));
      push(OP_WRITE, 48'hA02, 1'b0, 2'd2);
      write_sector(4446, SC_WRITTEN, seen);
      check(seen.code == SC_WRITTEN, "a set 2 write gate of 4,446 clocks is written");
      push(OP_WRITE, 48'hA03, 1'b0, 2'd2);
      write_sector(4445, SC_WRITTEN, seen);
      check(seen.code == SC_ABORTED, "a set 2 write gate of 4,445 clocks is aborted");
      push(OP_WRITE, 48'hA04, 1'b0, 2'd1);
      write_sector(100, SC_UNDERRUN, seen);
      check(seen.code == SC_UNDERRUN, "an underrun stays an underrun on a short gate");
      push(OP_WRITE, 48'hA05, 1'b1, 2'd1);
      gate(1, 167);
      write_sector(4307, SC_WRITTEN, seen);
      check(seen.code == SC_WRITTEN, "a split write whose second gate covers 4,307 clocks");
      push(OP_WRITE, 48'hA06, 1'b1, 2'd1);
      gate(1, 167);
      write_sector(4306, SC_WRITTEN, seen);
      check(seen.code == SC_ABORTED, "a split write whose second gate falls one clock early");
      check(pset_busy == 4'b0111, "started reads hold their sets, finished writes do not");
    end

    // Soft reset against the read packet on the stream
    $display("[recov] flush range and flush event");
    begin
      bit reported;
      int quiet;
      reset_all();

      // Tag 0 has left, tag 1's packet is open and held, tag 2 is queued
      push(OP_READ, 48'hB00);
      push(OP_READ, 48'hB01);
      push(OP_READ, 48'hB02);
      gate(0, 10);
      gate(0, 10);
      stream_packet(8'd0, 4);
      rd_tvalid <= 1'b1;
      rd_tready <= 1'b1;
      rd_tuser  <= 8'd1;
      repeat (3) @(posedge clk);
      rd_tready <= 1'b0;
      @(posedge clk);
      soft_reset(reported, quiet);
      check(reported && flush_first == 8'd2 && flush_last == 8'd2, $sformatf(
            "open packet left out of the range, %0d..%0d", flush_first, flush_last));
      check(quiet == -1, "no flush event while the read stream closes a packet");
      stream_packet(8'd1, 2);

      // No packet open: the event follows the pulse
      ctrl.rearm <= 1'b1;
      @(posedge clk);
      ctrl.rearm <= 1'b0;
      @(posedge clk);
      push(OP_READ, 48'hB10);
      push(OP_READ, 48'hB11);
      gate(0, 10);
      soft_reset(reported, quiet);
      check(reported && flush_first == 8'd0 && flush_last == 8'd1, $sformatf(
            "started and queued reads discarded, %0d..%0d", flush_first, flush_last));
      check(quiet == 1, $sformatf("flush event in the cycle after the pulse (%0d)", quiet));

      // A TLAST in the pulse clock completes its sector, once the status queue has room
      ctrl.rearm <= 1'b1;
      @(posedge clk);
      ctrl.rearm <= 1'b0;
      @(posedge clk);
      transfer_records();
      push(OP_READ, 48'hB20);
      push(OP_READ, 48'hB21);
      push(OP_READ, 48'hB22);
      gate(0, 10);
      gate(0, 10);
      stream_packet(8'd0, 3, 1'b0);
      quiet = flushed_events;
      rd_tvalid  <= 1'b1;
      rd_tready  <= 1'b1;
      rd_tuser   <= 8'd0;
      rd_tlast   <= 1'b1;
      done_valid <= 1'b1;
      done       <= '{tag: 8'd0, op: OP_READ, code: SC_OK, held: 1'b0, timing_lost: 1'b0};
      flush      <= 1'b1;
      @(posedge clk);
      rd_tvalid  <= 1'b0;
      rd_tlast   <= 1'b0;
      done_valid <= 1'b0;
      flush      <= 1'b0;
      repeat (6) @(posedge clk);
      check(flush_first == 8'd1 && flush_last == 8'd2, $sformatf(
            "sector finished in the pulse clock kept out, %0d..%0d", flush_first, flush_last));
      check(flushed_events == quiet + 1 && flushed_cycle == flush_cycle + 1,
            "flush event in the cycle after the pulse once the packet has ended");

      // A presented beat that has not transferred opens the packet
      ctrl.rearm <= 1'b1;
      @(posedge clk);
      ctrl.rearm <= 1'b0;
      @(posedge clk);
      push(OP_READ, 48'hB30);
      push(OP_READ, 48'hB31);
      gate(0, 10);
      rd_tvalid <= 1'b1;
      rd_tready <= 1'b0;
      rd_tuser  <= 8'd0;
      @(posedge clk);
      soft_reset(reported, quiet);
      check(reported && flush_first == 8'd1 && flush_last == 8'd1, $sformatf(
            "presented packet left out of the range, %0d..%0d", flush_first, flush_last));
      check(quiet == -1, "no flush event while a presented packet is closed");
      stream_packet(8'd0, 2);
    end

    // Retries with other sets, held slot and merges into it
    $display("[recov] combining retries");
    begin
      jh_fmt_status_t seen;
      int             merges_before;
      int             ignored_before;
      reset_all();

      // Sets 1 and 2 share target and taps, set 3 differs in one tap
      psets[1].target = '{7'd10, 7'd20, 7'd30, 7'd20, 7'd10};
      psets[2].target = psets[1].target;
      psets[3].target = psets[1].target;
      psets[1].fir_init[7] = 10'd128;
      psets[2].fir_init[7] = 10'd128;
      psets[3].fir_init[7] = 10'd127;

      // A failed combining read with no slot held becomes the held read
      combine_read(48'hC00, 2'd1, 1'b1, 3'd2);
      check(start_sector.tag == 8'd0 && start_sector.combine, "first combining read keeps its flag");
      held_valid <= 1'b1;
      held_slot  <= 3'd2;
      finish_read(8'd0, SC_FAILED, seen);
      check(seen.tag == 8'd0 && seen.code == SC_FAILED && seen.held, $sformatf(
            "failed combining read reported held (tag %0d code %0d held %0d)", seen.tag, seen.code,
            seen.held));

      // A plain read that fails leaves the hold alone
      combine_read(48'hC01, 2'd1, 1'b0, 3'd3);
      finish_read(8'd1, SC_FAILED, seen);
      check(seen.tag == 8'd1 && !seen.held, "failed plain read is not held");

      // A retry on set 2 keeps target and taps, so it is merged into the held slot
      merges_before = merges;
      combine_read(48'hC00, 2'd2, 1'b1, 3'd4);
      check(start_sector.combine && start_sector.pset == 2'd2 && start_set == psets[2],
            "retry on set 2 starts with set 2 and the combine flag");
      check(merges == merges_before + 1 && merge_source == 3'd4 && merge_target == 3'd2, $sformatf(
            "retry merged from slot %0d into slot %0d", merge_source, merge_target));
      check(!combine_valid, "merge command drops after its done");
      finish_read(8'd2, SC_FAILED, seen);
      check(seen.tag == 8'd2 && seen.code == SC_FAILED && seen.held, "failed second read stays held");

      // A retry on set 3 differs in one tap, so it is decoded alone
      merges_before = merges;
      combine_read(48'hC00, 2'd3, 1'b1, 3'd5);
      check(!start_sector.combine && start_set == psets[3], "retry on set 3 is handed over alone");
      check(merges == merges_before, "retry on set 3 is not merged");
      finish_read(8'd3, SC_FAILED, seen);
      check(seen.tag == 8'd3 && !seen.held, "failed retry decoded alone is not held");

      // Third and fourth reads, after which the hold ends
      combine_read(48'hC00, 2'd1, 1'b1, 3'd0);
      check(merges == merges_before + 1 && merge_source == 3'd0 && merge_target == 3'd2,
            "third read merged");
      finish_read(8'd4, SC_FAILED, seen);
      check(seen.held, "failed third read stays held");
      combine_read(48'hC00, 2'd2, 1'b1, 3'd1);
      check(merges == merges_before + 2 && merge_source == 3'd1, "fourth read merged");
      finish_read(8'd5, SC_FAILED, seen);
      check(seen.tag == 8'd5 && seen.code == SC_FAILED && !seen.held,
            "failed fourth read is not held");
      combine_read(48'hC00, 2'd1, 1'b1, 3'd3);
      check(merges == merges_before + 2, "no fifth read merged while the release is pending");
      finish_read(8'd6, SC_OK, seen);
      check(seen.tag == 8'd6 && seen.code == SC_OK && !seen.held, "good read is not held");
      held_valid <= 1'b0;
      @(posedge clk);

      // A new hold, then a retry whose mark is missed is not merged
      combine_read(48'hC10, 2'd1, 1'b1, 3'd3);
      held_valid <= 1'b1;
      held_slot  <= 3'd3;
      finish_read(8'd7, SC_FAILED, seen);
      check(seen.tag == 8'd7 && seen.held, "new hold after a release");
      merges_before = merges;
      combine_read(48'hC10, 2'd1, 1'b1, 3'd0, 1'b1);
      check(merges == merges_before, "retry with no mark found is not merged");
      finish_read(8'd8, SC_SYNC_MISSED, seen);
      check(seen.tag == 8'd8 && seen.code == SC_SYNC_MISSED && !seen.held,
            "sync-missed retry is not held");

      // An overrun retry has no slot to merge
      combine_read(48'hC10, 2'd1, 1'b1, 3'd0, 1'b0, 1'b0);
      check(merges == merges_before, "overrun retry is not merged");
      finish_read(8'd9, SC_OVERRUN, seen);
      check(seen.tag == 8'd9 && seen.code == SC_OVERRUN && !seen.held, "overrun retry is not held");

      // A commit after the held read's result changes set 1, so its retry is decoded alone
      psets[1].fir_init[7] = 10'd100;
      combine_read(48'hC10, 2'd1, 1'b1, 3'd0);
      check(!start_sector.combine && merges == merges_before,
            "retry on a set committed since the held read is decoded alone");
      finish_read(8'd10, SC_FAILED, seen);
      check(seen.tag == 8'd10 && !seen.held, "its failure is not held");
      psets[1].fir_init[7] = 10'd128;

      // A retry on set 2 is merged into the held slot
      combine_read(48'hC10, 2'd2, 1'b1, 3'd5);
      check(merges == merges_before + 1 && merge_source == 3'd5 && merge_target == 3'd3,
            "retry merged into the held slot");
      finish_read(8'd11, SC_OK, seen);
      check(seen.tag == 8'd11 && seen.code == SC_OK && !seen.held, "combined read that succeeds");
      held_valid <= 1'b0;
      @(posedge clk);

      // Released by firmware before the retry's origin is known
      combine_read(48'hC20, 2'd1, 1'b1, 3'd1);
      held_valid <= 1'b1;
      held_slot  <= 3'd1;
      finish_read(8'd12, SC_FAILED, seen);
      check(seen.tag == 8'd12 && seen.held, "third hold");
      merges_before = merges;
      fork
        combine_read(48'hC20, 2'd1, 1'b1, 3'd4);
        begin
          repeat (6) @(posedge clk);
          held_valid <= 1'b0;
        end
      join
      check(merges == merges_before, "retry after a release is not merged");
      finish_read(8'd13, SC_FAILED, seen);
      check(seen.tag == 8'd13 && !seen.held, "its failure is not held once released");

      // A decision entry memory error also fails the read, so its slot can be held
      combine_read(48'hC30, 2'd1, 1'b1, 3'd2);
      held_valid <= 1'b1;
      held_slot  <= 3'd2;
      finish_read(8'd14, SC_MEM_ERROR, seen);
      check(seen.tag == 8'd14 && seen.code == SC_MEM_ERROR && seen.held,
            "combining read with a memory error is held");

      // An RS success frees the held slot in the clock the merge would start
      $display("[recov] held slot released against a merge");
      merges_before = merges;
      fork
        combine_read(48'hC30, 2'd1, 1'b1, 3'd4);
        begin
          @(posedge clk iff sync_valid);
          held_valid <= 1'b0;
        end
      join
      check(start_sector.combine && merges == merges_before && merges_unheld == 0 && !combine_valid,
            "retry freed in the clock its merge would start is not merged");

      // Hold the failed retry's own slot, as no other slot is held
      held_valid <= 1'b1;
      held_slot  <= 3'd4;
      finish_read(8'd15, SC_FAILED, seen);
      check(seen.tag == 8'd15 && seen.held, "retry decoded alone holds its own slot");

      // RELEASE_HELD in the clock the merge command rises
      ignored_before  = merges_ignored;
      release_at_rise = 1'b1;
      fork
        combine_read(48'hC30, 2'd1, 1'b1, 3'd5);
        begin
          @(posedge clk iff ctrl_dut.release_held);
          held_valid <= 1'b0;
        end
      join
      release_at_rise = 1'b0;
      check(merges == merges_before && merges_ignored == ignored_before + 1 && !combine_valid,
            "merge command met by a release is dropped");
      held_valid <= 1'b1;
      held_slot  <= 3'd5;
      finish_read(8'd16, SC_FAILED, seen);
      check(seen.tag == 8'd16 && seen.held, "retry released at its merge holds its own slot");

      // RELEASE_HELD while the merge waits for its done, which frees the held slot at the done
      fork
        combine_read(48'hC30, 2'd1, 1'b1, 3'd6);
        begin
          @(posedge clk iff combine_valid);
          ctrl.release_held <= 1'b1;
          @(posedge clk);
          ctrl.release_held <= 1'b0;
          @(posedge clk iff combine_done);
          held_valid <= 1'b0;
        end
      join
      check(merges == merges_before + 1 && merge_source == 3'd6 && merge_target == 3'd5 &&
            !combine_valid, "merge released while pending still finishes");
      held_valid <= 1'b1;
      held_slot  <= 3'd6;
      finish_read(8'd17, SC_FAILED, seen);
      check(seen.tag == 8'd17 && seen.held, $sformatf(
            "retry released during its merge is decoded alone and holds its own slot (held %0d)",
            seen.held));

      // The next retry joins the new hold as its second read
      combine_read(48'hC30, 2'd1, 1'b1, 3'd7);
      check(merges == merges_before + 2 && merge_source == 3'd7 && merge_target == 3'd6,
            "next retry merged into the new hold");
      finish_read(8'd18, SC_FAILED, seen);
      check(seen.tag == 8'd18 && seen.held, "failed second read of the new hold stays held");

      // A retry whose target differs in one tap is decoded alone
      psets[3].fir_init[7] = 10'd128;
      psets[3].target[2]   = 7'd31;
      merges_before = merges;
      combine_read(48'hC30, 2'd3, 1'b1, 3'd0);
      check(!start_sector.combine && start_set == psets[3] && merges == merges_before,
            "retry on a set with another target is decoded alone with that set");
      finish_read(8'd19, SC_FAILED, seen);
      check(seen.tag == 8'd19 && !seen.held, "its failure is not held");

      // Forget the hold at a soft reset, even while the held flag is still high
      $display("[recov] held slot and resets");
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      ctrl.rearm <= 1'b1;
      @(posedge clk);
      ctrl.rearm <= 1'b0;
      repeat (4) @(posedge clk);
      combine_read(48'hC40, 2'd1, 1'b1, 3'd1);
      check(start_sector.tag == 8'd0 && start_sector.combine && merges == merges_before,
            "retry after a soft reset is not merged into the slot held before it");
      finish_read(8'd0, SC_FAILED, seen);
      check(seen.tag == 8'd0 && !seen.held, "its failure is not held while that slot is");

      // Take a new hold once the scheduler has freed the old one
      held_valid <= 1'b0;
      @(posedge clk);
      combine_read(48'hC41, 2'd1, 1'b1, 3'd2);
      held_valid <= 1'b1;
      held_slot  <= 3'd2;
      finish_read(8'd1, SC_FAILED, seen);
      check(seen.tag == 8'd1 && seen.held, "new hold after a soft reset");

      // Forget it again at a hardware reset
      reset_all();
      combine_read(48'hC41, 2'd1, 1'b1, 3'd3);
      check(start_sector.tag == 8'd0 && start_sector.combine && merges == merges_before,
            "retry after a hardware reset is not merged into the slot held before it");
      finish_read(8'd0, SC_FAILED, seen);
      check(seen.tag == 8'd0 && !seen.held, "its failure is not held while that slot is");
      held_valid <= 1'b0;
      @(posedge clk);

      // Report an aborted retry while its merge still runs, then let the next retry join
      $display("[recov] aborted retry reported during its merge");
      combine_read(48'hC50, 2'd1, 1'b1, 3'd4);
      held_valid <= 1'b1;
      held_slot  <= 3'd4;
      finish_read(8'd1, SC_FAILED, seen);
      check(seen.tag == 8'd1 && seen.held, "fourth hold");
      merges_before = merges;
      merge_delay   = 60;
      combine_read(48'hC50, 2'd1, 1'b1, 3'd5);
      finish_read(8'd2, SC_ABORTED, seen);
      check(seen.tag == 8'd2 && !seen.held && combine_valid,
            "aborted retry reported while its merge runs");
      @(posedge clk iff combine_done);
      merge_delay = 4;
      @(posedge clk);
      check(merges == merges_before + 1 && !combine_valid, "its merge finishes after its result");
      combine_read(48'hC50, 2'd1, 1'b1, 3'd6);
      check(merges == merges_before + 2 && merge_source == 3'd6 && merge_target == 3'd4,
            "next retry joins after the aborted one");
      finish_read(8'd3, SC_FAILED, seen);
      check(seen.tag == 8'd3 && seen.held, "failed third read of that hold stays held");
      held_valid <= 1'b0;
      @(posedge clk);

      check(merges_unheld == 0, "no merge command rose with no slot held");
      check(merge_errors == 0, "merge commands held still until done");
    end

    $display("[recov] split reads combine like whole reads");
    begin
      jh_fmt_status_t seen;
      int             merges_before;
      reset_all();
      psets[1].target = '{7'd10, 7'd20, 7'd30, 7'd20, 7'd10};
      psets[1].fir_init[7] = 10'd128;

      // A failed split read keeps its combine flag and holds its slot
      combine_read(48'hD00, 2'd1, 1'b1, 3'd2, 1'b0, 1'b1, 1'b1);
      check(start_sector.tag == 8'd0 && start_sector.combine,
            "split read is handed over with its combine flag");
      held_valid <= 1'b1;
      held_slot  <= 3'd2;
      finish_read(8'd0, SC_FAILED, seen);
      check(seen.tag == 8'd0 && seen.code == SC_FAILED && seen.held, "failed split read is held");

      // A split retry joins it after the sync result of its second fragment
      merges_before = merges;
      store_hold    = 1'b1;
      combine_read(48'hD00, 2'd1, 1'b1, 3'd3, 1'b0, 1'b1, 1'b1);
      check(start_sector.combine && merges == merges_before + 1 && merge_source == 3'd3 &&
            merge_target == 3'd2 && request_cycle == sync_cycle + 1, $sformatf(
            "split retry merged, request %0d clocks after its second sync result",
            request_cycle - sync_cycle));
      finish_read(8'd1, SC_FAILED, seen);
      check(seen.tag == 8'd1 && seen.held, "failed split retry keeps the hold");

      // A second fragment that missed its mark still merges the first, while the store goes on
      merges_before = merges;
      combine_read(48'hD00, 2'd1, 1'b1, 3'd4, 1'b1, 1'b1, 1'b1);
      check(merges == merges_before + 1 && merge_source == 3'd4 &&
            request_cycle == sync_cycle + 1, "split retry with a missed second mark merged");
      finish_read(8'd2, SC_FAILED, seen);
      check(seen.tag == 8'd2 && seen.held, "its failure keeps the hold");

      // It is not merged once its store has ended, as a gate without a window closes the sector
      merges_before = merges;
      store_hold    = 1'b0;
      combine_read(48'hD00, 2'd1, 1'b1, 3'd5, 1'b1, 1'b1, 1'b1);
      check(merges == merges_before && !combine_valid,
            "split retry closed at its missed second mark is not merged");
      finish_read(8'd3, SC_ABORTED, seen);
      check(seen.tag == 8'd3 && !seen.held, "closed split retry is not held");
      held_valid <= 1'b0;
      @(posedge clk);
    end

    check(start_checks > 40 && start_errors == 0, $sformatf(
          "%0d gate rises show their paired descriptor, %0d wrong", start_checks, start_errors));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "checks failed");
    $finish;
  end

endmodule
