// Pipelined barrel rotator

module jh_ldpc_rotate #(
    parameter  int unsigned LANES   = 256,
    parameter  int unsigned WIDTH   = 15,
    localparam int unsigned SHIFT_W = $clog2(LANES),
    localparam int unsigned LOW_W   = SHIFT_W / 2
) (
    input  logic                          clk_i,
    input  logic [SHIFT_W-1:0]            shift_i,
    input  logic [  LANES-1:0][WIDTH-1:0] data_i,
    output logic [  LANES-1:0][WIDTH-1:0] data_o
);

  typedef logic [LANES-1:0][WIDTH-1:0] lanes_t;

  // Rotate so that lane r takes lane (r + 2^k) mod LANES
  function automatic lanes_t rotate_step(lanes_t data, int unsigned step);
    lanes_t result;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      result[lane] = data[(lane+step)%LANES];
    end
    return result;
  endfunction

  lanes_t high_d;
  lanes_t high_q;
  lanes_t low_d;
  logic [SHIFT_W-1:0] shift_q;

  // Apply the upper shift bits in the first stage
  always_comb begin
    high_d = data_i;
    for (int unsigned bit_index = LOW_W; bit_index < SHIFT_W; bit_index++) begin
      if (shift_i[bit_index]) begin
        high_d = rotate_step(high_d, 1 << bit_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    high_q  <= high_d;
    shift_q <= shift_i;
  end

  // Apply the lower shift bits in the second stage
  always_comb begin
    low_d = high_q;
    for (int unsigned bit_index = 0; bit_index < LOW_W; bit_index++) begin
      if (shift_q[bit_index]) begin
        low_d = rotate_step(low_d, 1 << bit_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= low_d;
  end

endmodule
