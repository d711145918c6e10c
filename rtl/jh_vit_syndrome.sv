// Viterbi LDPC syndrome accumulator

module jh_vit_syndrome
  import jh_pkg::*;
  import jh_vit_pkg::*;
  import jh_code_main_pkg::Z;
  import jh_code_main_pkg::MB;
  import jh_code_main_pkg::NB;
  import jh_code_main_pkg::KB;
  import jh_code_main_pkg::DV;
  import jh_code_main_pkg::DC;
  import jh_code_main_pkg::SHIFT_W;
  import jh_code_main_pkg::LAYER_COL;
  import jh_code_main_pkg::LAYER_SHIFT;
  import jh_code_main_pkg::LAYER_VALID;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Completed block columns
    input logic                  info_column_valid_i,
    input logic [  COLUMN_W-1:0] info_column_i,
    input logic [GROUP_BITS-1:0] info_column_bits_i,
    input logic                  parity_column_valid_i,
    input logic [  COLUMN_W-1:0] parity_column_i,
    input logic [GROUP_BITS-1:0] parity_column_bits_i,

    // Last codeword bit, with the columns it completes, or a stream closed without it
    input logic last_i,
    input logic abort_i,

    output logic valid_o,
    output logic zero_o
);

  `include "jh_assert.svh"

  localparam int unsigned ROW_W = $clog2(MB);
  localparam int unsigned COARSE_W = SHIFT_W / 2;
  localparam int unsigned SOURCES = 2;

  typedef logic [GROUP_BITS-1:0] column_t;
  typedef logic [DV-1:0][ROW_W-1:0] rows_t;
  typedef logic [DV-1:0][SHIFT_W-1:0] shifts_t;

  // Gather each column's block rows and shifts from the layer table
  typedef struct packed {
    rows_t   rows;
    shifts_t shifts;
  } edges_t;

  typedef edges_t [NB-1:0] edge_table_t;

  function automatic edge_table_t column_edges();
    edge_table_t table_out;
    int count[NB];
    table_out = '0;
    for (int column = 0; column < NB; column++) begin
      count[column] = 0;
    end
    for (int row = 0; row < MB; row++) begin
      for (int slot = 0; slot < DC; slot++) begin
        if (LAYER_VALID[row][slot]) begin
          int column;
          column = int'(LAYER_COL[row][slot]);
          table_out[column].rows[count[column]] = ROW_W'(row);
          table_out[column].shifts[count[column]] = LAYER_SHIFT[row][slot];
          count[column]++;
        end
      end
    end
    return table_out;
  endfunction

  localparam edge_table_t EDGES = column_edges();

  // Rotate right so that bit t takes bit (t + s) mod Z
  function automatic column_t rotate(column_t value, int unsigned amount);
    return column_t'({value, value} >> amount);
  endfunction

  // Look up the edges of both columns
  logic [SOURCES-1:0] look_valid_q;
  column_t [SOURCES-1:0] look_bits_q;
  edges_t [SOURCES-1:0] look_edges_q;
  logic look_last_q;
  logic look_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= '0;
      look_bits_q  <= '0;
      look_edges_q <= '0;
      look_last_q  <= 1'b0;
      look_abort_q <= 1'b0;
    end else begin
      look_valid_q <= clear_i ? '0 : {parity_column_valid_i, info_column_valid_i};
      look_last_q  <= last_i && !clear_i;
      look_abort_q <= abort_i && !clear_i;
      if (info_column_valid_i) begin
        look_bits_q[0]  <= info_column_bits_i;
        look_edges_q[0] <= EDGES[info_column_i];
      end
      if (parity_column_valid_i) begin
        look_bits_q[1]  <= parity_column_bits_i;
        look_edges_q[1] <= EDGES[COLUMN_W'(KB)+parity_column_i];
      end
    end
  end

  // Rotate by the coarse part of each shift
  logic [SOURCES-1:0] coarse_valid_q;
  column_t [SOURCES-1:0][DV-1:0] coarse_q;
  edges_t [SOURCES-1:0] coarse_edges_q;
  logic coarse_last_q;
  logic coarse_abort_q;
  column_t [SOURCES-1:0][DV-1:0] coarse_d;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      for (int e = 0; e < DV; e++) begin
        logic [SHIFT_W-COARSE_W-1:0] coarse;
        coarse = look_edges_q[source].shifts[e][SHIFT_W-1:COARSE_W];
        coarse_d[source][e] = rotate(look_bits_q[source], int'({coarse, {COARSE_W{1'b0}}}));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_valid_q <= '0;
      coarse_q       <= '0;
      coarse_edges_q <= '0;
      coarse_last_q  <= 1'b0;
      coarse_abort_q <= 1'b0;
    end else begin
      coarse_valid_q <= clear_i ? '0 : look_valid_q;
      coarse_last_q  <= look_last_q && !clear_i;
      coarse_abort_q <= look_abort_q && !clear_i;
      coarse_edges_q <= look_edges_q;
      coarse_q       <= coarse_d;
    end
  end

  // Rotate by the fine part and place each copy at its block row
  logic [SOURCES-1:0] fine_valid_q;
  logic [MB-1:0][GROUP_BITS-1:0] contribution_q;
  logic fine_last_q;
  logic fine_abort_q;
  logic [MB-1:0][GROUP_BITS-1:0] contribution;

  always_comb begin
    contribution = '0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int e = 0; e < DV; e++) begin
        logic [COARSE_W-1:0] fine;
        fine = coarse_edges_q[source].shifts[e][COARSE_W-1:0];
        if (coarse_valid_q[source]) begin
          contribution[coarse_edges_q[source].rows[e]] ^= rotate(coarse_q[source][e], int'(fine));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_valid_q   <= '0;
      contribution_q <= '0;
      fine_last_q    <= 1'b0;
      fine_abort_q   <= 1'b0;
    end else begin
      fine_valid_q   <= clear_i ? '0 : coarse_valid_q;
      fine_last_q    <= coarse_last_q && !clear_i;
      fine_abort_q   <= coarse_abort_q && !clear_i;
      contribution_q <= contribution;
    end
  end

  // Accumulate the checks, from zero again once a stream has closed
  logic [MB-1:0][GROUP_BITS-1:0] syndrome_q;
  logic accumulate_last_q;
  logic accumulate_abort_q;
  logic closing;

  assign closing = accumulate_last_q || accumulate_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q         <= '0;
      accumulate_last_q  <= 1'b0;
      accumulate_abort_q <= 1'b0;
    end else if (clear_i) begin
      syndrome_q         <= '0;
      accumulate_last_q  <= 1'b0;
      accumulate_abort_q <= 1'b0;
    end else begin
      accumulate_last_q  <= fine_last_q;
      accumulate_abort_q <= fine_abort_q;
      if (closing || (|fine_valid_q)) begin
        syndrome_q <= (closing ? '0 : syndrome_q) ^ ((|fine_valid_q) ? contribution_q : '0);
      end
    end
  end

  // Reduce to one flag
  logic valid_q;
  logic zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      zero_q  <= 1'b0;
    end else begin
      valid_q <= closing && !clear_i;
      zero_q  <= accumulate_last_q && ~|syndrome_q;
    end
  end

  assign valid_o = valid_q;
  assign zero_o  = zero_q;

  `JH_ASSERT_KNOWN(a_valid_known, clk_i, rst_ni, valid_o)
  `JH_ASSERT_NEVER(a_close_twice, clk_i, rst_ni, accumulate_last_q && accumulate_abort_q)

endmodule
