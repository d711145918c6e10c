// AXI4-Stream sink model

// TREADY is an input here. Keep its random pattern in the testbench, because the read and
// status streams draw from one random sequence in a fixed order.
module tb_axis_sink
  import jh_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic              tlast,
    input jh_tag_t           tuser,
    ref   logic [DATA_W-1:0] packet_data  [$][BEATS],
    ref   jh_tag_t           packet_tag   [$],
    ref   int                packet_errors[$]
);

  // Keep this module inlined. Verilator copies a ref port of a module it does not inline,
  // and the copy drops what the testbench writes to the same variable.
  /*verilator inline_module*/

  logic [DATA_W-1:0] current_packet[BEATS];
  int current_beats = 0;
  int current_errors = 0;
  jh_tag_t current_tag;
  int stream_violations = 0;
  logic held_valid = 1'b0;
  logic [DATA_W-1:0] held_data;
  logic held_last;
  jh_tag_t held_user;

  // Collect packets and count protocol errors
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held_valid <= 1'b0;
      current_beats <= 0;
      current_errors <= 0;
    end else begin
      // Payload must hold while the beat waits
      if (held_valid && (!tvalid || tdata != held_data || tlast != held_last ||
                         tuser != held_user)) begin
        stream_violations <= stream_violations + 1;
      end
      held_valid <= tvalid && !tready;
      held_data  <= tdata;
      held_last  <= tlast;
      held_user  <= tuser;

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

  task automatic clear();
    packet_data.delete();
    packet_tag.delete();
    packet_errors.delete();
  endtask

endmodule
