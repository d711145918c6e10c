// Write encoder sequence

module jh_wenc_enc
  import jh_pkg::*;
#(
    localparam int unsigned ADDR_W = 10
) (
    input logic clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic abort_i,

    // Sector start and host beats
    input  logic                   start_i,
    input  logic [      CRC_W-1:0] crc_preset_i,
    input  logic [RS_PARITY_W-1:0] parity_count_i,
    output logic                   beat_ready_o,
    input  logic                   beat_valid_i,
    input  logic [     DATA_W-1:0] beat_i,
    input  logic                   beat_last_i,
    output logic                   busy_o,
    output logic                   done_o,

    // Codeword buffer port
    output logic              ram_enable_o,
    output logic              ram_write_o,
    output logic [ADDR_W-1:0] ram_address_o,
    output logic [DATA_W-1:0] ram_write_data_o,
    input  logic [DATA_W-1:0] ram_read_data_i
);

  `include "jh_assert.svh"

  localparam int unsigned MOD_CHUNKS = MOD_BITS / DATA_W;
  localparam int unsigned INFO_CHUNKS = INFO_BITS / DATA_W;
  localparam int unsigned TAIL_CHUNKS = INFO_CHUNKS - MOD_CHUNKS;
  localparam int unsigned TAIL_BITS = TAIL_CHUNKS * DATA_W;
  localparam int unsigned PARITY_CHUNKS = PARITY_BITS / DATA_W;
  localparam int unsigned RS_PAD_BITS = RS_K * SYM_W - MOD_BITS;
  localparam int unsigned QUEUE = 2 * DATA_W;
  localparam int unsigned QUEUE_W = $clog2(QUEUE + 1);
  localparam int unsigned SYM_COUNT_W = $clog2(RS_K + 1);
  localparam int unsigned TAIL_W = $clog2(TAIL_BITS + 1);
  localparam int unsigned MAIN_Z = jh_code_main_pkg::Z;
  localparam int unsigned MAIN_MB = jh_code_main_pkg::MB;

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_STREAM,
    ENC_RS,
    ENC_TAIL,
    ENC_PINV,
    ENC_PARITY
  } enc_state_e;

  enc_state_e state_q, state_d;
  logic beats_done_q, beats_done_d;
  logic [RS_PARITY_W-1:0] parity_count_q, parity_count_d;
  logic [ADDR_W-1:0] address_q, address_d;
  logic done_d;

  // CRC and mask code
  logic chunk_valid;
  logic [DATA_W-1:0] chunk;
  logic chunk_last;
  logic [DATA_W-1:0] chunk_in_order;

  jh_wenc_mod u_mod (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (abort_i),
      .start_i      (start_i),
      .crc_preset_i (crc_preset_i),
      .beat_valid_i (beat_valid_i && beat_ready_o),
      .beat_i       (beat_i),
      .beat_last_i  (beat_last_i),
      .chunk_valid_o(chunk_valid),
      .chunk_o      (chunk),
      .chunk_last_o (chunk_last)
  );

  // Store bits in time order from bit 0 upwards
  always_comb begin
    for (int unsigned index = 0; index < DATA_W; index++) begin
      chunk_in_order[index] = chunk[DATA_W-1-index];
    end
  end

  // Read back the modulated bits as RS symbols
  logic [QUEUE-1:0] queue_q, queue_d;
  logic [QUEUE_W-1:0] queue_count_q, queue_count_d;
  logic read_pending_q, read_pending_d;
  logic read_zero_q, read_zero_d;
  logic [SYM_COUNT_W-1:0] symbols_q, symbols_d;
  logic [1:0] symbol_count;
  logic [1:0][SYM_W-1:0] symbols;
  logic rs_ready;
  logic [RS_PARITY_MAX-1:0][SYM_W-1:0] rs_parity;
  logic [DATA_W-1:0] arrived;
  logic [QUEUE_W-1:0] remaining;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      for (int unsigned index = 0; index < SYM_W; index++) begin
        symbols[slot][SYM_W-1-index] = queue_q[slot*SYM_W+index];
      end
    end
  end

  jh_wenc_rs u_rs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .parity_count_i(parity_count_i),
      .ready_o       (rs_ready),
      .symbol_count_i(symbol_count),
      .symbols_i     (symbols),
      .parity_o      (rs_parity)
  );

  // Info tail: 4 pad bits, RS parity, then the alternating pad
  logic [TAIL_BITS-1:0] tail;
  logic [TAIL_W-1:0] tail_length;

  assign tail_length = TAIL_W'(RS_PAD_BITS) + TAIL_W'(parity_count_q) * TAIL_W'(SYM_W);

  always_comb begin
    for (int unsigned index = 0; index < TAIL_BITS; index++) begin
      if (index < RS_PAD_BITS) begin
        tail[index] = 1'b0;
      end else if (TAIL_W'(index) < tail_length) begin
        tail[index] = rs_parity[RS_PARITY_MAX-1-(index-RS_PAD_BITS)/SYM_W]
                               [SYM_W-1-(index-RS_PAD_BITS)%SYM_W];
      end else begin
        tail[index] = index[0];
      end
    end
  end

  // LDPC parity
  logic ldpc_valid;
  logic ldpc_ready;
  logic [DATA_W-1:0] ldpc_chunk;
  logic ldpc_done;
  logic ldpc_busy;
  logic [MAIN_MB-1:0][MAIN_Z-1:0] ldpc_parity;
  logic [ADDR_W-1:0] tail_index;
  logic [ADDR_W-1:0] parity_index;
  logic [PARITY_CHUNKS-1:0][DATA_W-1:0] parity_chunks;
  logic [TAIL_CHUNKS-1:0][DATA_W-1:0] tail_chunks;

  assign tail_index = address_q - ADDR_W'(MOD_CHUNKS);
  assign parity_index = address_q - ADDR_W'(INFO_CHUNKS);
  assign tail_chunks = tail;
  assign parity_chunks = ldpc_parity;

  jh_ldpc_enc #(
      .PROOF  (1'b0),
      .CHUNK_W(DATA_W)
  ) u_ldpc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .info_valid_i(ldpc_valid),
      .info_ready_o(ldpc_ready),
      .info_i      (ldpc_chunk),
      .done_o      (ldpc_done),
      .busy_o      (ldpc_busy),
      .parity_o    (ldpc_parity)
  );

  always_comb begin
    state_d = state_q;
    beats_done_d = beats_done_q;
    parity_count_d = parity_count_q;
    address_d = address_q;
    done_d = 1'b0;
    queue_d = queue_q;
    queue_count_d = queue_count_q;
    read_pending_d = 1'b0;
    read_zero_d = 1'b0;
    symbols_d = symbols_q;
    symbol_count = '0;
    arrived = '0;
    remaining = queue_count_q;
    ram_enable_o = 1'b0;
    ram_write_o = 1'b0;
    ram_address_o = address_q;
    ram_write_data_o = chunk_in_order;
    ldpc_valid = 1'b0;
    ldpc_chunk = chunk_in_order;

    unique case (state_q)
      ENC_IDLE: ;

      // Store modulated chunks and feed the info syndrome
      ENC_STREAM: begin
        if (beat_valid_i && beat_ready_o && beat_last_i) beats_done_d = 1'b1;
        if (chunk_valid) begin
          ram_enable_o = 1'b1;
          ram_write_o = 1'b1;
          ldpc_valid = 1'b1;
          address_d = address_q + 1'b1;
          if (chunk_last) begin
            state_d   = ENC_RS;
            address_d = '0;
          end
        end
      end

      // Feed two symbols a clock from the stored chunks, or the single last one
      ENC_RS: begin
        if (read_pending_q) begin
          arrived = read_zero_q ? '0 : ram_read_data_i;
        end
        if (rs_ready && queue_count_q >= QUEUE_W'(2 * SYM_W) &&
            symbols_q < SYM_COUNT_W'(RS_K - 1)) begin
          symbol_count = 2'd2;
        end else if (rs_ready && queue_count_q >= QUEUE_W'(SYM_W) &&
                     symbols_q != SYM_COUNT_W'(RS_K)) begin
          symbol_count = 2'd1;
        end
        symbols_d = symbols_q + SYM_COUNT_W'(symbol_count);
        remaining = queue_count_q - QUEUE_W'(symbol_count) * QUEUE_W'(SYM_W);
        // Bits above the count are stale, so clear them before a word is merged in
        queue_d = ((queue_q >> (int'(symbol_count) * SYM_W)) & ~({QUEUE{1'b1}} << remaining)) |
            (read_pending_q ? (QUEUE'(arrived) << remaining) : '0);
        queue_count_d = remaining + (read_pending_q ? QUEUE_W'(DATA_W) : '0);
        if (!read_pending_q && queue_count_q <= QUEUE_W'(QUEUE - DATA_W + 2 * SYM_W) &&
            address_q <= ADDR_W'(MOD_CHUNKS)) begin
          // The word after the last chunk is the zero pad of the last symbol
          ram_enable_o = (address_q != ADDR_W'(MOD_CHUNKS));
          read_pending_d = 1'b1;
          read_zero_d = (address_q == ADDR_W'(MOD_CHUNKS));
          address_d = address_q + 1'b1;
        end
        if (symbols_q == SYM_COUNT_W'(RS_K)) begin
          state_d   = ENC_TAIL;
          address_d = ADDR_W'(MOD_CHUNKS);
        end
      end

      // Store the tail chunks and finish the info syndrome
      ENC_TAIL: begin
        ram_enable_o = 1'b1;
        ram_write_o = 1'b1;
        ram_write_data_o = tail_chunks[tail_index];
        ldpc_valid = 1'b1;
        ldpc_chunk = tail_chunks[tail_index];
        address_d = address_q + 1'b1;
        if (address_q == ADDR_W'(INFO_CHUNKS - 1)) state_d = ENC_PINV;
      end

      ENC_PINV: begin
        if (ldpc_done) state_d = ENC_PARITY;
      end

      // Store the parity chunks
      ENC_PARITY: begin
        ram_enable_o = 1'b1;
        ram_write_o = 1'b1;
        ram_write_data_o = parity_chunks[parity_index];
        address_d = address_q + 1'b1;
        if (address_q == ADDR_W'(INFO_CHUNKS + PARITY_CHUNKS - 1)) begin
          state_d = ENC_IDLE;
          done_d  = 1'b1;
        end
      end

      default: state_d = ENC_IDLE;
    endcase

    if (start_i) begin
      state_d = ENC_STREAM;
      beats_done_d = 1'b0;
      parity_count_d = parity_count_i;
      address_d = '0;
      queue_count_d = '0;
      symbols_d = '0;
    end
    if (abort_i) begin
      state_d = ENC_IDLE;
      done_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ENC_IDLE;
      beats_done_q <= 1'b0;
      parity_count_q <= '0;
      address_q <= '0;
      done_o <= 1'b0;
      queue_count_q <= '0;
      read_pending_q <= 1'b0;
      read_zero_q <= 1'b0;
      symbols_q <= '0;
    end else begin
      state_q <= state_d;
      beats_done_q <= beats_done_d;
      parity_count_q <= parity_count_d;
      address_q <= address_d;
      done_o <= done_d;
      queue_count_q <= queue_count_d;
      read_pending_q <= read_pending_d;
      read_zero_q <= read_zero_d;
      symbols_q <= symbols_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  assign beat_ready_o = (state_q == ENC_STREAM) && !beats_done_q;
  assign busy_o = (state_q != ENC_IDLE);

  `JH_ASSERT_NEVER(ldpc_not_ready_a, clk_i, rst_ni, ldpc_valid && !ldpc_ready)
  `JH_ASSERT_NEVER(queue_overflow_a, clk_i, rst_ni, queue_count_d > QUEUE_W'(QUEUE))
  `JH_ASSERT_NEVER(parity_before_ldpc_a, clk_i, rst_ni, state_q == ENC_PARITY && ldpc_busy)
  `JH_ASSERT_NEVER(tail_before_rs_a, clk_i, rst_ni, state_q == ENC_TAIL && !rs_ready)

endmodule
