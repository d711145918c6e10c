// Register cycle trace testbench

`timescale 1ns / 1ps

module tb_regs_trace
  import jh_pkg::*;
#(
    parameter int unsigned BUILD_ID = 0
);

  localparam time PERIOD = 10ns;
  localparam time SAMPLE = 4ns;

  logic                  clk;
  logic                  rst_n;
  logic                  psel;
  logic [           2:0] pprot;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  jh_ctrl_t              ctrl;
  jh_pset_t              psets             [PSETS];
  logic [     PSETS-1:0] pset_busy;
  logic [    EVENTS-1:0] events;
  logic                  flush_range_valid;
  jh_tag_t               flush_first;
  jh_tag_t               flush_last;
  logic                  irq;
  logic                  held_valid;
  logic                  status_valid;
  jh_status_t            status;
  logic                  fmt_status_valid;
  jh_fmt_status_t        fmt_status;

  jh_regs #(
      .BUILD(jh_build_e'(BUILD_ID))
  ) dut (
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
      .irq_o              (irq),
      .held_valid_i       (held_valid),
      .status_valid_i     (status_valid),
      .status_i           (status),
      .fmt_status_valid_i (fmt_status_valid),
      .fmt_status_i       (fmt_status)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Idle inputs
  task automatic quiet();
    psel              = 1'b0;
    pprot             = '0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pset_busy         = '0;
    events            = '0;
    flush_range_valid = 1'b0;
    flush_first       = '0;
    flush_last        = '0;
    held_valid        = 1'b0;
    status_valid      = 1'b0;
    status            = '0;
    fmt_status_valid  = 1'b0;
    fmt_status        = '0;
  endtask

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
