// Codeword buffer

module jh_wenc_buf
  import jh_pkg::*;
#(
    localparam int unsigned BANK_WORDS = 128,
    localparam int unsigned BANKS = 5,
    localparam int unsigned ADDR_W = 10
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] address_i,
    input  logic [DATA_W-1:0] write_data_i,
    output logic [DATA_W-1:0] read_data_o
);

  localparam int unsigned ROW_W = $clog2(BANK_WORDS);
  localparam int unsigned SEL_W = ADDR_W - ROW_W;

  logic [BANKS-1:0][DATA_W-1:0] bank_data;
  logic [SEL_W-1:0] select_q;

  // Remember the bank of the read in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (enable_i && !write_i) begin
      select_q <= address_i[ADDR_W-1:ROW_W];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic here;

    assign here = enable_i && (address_i[ADDR_W-1:ROW_W] == SEL_W'(bank));

    jh_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk_i       (clk_i),
        .enable_i    (here),
        .write_i     (write_i),
        .address_i   (address_i[ROW_W-1:0]),
        .write_data_i(write_data_i),
        .read_data_o (bank_data[bank])
    );
  end

  always_comb begin
    read_data_o = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (select_q == SEL_W'(bank)) read_data_o = bank_data[bank];
    end
  end

endmodule
