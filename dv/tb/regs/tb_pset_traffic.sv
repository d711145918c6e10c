// Parameter set commits under sector traffic

`timescale 1ns / 1ps

module tb_pset_traffic
  import jh_pkg::*;
;

  localparam time PERIOD = 10ns;
  localparam time SAMPLE = 4ns;
  localparam int unsigned TAGS = 256;
  localparam int unsigned ARRIVAL_DELAY = 150;
  localparam int unsigned RS_HOLD = 300;
  localparam int unsigned WRITE_RESULT_DELAY = 3;
  localparam longint unsigned WATCHDOG = 3_000_000;

  // Documented offsets and bits
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h00C;
  localparam logic [11:0] COMMIT = 12'h018;
  localparam logic [11:0] SHADOW_BASE = 12'h200;
  localparam logic [11:0] ACTIVE_BASE = 12'h400;
  localparam int unsigned STRIDE = 'h80;
  localparam int unsigned SET_WORDS = 18;
  localparam logic [31:0] CTRL_ENABLES = 32'h3;
  localparam logic [31:0] CTRL_SOFT_RESET = 32'h4;
  localparam logic [31:0] CTRL_REARM = 32'h8;
  localparam logic [31:0] STATUS_ARMED = 32'h2;
  localparam logic [31:0] STATUS_FLUSHING = 32'h8;
  localparam int unsigned IRQ_COMMIT_DONE = 15;

  logic clk;
  logic rst_n_raw;
  logic rst_n;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;
  bit apb_in_use = 1'b0;

  // Between the units
  jh_ctrl_t ctrl;
  jh_pset_t psets[PSETS];
  logic [PSETS-1:0] pset_busy;
  logic [EVENTS-1:0] events;
  logic [EVENTS-1:0] events_recov;
  logic [EVENTS-1:0] events_isched;
  logic flush_range_valid;
  jh_tag_t flush_first;
  jh_tag_t flush_last;
  logic fmt_status_valid;
  jh_fmt_status_t fmt_status;
  logic status_done;
  jh_status_t status_record;

  // Formatter
  logic rd_gate;
  logic wr_gate;
  logic desc_valid;
  logic desc_ready;
  jh_desc_t desc;

  // Sequencing outputs
  logic wdesc_valid;
  jh_write_sector_t wdesc;
  logic wr_start;
  jh_tag_t wr_tag;
  logic wr_gate_seen;
  logic wr_done_valid;
  jh_fmt_status_t wr_done;
  logic rd_start;
  logic rd_fragment;
  logic rd_gate_seen;
  jh_read_sector_t rd_sector;
  jh_pset_t rd_pset;
  logic rd_aborted;
  logic done_valid;
  jh_fmt_status_t done;
  logic combine_valid;
  jh_slot_t combine_source;
  jh_slot_t combine_target;

  // Scheduler ports
  logic fe_store;
  jh_slot_t fe_slot;
  jh_entry_t fe_entry;
  logic siso_cmd_valid;
  jh_siso_cmd_t siso_cmd;
  logic dec_cmd_valid;
  jh_dec_cmd_t dec_cmd;
  logic arrival_valid;
  logic release_valid;
  logic release_ready;
  jh_release_t release_sector;
  logic entry_free_valid;
  jh_entry_t entry_free;
  logic held_valid;
  jh_slot_t held_slot;

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  jh_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n_raw),
      .rst_no(rst_n)
  );

  jh_regs #(
      .BUILD(BUILD_LARGE)
  ) u_regs (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .pready_o           (pready),
      .prdata_o           (prdata),
      .pslverr_o          (pslverr),
      .ctrl_o             (ctrl),
      .psets_o            (psets),
      .pset_busy_i        (pset_busy),
      .events_i           (events),
      .flush_range_valid_i(flush_range_valid),
      .flush_first_i      (flush_first),
      .flush_last_i       (flush_last),
      .held_valid_i       (held_valid),
      .status_valid_i     (status_done),
      .status_i           (status_record),
      .fmt_status_valid_i (fmt_status_valid),
      .fmt_status_i       (fmt_status),
      .irq_o              (irq)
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

  jh_recov #(
      .BUILD(BUILD_LARGE)
  ) u_recov (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (ctrl.soft_reset),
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
      .wr_fragment_o      (),
      .wr_discard_o       (),
      .wr_tag_o           (wr_tag),
      .wr_gate_o          (wr_gate_seen),
      .wr_done_valid_i    (wr_done_valid),
      .wr_done_i          (wr_done),
      .rd_start_o         (rd_start),
      .rd_fragment_o      (rd_fragment),
      .rd_gate_o          (rd_gate_seen),
      .rd_sector_o        (rd_sector),
      .rd_pset_o          (rd_pset),
      .rd_aborted_o       (rd_aborted),
      .rd_tvalid_i        (1'b0),
      .rd_tready_i        (1'b0),
      .rd_tlast_i         (1'b0),
      .rd_tuser_i         ('0),
      .done_valid_i       (done_valid),
      .done_i             (done),
      .status_done_i      (status_done),
      .status_owed_i      ('0),
      .held_valid_i       (held_valid),
      .held_slot_i        (held_slot),
      .combine_valid_o    (combine_valid),
      .combine_source_o   (combine_source),
      .combine_target_o   (combine_target),
      .combine_done_i     (1'b0),
      .flush_range_valid_o(flush_range_valid),
      .flush_first_o      (flush_first),
      .flush_last_o       (flush_last),
      .events_o           (events_recov)
  );

  jh_isched #(
      .BUILD(BUILD_LARGE)
  ) u_isched (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (ctrl.soft_reset),
      .psets_i           (psets),
      .rd_start_i        (rd_start),
      .rd_sector_i       (rd_sector),
      .rd_fragment_i     (rd_fragment),
      .window_start_i    (1'b0),
      .sync_valid_i      (1'b0),
      .sync_missed_i     (1'b0),
      .sync_secondary_i  (1'b0),
      .asperity_i        (1'b0),
      .aborted_i         (rd_aborted),
      .arrival_valid_i   (arrival_valid),
      .arrival_clean_i   (1'b1),
      .timing_lost_i     (1'b0),
      .fe_store_o        (fe_store),
      .fe_slot_o         (fe_slot),
      .fe_entry_o        (fe_entry),
      .siso_cmd_valid_o  (siso_cmd_valid),
      .siso_cmd_ready_i  (1'b1),
      .siso_cmd_o        (siso_cmd),
      .siso_done_i       (1'b0),
      .dec_cmd_valid_o   (dec_cmd_valid),
      .dec_cmd_ready_i   (1'b1),
      .dec_cmd_o         (dec_cmd),
      .dec_done_i        (1'b0),
      .dec_result_i      ('0),
      .release_valid_o   (release_valid),
      .release_ready_i   (release_ready),
      .release_o         (release_sector),
      .entry_free_valid_i(entry_free_valid),
      .entry_free_i      (entry_free),
      .rs_success_i      (1'b0),
      .release_held_i    (ctrl.release_held),
      .held_valid_o      (held_valid),
      .held_slot_o       (held_slot),
      .combine_valid_i   (1'b0),
      .combine_done_i    (1'b0),
      .slot_corrected_i  ('0),
      .context_corrected_i('0),
      .events_o          (events_isched)
  );

  assign events = events_recov | events_isched;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog: no progress after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Arrival stand-in: every read arrives clean, in order, a fixed time after its gate rise
  longint unsigned arrival_due[$];

  always @(posedge clk) begin
    arrival_valid <= 1'b0;
    if (!rst_n || ctrl.soft_reset) begin
      arrival_due.delete();
    end else begin
      if (rd_start) arrival_due.push_back(cycle + ARRIVAL_DELAY);
      if (arrival_due.size() != 0 && arrival_due[0] <= cycle + 1) begin
        arrival_valid <= 1'b1;
        void'(arrival_due.pop_front());
      end
    end
  end

  // RS stand-in: holds each released sector, then gives its record and frees its entry
  bit rs_busy;
  longint unsigned rs_until;
  jh_release_t rs_sector;
  bit rs_seen[TAGS];

  assign release_ready = !rs_busy && !ctrl.soft_reset;

  always @(posedge clk) begin
    done_valid <= 1'b0;
    status_done <= 1'b0;
    entry_free_valid <= 1'b0;
    if (!rst_n || ctrl.soft_reset) begin
      rs_busy <= 1'b0;
    end else if (release_valid && release_ready) begin
      rs_busy   <= 1'b1;
      rs_until  <= cycle + RS_HOLD;
      rs_sector <= release_sector;
      rs_seen[release_sector.tag] = 1'b1;
    end else if (rs_busy && cycle >= rs_until) begin
      rs_busy <= 1'b0;
      done_valid <= 1'b1;
      done <= '{tag: rs_sector.tag, op: OP_READ, code: rs_sector.code, held: 1'b0,
                timing_lost: rs_sector.timing_lost};
      status_done <= 1'b1;
      status_record <= '0;
      status_record.tag <= rs_sector.tag;
      status_record.code <= rs_sector.code;
      entry_free_valid <= rs_sector.stored;
      entry_free <= rs_sector.entry;
    end
  end

  // Write path stand-in: one result a few clocks after each write gate falls
  logic wr_gate_q;
  jh_tag_t wr_tag_q;
  longint unsigned wr_result_due[$];
  jh_tag_t wr_result_tag[$];

  always @(posedge clk) begin
    wr_done_valid <= 1'b0;
    wr_gate_q <= wr_gate_seen;
    if (wr_start) wr_tag_q <= wr_tag;
    if (!rst_n || ctrl.soft_reset) begin
      wr_result_due.delete();
      wr_result_tag.delete();
    end else begin
      if (wr_gate_q && !wr_gate_seen) begin
        wr_result_due.push_back(cycle + WRITE_RESULT_DELAY);
        wr_result_tag.push_back(wr_tag_q);
      end
      if (wr_result_due.size() != 0 && wr_result_due[0] <= cycle + 1) begin
        wr_done_valid <= 1'b1;
        wr_done <= '{tag: wr_result_tag[0], op: OP_WRITE, code: SC_WRITTEN, held: 1'b0,
                   timing_lost: 1'b0};
        void'(wr_result_due.pop_front());
        void'(wr_result_tag.pop_front());
      end
    end
  end

  // Each sector must see one set from its start to its formatter result
  bit live[TAGS];
  jh_pset_id_t live_set[TAGS];
  jh_pset_t live_value[TAGS];
  jh_tag_t next_tag;
  bit armed;
  int unsigned sectors_watched;
  int unsigned set_changes;
  int unsigned start_mismatches;
  jh_pset_t last_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (live[tag]) live[tag] = 1'b0;
      next_tag = '0;
      armed = 1'b1;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (live[tag] && psets[live_set[tag]] !== live_value[tag]) begin
          set_changes++;
          live[tag] = 1'b0;
          $display("FAIL at cycle %0d: set %0d changed under tag %0d", cycle, live_set[tag], tag);
        end
      end
      if (fmt_status_valid && live[fmt_status.tag]) begin
        live[fmt_status.tag] = 1'b0;
        sectors_watched++;
      end
      if (rd_start) begin
        if (rd_pset !== psets[rd_sector.pset]) begin
          start_mismatches++;
          $display("FAIL at cycle %0d: tag %0d starts with values other than set %0d", cycle,
                   rd_sector.tag, rd_sector.pset);
        end
        last_start = rd_pset;
        live[rd_sector.tag] = 1'b1;
        live_set[rd_sector.tag] = rd_sector.pset;
        live_value[rd_sector.tag] = psets[rd_sector.pset];
      end
      if (desc_valid && desc_ready) begin
        if (desc.op == OP_WRITE) begin
          live[next_tag] = 1'b1;
          live_set[next_tag] = desc.pset;
          live_value[next_tag] = psets[desc.pset];
        end
        next_tag++;
      end
      if (ctrl.soft_reset) begin
        foreach (live[tag]) live[tag] = 1'b0;
        armed = 1'b0;
      end else if (ctrl.rearm && !armed) begin
        armed = 1'b1;
        next_tag = '0;
      end
    end
  end

  // APB transfers
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data);
    logic error;
    bit ready;
    u_apb.access(write, address, data, 4'hF, read_data, error, ready);
    if (!ready) check(1'b0, $sformatf("access %03h completes", address));
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, address, data, unused);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    apb_access(1'b0, address, '0, data);
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] mask,
                             input logic [31:0] expected, input string what);
    logic [31:0] data;
    apb_read(address, data);
    check((data & mask) === expected, $sformatf(
          "%s: read %08h, expected %08h under %08h", what, data, expected, mask));
  endtask

  // Formatter actions
  task automatic push(input jh_op_e op, input jh_pset_id_t set);
    @(negedge clk);
    desc_valid = 1'b1;
    desc       = '0;
    desc.op    = op;
    desc.lba   = LBA_W'($urandom);
    desc.pset  = set;
    #(SAMPLE);
    while (!desc_ready) begin
      @(negedge clk);
      #(SAMPLE);
    end
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  task automatic gate(input bit write, input int clocks);
    @(negedge clk);
    if (write) wr_gate = 1'b1;
    else rd_gate = 1'b1;
    repeat (clocks) @(negedge clk);
    wr_gate = 1'b0;
    rd_gate = 1'b0;
  endtask

  // Change one shadow word of a set to a new value
  task automatic touch_shadow(input jh_pset_id_t set);
    apb_write(SHADOW_BASE + 12'(STRIDE * set + 4 * $urandom_range(SET_WORDS - 1, 0)), $urandom);
  endtask

  task automatic wait_cycles(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // A queued read leaves its set free, and the sector takes the new values
  task automatic test_queued_read();
    logic [31:0] word;
    push(OP_READ, 2'd1);
    apb_write(SHADOW_BASE + 12'(STRIDE * 1), 32'h0010_0140 ^ 32'h0000_0007);
    apb_write(IRQ_STATUS, 32'hFFFF);
    apb_write(COMMIT, 32'h2);
    expect_read(COMMIT, 32'hF, 32'h0, "commit of set 1 with only a queued read");
    expect_read(IRQ_STATUS, 32'h8000, 32'h8000, "commit done with only a queued read");
    apb_read(ACTIVE_BASE + 12'(STRIDE * 1), word);
    check(word == ((32'h0010_0140 ^ 32'h7) & 32'hFF_FF_0FFF),
          "active preamble word of set 1 committed");
    gate(1'b0, 20);
    check(last_start.preamble_bits == 12'h147, "the queued read started on the new preamble");
    wait_cycles(ARRIVAL_DELAY + RS_HOLD + 40);
    $display("[traffic] queued read: commit taken, the sector started on the new values");
  endtask

  // A queued write holds its set until its result, through the gate
  task automatic test_queued_write();
    push(OP_WRITE, 2'd2);
    touch_shadow(2'd2);
    apb_write(IRQ_STATUS, 32'hFFFF);
    apb_write(COMMIT, 32'h4);
    wait_cycles(50);
    expect_read(COMMIT, 32'hF, 32'h4, "commit of set 2 waits for the queued write");
    @(negedge clk);
    wr_gate = 1'b1;
    wait_cycles(30);
    expect_read(COMMIT, 32'hF, 32'h4, "commit of set 2 waits while the write gate is high");
    wr_gate = 1'b0;
    wait_cycles(WRITE_RESULT_DELAY + 10);
    expect_read(COMMIT, 32'hF, 32'h0, "commit of set 2 done after the write result");
    expect_read(IRQ_STATUS, 32'h8000, 32'h8000, "commit event after the write result");
    $display("[traffic] queued write: commit waits for the write result");
  endtask

  // A read holds its set in flight and at the RS decoder
  task automatic test_read_in_flight();
    push(OP_READ, 2'd3);
    gate(1'b0, 20);
    touch_shadow(2'd3);
    apb_write(COMMIT, 32'h8);
    wait_cycles(20);
    check(!u_isched.release_valid_o, "tag still in flight before its arrival");
    expect_read(COMMIT, 32'hF, 32'h8, "commit of set 3 waits while the read is in flight");
    wait (rs_busy);
    wait_cycles(RS_HOLD / 2);
    expect_read(COMMIT, 32'hF, 32'h8, "commit of set 3 waits while the read is at the RS decoder");
    wait (!rs_busy);
    wait_cycles(10);
    expect_read(COMMIT, 32'hF, 32'h0, "commit of set 3 done after the read result");
    $display("[traffic] read in flight and at the RS decoder holds its set");
  endtask

  // A commit that becomes due in the clock of a sector start loses to the start
  task automatic test_start_race(input jh_op_e op);
    jh_pset_id_t set;
    string kind;
    set  = (op == OP_READ) ? 2'd0 : 2'd1;
    kind = (op == OP_READ) ? "read" : "write";
    if (op == OP_READ) push(OP_READ, set);
    touch_shadow(set);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = COMMIT;
    pwdata  = 32'(1 << set);
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    // The request is pending from this clock, as is the sector start
    if (op == OP_READ) begin
      rd_gate = 1'b1;
    end else begin
      desc_valid = 1'b1;
      desc = '0;
      desc.op = OP_WRITE;
      desc.pset = set;
    end
    @(negedge clk);
    desc_valid = 1'b0;
    expect_read(COMMIT, 32'(1 << set), 32'(1 << set), $sformatf(
                "commit of set %0d waits for a %s started with it", set, kind));
    if (op == OP_READ) begin
      wait_cycles(15);
      rd_gate = 1'b0;
      wait_cycles(ARRIVAL_DELAY + RS_HOLD + 40);
    end else begin
      gate(1'b1, 20);
      wait_cycles(WRITE_RESULT_DELAY + 10);
    end
    expect_read(COMMIT, 32'(1 << set), 32'h0, $sformatf("commit of set %0d done after the race", set
                ));
    $display("[traffic] commit against a %s start in the same clock", kind);
  endtask

  // Random reads and writes while firmware writes shadows and commits
  task automatic test_random_traffic(input int sectors);
    fork
      begin
        for (int index = 0; index < sectors; index++) begin
          jh_op_e op;
          op = jh_op_e'($urandom_range(1, 0));
          push(op, jh_pset_id_t'($urandom_range(PSETS - 1, 0)));
          wait_cycles($urandom_range(60, 0));
          gate(op == OP_WRITE, $urandom_range(40, 10));
          wait_cycles($urandom_range(500, 200));
        end
      end
      begin
        for (int index = 0; index < sectors * 2; index++) begin
          touch_shadow(jh_pset_id_t'($urandom_range(PSETS - 1, 0)));
          if ($urandom_range(2, 0) == 0) apb_write(COMMIT, 32'($urandom_range(15, 1)));
          wait_cycles($urandom_range(200, 20));
        end
      end
    join
    wait_cycles(ARRIVAL_DELAY + 3 * RS_HOLD);
    expect_read(COMMIT, 32'hF, 32'h0, "every commit done once the traffic drains");
    $display("[traffic] %0d random sectors with shadow writes and commits", sectors);
  endtask

  // Soft reset with a commit waiting, then a commit in the first cycle after the pulse
  task automatic test_soft_reset();
    logic [31:0] data;
    push(OP_READ, 2'd2);
    gate(1'b0, 20);
    push(OP_WRITE, 2'd3);
    touch_shadow(2'd2);
    apb_write(COMMIT, 32'h4);
    expect_read(COMMIT, 32'hF, 32'h4, "commit of set 2 waits for the read before the soft reset");
    touch_shadow(2'd3);
    apb_write(IRQ_STATUS, 32'hFFFF);

    // Write SOFT_RESET, then COMMIT back to back, so that the commit's access phase is the first
    // cycle after the pulse
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = CTRL;
    pwdata  = CTRL_ENABLES | CTRL_SOFT_RESET;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(ctrl.soft_reset, "soft reset pulse in the cycle after the access phase");
    penable = 1'b0;
    paddr   = COMMIT;
    pwdata  = 32'h8;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    wait_cycles(3);
    expect_read(COMMIT, 32'hF, 32'h0, "both commits done after the soft reset");
    expect_read(IRQ_STATUS, 32'h8100, 32'h8100, "commit and flush events after the soft reset");
    expect_read(STATUS, STATUS_FLUSHING | STATUS_ARMED, 32'h0, "flush over, disarmed");
    apb_write(CTRL, CTRL_ENABLES | CTRL_REARM);
    expect_read(STATUS, STATUS_ARMED, STATUS_ARMED, "rearm taken after the soft reset");
    apb_read(STATUS, data);
    $display("[traffic] soft reset: waiting commit and first-cycle commit taken, block rearmed");
  endtask

  // A commit whose access phase waits out a hardware reset and completes in the first cycle after
  task automatic test_hardware_reset();
    int stalled;
    @(negedge clk);
    rst_n_raw = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = COMMIT;
    pwdata  = 32'hF;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    repeat (2) @(negedge clk);
    rst_n_raw = 1'b1;
    stalled   = 0;
    #(SAMPLE);
    while (pready !== 1'b1) begin
      @(negedge clk);
      #(SAMPLE);
      stalled++;
    end
    check(rst_n === 1'b1 && stalled > 0, "access stalled in reset, completing in the first cycle");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    wait_cycles(2);
    expect_read(COMMIT, 32'hF, 32'h0, "commit offered in the first cycle after reset is done");
    expect_read(IRQ_STATUS, 32'h8000, 32'h8000, "commit event after the hardware reset");
    $display("[traffic] commit in the first cycle after a hardware reset");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    sectors_watched = 0;
    set_changes = 0;
    start_mismatches = 0;
    u_apb.drive_idle();
    rd_gate = 1'b0;
    wr_gate = 1'b0;
    desc_valid = 1'b0;
    desc = '0;
    foreach (rs_seen[tag]) rs_seen[tag] = 1'b0;
    rst_n_raw = 1'b1;
    #1ns;
    rst_n_raw = 1'b0;
    repeat (3) @(negedge clk);
    rst_n_raw = 1'b1;
    wait (rst_n === 1'b1);

    apb_write(CTRL, CTRL_ENABLES);
    test_queued_read();
    test_queued_write();
    test_read_in_flight();
    test_start_race(OP_READ);
    test_start_race(OP_WRITE);
    test_random_traffic(120);
    test_soft_reset();
    apb_write(CTRL, CTRL_ENABLES);
    test_random_traffic(30);
    test_hardware_reset();

    check(sectors_watched > 150, $sformatf("%0d sectors watched to their result", sectors_watched));
    check(set_changes == 0, $sformatf("%0d sets changed under a sector", set_changes));
    check(start_mismatches == 0, "every read started with its set's active values");
    $display("[traffic] %0d sectors kept one set from start to result", sectors_watched);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "traffic test failed");
    $finish;
  end

endmodule
