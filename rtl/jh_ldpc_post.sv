// Posterior store with one read and one write a clock

module jh_ldpc_post #(
    parameter  int unsigned COLUMNS = 138,
    parameter  int unsigned WIDTH   = 3840,
    localparam int unsigned ADDR_W  = (COLUMNS > 1) ? $clog2(COLUMNS) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_column_i,
    output logic [ WIDTH-1:0] read_data_o,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_column_i,
    input  logic [ WIDTH-1:0] write_data_i
);

  `include "jh_assert.svh"

  // Write to the bank not being read and remember where each column went
  logic [COLUMNS-1:0]             live_bank_q;
  logic                           read_bank;
  logic                           write_bank;
  logic                           read_bank_q;
  logic [        1:0]             bank_enable;
  logic [        1:0]             bank_write;
  logic [        1:0][ADDR_W-1:0] bank_address;
  logic [        1:0][ WIDTH-1:0] bank_read_data;

  assign read_bank  = live_bank_q[read_column_i];
  assign write_bank = read_i ? !read_bank : 1'b0;

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      bank_enable[bank]  = 1'b0;
      bank_write[bank]   = 1'b0;
      bank_address[bank] = '0;
      if (read_i && read_bank == 1'(bank)) begin
        bank_enable[bank]  = 1'b1;
        bank_address[bank] = read_column_i;
      end else if (write_i && write_bank == 1'(bank)) begin
        bank_enable[bank]  = 1'b1;
        bank_write[bank]   = 1'b1;
        bank_address[bank] = write_column_i;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    jh_ram_sp #(
        .WORDS(COLUMNS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i       (clk_i),
        .enable_i    (bank_enable[bank]),
        .write_i     (bank_write[bank]),
        .address_i   (bank_address[bank]),
        .write_data_i(write_data_i),
        .read_data_o (bank_read_data[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_bank_q <= '0;
      read_bank_q <= 1'b0;
    end else begin
      if (write_i) begin
        live_bank_q[write_column_i] <= write_bank;
      end
      if (read_i) begin
        read_bank_q <= read_bank;
      end
    end
  end

  assign read_data_o = bank_read_data[read_bank_q];

  `JH_ASSERT_NEVER(post_same_column, clk_i, rst_ni,
                   read_i && write_i && read_column_i == write_column_i)

endmodule
