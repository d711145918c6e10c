// Status stream sink

// Leave the testbench out of line and branch coverage, which counts only the RTL and
// costs simulation time on every testbench statement
/* verilator coverage_off */

module tb_status_sink
  import jh_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                tvalid,
    input  logic [STATUS_W-1:0] tdata,
    output logic                tready
);

  // Back-pressure, in percent of clocks ready, and the test's hold and force
  int ready_percent = 70;
  bit hold = 1'b0;
  bit force_ready = 1'b0;

  // Records received, and records whose bits above the record were not zero
  jh_status_t records[$];
  int upper_nonzero = 0;

  always @(negedge clk_i) begin
    #1;
    tready <= force_ready || (!hold && ($urandom_range(0, 99) < ready_percent));
  end

  always @(posedge clk_i) begin
    if (rst_ni && tvalid && tready) begin
      records.push_back(jh_status_t'(tdata[STATUS_BITS-1:0]));
      if (tdata[STATUS_W-1:STATUS_BITS] != '0) upper_nonzero++;
    end
  end

endmodule

/* verilator coverage_on */
