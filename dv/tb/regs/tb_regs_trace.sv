// Register cycle trace testbench

`timescale 1ns / 1ps

module tb_regs_trace
  import jh_pkg::*;
#(
    parameter int unsigned BUILD_ID = 0
);

  localparam time PERIOD = 10ns;
  localparam time SAMPLE = 4ns;

  `include "regs/tb_regs_dut.svh"

  initial begin
    string stimulus_path;
    string response_path;
    int stimulus;
    int response;
    int lines;
    int unsigned passed;
    int unsigned failed;
    int unsigned select, enable, write, address, data, strobe, busy, pulses;
    int unsigned record_valid, result_valid, result, report, first, last, held, protection;
    logic [$bits(jh_status_t)-1:0] record;

    if (!$value$plusargs("stimulus=%s", stimulus_path) ||
        !$value$plusargs("response=%s", response_path)) begin
      $fatal(1, "give +stimulus= and +response=");
    end
    stimulus = $fopen(stimulus_path, "r");
    response = $fopen(response_path, "w");
    if (stimulus == 0 || response == 0) $fatal(1, "cannot open the trace files");

    // Reset with a falling edge over the random initial state
    quiet();
    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);

    // Apply one line a clock from the first clock after reset
    rst_n = 1'b1;
    lines = 0;
    passed = 0;
    failed = 0;
    while ($fscanf(
        stimulus,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        select,
        enable,
        write,
        address,
        data,
        strobe,
        busy,
        pulses,
        record_valid,
        record,
        result_valid,
        result,
        report,
        first,
        last,
        held,
        protection
    ) == 17) begin
      psel              = select[0];
      penable           = enable[0];
      pwrite            = write[0];
      paddr             = APB_ADDR_W'(address);
      pwdata            = APB_DATA_W'(data);
      pstrb             = 4'(strobe);
      pprot             = 3'(protection);
      pset_busy         = PSETS'(busy);
      events            = EVENTS'(pulses);
      status_valid      = record_valid[0];
      status            = jh_status_t'(record);
      fmt_status_valid  = result_valid[0];
      fmt_status        = jh_fmt_status_t'($bits(jh_fmt_status_t)'(result));
      flush_range_valid = report[0];
      flush_first       = jh_tag_t'(first);
      flush_last        = jh_tag_t'(last);
      held_valid        = held[0];
      #(SAMPLE);
      if (pready === 1'b1) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL pready low out of reset in clock %0d", lines);
      end
      $fwrite(response, "%h %0d %0d %0d %0d %0d %0d %0d %0d\n", prdata, pslverr, pready, irq,
              ctrl.read_enable, ctrl.write_enable, ctrl.soft_reset, ctrl.rearm,
              ctrl.release_held);
      lines++;
      if (lines % 5000 == 0) $display("[tb_regs_trace] %0d clocks", lines);
      @(negedge clk);
    end
    $fclose(stimulus);
    $fclose(response);
    $display("[tb_regs_trace] %0d clocks applied", lines);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
