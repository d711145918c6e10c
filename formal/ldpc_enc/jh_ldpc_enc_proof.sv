// Encoder syndrome checker

module jh_ldpc_enc_proof #(
    parameter bit PROOF = 1'b1,
    localparam int unsigned Z = PROOF ? jh_code_proof_pkg::Z : jh_code_main_pkg::Z,
    localparam int unsigned CHUNK_W = PROOF ? Z : 64
) (
    input  logic               clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               start_i,
    input  logic               info_valid_i,
    input  logic [CHUNK_W-1:0] info_i,
    input  logic               corrupt_i,
    output logic               done_o,
    output logic               zero_o
);

  `include "jh_assert.svh"

  localparam int unsigned MB = PROOF ? jh_code_proof_pkg::MB : jh_code_main_pkg::MB;
  localparam int unsigned KB = PROOF ? jh_code_proof_pkg::KB : jh_code_main_pkg::KB;
  localparam int unsigned DC = PROOF ? jh_code_proof_pkg::DC : jh_code_main_pkg::DC;
  localparam int unsigned INFO_CHUNKS = KB * Z / CHUNK_W;
  localparam int unsigned COUNT_W = $clog2(INFO_CHUNKS + 1);

  logic                                info_ready;
  logic                                busy;
  logic [         MB-1:0][      Z-1:0] parity;
  logic [INFO_CHUNKS-1:0][CHUNK_W-1:0] info_q;
  logic [    COUNT_W-1:0]              count_q;
  logic [         MB-1:0][      Z-1:0] syndrome;
  logic [      KB+MB-1:0][      Z-1:0] codeword;

  jh_ldpc_enc #(
      .PROOF  (PROOF),
      .CHUNK_W(CHUNK_W)
  ) u_enc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .info_valid_i(info_valid_i),
      .info_ready_o(info_ready),
      .info_i      (info_i),
      .done_o      (done_o),
      .busy_o      (busy),
      .parity_o    (parity)
  );

  // Record every info chunk the encoder takes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= '0;
    end else if (info_valid_i && info_ready && count_q < COUNT_W'(INFO_CHUNKS)) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!start_i && info_valid_i && info_ready && count_q < COUNT_W'(INFO_CHUNKS)) begin
      info_q[count_q] <= info_i;
    end
  end

  // Rotate right by the circulant shift
  function automatic logic [Z-1:0] rotate(logic [Z-1:0] value, int unsigned shift);
    return (value >> shift) | (value << (Z - shift));
  endfunction

  // Compute H times the recorded info and the encoder parity
  always_comb begin
    codeword = {parity, info_q};
    // A test may flip one parity bit to show that the check can fail
    codeword[KB][0] = codeword[KB][0] ^ corrupt_i;
    syndrome = '0;
    for (int unsigned row = 0; row < MB; row++) begin
      for (int unsigned index = 0; index < DC; index++) begin
        if (PROOF) begin
          if (jh_code_proof_pkg::LAYER_VALID[row][index]) begin
            syndrome[row] ^= rotate(
                codeword[jh_code_proof_pkg::LAYER_COL[row][index]],
                int'(jh_code_proof_pkg::LAYER_SHIFT[row][index])
            );
          end
        end else begin
          if (jh_code_main_pkg::LAYER_VALID[row][index]) begin
            syndrome[row] ^= rotate(
                codeword[jh_code_main_pkg::LAYER_COL[row][index]],
                int'(jh_code_main_pkg::LAYER_SHIFT[row][index])
            );
          end
        end
      end
    end
  end

  assign zero_o = (syndrome == '0);

`ifdef FORMAL
  // Hold reset in the first cycle of every trace
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (started_q || !rst_ni);
`ifndef CORRUPT
  always_comb assume (!corrupt_i);
`endif

  always_comb begin
    if (started_q && rst_ni) begin
      zero_syndrome_f : assert (!done_o || zero_o);
    end
  end
`endif

  `JH_ASSERT_NEVER(done_while_busy_a, clk_i, rst_ni, done_o && busy)
  `JH_ASSERT(zero_syndrome_a, clk_i, rst_ni, done_o && !corrupt_i |-> zero_o)

endmodule
