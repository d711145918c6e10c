// Read gate abort testbench

module tb_recov_abort #(
    parameter jh_pkg::jh_build_e BUILD = jh_pkg::BUILD_LARGE
);
  import jh_pkg::*;

  localparam int unsigned GAP_CLOCKS = 40;
  localparam int unsigned TAIL_CLOCKS = 6;
  localparam int WATCHDOG = 4000000;

  `include "recov/tb_recov_dut.svh"

  // Ports this test leaves idle
  assign ctrl_dut = ctrl;
  assign flush = 1'b0;
  assign wr_gate = 1'b0;
  assign servo_gate = 1'b0;
  assign wr_done_valid = 1'b0;
  assign wr_done = '0;
  assign fe_store = 1'b0;
  assign fe_slot = '0;
  assign rd_tvalid = 1'b0;
  assign rd_tready = 1'b0;
  assign rd_tlast = 1'b0;
  assign rd_tuser = '0;
  assign done_valid = 1'b0;
  assign done = '0;
  assign held_valid = 1'b0;
  assign held_slot = '0;
  assign combine_done = 1'b0;

  // One case of the stimulus file
  typedef struct {
    int name;
    int preamble;
    int split_preamble;
    int search_window;
    int mark_len;
    int secondary_offset;
    int split;
    int split_bit;
    int first_length;
    int length;
    int sync_clock;
    int missed;
    int origin;
    int expected;
    int gap;
    int next_length;
    int next_sync;
  } case_t;

  // Push the case's descriptor and wait for it to be queued
  task automatic push(input case_t item, input logic split);
    desc_valid     <= 1'b1;
    desc           <= '0;
    desc.op        <= OP_READ;
    desc.lba       <= 48'(item.name);
    desc.split     <= split;
    desc.split_bit <= jh_index_t'(item.split_bit);
    @(posedge clk);
    while (!desc_ready) @(posedge clk);
    desc_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Run one case and return the clock of each abort pulse, counted from the last rise. The
  // pulse is sampled before the clock edge, so a pulse in the clock of a read start counts.
  task automatic run_case(input case_t item, output int pulses, output int pulse_clock,
                          output int early_pulses);
    int last;
    int rise;
    pulses       = 0;
    pulse_clock  = -1;
    early_pulses = 0;

    psets[0].preamble_bits       = 12'(item.preamble);
    psets[0].split_preamble_bits = 8'(item.split_preamble);
    psets[0].search_window       = 12'(item.search_window);
    psets[0].mark_len            = MARK_LEN_W'(item.mark_len);
    psets[0].secondary_offset    = jh_index_t'(item.secondary_offset);
    push(item, item.split[0]);
    if (item.gap > 0) push(item, 1'b0);

    // Drive the first fragment of a split read and its sync result in the gap
    if (item.split != 0) begin
      for (int clock = 0; clock < item.first_length + GAP_CLOCKS; clock++) begin
        rd_gate     <= (clock < item.first_length);
        sync_valid  <= (clock == item.first_length + 2);
        sync_missed <= 1'b0;
        sync_origin <= jh_index_t'(item.origin);
        @(negedge clk);
        if (rd_aborted) early_pulses++;
        @(posedge clk);
        #1;
      end
    end

    // Drive the last gate and its sync result, then the next read's gate and sync result
    last = (item.length > item.sync_clock ? item.length : item.sync_clock) + TAIL_CLOCKS;
    rise = item.length + item.gap;
    if (item.gap > 0) last = rise + item.next_length + TAIL_CLOCKS;
    for (int clock = 0; clock <= last; clock++) begin
      rd_gate     <= (clock < item.length) ||
          (item.gap > 0 && clock >= rise && clock < rise + item.next_length);
      sync_valid  <= (clock == item.sync_clock) || (item.gap > 0 && clock == rise + item.next_sync);
      sync_missed <= item.missed[0] && clock == item.sync_clock;
      sync_origin <= jh_index_t'(item.origin);
      @(negedge clk);
      if (rd_aborted) begin
        pulses++;
        pulse_clock = clock;
      end
      @(posedge clk);
      #1;
    end
    sync_valid <= 1'b0;

    // Retire the reads so that the count in flight stays low
    status_done <= 1'b1;
    @(posedge clk);
    if (item.gap > 0) @(posedge clk);
    status_done <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    string  path;
    int     file;
    int     count;
    int     index;
    case_t  item;

    ctrl        = '0;
    rd_gate     = 1'b0;
    desc_valid  = 1'b0;
    desc        = '0;
    sync_valid  = 1'b0;
    sync_missed = 1'b0;
    sync_origin = '0;
    status_done = 1'b0;
    for (int set = 0; set < PSETS; set++) begin
      psets[set] = '0;
    end
    ctrl.read_enable = 1'b1;

    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL: no +cases file given");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", path);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Run every case of the file
    index = 0;
    while (!$feof(file)) begin
      int pulses;
      int pulse_clock;
      int early_pulses;
      count = $fscanf(file, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", item.name,
                      item.preamble, item.split_preamble, item.search_window, item.mark_len,
                      item.secondary_offset, item.split, item.split_bit, item.first_length,
                      item.length, item.sync_clock, item.missed, item.origin, item.expected,
                      item.gap, item.next_length, item.next_sync);
      if (count <= 0) break;
      if (count != 17) begin
        failed++;
        $display("FAIL: case line %0d has %0d fields", index, count);
        break;
      end
      run_case(item, pulses, pulse_clock, early_pulses);
      check(early_pulses == 0, $sformatf("case %0d: no pulse from the first fragment (%0d)",
                                         item.name, early_pulses));
      if (item.expected < 0) begin
        check(pulses == 0, $sformatf("case %0d: no abort expected, %0d pulses, last at %0d",
                                     item.name, pulses, pulse_clock));
      end else begin
        check(pulses == 1 && pulse_clock == item.expected, $sformatf(
              "case %0d: abort expected at clock %0d, %0d pulses, last at %0d", item.name,
              item.expected, pulses, pulse_clock));
      end
      index++;
      if (index % 20 == 0) $display("[recov_abort] %0d cases run", index);
    end
    $fclose(file);
    check(index > 0, "the case file holds cases");
    $display("[recov_abort] %0d cases run", index);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
