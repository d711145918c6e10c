// QC-LDPC encoder core

module jh_ldpc_enc #(
    parameter bit PROOF = 1'b0,
    localparam int unsigned Z = PROOF ? jh_code_proof_pkg::Z : jh_code_main_pkg::Z,
    localparam int unsigned MB = PROOF ? jh_code_proof_pkg::MB : jh_code_main_pkg::MB,
    localparam int unsigned KB = PROOF ? jh_code_proof_pkg::KB : jh_code_main_pkg::KB,
    parameter int unsigned CHUNK_W = PROOF ? Z : 64
) (
    input  logic                      clk_i,
    // The assertions sample the reset that the flops take asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      start_i,
    input  logic                      info_valid_i,
    output logic                      info_ready_o,
    input  logic [CHUNK_W-1:0]        info_i,
    output logic                      done_o,
    output logic                      busy_o,
    output logic [     MB-1:0][Z-1:0] parity_o
);

  `include "jh_assert.svh"

  localparam int unsigned DC = PROOF ? jh_code_proof_pkg::DC : jh_code_main_pkg::DC;
  localparam int unsigned TERMS = PROOF ? jh_code_proof_pkg::PINV_TERMS :
      jh_code_main_pkg::PINV_TERMS;
  localparam int unsigned SHIFT_W = $clog2(Z);
  localparam int unsigned ROW_W = (MB > 1) ? $clog2(MB) : 1;
  localparam int unsigned COL_W = (KB > 1) ? $clog2(KB) : 1;
  localparam int unsigned TERM_W = (TERMS > 1) ? $clog2(TERMS) : 1;
  localparam int unsigned TERM_SLOTS = 1 << TERM_W;
  localparam int unsigned COL_SLOTS = 1 << COL_W;
  localparam int unsigned CHUNKS = Z / CHUNK_W;
  localparam int unsigned CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  // Every column of both codes has at most this many circulants
  localparam int unsigned DV_MAX = MB;

  // Tables are padded to a power of two so that no index falls outside them
  typedef logic [COL_SLOTS-1:0][DV_MAX-1:0][ROW_W-1:0] col_rows_t;
  typedef logic [COL_SLOTS-1:0][DV_MAX-1:0][SHIFT_W-1:0] col_shifts_t;
  typedef logic [COL_SLOTS-1:0][DV_MAX-1:0] col_valid_t;
  typedef logic [TERM_SLOTS-1:0][ROW_W-1:0] term_rows_t;
  typedef logic [TERM_SLOTS-1:0][SHIFT_W-1:0] term_shifts_t;

  typedef struct packed {
    col_rows_t   rows;
    col_shifts_t shifts;
    col_valid_t  valid;
  } col_table_t;

  // Gather the entries of each info block column from the layer tables
  function automatic col_table_t make_col_table();
    col_table_t table_cols;
    int unsigned count[KB];
    int unsigned col;
    table_cols = col_table_t'(0);
    for (int unsigned index = 0; index < KB; index++) count[index] = 0;
    for (int unsigned row = 0; row < MB; row++) begin
      for (int unsigned index = 0; index < DC; index++) begin
        if (PROOF) begin
          col = int'(jh_code_proof_pkg::LAYER_COL[row][index]);
          if (jh_code_proof_pkg::LAYER_VALID[row][index] && col < KB) begin
            table_cols.rows[col][count[col]] = ROW_W'(row);
            table_cols.shifts[col][count[col]] =
                SHIFT_W'(jh_code_proof_pkg::LAYER_SHIFT[row][index]);
            table_cols.valid[col][count[col]] = 1'b1;
            count[col]++;
          end
        end else begin
          col = int'(jh_code_main_pkg::LAYER_COL[row][index]);
          if (jh_code_main_pkg::LAYER_VALID[row][index] && col < KB) begin
            table_cols.rows[col][count[col]] = ROW_W'(row);
            table_cols.shifts[col][count[col]] =
                SHIFT_W'(jh_code_main_pkg::LAYER_SHIFT[row][index]);
            table_cols.valid[col][count[col]] = 1'b1;
            count[col]++;
          end
        end
      end
    end
    return table_cols;
  endfunction

  // Parity-inverse terms
  function automatic term_rows_t make_term_out();
    term_rows_t rows;
    rows = '0;
    for (int unsigned term = 0; term < TERMS; term++) begin
      rows[term] = PROOF ? ROW_W'(jh_code_proof_pkg::PINV_OUT[term]) :
          ROW_W'(jh_code_main_pkg::PINV_OUT[term]);
    end
    return rows;
  endfunction

  function automatic term_rows_t make_term_in();
    term_rows_t rows;
    rows = '0;
    for (int unsigned term = 0; term < TERMS; term++) begin
      rows[term] = PROOF ? ROW_W'(jh_code_proof_pkg::PINV_IN[term]) :
          ROW_W'(jh_code_main_pkg::PINV_IN[term]);
    end
    return rows;
  endfunction

  function automatic term_shifts_t make_term_shift();
    term_shifts_t shifts;
    shifts = '0;
    for (int unsigned term = 0; term < TERMS; term++) begin
      shifts[term] = PROOF ? SHIFT_W'(jh_code_proof_pkg::PINV_SHIFT[term]) :
          SHIFT_W'(jh_code_main_pkg::PINV_SHIFT[term]);
    end
    return shifts;
  endfunction

  localparam col_table_t COL_TABLE = make_col_table();
  localparam col_rows_t COL_ROW = COL_TABLE.rows;
  localparam col_shifts_t COL_SHIFT = COL_TABLE.shifts;
  localparam col_valid_t COL_VALID = COL_TABLE.valid;
  localparam term_rows_t TERM_OUT = make_term_out();
  localparam term_rows_t TERM_IN = make_term_in();
  localparam term_shifts_t TERM_SHIFT = make_term_shift();

  // Rotate right by the circulant shift
  function automatic logic [Z-1:0] rotate(logic [Z-1:0] value, logic [SHIFT_W-1:0] shift);
    return (value >> shift) | (value << (Z - int'(shift)));
  endfunction

  typedef enum logic [1:0] {
    ENC_IDLE,
    ENC_INFO,
    ENC_PINV,
    ENC_DONE
  } enc_state_e;

  enc_state_e state_q, state_d;
  logic [CHUNK_IDX_W-1:0] chunk_q, chunk_d;
  logic [COL_W-1:0] col_q, col_d;
  logic [Z-1:0] block_q, block_d;
  logic [Z-1:0] hold_q, hold_d;
  logic [COL_W-1:0] hold_col_q, hold_col_d;
  logic hold_valid_q, hold_valid_d;
  logic [MB-1:0][Z-1:0] syndrome_q, syndrome_d;
  logic [MB-1:0][Z-1:0] parity_q, parity_d;
  logic [TERM_W-1:0] term_q, term_d;
  logic done_q, done_d;
  logic take;
  logic [Z-1:0] assembled;

  assign info_ready_o = (state_q == ENC_INFO);
  assign take = info_valid_i && info_ready_o;

  // Place the chunk in the block
  always_comb begin
    assembled = block_q;
    for (int unsigned index = 0; index < CHUNKS; index++) begin
      if (chunk_q == CHUNK_IDX_W'(index)) assembled[index*CHUNK_W+:CHUNK_W] = info_i;
    end
  end

  always_comb begin
    state_d = state_q;
    chunk_d = chunk_q;
    col_d = col_q;
    block_d = block_q;
    hold_d = hold_q;
    hold_col_d = hold_col_q;
    hold_valid_d = 1'b0;
    syndrome_d = syndrome_q;
    parity_d = parity_q;
    term_d = term_q;
    done_d = 1'b0;

    // Accumulate the rotated info block into its block rows
    if (hold_valid_q) begin
      for (int unsigned entry = 0; entry < DV_MAX; entry++) begin
        if (COL_VALID[hold_col_q][entry]) begin
          syndrome_d[COL_ROW[hold_col_q][entry]] ^= rotate(hold_q, COL_SHIFT[hold_col_q][entry]);
        end
      end
    end

    unique case (state_q)
      ENC_IDLE, ENC_DONE: ;
      ENC_INFO: begin
        if (take) begin
          block_d = assembled;
          if (chunk_q == CHUNK_IDX_W'(CHUNKS - 1)) begin
            chunk_d = '0;
            hold_d = assembled;
            hold_col_d = col_q;
            hold_valid_d = 1'b1;
            if (col_q == COL_W'(KB - 1)) begin
              state_d = ENC_PINV;
            end else begin
              col_d = col_q + 1'b1;
            end
          end else begin
            chunk_d = chunk_q + 1'b1;
          end
        end
      end
      ENC_PINV: begin
        // Wait one clock for the last block to land in the syndrome
        if (!hold_valid_q) begin
          parity_d[TERM_OUT[term_q]] ^= rotate(syndrome_q[TERM_IN[term_q]], TERM_SHIFT[term_q]);
          if (term_q == TERM_W'(TERMS - 1)) begin
            state_d = ENC_DONE;
            done_d  = 1'b1;
          end else begin
            term_d = term_q + 1'b1;
          end
        end
      end
      default: state_d = ENC_IDLE;
    endcase

    if (start_i) begin
      state_d = ENC_INFO;
      chunk_d = '0;
      col_d = '0;
      hold_valid_d = 1'b0;
      syndrome_d = '0;
      parity_d = '0;
      term_d = '0;
      done_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ENC_IDLE;
      chunk_q <= '0;
      col_q <= '0;
      hold_col_q <= '0;
      hold_valid_q <= 1'b0;
      term_q <= '0;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      chunk_q <= chunk_d;
      col_q <= col_d;
      hold_col_q <= hold_col_d;
      hold_valid_q <= hold_valid_d;
      term_q <= term_d;
      done_q <= done_d;
    end
  end

  // Datapath registers carry no control meaning before start
  always_ff @(posedge clk_i) begin
    block_q <= block_d;
    hold_q <= hold_d;
    syndrome_q <= syndrome_d;
    parity_q <= parity_d;
  end

  assign done_o   = done_q;
  assign busy_o   = (state_q == ENC_INFO) || (state_q == ENC_PINV) || hold_valid_q;
  assign parity_o = parity_q;

  `JH_ASSERT_NEVER(chunk_outside_info_a, clk_i, rst_ni, take && state_q != ENC_INFO)
  `JH_ASSERT_NEVER(term_outside_pinv_a, clk_i, rst_ni, term_q != '0 && state_q == ENC_INFO)
  `JH_ASSERT_NEVER(hold_when_idle_a, clk_i, rst_ni,
                   hold_valid_q && (state_q == ENC_IDLE || state_q == ENC_DONE))
  `JH_ASSERT_KNOWN(done_known_a, clk_i, rst_ni, done_o)

endmodule
