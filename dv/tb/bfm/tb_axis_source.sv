// AXI4-Stream source model

// Leave the testbench out of line and branch coverage, which counts only the RTL and
// costs simulation time on every testbench statement
/* verilator coverage_off */

module tb_axis_source #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned USER_W = 16,
    parameter int unsigned READY_LIMIT = 20000
) (
    input logic              clk_i,
    ref   logic              tvalid,
    ref   logic [DATA_W-1:0] tdata,
    ref   logic              tlast,
    ref   logic [USER_W-1:0] tuser,
    input logic              tready
);

  // Keep this module inlined. Verilator copies a ref port of a module it does not inline,
  // and the copy drops what the testbench writes to the same variable.
  /*verilator inline_module*/

  // Chance of an idle clock ahead of each beat, in percent
  int gap_percent = 25;

  task automatic drive_idle();
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    tuser = '0;
  endtask

  // Offer one beat after random idle clocks, and report whether it was taken
  task automatic send_beat(input logic [DATA_W-1:0] data, input bit last,
                           input logic [USER_W-1:0] user, output bit accepted);
    int waited;
    @(negedge clk_i);
    while ($urandom_range(0, 99) < gap_percent) begin
      tvalid = 1'b0;
      @(negedge clk_i);
    end

    tvalid = 1'b1;
    tdata = data;
    tlast = last;
    tuser = user;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!tready && waited < READY_LIMIT);
    accepted = tready;
  endtask

  // Drop TVALID after the last beat of a packet
  task automatic finish();
    @(negedge clk_i);
    tvalid = 1'b0;
    tlast  = 1'b0;
  endtask

endmodule
/* verilator coverage_on */
