// Check-node stage

module jh_ldpc_check
  import jh_pkg::*;
#(
    parameter  int unsigned LANES    = 256,
    parameter  int unsigned ENTRIES  = 69,
    parameter  int unsigned SLOTS    = 70,
    localparam int unsigned POS_W    = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned LAYER_SLOT_W   = $clog2(SLOTS),
    localparam int unsigned MAG_W    = MSG_W - 1,
    localparam int unsigned RECORD_W = 2 * MAG_W + POS_W
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic [2:0] offset_i,

    // Aligned column and its old messages
    input logic [       LANES-1:0][POST_W-1:0] aligned_i,
    input logic [       LANES-1:0][ MSG_W-1:0] old_message_i,
    input logic                                write_i,
    input logic [LAYER_SLOT_W-1:0]             write_slot_i,

    // Edge at the check nodes
    input logic             check_valid_i,
    input logic             check_first_i,
    input logic             check_last_i,
    input logic [POS_W-1:0] check_entry_i,

    // Replay of the held values
    input logic                    read_i,
    input logic [LAYER_SLOT_W-1:0] read_slot_i,
    input logic [       POS_W-1:0] add_entry_i,

    // Finished layer record, signs and updated posteriors
    output logic                           record_valid_o,
    output logic [LANES-1:0][RECORD_W-1:0] record_o,
    output logic [LANES-1:0]               sign_o,
    output logic [LANES-1:0][  POST_W-1:0] updated_o
);

  `include "jh_assert.svh"

  localparam int unsigned Q_W = POST_W;
  localparam int unsigned POST_MAX = (1 << (POST_W - 1)) - 1;

  // Clamp to a symmetric signed range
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

  // Subtract the old message
  logic signed [LANES-1:0][Q_W-1:0] q_value;
  logic signed [LANES-1:0][Q_W-1:0] q_q;

  always_comb begin
    for (int unsigned row = 0; row < LANES; row++) begin
      logic signed [POST_W+1:0] difference;
      difference = (POST_W + 2)'($signed(aligned_i[row])) -
          (POST_W + 2)'($signed(old_message_i[row]));
      q_value[row] = clamp_post(difference);
    end
  end

  always_ff @(posedge clk_i) begin
    q_q <= q_value;
  end

  // Hold each layer's values until its check nodes finish
  logic [LANES-1:0][MAG_W-1:0] new_min1;
  logic [LANES-1:0][MAG_W-1:0] new_min2;
  logic [LANES-1:0][POS_W-1:0] new_index;
  logic [LANES-1:0]            new_parity;

  jh_ldpc_layer #(
      .LANES  (LANES),
      .ENTRIES(ENTRIES),
      .SLOTS  (SLOTS)
  ) u_layer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write_i),
      .write_slot_i(write_slot_i),
      .write_data_i(q_value),
      .read_i      (read_i),
      .read_slot_i (read_slot_i),
      .add_entry_i (add_entry_i),
      .min1_i      (new_min1),
      .min2_i      (new_min2),
      .index_i     (new_index),
      .parity_i    (new_parity),
      .sign_o      (sign_o),
      .updated_o   (updated_o)
  );

  // Find both minima of every check row
  jh_ldpc_cnu #(
      .LANES(LANES),
      .POS_W(POS_W)
  ) u_cnu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .offset_i      (offset_i),
      .valid_i       (check_valid_i),
      .first_i       (check_first_i),
      .last_i        (check_last_i),
      .index_i       (check_entry_i),
      .q_i           (q_q),
      .record_valid_o(record_valid_o),
      .min1_o        (new_min1),
      .min2_o        (new_min2),
      .index_o       (new_index),
      .parity_o      (new_parity)
  );

  // Pack the record
  always_comb begin
    for (int unsigned row = 0; row < LANES; row++) begin
      record_o[row] = {new_min1[row], new_min2[row], new_index[row]};
    end
  end

  // Count the layer values that wait for their replay
  logic [LAYER_SLOT_W:0] layer_fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_fill_q <= '0;
    end else if (flush_i) begin
      layer_fill_q <= '0;
    end else begin
      layer_fill_q <= layer_fill_q + (LAYER_SLOT_W + 1)'(write_i) - (LAYER_SLOT_W + 1)'(read_i);
    end
  end

  `JH_ASSERT_NEVER(ldpc_layer_full, clk_i, rst_ni,
                   write_i && layer_fill_q == (LAYER_SLOT_W + 1)'(SLOTS))

endmodule
