// APB4 master model

// Leave the testbench out of line and branch coverage, which counts only the RTL and
// costs simulation time on every testbench statement
/* verilator coverage_off */

// Take the bus by reference, because a testbench can also drive directed cycles on it
module tb_apb_master
  import jh_pkg::*;
#(
    parameter int unsigned READY_LIMIT = 1000
) (
    input logic                  clk_i,
    ref   logic                  psel,
    ref   logic                  penable,
    ref   logic                  pwrite,
    ref   logic [APB_ADDR_W-1:0] paddr,
    ref   logic [APB_DATA_W-1:0] pwdata,
    ref   logic [           3:0] pstrb,
    ref   logic [           2:0] pprot,
    ref   bit                    in_use,
    input logic                  pready,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pslverr
);

  // Keep this module inlined. Verilator copies a ref port of a module it does not inline,
  // and the copy drops what the testbench writes to the same variable.
  /*verilator inline_module*/

  task automatic drive_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endtask

  // One transfer, waiting for the bus when another process holds it
  task automatic access(input bit write, input logic [APB_ADDR_W-1:0] address,
                        input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                        output logic [APB_DATA_W-1:0] read_data, output logic error,
                        output bit ready);
    int waited;

    // Set-up phase
    @(negedge clk_i);
    while (in_use) @(negedge clk_i);
    in_use = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : '0;
    pstrb = write ? strobe : '0;
    pprot = 3'b000;

    // Access phase
    @(negedge clk_i);
    penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!pready && waited < READY_LIMIT);
    ready = pready;
    read_data = prdata;
    error = pslverr;

    // Release the bus
    @(negedge clk_i);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    in_use = 1'b0;
  endtask

endmodule
/* verilator coverage_on */
