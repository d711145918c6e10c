// Read limit across a soft reset testbench

module tb_recov_limit;
  import jh_pkg::*;

  localparam jh_build_e BUILD = BUILD_LARGE;
  localparam int WATCHDOG = 20000;
  localparam int PACKET_BEATS = 2;

  `include "recov/tb_recov_dut.svh"

  // Ports this test leaves idle
  assign ctrl_dut = ctrl;
  assign wr_gate = 1'b0;
  assign servo_gate = 1'b0;
  assign wr_done_valid = 1'b0;
  assign wr_done = '0;
  assign fe_store = 1'b0;
  assign fe_slot = '0;
  assign sync_valid = 1'b0;
  assign sync_missed = 1'b0;
  assign sync_origin = '0;
  assign held_valid = 1'b0;
  assign held_slot = '0;
  assign combine_done = 1'b0;

  // Stimulus from the test: records held at the pulse, a packet open at it, a TLAST and a held
  // record's transfer in the pulse clock, the new read after which the owed records transfer
  // (0 holds them to the end), the gate that must be an error
  int owed = 0;
  int open_packet = 0;
  int last_in_pulse = 0;
  int sent_in_pulse = 0;
  int drain_after = 0;
  int expected_error = 0;
  int gates = 20;

  // Count gate errors and read starts, and keep the owed count given in the pulse clock
  int gate_errors = 0;
  int read_starts = 0;
  int owed_at_pulse = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (events[EV_GATE_ERROR]) gate_errors++;
      if (rd_start) read_starts++;
      if (flush) owed_at_pulse <= int'(status_owed);
    end
  end

  // Push one read descriptor
  task automatic push_read(input logic [LBA_W-1:0] lba);
    desc_valid <= 1'b1;
    desc       <= '0;
    desc.op    <= OP_READ;
    desc.lba   <= lba;
    @(posedge clk);
    while (!desc_ready) @(posedge clk);
    desc_valid <= 1'b0;
  endtask

  // Raise and drop the read gate
  task automatic read_gate();
    rd_gate <= 1'b1;
    repeat (5) @(posedge clk);
    rd_gate <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Send a packet's beats, the last with TLAST and its record when it is finished
  task automatic send_beats(input jh_tag_t tag, input int beats, input bit finish,
                            input jh_code_e code);
    for (int beat = 0; beat < beats; beat++) begin
      rd_tvalid  <= 1'b1;
      rd_tready  <= 1'b1;
      rd_tuser   <= tag;
      rd_tlast   <= finish && (beat == beats - 1);
      done_valid <= finish && (beat == beats - 1);
      done       <= '{tag: tag, op: OP_READ, code: code, held: 1'b0, timing_lost: 1'b0};
      @(posedge clk);
    end
    rd_tvalid  <= 1'b0;
    rd_tlast   <= 1'b0;
    done_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Transfer one status record
  task automatic send_record();
    status_done <= 1'b1;
    @(posedge clk);
    status_done <= 1'b0;
    @(posedge clk);
  endtask

  task automatic rearm();
    ctrl.rearm <= 1'b1;
    @(posedge clk);
    ctrl.rearm <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    int owed_expected;
    int owed_at_rearm;
    int first_error;
    int errors_before;
    int starts_before;
    jh_tag_t discarded_tag;

    void'($value$plusargs("owed=%d", owed));
    void'($value$plusargs("open=%d", open_packet));
    void'($value$plusargs("last_in_pulse=%d", last_in_pulse));
    void'($value$plusargs("sent_in_pulse=%d", sent_in_pulse));
    void'($value$plusargs("drain=%d", drain_after));
    void'($value$plusargs("expect=%d", expected_error));
    void'($value$plusargs("gates=%d", gates));
    if ((last_in_pulse != 0 && open_packet != 0) || sent_in_pulse > owed) begin
      $fatal(1, "case not possible on the read stream");
    end
    owed_expected = owed + open_packet + last_in_pulse - sent_in_pulse;

    flush       = 1'b0;
    ctrl        = '0;
    rd_gate     = 1'b0;
    desc_valid  = 1'b0;
    desc        = '0;
    done_valid  = 1'b0;
    done        = '0;
    status_done = 1'b0;
    rd_tvalid   = 1'b0;
    rd_tready   = 1'b0;
    rd_tlast    = 1'b0;
    rd_tuser    = '0;
    for (int set = 0; set < PSETS; set++) begin
      psets[set] = '0;
      psets[set].max_iterations = jh_iter_t'(4);
    end
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    ctrl.read_enable = 1'b1;

    // Start the reads that the soft reset meets, one more than those it leaves owed
    $display("[recov_limit] %0d records held, %0d packet open, one read discarded", owed,
             open_packet);
    $display("[recov_limit] in the pulse clock %0d TLAST and %0d record transfer",
             last_in_pulse, sent_in_pulse);
    for (int index = 0; index < owed + open_packet + last_in_pulse + 1; index++) begin
      push_read(48'h100 + index);
      read_gate();
    end
    check(gate_errors == 0, "reads before the soft reset are taken");

    // Finish the packets of the held records, which the host does not take
    for (int index = 0; index < owed; index++) begin
      send_beats(jh_tag_t'(index), PACKET_BEATS, 1'b1, SC_OK);
    end
    if (open_packet != 0) begin
      send_beats(jh_tag_t'(owed), 1, 1'b0, SC_OK);
    end
    if (last_in_pulse != 0) begin
      send_beats(jh_tag_t'(owed), PACKET_BEATS - 1, 1'b0, SC_OK);
    end
    discarded_tag = jh_tag_t'(owed + open_packet + last_in_pulse);

    // Pulse the soft reset with the records still held, ending a packet or sending a record in it
    flush <= 1'b1;
    if (last_in_pulse != 0) begin
      rd_tvalid  <= 1'b1;
      rd_tready  <= 1'b1;
      rd_tuser   <= jh_tag_t'(owed);
      rd_tlast   <= 1'b1;
      done_valid <= 1'b1;
      done       <= '{tag: jh_tag_t'(owed), op: OP_READ, code: SC_OK, held: 1'b0, timing_lost: 1'b0};
    end
    status_done <= (sent_in_pulse != 0);
    @(posedge clk);
    flush       <= 1'b0;
    rd_tvalid   <= 1'b0;
    rd_tlast    <= 1'b0;
    done_valid  <= 1'b0;
    status_done <= 1'b0;
    @(posedge clk);
    $display("[recov_limit] %0d status records owed after the soft reset", owed_at_pulse);
    check(owed_at_pulse == owed_expected, $sformatf(
          "records owed at the pulse %0d, case gives %0d", owed_at_pulse, owed_expected));

    // Close the open packet with its flushed record, which needs room in the status queue
    owed_at_rearm = owed_expected;
    if (open_packet != 0) begin
      if (owed_expected > 2) begin
        send_record();
        owed_at_rearm--;
      end
      send_beats(jh_tag_t'(owed), PACKET_BEATS - 1, 1'b1, SC_FLUSHED);
    end
    repeat (4) @(posedge clk);
    check(flush_first == discarded_tag && flush_last == discarded_tag, $sformatf(
          "only the read without a packet is discarded, range %0d..%0d", flush_first, flush_last));

    // Rearm and take new reads while the records wait
    rearm();
    starts_before = read_starts;
    first_error = 0;
    for (int index = 1; index <= gates && first_error == 0; index++) begin
      if (drain_after != 0 && index == drain_after + 1) begin
        for (int record = 0; record < owed_at_rearm; record++) begin
          send_record();
        end
        $display("[recov_limit] owed records transferred after %0d new reads", drain_after);
      end
      push_read(48'h200 + index);
      errors_before = gate_errors;
      read_gate();
      if (gate_errors != errors_before) begin
        first_error = index;
      end
    end
    $display("[recov_limit] first gate error at new read %0d, %0d expected", first_error,
             expected_error);
    check(first_error == expected_error, $sformatf(
          "gate error at new read %0d, rule gives %0d", first_error, expected_error));
    check(!desc_ready, "the block disarms at the gate error");
    check(read_starts - starts_before == expected_error - 1, $sformatf(
          "%0d new reads started, rule gives %0d", read_starts - starts_before,
          expected_error - 1));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "checks failed");
    $finish;
  end

endmodule
