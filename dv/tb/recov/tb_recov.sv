// Sequencing unit testbench

module tb_recov;
  import jh_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic             flush;
  jh_ctrl_t         ctrl;
  jh_pset_t         psets             [PSETS];
  logic [PSETS-1:0] pset_busy;
  logic             rd_gate;
  logic             wr_gate;
  logic             servo_gate;
  logic             desc_valid;
  logic             desc_ready;
  jh_desc_t         desc;
  logic             fmt_status_valid;
  jh_fmt_status_t   fmt_status;
  logic             wdesc_valid;
  logic             wdesc_ready;
  jh_write_sector_t wdesc;
  logic             wr_start;
  jh_tag_t          wr_tag;
  logic             wr_gate_q;
  logic             wr_done_valid;
  jh_fmt_status_t   wr_done;
  logic             rd_start;
  logic             rd_fragment;
  logic             rd_gate_q;
  jh_read_sector_t  rd_sector;
  jh_pset_t         rd_pset;
  logic             done_valid;
  jh_fmt_status_t   done;
  logic             combine_valid;
  jh_slot_t         combine_source;
  jh_slot_t         combine_target;
  logic             flush_range_valid;
  jh_tag_t          flush_first;
  jh_tag_t          flush_last;
  logic [EVENTS-1:0] events;
  logic              status_done;
  int                gate_errors = 0;

  always @(posedge clk) if (rst_n && events[EV_GATE_ERROR]) gate_errors++;

  jh_recov dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .ctrl_i             (ctrl),
      .psets_i            (psets),
      .pset_busy_o        (pset_busy),
      .rd_gate_i          (rd_gate),
      .wr_gate_i          (wr_gate),
      .servo_gate_i       (servo_gate),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_i             (desc),
      .fmt_status_valid_o (fmt_status_valid),
      .fmt_status_o       (fmt_status),
      .wdesc_valid_o      (wdesc_valid),
      .wdesc_ready_i      (wdesc_ready),
      .wdesc_o            (wdesc),
      .wr_start_o         (wr_start),
      .wr_tag_o           (wr_tag),
      .wr_gate_o          (wr_gate_q),
      .wr_done_valid_i    (wr_done_valid),
      .wr_done_i          (wr_done),
      .rd_start_o         (rd_start),
      .rd_fragment_o      (rd_fragment),
      .rd_gate_o          (rd_gate_q),
      .rd_sector_o        (rd_sector),
      .rd_pset_o          (rd_pset),
      .done_valid_i       (done_valid),
      .done_i             (done),
      .status_done_i      (status_done),
      .held_valid_i       (1'b0),
      .held_slot_i        ('0),
      .combine_valid_o    (combine_valid),
      .combine_source_o   (combine_source),
      .combine_target_o   (combine_target),
      .combine_done_i     (1'b0),
      .flush_range_valid_o(flush_range_valid),
      .flush_first_o      (flush_first),
      .flush_last_o       (flush_last),
      .events_o           (events)
  );

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  // Tally one check
  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > 20000) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Capture starts and formatter status
  int               read_starts = 0;
  jh_tag_t          started_writes[$];
  jh_write_sector_t forwarded[$];
  jh_fmt_status_t   statuses[$];
  int               fragments = 0;
  bit               flush_range_valid_seen = 1'b0;

  always @(posedge clk) if (rst_n && flush_range_valid) flush_range_valid_seen = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_start) read_starts++;
      if (rd_fragment) fragments++;
      if (wr_start) started_writes.push_back(wr_tag);
      if (wdesc_valid && wdesc_ready) forwarded.push_back(wdesc);
      if (fmt_status_valid) statuses.push_back(fmt_status);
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

  // Raise and drop one gate
  task automatic gate(input bit write, input int length);
    if (write) wr_gate <= 1'b1;
    else rd_gate <= 1'b1;
    repeat (length) @(posedge clk);
    wr_gate <= 1'b0;
    rd_gate <= 1'b0;
    repeat (4) @(posedge clk);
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
    wdesc_ready   = 1'b1;
    wr_done_valid = 1'b0;
    wr_done       = '0;
    done_valid    = 1'b0;
    done          = '0;
    status_done   = 1'b0;
    for (int set = 0; set < PSETS; set++) begin
      psets[set] = '0;
      psets[set].max_iterations = jh_iter_t'(set + 4);
    end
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
    wr_done       <= '{tag: 8'd0, op: OP_WRITE, code: SC_WRITTEN, held: 1'b0};
    done_valid    <= 1'b1;
    done          <= '{tag: 8'd1, op: OP_READ, code: SC_OK, held: 1'b0};
    @(posedge clk);
    wr_done_valid <= 1'b0;
    done          <= '{tag: 8'd2, op: OP_READ, code: SC_FAILED, held: 1'b0};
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
    status_done <= 1'b1;
    repeat (20) @(posedge clk);
    status_done <= 1'b0;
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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "checks failed");
    $finish;
  end

endmodule
