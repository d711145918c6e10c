// Layer buffer and message update

module jh_ldpc_layer
  import jh_pkg::*;
#(
    parameter int unsigned LANES = 256,
    parameter int unsigned ENTRIES = 69,
    parameter int unsigned SLOTS = ENTRIES + 1,
    localparam int unsigned POS_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned LAYER_SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned MAG_W = MSG_W - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Values of one edge from the read pipeline
    input logic                                write_i,
    input logic [LAYER_SLOT_W-1:0]             write_slot_i,
    input logic [       LANES-1:0][POST_W-1:0] write_data_i,

    // Replay of one edge
    input logic                    read_i,
    input logic [LAYER_SLOT_W-1:0] read_slot_i,

    // New messages of the layer, applied to the edge read a clock earlier
    input  logic [POS_W-1:0]             add_entry_i,
    input  logic [LANES-1:0][ MAG_W-1:0] min1_i,
    input  logic [LANES-1:0][ MAG_W-1:0] min2_i,
    input  logic [LANES-1:0][ POS_W-1:0] index_i,
    input  logic [LANES-1:0]             parity_i,
    output logic [LANES-1:0]             sign_o,
    output logic [LANES-1:0][POST_W-1:0] updated_o
);

  localparam int unsigned POST_MAX = (1 << (POST_W - 1)) - 1;

  function automatic logic [POST_W-1:0] clamp_post(logic signed [POST_W+1:0] value);
    logic [POST_W-1:0] clamped;
    if (value > $signed((POST_W + 2)'(POST_MAX))) begin
      clamped = POST_W'(POST_MAX);
    end else if (value < -$signed((POST_W + 2)'(POST_MAX))) begin
      clamped = POST_W'(-POST_MAX);
    end else begin
      clamped = value[POST_W-1:0];
    end
    return clamped;
  endfunction

  // Slots in edge order, so a layer's replay reads the words that the next
  // layer's values have not yet reached
  logic [LANES-1:0][POST_W-1:0] read_data;

  jh_ram_1r1w #(
      .WORDS(SLOTS),
      .WIDTH(LANES * POST_W)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_i         (read_i),
      .read_address_i (read_slot_i),
      .read_data_o    (read_data),
      .write_i        (write_i),
      .write_address_i(write_slot_i),
      .write_data_i   (write_data_i)
  );

  // Sign of each new message
  always_comb begin
    for (int unsigned row = 0; row < LANES; row++) begin
      sign_o[row] = read_data[row][POST_W-1] ^ parity_i[row];
    end
  end

  // Add the new message to the variable value
  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < LANES; row++) begin
      logic signed [POST_W-1:0] value;
      logic        [ MAG_W-1:0] magnitude;
      logic signed [POST_W+1:0] message;
      value = $signed(read_data[row]);
      magnitude = (index_i[row] == add_entry_i) ? min2_i[row] : min1_i[row];
      message = sign_o[row] ? -(POST_W + 2)'(magnitude) : (POST_W + 2)'(magnitude);
      updated_o[row] <= clamp_post((POST_W + 2)'(value) + message);
    end
  end

endmodule
