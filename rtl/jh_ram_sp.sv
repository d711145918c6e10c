// Single-port RAM wrapper

module jh_ram_sp #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk_i,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] address_i,
    input  logic [ WIDTH-1:0] write_data_i,
    output logic [ WIDTH-1:0] read_data_o
);

  // Behavioral model, one clock of read latency
  logic [WIDTH-1:0] memory[WORDS];
  logic [WIDTH-1:0] read_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        memory[address_i] <= write_data_i;
      end else begin
        read_q <= memory[address_i];
      end
    end
  end

  assign read_data_o = read_q;

`ifndef SYNTHESIS
  // Flip one stored bit, for SECDED tests
  function automatic void flip_bit(int unsigned address, int unsigned bit_index);
    memory[address][bit_index] = ~memory[address][bit_index];
  endfunction
`endif

endmodule
