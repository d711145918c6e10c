// Compressed check-message store

module jh_ldpc_msg
  import jh_pkg::*;
#(
    parameter int unsigned LANES = 256,
    parameter int unsigned LAYERS = 6,
    parameter int unsigned ENTRIES = 69,
    parameter int unsigned EXPAND_DELAY = 3,
    localparam int unsigned LAYER_W = (LAYERS > 1) ? $clog2(LAYERS) : 1,
    localparam int unsigned POS_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned MAG_W = MSG_W - 1,
    localparam int unsigned RECORD_W = 2 * MAG_W + POS_W
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    flush_i,
    input jh_ctx_t context_i,

    // Layer records, read ahead into one of two registers. Reads and writes are
    // announced a clock ahead, because the RAM takes its access from registers.
    input jh_ctx_t                             ahead_context_i,
    input logic                                ahead_read_i,
    input logic    [LAYER_W-1:0]               ahead_read_layer_i,
    input logic                                ahead_write_i,
    input logic    [LAYER_W-1:0]               ahead_write_layer_i,
    input logic                                record_write_i,
    input logic    [  LANES-1:0][RECORD_W-1:0] record_i,

    // Edge signs
    input logic               sign_read_i,
    input logic [LAYER_W-1:0] sign_read_layer_i,
    input logic [  POS_W-1:0] sign_read_entry_i,
    input logic               sign_write_i,
    input logic [LAYER_W-1:0] sign_write_layer_i,
    input logic [  POS_W-1:0] sign_write_entry_i,
    input logic [  LANES-1:0] sign_i,

    // Old messages of the edge whose signs were read EXPAND_DELAY + 1 clocks ago
    input  logic                        expand_zero_i,
    input  logic                        expand_bank_i,
    input  logic [POS_W-1:0]            expand_entry_i,
    output logic [LANES-1:0][MSG_W-1:0] old_message_o
);

  `include "jh_assert.svh"

  // Three sign banks keep a layer's late writes away from the next two layers' reads
  localparam int unsigned SIGN_BANKS = (LAYERS < 3) ? LAYERS : 3;
  localparam int unsigned LAYER_GROUPS = (LAYERS + SIGN_BANKS - 1) / SIGN_BANKS;
  localparam int unsigned SIGN_WORDS = CONTEXTS * LAYER_GROUPS * ENTRIES;
  localparam int unsigned SIGN_ADDR_W = (SIGN_WORDS > 1) ? $clog2(SIGN_WORDS) : 1;
  localparam int unsigned RECORD_WORDS = CONTEXTS * LAYERS;
  localparam int unsigned RECORD_ADDR_W = (RECORD_WORDS > 1) ? $clog2(RECORD_WORDS) : 1;

  // Lane groups of the record RAM, one wrapper and one access register each
  localparam int unsigned GROUP_LANES = (LANES % 32 == 0) ? 32 : LANES;
  localparam int unsigned RECORD_GROUPS = LANES / GROUP_LANES;

  typedef logic [LANES-1:0][RECORD_W-1:0] record_t;
  typedef logic [GROUP_LANES-1:0][RECORD_W-1:0] group_record_t;

  // Map a layer to its sign bank and group
  function automatic int unsigned layer_bank(logic [LAYER_W-1:0] layer);
    return int'(layer) % SIGN_BANKS;
  endfunction

  function automatic logic [SIGN_ADDR_W-1:0] sign_address(
      jh_ctx_t context_index, logic [LAYER_W-1:0] layer, logic [POS_W-1:0] entry);
    int unsigned group;
    group = int'(layer) / SIGN_BANKS;
    return SIGN_ADDR_W'((int'(context_index) * LAYER_GROUPS + group) * ENTRIES + int'(entry));
  endfunction

  function automatic logic [RECORD_ADDR_W-1:0] record_address(jh_ctx_t context_index,
                                                              logic [LAYER_W-1:0] layer);
    return RECORD_ADDR_W'(int'(context_index) * LAYERS + int'(layer));
  endfunction

  // Sign banks
  logic [SIGN_BANKS-1:0]                  sign_enable;
  logic [SIGN_BANKS-1:0]                  sign_write;
  logic [SIGN_BANKS-1:0][SIGN_ADDR_W-1:0] sign_address_mux;
  logic [SIGN_BANKS-1:0][      LANES-1:0] sign_read_data;
  logic [SIGN_BANKS-1:0]                  sign_read_bank_q;
  logic [     LANES-1:0]                  sign_word;

  always_comb begin
    for (int unsigned bank = 0; bank < SIGN_BANKS; bank++) begin
      sign_enable[bank] = 1'b0;
      sign_write[bank] = 1'b0;
      sign_address_mux[bank] = '0;
      if (sign_write_i && layer_bank(sign_write_layer_i) == bank) begin
        sign_enable[bank] = 1'b1;
        sign_write[bank] = 1'b1;
        sign_address_mux[bank] = sign_address(context_i, sign_write_layer_i, sign_write_entry_i);
      end else if (sign_read_i && layer_bank(sign_read_layer_i) == bank) begin
        sign_enable[bank] = 1'b1;
        sign_address_mux[bank] = sign_address(context_i, sign_read_layer_i, sign_read_entry_i);
      end
    end
  end

  for (genvar bank = 0; bank < SIGN_BANKS; bank++) begin : g_sign
    jh_ram_sp #(
        .WORDS(SIGN_WORDS),
        .WIDTH(LANES)
    ) u_sign_ram (
        .clk_i       (clk_i),
        .enable_i    (sign_enable[bank]),
        .write_i     (sign_write[bank]),
        .address_i   (sign_address_mux[bank]),
        .write_data_i(sign_i),
        .read_data_o (sign_read_data[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_read_bank_q <= '0;
    end else if (sign_read_i) begin
      for (int unsigned bank = 0; bank < SIGN_BANKS; bank++) begin
        sign_read_bank_q[bank] <= (layer_bank(sign_read_layer_i) == bank);
      end
    end
  end

  always_comb begin
    sign_word = '0;
    for (int unsigned bank = 0; bank < SIGN_BANKS; bank++) begin
      if (sign_read_bank_q[bank]) begin
        sign_word = sign_read_data[bank];
      end
    end
  end

  // Record RAM with one posted write
  logic                        record_read_q;
  logic    [      LAYER_W-1:0] record_read_layer_q;
  logic    [      LAYER_W-1:0] record_write_layer_q;
  logic                        pending_q;
  logic                        pending_d;
  logic    [      LAYER_W-1:0] pending_layer_q;
  logic    [      LAYER_W-1:0] pending_layer_d;
  record_t                     pending_record_q;
  logic                        hold_write;
  logic                        ahead_enable;
  logic                        ahead_write;
  logic                        ahead_pending;
  logic    [RECORD_ADDR_W-1:0] ahead_address;
  record_t                     record_read_data;

  // Take the announced commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_read_q        <= 1'b0;
      record_read_layer_q  <= '0;
      record_write_layer_q <= '0;
    end else begin
      record_read_q       <= ahead_read_i;
      record_read_layer_q <= ahead_read_layer_i;
      if (ahead_write_i) begin
        record_write_layer_q <= ahead_write_layer_i;
      end
    end
  end

  // Hold a write that meets a read or a held write
  assign hold_write = record_write_i && (record_read_q || pending_q);

  always_comb begin
    pending_d = pending_q;
    pending_layer_d = pending_layer_q;
    if (flush_i) begin
      pending_d = 1'b0;
    end else if (hold_write) begin
      pending_d = 1'b1;
    end else if (!record_read_q) begin
      pending_d = 1'b0;
    end
    if (hold_write) begin
      pending_layer_d = record_write_layer_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    pending_layer_q <= pending_layer_d;
    if (hold_write) begin
      pending_record_q <= record_i;
    end
  end

  // Pick next clock's access from the commands ahead and the held write
  always_comb begin
    ahead_enable  = ahead_read_i || ahead_write_i || pending_d;
    ahead_write   = !ahead_read_i && (ahead_write_i || pending_d);
    ahead_pending = !ahead_read_i && pending_d;
    ahead_address = record_address(ahead_context_i, ahead_read_layer_i);
    if (!ahead_read_i) begin
      if (pending_d) begin
        ahead_address = record_address(ahead_context_i, pending_layer_d);
      end else begin
        ahead_address = record_address(ahead_context_i, ahead_write_layer_i);
      end
    end
  end

  // Register the access once per lane group, so each copy drives the macros of one wrapper
  for (genvar group = 0; group < RECORD_GROUPS; group++) begin : g_record
    localparam int unsigned FIRST = group * GROUP_LANES;

    logic                              enable_q;
    logic                              write_q;
    logic                              pending_select_q;
    logic          [RECORD_ADDR_W-1:0] address_q;
    group_record_t                     write_data;

    // Keep the copies apart, because synthesis merges registers with one input
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_q         <= 1'b0;
        write_q          <= 1'b0;
        pending_select_q <= 1'b0;
        address_q        <= '0;
      end else begin
        enable_q         <= ahead_enable;
        write_q          <= ahead_write;
        pending_select_q <= ahead_pending;
        address_q        <= ahead_address;
      end
    end

    assign write_data = pending_select_q ? pending_record_q[FIRST+:GROUP_LANES] :
        record_i[FIRST+:GROUP_LANES];

    jh_ram_sp #(
        .WORDS(RECORD_WORDS),
        .WIDTH(GROUP_LANES * RECORD_W)
    ) u_record_ram (
        .clk_i       (clk_i),
        .enable_i    (enable_q),
        .write_i     (write_q),
        .address_i   (address_q),
        .write_data_i(write_data),
        .read_data_o (record_read_data[FIRST+:GROUP_LANES])
    );

`ifndef SYNTHESIS
    // Check the copy against the access that this clock's commands ask for
    logic                     now_enable;
    logic                     now_write;
    logic [RECORD_ADDR_W-1:0] now_address;

    assign now_enable = record_read_q || record_write_i || pending_q;
    assign now_write  = !record_read_q && (record_write_i || pending_q);

    always_comb begin
      if (record_read_q) begin
        now_address = record_address(context_i, record_read_layer_q);
      end else if (pending_q) begin
        now_address = record_address(context_i, pending_layer_q);
      end else begin
        now_address = record_address(context_i, record_write_layer_q);
      end
    end

    `JH_ASSERT_NEVER(
        msg_record_ahead, clk_i, rst_ni,
        enable_q != now_enable || (enable_q && (write_q != now_write || address_q != now_address)))
`endif
  end

  // Capture a record the clock after its read
  logic                capture_q;
  logic                capture_bank_q;
  record_t [      1:0] old_record_q;
  logic    [LANES-1:0] sign_delay_q   [EXPAND_DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q      <= 1'b0;
      capture_bank_q <= 1'b0;
    end else begin
      capture_q      <= record_read_q && !flush_i;
      capture_bank_q <= record_read_layer_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      old_record_q[capture_bank_q] <= record_read_data;
    end
    sign_delay_q[0] <= sign_word;
    for (int unsigned stage = 1; stage < EXPAND_DELAY; stage++) begin
      sign_delay_q[stage] <= sign_delay_q[stage-1];
    end
  end

  // Expand the stored messages of one edge
  record_t expand_record;

  assign expand_record = old_record_q[expand_bank_i];

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < LANES; row++) begin
      logic [MAG_W-1:0] magnitude;
      logic [POS_W-1:0] index;
      logic [MAG_W-1:0] min1;
      logic [MAG_W-1:0] min2;
      {min1, min2, index} = expand_record[row];
      magnitude = (index == expand_entry_i) ? min2 : min1;
      if (expand_zero_i) begin
        old_message_o[row] <= '0;
      end else if (sign_delay_q[EXPAND_DELAY-1][row]) begin
        old_message_o[row] <= MSG_W'(-{1'b0, magnitude});
      end else begin
        old_message_o[row] <= {1'b0, magnitude};
      end
    end
  end

  // Check port use
  `JH_ASSERT_NEVER(msg_sign_collision, clk_i, rst_ni, sign_read_i && sign_write_i && layer_bank(
                   sign_read_layer_i) == layer_bank(sign_write_layer_i))
  `JH_ASSERT_NEVER(msg_record_overflow, clk_i, rst_ni, record_write_i && pending_q && record_read_q)

endmodule
