// Formatter model

// Leave the testbench out of line and branch coverage, which counts only the RTL and
// costs simulation time on every testbench statement
/* verilator coverage_off */

module tb_formatter
  import jh_pkg::*;
#(
    parameter int unsigned READY_LIMIT = 2000
) (
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i,
    ref   logic            desc_valid,
    ref   jh_desc_t        desc,
    input logic            desc_ready,
    ref   logic            rd_gate,
    ref   logic            wr_gate,
    ref   logic            servo_gate,
    input logic            fmt_status_valid,
    input jh_fmt_status_t  fmt_status
);

  // Keep this module inlined. Verilator copies a ref port of a module it does not inline,
  // and the copy drops what the testbench writes to the same variable.
  /*verilator inline_module*/

  longint unsigned last_desc_cycle;
  jh_fmt_status_t result_queue[$];

  task automatic drive_idle();
    desc_valid = 1'b0;
    desc = '0;
    rd_gate = 1'b0;
    wr_gate = 1'b0;
    servo_gate = 1'b0;
  endtask

  // Offer one descriptor and report whether it was taken
  task automatic push_desc(input jh_desc_t value, output bit accepted);
    int waited;
    @(negedge clk_i);
    desc_valid = 1'b1;
    desc = value;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!desc_ready && waited < READY_LIMIT);
    accepted = desc_ready;
    last_desc_cycle = cycle_i;
    @(negedge clk_i);
    desc_valid = 1'b0;
    desc = '0;
  endtask

  // Collect the status results
  always @(posedge clk_i) begin
    if (rst_ni && fmt_status_valid) begin
      result_queue.push_back(fmt_status);
    end
  end

  function automatic int results();
    return result_queue.size();
  endfunction

  task automatic clear();
    result_queue.delete();
  endtask

  // Take the oldest result, waiting up to a limit in clocks
  task automatic wait_result(input int limit, output bit found, output jh_fmt_status_t seen);
    int waited;
    waited = 0;
    while (result_queue.size() == 0 && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    found = result_queue.size() > 0;
    if (found) begin
      seen = result_queue.pop_front();
    end
  endtask

endmodule
/* verilator coverage_on */
