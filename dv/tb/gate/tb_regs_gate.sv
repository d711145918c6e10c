// Gate-level register test

`timescale 1ns / 1ps

module tb_regs_gate;

  localparam int unsigned PSET_W = 1828;
  localparam int unsigned STATUS_W = 100;
  localparam int unsigned FMT_STATUS_W = 14;
  localparam int unsigned EV_FLUSHED = 8;
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] ADDR_SHADOW_0_8 = 12'h220;
  localparam logic [11:0] ADDR_UNMAPPED = 12'h1FC;
  localparam logic [31:0] ID_LARGE = 32'h4A48_0100;

  logic                    clk;
  logic                    rst_n;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [            11:0] paddr;
  logic [            31:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic                    pready;
  logic [            31:0] prdata;
  logic                    pslverr;
  logic [             4:0] ctrl;
  logic [      PSET_W-1:0] psets;
  logic [             3:0] pset_busy;
  logic [            15:0] events;
  logic                    flush_range_valid;
  logic [             7:0] flush_first;
  logic [             7:0] flush_last;
  logic                    irq;
  logic                    held_valid;
  logic                    status_valid;
  logic [    STATUS_W-1:0] status;
  logic                    fmt_status_valid;
  logic [FMT_STATUS_W-1:0] fmt_status;

  int unsigned             errors;
  logic [            31:0] data;
  logic                    error;

  jh_regs u_dut (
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

  // Clock of 3.125 ns
  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  task automatic check(input string name, input logic ok);
    if (!ok) begin
      errors++;
      $display("[gate] FAIL %s", name);
    end else begin
      $display("[gate] ok   %s", name);
    end
  endtask

  // Check that every output is known
  // Reduce with XOR, because Icarus gives $isunknown of a concatenation as 1.
  task automatic check_known(input string name);
    for (int i = 0; i < PSET_W; i++) begin
      if (psets[i] !== 1'b0 && psets[i] !== 1'b1) $display("[gate] unknown psets bit %0d", i);
    end
    check(name, (^{pready, prdata, pslverr, ctrl, psets, irq}) !== 1'bx);
  endtask

  // Run one APB access and return its read data and error
  task automatic apb(input logic write, input logic [11:0] address, input logic [31:0] value,
                     output logic [31:0] read_data, output logic read_error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = value;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    read_data = prdata;
    read_error = pslverr;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  initial begin
    errors = 0;

    // Hold every input at 0 and run two clocks out of reset, so that the flip-flops stay X
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = '0;
    pset_busy = '0;
    events = '0;
    flush_range_valid = 1'b0;
    flush_first = '0;
    flush_last = '0;
    held_valid = 1'b0;
    status_valid = 1'b0;
    status = '0;
    fmt_status_valid = 1'b0;
    fmt_status = '0;
    repeat (2) @(posedge clk);
    #0.1;
    check("outputs unknown before the first reset", (^{prdata, ctrl, psets, irq}) === 1'bx);

    // Enter reset
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1;
    check_known("outputs known in reset");
    check("pready low in reset", pready === 1'b0);

    // Leave reset
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.1;
    check_known("outputs known after reset");
    check("irq low after reset", irq === 1'b0);
    check("ctrl zero after reset", ctrl === 5'd0);

    // Read the identification word
    apb(1'b0, ADDR_ID, '0, data, error);
    $display("[gate] ID 0x%08x", data);
    check("ID of the large build", data === ID_LARGE && error === 1'b0);

    // Write and read back a shadow word
    apb(1'b1, ADDR_SHADOW_0_8, 32'h1503_2A5A, data, error);
    check("shadow write accepted", error === 1'b0);
    apb(1'b0, ADDR_SHADOW_0_8, '0, data, error);
    $display("[gate] shadow word 0x%08x", data);
    check("shadow word read back", data === 32'h1503_2A5A && error === 1'b0);

    // Raise an event with its interrupt enabled, then clear it
    apb(1'b1, ADDR_IRQ_ENABLE, 32'(1 << EV_FLUSHED), data, error);
    @(negedge clk);
    events[EV_FLUSHED] = 1'b1;
    @(negedge clk);
    events[EV_FLUSHED] = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
    check("irq raised by the event", irq === 1'b1);
    apb(1'b0, ADDR_IRQ_STATUS, '0, data, error);
    check("status bit set", data === 32'(1 << EV_FLUSHED));
    apb(1'b1, ADDR_IRQ_STATUS, 32'(1 << EV_FLUSHED), data, error);
    repeat (2) @(posedge clk);
    #0.1;
    check("irq cleared by the write of one", irq === 1'b0);

    // Read an unmapped word and write a read-only one
    apb(1'b0, ADDR_UNMAPPED, '0, data, error);
    check("error and zero data for an unmapped read", error === 1'b1 && data === 32'd0);
    apb(1'b1, ADDR_ID, 32'hFFFF_FFFF, data, error);
    check("error for a write to ID", error === 1'b1);
    check_known("outputs known at the end");

    if (errors != 0) $fatal(1, "[gate] FAIL with %0d errors", errors);
    $display("[gate] PASS");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #20000;
    $fatal(1, "[gate] FAIL watchdog");
  end

endmodule
