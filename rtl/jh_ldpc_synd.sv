// Syndrome of the final decisions

module jh_ldpc_synd
  import jh_pkg::*;
  import jh_ldpc_table_pkg::*;
#(
    parameter bit PROOF = 1'b0,
    localparam int unsigned Z = code_z(PROOF),
    localparam int unsigned MB = code_mb(PROOF),
    localparam int unsigned NB = code_nb(PROOF),
    localparam int unsigned DV = code_dv(PROOF),
    localparam int unsigned DC = code_dc(PROOF),
    localparam int unsigned COL_W = (NB > 1) ? $clog2(NB) : 1,
    localparam int unsigned LAYER_W = (MB > 1) ? $clog2(MB) : 1,
    localparam int unsigned SHIFT_W = $clog2(Z),
    localparam int unsigned UNSAT_W = 11
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Decisions of one column at its last touch
    input logic             clear_i,
    input logic             valid_i,
    input logic [COL_W-1:0] column_i,
    input logic [    Z-1:0] bits_i,

    // Count after the pass
    input  logic                      count_i,
    output logic                      done_o,
    output logic [UNSAT_W-1:0]        unsatisfied_o,
    output logic                      converged_o,
    output logic [     MB-1:0][Z-1:0] syndrome_o
);

  `include "jh_assert.svh"

  localparam int unsigned CHUNK = (Z < 64) ? Z : 64;
  localparam int unsigned CHUNKS = Z / CHUNK;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK + 1);
  localparam int unsigned LAYER_COUNT_W = $clog2(Z + 1);
  localparam int unsigned TOTAL_W = (($clog2(
      MB * Z + 1
  ) > UNSAT_W) ? $clog2(
      MB * Z + 1
  ) : UNSAT_W) + 1;
  localparam logic [UNSAT_W-1:0] UNSAT_MAX = '1;
  localparam int unsigned TOUCH_W = 1 + LAYER_W + SHIFT_W;

  typedef logic [Z-1:0] row_bits_t;
  typedef logic [NB-1:0][DV-1:0][TOUCH_W-1:0] touch_table_t;

  // List every column's layers and shifts
  function automatic touch_table_t touch_table();
    touch_table_t table_bits;
    int unsigned count[NB];
    table_bits = '0;
    for (int unsigned column = 0; column < NB; column++) begin
      count[column] = 0;
    end
    for (int unsigned layer = 0; layer < MB; layer++) begin
      for (int unsigned entry = 0; entry < DC; entry++) begin
        if (layer_valid(PROOF, layer, entry)) begin
          int unsigned column;
          column = layer_col(PROOF, layer, entry);
          table_bits[column][count[column]] = {
            1'b1, LAYER_W'(layer), SHIFT_W'(layer_shift(PROOF, layer, entry))
          };
          count[column]++;
        end
      end
    end
    return table_bits;
  endfunction

  localparam touch_table_t TOUCH = touch_table();

  // Rotate so that row r takes bit (r + shift) mod Z
  function automatic row_bits_t align(row_bits_t bits, logic [SHIFT_W-1:0] shift);
    return Z'({bits, bits} >> shift);
  endfunction

  // Register the column and look up its touches
  logic                            valid_q;
  row_bits_t                       bits_q;
  logic      [DV-1:0][TOUCH_W-1:0] touch_q;
  logic      [MB-1:0][      Z-1:0] syndrome_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i && !flush_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      bits_q  <= bits_i;
      touch_q <= TOUCH[column_i];
    end
  end

  // Fold the column into each of its layers
  logic [MB-1:0][Z-1:0] syndrome_d;

  always_comb begin
    syndrome_d = syndrome_q;
    for (int unsigned touch = 0; touch < DV; touch++) begin
      logic               touch_valid;
      logic [LAYER_W-1:0] touch_layer;
      logic [SHIFT_W-1:0] touch_shift;
      {touch_valid, touch_layer, touch_shift} = touch_q[touch];
      if (touch_valid) begin
        syndrome_d[touch_layer] = syndrome_d[touch_layer] ^ align(bits_q, touch_shift);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q <= '0;
    end else if (clear_i) begin
      syndrome_q <= '0;
    end else if (valid_q) begin
      syndrome_q <= syndrome_d;
    end
  end

  assign syndrome_o = syndrome_q;

  // Count one layer a clock in two stages
  logic                                        counting_q;
  logic [      LAYER_W-1:0]                    count_layer_q;
  logic                                        chunk_valid_q;
  logic                                        chunk_last_q;
  logic [       CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_q;
  logic [      TOTAL_W-1:0]                    total_q;
  logic [LAYER_COUNT_W-1:0]                    layer_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counting_q    <= 1'b0;
      count_layer_q <= '0;
      chunk_valid_q <= 1'b0;
      chunk_last_q  <= 1'b0;
    end else if (flush_i) begin
      counting_q    <= 1'b0;
      count_layer_q <= '0;
      chunk_valid_q <= 1'b0;
      chunk_last_q  <= 1'b0;
    end else begin
      chunk_valid_q <= counting_q;
      chunk_last_q  <= counting_q && (count_layer_q == LAYER_W'(MB - 1));
      if (count_i) begin
        counting_q    <= 1'b1;
        count_layer_q <= '0;
      end else if (counting_q) begin
        if (count_layer_q == LAYER_W'(MB - 1)) begin
          counting_q <= 1'b0;
        end
        count_layer_q <= count_layer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      chunk_count_q[chunk] <=
          CHUNK_COUNT_W'($countones(syndrome_q[count_layer_q][chunk*CHUNK+:CHUNK]));
    end
  end

  always_comb begin
    layer_count = '0;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      layer_count += LAYER_COUNT_W'(chunk_count_q[chunk]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q       <= '0;
      done_o        <= 1'b0;
      unsatisfied_o <= '0;
      converged_o   <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (count_i) begin
        total_q <= '0;
      end else if (chunk_valid_q) begin
        total_q <= total_q + TOTAL_W'(layer_count);
      end
      if (chunk_valid_q && chunk_last_q && !flush_i) begin
        done_o <= 1'b1;
        if (total_q + TOTAL_W'(layer_count) > TOTAL_W'(UNSAT_MAX)) begin
          unsatisfied_o <= UNSAT_MAX;
        end else begin
          unsatisfied_o <= UNSAT_W'(total_q + TOTAL_W'(layer_count));
        end
        converged_o <= (syndrome_q == '0);
      end
    end
  end

  `JH_ASSERT_NEVER(synd_count_busy, clk_i, rst_ni, valid_q && counting_q)

endmodule
