// Combining by sector and held flags of merged retries

module tb_recov_combine;
  import jh_pkg::*;

  localparam int WATCHDOG = 100000;
  localparam int MERGE_CLOCKS = 4;
  localparam logic [LBA_W-1:0] LBA_A = 48'hA00;
  localparam logic [LBA_W-1:0] LBA_B = 48'hB00;
  localparam logic [LBA_W-1:0] LBA_C = 48'hC00;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic             flush = 1'b0;
  jh_ctrl_t         ctrl;
  jh_pset_t         psets            [PSETS];
  logic [PSETS-1:0] pset_busy;
  logic             rd_gate;
  logic             desc_valid;
  logic             desc_ready;
  jh_desc_t         desc;
  logic             fmt_status_valid;
  jh_fmt_status_t   fmt_status;
  logic             wdesc_valid;
  logic             wr_fragment;
  logic             wr_discard;
  jh_write_sector_t wdesc;
  logic             wr_start;
  jh_tag_t          wr_tag;
  logic             wr_gate_out;
  logic             rd_start;
  logic             rd_fragment;
  logic             rd_gate_out;
  jh_read_sector_t  rd_sector;
  jh_pset_t         rd_pset;
  logic             rd_aborted;
  logic             fe_store;
  jh_slot_t         fe_slot;
  logic             sync_valid;
  logic             sync_missed;
  logic             done_valid;
  jh_fmt_status_t   done;
  logic             status_done;
  logic             held_valid;
  jh_slot_t         held_slot;
  logic             combine_valid;
  jh_slot_t         combine_source;
  jh_slot_t         combine_target;
  logic             combine_done;
  logic             release_held;
  logic             flush_range_valid;
  jh_tag_t          flush_first;
  jh_tag_t          flush_last;
  logic [EVENTS-1:0] events;

  jh_recov dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .ctrl_i             (ctrl),
      .psets_i            (psets),
      .pset_busy_o        (pset_busy),
      .rd_gate_i          (rd_gate),
      .wr_gate_i          (1'b0),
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
      .wr_gate_o          (wr_gate_out),
      .wr_done_valid_i    (1'b0),
      .wr_done_i          ('0),
      .rd_start_o         (rd_start),
      .rd_fragment_o      (rd_fragment),
      .rd_gate_o          (rd_gate_out),
      .rd_sector_o        (rd_sector),
      .rd_pset_o          (rd_pset),
      .rd_aborted_o       (rd_aborted),
      .fe_store_i         (fe_store),
      .fe_slot_i          (fe_slot),
      .sync_valid_i       (sync_valid),
      .sync_missed_i      (sync_missed),
      .sync_origin_i      ('0),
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
      .combine_done_i     (combine_done),
      .release_held_o     (release_held),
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
      $display("[recov_combine] ok: %s", what);
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Count clocks and stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Scheduler stand-in: the held slot as the test sets it, freed on the cycle after a release
  // request, and a merge answered a few clocks after its request
  bit              grant_store = 1'b1;
  jh_slot_t        grant_slot = '0;
  int              merges = 0;
  int              releases = 0;
  int              merge_wait = 0;
  jh_slot_t        merge_source;
  jh_slot_t        merge_target;
  jh_read_sector_t start_sector;
  bit              start_seen = 1'b0;
  jh_fmt_status_t  statuses[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_store     <= 1'b0;
      combine_done <= 1'b0;
      merge_wait = 0;
    end else begin
      fe_store <= rd_start && grant_store;
      fe_slot  <= grant_slot;
      // Take the combine flag in the clock after the gate rise, where jh_recov gives it
      if (start_seen) start_sector.combine = rd_sector.combine;
      start_seen = rd_start;
      if (rd_start) start_sector = rd_sector;
      if (fmt_status_valid) statuses.push_back(fmt_status);
      if (release_held) begin
        releases++;
        held_valid <= 1'b0;
      end
      combine_done <= 1'b0;
      if (combine_valid && !combine_done) begin
        if (merge_wait == 0) begin
          merges++;
          merge_source = combine_source;
          merge_target = combine_target;
        end
        merge_wait++;
        if (merge_wait == MERGE_CLOCKS) combine_done <= 1'b1;
      end else begin
        merge_wait = 0;
      end
    end
  end

  // Hold a slot, or free it, as the scheduler would at a failed read's loop exit or a release
  task automatic hold(input bit valid, input jh_slot_t slot = '0);
    held_valid <= valid;
    held_slot  <= slot;
    @(posedge clk);
  endtask

  // Read one sector through its gate and sync result, granted the slot given
  task automatic combine_read(input logic [LBA_W-1:0] lba, input jh_pset_id_t set,
                              input bit combine, input jh_slot_t slot, input bit missed = 1'b0);
    desc_valid   <= 1'b1;
    desc         <= '0;
    desc.op      <= OP_READ;
    desc.lba     <= lba;
    desc.pset    <= set;
    desc.combine <= combine;
    @(posedge clk);
    while (!desc_ready) @(posedge clk);
    desc_valid <= 1'b0;
    grant_slot <= slot;
    @(posedge clk);
    rd_gate <= 1'b1;
    repeat (8) @(posedge clk);
    sync_valid  <= 1'b1;
    sync_missed <= missed;
    @(posedge clk);
    sync_valid  <= 1'b0;
    sync_missed <= 1'b0;
    rd_gate     <= 1'b0;
    repeat (12) @(posedge clk);
  endtask

  // Give a read result and return what the formatter saw for it
  task automatic finish_read(input jh_tag_t tag, input jh_code_e code, output jh_fmt_status_t seen,
                             input bit lost = 1'b0);
    statuses.delete();
    done_valid  <= 1'b1;
    done        <= '{tag: tag, op: OP_READ, code: code, held: 1'b0, timing_lost: lost};
    status_done <= 1'b1;
    @(posedge clk);
    done_valid  <= 1'b0;
    status_done <= 1'b0;
    repeat (3) @(posedge clk);
    seen = (statuses.size() == 1) ? statuses[0] :
        '{tag: ~tag, op: OP_WRITE, code: SC_OK, held: 1'b1, timing_lost: 1'b0};
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    held_valid <= 1'b0;
    held_slot  <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Expect a formatter result of one read
  task automatic expect_result(input jh_tag_t tag, input jh_code_e code, input bit held,
                               input string what);
    jh_fmt_status_t seen;
    finish_read(tag, code, seen);
    check(seen.tag == tag && seen.code == code && seen.held == held, $sformatf(
          "%s (tag %0d code %0d held %0d)", what, seen.tag, seen.code, seen.held));
  endtask

  initial begin
    jh_fmt_status_t seen;
    int merges_before;
    int releases_before;
    ctrl        = '0;
    rd_gate     = 1'b0;
    desc_valid  = 1'b0;
    desc        = '0;
    done_valid  = 1'b0;
    done        = '0;
    status_done = 1'b0;
    sync_valid  = 1'b0;
    sync_missed = 1'b0;
    fe_slot     = '0;
    held_valid  = 1'b0;
    held_slot   = '0;
    for (int set = 0; set < PSETS; set++) begin
      psets[set] = '0;
      psets[set].max_iterations = jh_iter_t'(set + 4);
      psets[set].target = '{7'd10, 7'd20, 7'd30, 7'd20, 7'd10};
      psets[set].fir_init[7] = 10'd128;
    end
    reset_all();
    ctrl.read_enable  = 1'b1;
    ctrl.write_enable = 1'b1;

    // Sector A is held and read four times, the last read finding no mark
    $display("[recov_combine] a sector's procedure ends with its slot held");
    combine_read(LBA_A, 2'd1, 1'b1, 3'd2);
    hold(1'b1, 3'd2);
    expect_result(8'd0, SC_FAILED, 1'b1, "first read of A is held");
    combine_read(LBA_A, 2'd1, 1'b1, 3'd3);
    check(merges == 1 && merge_target == 3'd2, "second read of A merged");
    expect_result(8'd1, SC_FAILED, 1'b1, "second read of A stays held");
    combine_read(LBA_A, 2'd1, 1'b1, 3'd4);
    check(merges == 2 && merge_target == 3'd2, "third read of A merged");
    expect_result(8'd2, SC_FAILED, 1'b1, "third read of A stays held");
    combine_read(LBA_A, 2'd1, 1'b1, 3'd5, 1'b1);
    check(merges == 2, "fourth read of A, with no mark, is not merged");
    expect_result(8'd3, SC_SYNC_MISSED, 1'b0, "fourth read of A is not held");
    check(held_valid && releases == 0, "A's slot is still held after its procedure");

    // The first read of sector B, on the same set, releases A's slot and is a first read
    $display("[recov_combine] a combining read of another sector");
    combine_read(LBA_B, 2'd1, 1'b1, 3'd5);
    check(start_sector.combine && merges == 2 && !combine_valid,
          "first read of B keeps its combine flag and is not merged");
    check(releases == 1 && !held_valid, "first read of B releases A's held slot");
    hold(1'b1, 3'd5);
    expect_result(8'd4, SC_FAILED, 1'b1, "failed first read of B holds its own slot");
    combine_read(LBA_B, 2'd1, 1'b1, 3'd6);
    check(merges == 3 && merge_source == 3'd6 && merge_target == 3'd5,
          "retry of B merged into B's slot");
    expect_result(8'd5, SC_FAILED, 1'b1, "retry of B stays held");

    // A plain read of another sector leaves the slot alone
    combine_read(LBA_C, 2'd1, 1'b0, 3'd0);
    check(!start_sector.combine && releases == 1 && held_valid,
          "plain read of C leaves B's slot held");
    expect_result(8'd6, SC_FAILED, 1'b0, "plain read of C is not held");

    // A combining read of another sector while a retry of B is in flight is decoded alone
    combine_read(LBA_B, 2'd1, 1'b1, 3'd7);
    check(merges == 4 && merge_target == 3'd5, "third read of B merged");
    combine_read(LBA_C, 2'd1, 1'b1, 3'd0);
    check(!start_sector.combine && releases == 1 && held_valid && merges == 4,
          "combining read of C during B's retry is decoded alone and releases nothing");
    expect_result(8'd7, SC_FAILED, 1'b1, "third read of B stays held");
    expect_result(8'd8, SC_FAILED, 1'b0, "failed read of C decoded alone is not held");

    // A combining read of another sector before the held read's result is decoded alone
    $display("[recov_combine] a combining read before the held read's result");
    hold(1'b0);
    combine_read(LBA_A, 2'd1, 1'b1, 3'd1);
    hold(1'b1, 3'd1);
    combine_read(LBA_C, 2'd1, 1'b1, 3'd2);
    check(start_sector.combine && releases == 1 && held_valid && merges == 4,
          "combining read of C before A's result keeps its flag and releases nothing");
    expect_result(8'd9, SC_FAILED, 1'b1, "read of A is held");
    expect_result(8'd10, SC_FAILED, 1'b0, "read of C is not held, as A holds the slot");
    releases_before = releases;
    combine_read(LBA_C, 2'd1, 1'b1, 3'd2);
    check(start_sector.combine && releases == releases_before + 1 && !held_valid &&
          merges == 4, "retry of C releases A's slot");
    hold(1'b1, 3'd2);
    expect_result(8'd11, SC_FAILED, 1'b1, "retry of C holds its own slot");
    hold(1'b0);

    // A merged retry that lost lock gives held = 0, though a later sector holds a slot of the
    // same number by its result
    $display("[recov_combine] merged retries whose slot is released before their result");
    reset_all();
    combine_read(LBA_A, 2'd1, 1'b1, 3'd2);
    hold(1'b1, 3'd2);
    expect_result(8'd0, SC_FAILED, 1'b1, "first read of A is held");
    merges_before = merges;
    combine_read(LBA_A, 2'd1, 1'b1, 3'd3);
    check(merges == merges_before + 1 && merge_target == 3'd2, "retry R of A merged");
    hold(1'b0);
    combine_read(LBA_B, 2'd1, 1'b1, 3'd2);
    check(start_sector.combine && merges == merges_before + 1,
          "read S of B after the release keeps its flag and is not merged");
    hold(1'b1, 3'd2);
    finish_read(8'd1, SC_FAILED, seen, 1'b1);
    check(seen.tag == 8'd1 && seen.code == SC_FAILED && seen.timing_lost && !seen.held,
          $sformatf("retry R that lost lock is not held (held %0d)", seen.held));
    expect_result(8'd2, SC_FAILED, 1'b1, "S holds the freed slot of the same number");

    // The same with RELEASE_HELD after the merge, with no lock loss
    merges_before = merges;
    combine_read(LBA_B, 2'd1, 1'b1, 3'd4);
    check(merges == merges_before + 1 && merge_target == 3'd2, "retry of S merged");
    ctrl.release_held <= 1'b1;
    @(posedge clk);
    ctrl.release_held <= 1'b0;
    @(posedge clk);
    check(!held_valid, "RELEASE_HELD frees S's slot");
    combine_read(LBA_C, 2'd1, 1'b1, 3'd2);
    hold(1'b1, 3'd2);
    expect_result(8'd3, SC_FAILED, 1'b0, "retry of S whose slot was released is not held");
    expect_result(8'd4, SC_FAILED, 1'b1, "read of C holds the slot of the same number");

    // A first read that lost lock is not held either
    hold(1'b0);
    combine_read(LBA_A, 2'd1, 1'b1, 3'd2);
    hold(1'b1, 3'd2);
    finish_read(8'd5, SC_FAILED, seen, 1'b1);
    check(seen.tag == 8'd5 && !seen.held, "first read that lost lock is not held");
    hold(1'b0);

    // A read that arrives clean frees its slot, and a later sector held in a slot of the same
    // number before its result neither makes it held nor lets the next read of that sector join
    $display("[recov_combine] a clean read whose slot number a later sector holds");
    combine_read(LBA_A, 2'd1, 1'b1, 3'd2);
    combine_read(LBA_B, 2'd1, 1'b1, 3'd2);
    check(start_sector.combine && !held_valid, "read S of B keeps its flag in R's freed slot");
    hold(1'b1, 3'd2);
    expect_result(8'd6, SC_FAILED, 1'b0, "read R of A that arrived clean and failed is not held");
    merges_before = merges;
    releases_before = releases;
    combine_read(LBA_B, 2'd1, 1'b1, 3'd3);
    check(start_sector.combine && merges == merges_before && releases == releases_before &&
          held_valid, "retry of B before S's result is decoded alone and releases nothing");
    expect_result(8'd7, SC_FAILED, 1'b1, "S holds its own slot");
    expect_result(8'd8, SC_FAILED, 1'b0, "retry of B decoded alone is not held");
    combine_read(LBA_B, 2'd1, 1'b1, 3'd4);
    check(merges == merges_before + 1 && merge_target == 3'd2, "next retry of B merged");
    expect_result(8'd9, SC_FAILED, 1'b1, "merged retry of B stays held");
    combine_read(LBA_A, 2'd1, 1'b1, 3'd5);
    check(merges == merges_before + 1 && releases == releases_before + 1 && !held_valid,
          "retry of A is not merged into S's slot and releases it");
    hold(1'b1, 3'd5);
    expect_result(8'd10, SC_FAILED, 1'b1, "retry of A holds its own slot");
    hold(1'b0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "checks failed");
    $finish;
  end

endmodule
