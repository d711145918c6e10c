// Layer buffer and message update

module jh_ldpc_layer
  import jh_pkg::*;
#(
    parameter  int unsigned LANES   = 256,
    parameter  int unsigned ENTRIES = 69,
    localparam int unsigned POS_W   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned MAG_W   = MSG_W - 1,
    localparam int unsigned LANE_W  = POST_W + LS_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Values of one edge from the read pipeline
    input logic                         write_i,
    input logic                         write_bank_i,
    input logic [POS_W-1:0]             write_entry_i,
    input logic [LANES-1:0][LANE_W-1:0] write_data_i,

    // Replay of one edge
    input logic             read_i,
    input logic             read_bank_i,
    input logic [POS_W-1:0] read_entry_i,

    // New messages of the layer, applied to the edge read a clock earlier
    input  logic [POS_W-1:0]             add_entry_i,
    input  logic [LANES-1:0][ MAG_W-1:0] min1_i,
    input  logic [LANES-1:0][ MAG_W-1:0] min2_i,
    input  logic [LANES-1:0][ POS_W-1:0] index_i,
    input  logic [LANES-1:0]             parity_i,
    output logic [LANES-1:0]             sign_o,
    output logic [LANES-1:0][LANE_W-1:0] updated_o
);

  `include "jh_assert.svh"

  localparam int unsigned POST_MAX = (1 << (POST_W - 1)) - 1;

  function automatic logic [POST_W-1:0] clamp_post(logic signed [POST_W+1:0] value);
    if (value > $signed((POST_W + 2)'(POST_MAX))) begin
      return POST_W'(POST_MAX);
    end
    if (value < -$signed((POST_W + 2)'(POST_MAX))) begin
      return POST_W'(-POST_MAX);
    end
    return value[POST_W-1:0];
  endfunction

  // Alternate banks between even and odd layers
  logic [1:0]                        enable;
  logic [1:0]                        write;
  logic [1:0][POS_W-1:0]             address;
  logic [1:0][LANES-1:0][LANE_W-1:0] read_data;
  logic                              read_bank_q;

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      enable[bank]  = 1'b0;
      write[bank]   = 1'b0;
      address[bank] = '0;
      if (write_i && write_bank_i == 1'(bank)) begin
        enable[bank]  = 1'b1;
        write[bank]   = 1'b1;
        address[bank] = write_entry_i;
      end else if (read_i && read_bank_i == 1'(bank)) begin
        enable[bank]  = 1'b1;
        address[bank] = read_entry_i;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    jh_ram_sp #(
        .WORDS(ENTRIES),
        .WIDTH(LANES * LANE_W)
    ) u_ram (
        .clk_i       (clk_i),
        .enable_i    (enable[bank]),
        .write_i     (write[bank]),
        .address_i   (address[bank]),
        .write_data_i(write_data_i),
        .read_data_o (read_data[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
    end else if (read_i) begin
      read_bank_q <= read_bank_i;
    end
  end

  // Sign of each new message
  always_comb begin
    for (int unsigned row = 0; row < LANES; row++) begin
      sign_o[row] = read_data[read_bank_q][row][LANE_W-1] ^ parity_i[row];
    end
  end

  // Add the new message to the variable value
  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < LANES; row++) begin
      logic signed [POST_W-1:0] value;
      logic        [ MAG_W-1:0] magnitude;
      logic signed [POST_W+1:0] message;
      value = $signed(read_data[read_bank_q][row][LANE_W-1:LS_W]);
      magnitude = (index_i[row] == add_entry_i) ? min2_i[row] : min1_i[row];
      message = sign_o[row] ? -(POST_W + 2)'(magnitude) : (POST_W + 2)'(magnitude);
      updated_o[row] <= {
        clamp_post((POST_W + 2)'(value) + message), read_data[read_bank_q][row][LS_W-1:0]
      };
    end
  end

  `JH_ASSERT_NEVER(layer_bank_collision, clk_i, rst_ni,
                   write_i && read_i && write_bank_i == read_bank_i)

endmodule
