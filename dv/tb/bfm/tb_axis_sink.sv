// AXI4-Stream packet sink

// Leave the testbench out of line and branch coverage, which counts only the RTL and
// costs simulation time on every testbench statement
/* verilator coverage_off */

module tb_axis_sink #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned USER_W = 8,
    parameter int unsigned BEATS  = 64
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              tvalid,
    input  logic [DATA_W-1:0] tdata,
    input  logic              tlast,
    input  logic [USER_W-1:0] tuser,
    output logic              tready
);

  // Back-pressure, in percent of clocks ready, and a hold from the test
  int ready_percent = 70;
  bit hold = 1'b0;

  // Packets received, each with its tag and its count of framing errors
  logic [DATA_W-1:0] packet_data[$][BEATS];
  logic [USER_W-1:0] packet_tag[$];
  int packet_errors[$];
  int current_beats = 0;
  int violations = 0;

  logic [DATA_W-1:0] current_packet[BEATS];
  int current_errors = 0;
  logic [USER_W-1:0] current_tag;
  logic held_valid = 1'b0;
  logic [DATA_W-1:0] held_data;
  logic held_last;
  logic [USER_W-1:0] held_user;

  // Drive ready just after the falling edge, so a hold set at that edge is seen
  always @(negedge clk_i) begin
    #1;
    tready <= !hold && ($urandom_range(0, 99) < ready_percent);
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held_valid <= 1'b0;
      current_beats <= 0;
      current_errors <= 0;
    end else begin
      // Count a beat that changes while it waits
      if (held_valid && (!tvalid || tdata != held_data || tlast != held_last || tuser != held_user))
        violations <= violations + 1;
      held_valid <= tvalid && !tready;
      held_data  <= tdata;
      held_last  <= tlast;
      held_user  <= tuser;

      // Collect the beat, closing the packet at tlast or at its full length
      if (tvalid && tready) begin
        automatic int errors = current_errors;
        if (current_beats == 0) current_tag = tuser;
        else if (tuser != current_tag) errors++;
        if (tlast != (current_beats == BEATS - 1)) errors++;
        current_packet[current_beats] = tdata;
        if (tlast || current_beats == BEATS - 1) begin
          packet_data.push_back(current_packet);
          packet_tag.push_back(current_tag);
          packet_errors.push_back(errors);
          current_beats  <= 0;
          current_errors <= 0;
        end else begin
          current_beats  <= current_beats + 1;
          current_errors <= errors;
        end
      end
    end
  end

endmodule

/* verilator coverage_on */
