// Sequencing unit set-up

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic             flush;
  jh_ctrl_t         ctrl;
  jh_ctrl_t         ctrl_dut;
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
  jh_write_sector_t wdesc;
  logic             wr_start;
  logic             wr_fragment;
  logic             wr_discard;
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
  logic             combine_done;
  logic             held_valid;
  jh_slot_t         held_slot;
  logic             fe_store;
  jh_slot_t         fe_slot;
  logic             sync_valid;
  logic             sync_missed;
  jh_index_t        sync_origin;
  logic             flush_range_valid;
  jh_tag_t          flush_first;
  jh_tag_t          flush_last;
  logic [EVENTS-1:0] events;
  logic              status_done;
  logic [STATUS_OWED_W-1:0] status_owed;
  logic              rd_aborted;
  logic              rd_tvalid;
  logic              rd_tready;
  logic              rd_tlast;
  jh_tag_t           rd_tuser;

  jh_recov #(
      .BUILD(BUILD)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .ctrl_i             (ctrl_dut),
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
      .wdesc_o            (wdesc),
      .wr_start_o         (wr_start),
      .wr_fragment_o      (wr_fragment),
      .wr_discard_o       (wr_discard),
      .wr_tag_o           (wr_tag),
      .wr_gate_o          (wr_gate_q),
      .wr_done_valid_i    (wr_done_valid),
      .wr_done_i          (wr_done),
      .rd_start_o         (rd_start),
      .rd_fragment_o      (rd_fragment),
      .rd_gate_o          (rd_gate_q),
      .rd_sector_o        (rd_sector),
      .rd_pset_o          (rd_pset),
      .rd_aborted_o       (rd_aborted),
      .fe_store_i         (fe_store),
      .fe_slot_i          (fe_slot),
      .sync_valid_i       (sync_valid),
      .sync_missed_i      (sync_missed),
      .sync_origin_i      (sync_origin),
      .rd_tvalid_i        (rd_tvalid),
      .rd_tready_i        (rd_tready),
      .rd_tlast_i         (rd_tlast),
      .rd_tuser_i         (rd_tuser),
      .done_valid_i       (done_valid),
      .done_i             (done),
      .status_done_i      (status_done),
      .status_owed_i      (status_owed),
      .held_valid_i       (held_valid),
      .held_slot_i        (held_slot),
      .combine_valid_o    (combine_valid),
      .combine_source_o   (combine_source),
      .combine_target_o   (combine_target),
      .combine_done_i     (combine_done),
      .flush_range_valid_o(flush_range_valid),
      .flush_first_o      (flush_first),
      .flush_last_o       (flush_last),
      .events_o           (events)
  );

  // Model the records that the read stream would still deliver after a flush in this clock.
  // A completion queues its record, a status transfer takes the oldest, and a packet is open
  // from its first presented beat until its TLAST transfers.
  int records_waiting = 0;
  bit packet_open = 1'b0;
  bit last_transfer;
  bit open_after;
  int waiting_after;

  always_comb begin
    last_transfer = rd_tvalid && rd_tready && rd_tlast;
    open_after    = !last_transfer && (rd_tvalid || packet_open);
    waiting_after = records_waiting + int'(done_valid);
    if (status_done && waiting_after > 0) waiting_after--;
  end

  assign status_owed = STATUS_OWED_W'(waiting_after + int'(open_after));

  always @(posedge clk) begin
    if (!rst_n) begin
      records_waiting <= 0;
      packet_open     <= 1'b0;
    end else begin
      records_waiting <= waiting_after;
      packet_open     <= open_after;
    end
  end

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

  // Keep the stand-in stream within the read stream's two queued records
  always @(posedge clk) begin
    if (rst_n && waiting_after > 2 && records_waiting <= 2) begin
      check(1'b0, $sformatf("stand-in read stream queues %0d status records", waiting_after));
    end
  end

  // Transfer every record that the stand-in stream holds
  task automatic transfer_records();
    int records;
    records = records_waiting;
    status_done <= 1'b1;
    repeat (records) @(posedge clk);
    status_done <= 1'b0;
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end
