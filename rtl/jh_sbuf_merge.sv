// Re-read merge into the held slot

module jh_sbuf_merge
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned FIELD_W = SUM_W + READ_COUNT_W + 1,
    localparam int unsigned SAMPLE_DATA_W = FIELD_W * S,
    localparam int unsigned SAMPLE_CODES = (SAMPLE_DATA_W + SECDED_DATA_W - 1) / SECDED_DATA_W,
    localparam int unsigned SAMPLE_RAM_W = SAMPLE_DATA_W + SECDED_CHECK_W * SAMPLE_CODES,
    localparam int unsigned SAMPLE_ADDR_W = $clog2(40960 / S / 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Merge request, held until done
    input  logic     combine_valid_i,
    input  jh_slot_t combine_source_i,
    input  jh_slot_t combine_target_i,
    output logic     combine_done_o,
    output logic     busy_o,
    output jh_slot_t source_o,
    output jh_slot_t target_o,

    // Layout and written extent of the source, by fragment
    input logic            source_split_i,
    input logic            source_first_found_i,
    input logic            source_second_found_i,
    input jh_index_t       source_base_i,
    input jh_index_t       source_second_base_i,
    input jh_index_t       source_boundary_i,
    input jh_index_t       source_first_end_i,
    input jh_index_t       source_second_start_i,
    input jh_index_t       source_end_i,
    input logic            source_storing_i,
    input logic      [1:0] source_bank_busy_i,

    // Layout and written extent of the held slot, by fragment
    input logic            target_split_i,
    input logic            target_first_found_i,
    input logic            target_second_found_i,
    input jh_index_t       target_base_i,
    input jh_index_t       target_second_base_i,
    input jh_index_t       target_boundary_i,
    input jh_index_t       target_first_end_i,
    input jh_index_t       target_last_block_i,
    input jh_index_t       target_end_i,

    // Source reads
    output logic                     source_read_o,
    output logic                     source_bank_o,
    output logic [SAMPLE_ADDR_W-1:0] source_address_o,
    input  logic [ SAMPLE_RAM_W-1:0] source_raw_i    [2],

    // Target reads and writes
    output logic                     target_read_o,
    output logic                     target_read_bank_o,
    output logic [SAMPLE_ADDR_W-1:0] target_read_address_o,
    output logic                     target_write_o,
    output logic                     target_write_bank_o,
    output logic [SAMPLE_ADDR_W-1:0] target_write_address_o,
    output logic [ SAMPLE_RAM_W-1:0] target_data_o,
    input  logic [ SAMPLE_RAM_W-1:0] target_raw_i          [2],

    output logic corrected_o
);

  `include "jh_assert.svh"

  localparam int unsigned LANE_W = $clog2(S);
  localparam int unsigned WORD_W = INDEX_W + 1;
  localparam int unsigned FIELD_SUM = 0;
  localparam int unsigned FIELD_COUNT = SUM_W;
  localparam int unsigned FIELD_ASPERITY = SUM_W + READ_COUNT_W;
  localparam logic [READ_COUNT_W-1:0] COUNT_FULL = READ_COUNT_W'(READ_COUNT_MAX);

  // Source words read ahead of the step
  localparam int unsigned AHEAD = 4;
  localparam int unsigned AHEAD_W = $clog2(AHEAD);

  // Hold the first step of each piece until 7 clocks after its start, the longest wait of the
  // first two source reads behind the front end, so that the merge's end does not depend on
  // the phase of the stream.
  localparam int unsigned START_CLOCKS = 7;
  localparam int unsigned HOLD_W = $clog2(START_CLOCKS);

  // Frame pieces cut at the boundaries of both slots
  localparam int unsigned PIECES = 3;
  localparam int unsigned PIECE_W = $clog2(PIECES);

  typedef logic [FIELD_W-1:0] field_t;
  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [WORD_W+LANE_W:0] position_t;

  typedef struct packed {
    field_t [S-1:0] fields;
    logic [S-1:0]   failed;
    logic           corrected;
  } decoded_t;

  typedef enum logic [1:0] {
    MERGE_IDLE  = 2'd0,
    MERGE_PRIME = 2'd1,
    MERGE_RUN   = 2'd2,
    MERGE_DONE  = 2'd3
  } merge_state_e;

  // One frame piece, held and source each from one fragment
  typedef struct packed {
    logic      valid;
    logic      held_second;
    logic      source_second;
    jh_index_t low;
    jh_index_t high;
    jh_index_t held_base;
    jh_index_t delta;
    word_t     first_word;
    word_t     last_word;
    word_t     first_source;
  } piece_t;

  // Decode a sample word, flagging the fields of a failed code
  function automatic decoded_t sample_decode(logic [SAMPLE_RAM_W-1:0] raw);
    decoded_t decoded;
    logic [SAMPLE_CODES*SECDED_DATA_W-1:0] data;
    logic [SAMPLE_CODES-1:0] failed;
    jh_secded_result_t result;
    data = '0;
    failed = '0;
    decoded = '0;
    for (int unsigned code = 0; code < SAMPLE_CODES; code++) begin
      logic [SECDED_DATA_W-1:0] word;
      word = '0;
      for (int unsigned bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
        if (code * SECDED_DATA_W + bit_index < SAMPLE_DATA_W) begin
          word[bit_index] = raw[code*SECDED_DATA_W+bit_index];
        end
      end
      result = secded_decode(word, raw[SAMPLE_DATA_W+code*SECDED_CHECK_W+:SECDED_CHECK_W]);
      data[code*SECDED_DATA_W+:SECDED_DATA_W] = result.data;
      failed[code] = result.uncorrectable;
      decoded.corrected |= result.corrected;
    end
    for (int unsigned lane = 0; lane < S; lane++) begin
      decoded.fields[lane] = data[lane*FIELD_W+:FIELD_W];
      decoded.failed[lane] = failed[lane*FIELD_W/SECDED_DATA_W] |
          failed[(lane*FIELD_W+FIELD_W-1)/SECDED_DATA_W];
    end
    return decoded;
  endfunction

  // First frame position of a word
  function automatic position_t word_position(word_t word);
    return position_t'(word) <<< LANE_W;
  endfunction

  // Place a frame piece [low, high) by the fragments that hold it
  function automatic piece_t piece_place(jh_index_t low, jh_index_t high);
    piece_t    piece;
    jh_index_t source_base;
    logic      held_found;
    logic      source_found;
    piece.low = low;
    piece.high = high;
    piece.held_second = target_split_i && low >= target_boundary_i;
    piece.source_second = source_split_i && low >= source_boundary_i;
    held_found = piece.held_second ? target_second_found_i : target_first_found_i;
    source_found = piece.source_second ? source_second_found_i : source_first_found_i;
    piece.valid = low < high && held_found && source_found;
    piece.held_base = piece.held_second ? target_second_base_i : target_base_i;
    source_base = piece.source_second ? source_second_base_i : source_base_i;
    piece.delta = source_base - piece.held_base;
    piece.first_word = word_t'({1'b0, (piece.held_base + low) >> LANE_W});
    piece.last_word = word_t'({1'b0, (piece.held_base + high - 1'b1) >> LANE_W});
    piece.first_source = piece.first_word +
        (word_t'({piece.delta[INDEX_W-1], piece.delta}) >>> LANE_W);
    return piece;
  endfunction

  // Encode a sample word, the last code shortened
  function automatic logic [SAMPLE_RAM_W-1:0] sample_encode(logic [SAMPLE_DATA_W-1:0] data);
    logic [SAMPLE_CODES*SECDED_DATA_W-1:0] padded;
    logic [SAMPLE_RAM_W-1:0] encoded;
    padded = '0;
    padded[SAMPLE_DATA_W-1:0] = data;
    encoded = '0;
    encoded[SAMPLE_DATA_W-1:0] = data;
    for (int unsigned code = 0; code < SAMPLE_CODES; code++) begin
      encoded[SAMPLE_DATA_W+code*SECDED_CHECK_W+:SECDED_CHECK_W] =
          secded_check(padded[code*SECDED_DATA_W+:SECDED_DATA_W]);
    end
    return encoded;
  endfunction

  // Request and geometry, taken at the start
  merge_state_e                      state_q;
  jh_slot_t                          source_q;
  jh_slot_t                          target_q;
  piece_t       [PIECES-1:0]         pieces_q;
  logic         [PIECE_W-1:0]        piece_q;
  word_t                             word_q;
  word_t                             last_word_q;
  logic         [ HOLD_W-1:0]        hold_q;

  // Source words read ahead of the merge step, each in the entry of its low word bits
  word_t                             read_next_q           [2];
  word_t                             read_last_q;
  word_t                             step_source_q;
  logic                              capture_q;
  logic                              capture_stored_q;
  logic                              capture_bank_q;
  logic         [AHEAD_W-1:0]        capture_entry_q;
  logic         [  AHEAD-1:0]        ahead_valid_q;
  field_t       [  AHEAD-1:0][S-1:0] ahead_fields_q;
  logic         [  AHEAD-1:0][S-1:0] ahead_failed_q;

  // Pipeline: fetch, decode, write
  logic                              fetch_q;
  logic                              fetch_prime_q;
  logic                              fetch_final_q;
  logic         [PIECE_W-1:0]        fetch_piece_q;
  logic         [AHEAD_W-1:0]        fetch_entry_q;
  word_t                             fetch_word_q;
  field_t       [      S-1:0]        previous_q;
  logic         [      S-1:0]        previous_failed_q;
  logic                              write_q;
  logic                              write_final_q;
  logic         [PIECE_W-1:0]        write_piece_q;
  word_t                             write_word_q;
  field_t       [      S-1:0]        write_target_q;
  logic         [      S-1:0]        write_target_failed_q;
  field_t       [    2*S-1:0]        write_source_q;
  logic         [    2*S-1:0]        write_source_failed_q;
  logic                              corrected_q;

  // Next source word of each parity, and whether it can be taken now
  logic         [        1:0]        read_stored;
  logic         [        1:0]        read_written;
  logic         [        1:0]        read_ready;
  logic                              read_go;
  logic                              read_bank;
  logic                              reading;
  logic         [AHEAD_W-1:0]        step_entry;
  logic                              fetch;
  logic                              last_write;
  logic                              piece_end;
  logic                              next_valid;
  logic         [PIECE_W-1:0]        next_piece;
  piece_t       [PIECES-1:0]         pieces;
  logic                              start_valid;
  logic         [PIECE_W-1:0]        start_piece;
  logic                              load;
  logic         [PIECE_W-1:0]        load_index;
  word_t                             load_first_word;
  word_t                             load_last_word;
  word_t                             load_first_source;
  jh_index_t                         source_low;
  jh_index_t                         source_high;

  // Cut the held frame at both boundaries
  always_comb begin
    jh_index_t frame_end;
    jh_index_t held_cut;
    jh_index_t source_cut;
    jh_index_t low_cut;
    jh_index_t high_cut;
    frame_end = target_last_block_i + jh_index_t'(S);
    held_cut = (target_split_i && target_boundary_i < frame_end) ? target_boundary_i : frame_end;
    source_cut = (source_split_i && source_boundary_i < frame_end) ? source_boundary_i :
        frame_end;
    low_cut = (held_cut < source_cut) ? held_cut : source_cut;
    high_cut = (held_cut < source_cut) ? source_cut : held_cut;
    pieces[0] = piece_place('0, low_cut);
    pieces[1] = piece_place(low_cut, high_cut);
    pieces[2] = piece_place(high_cut, frame_end);
    start_valid = pieces[0].valid || pieces[1].valid || pieces[2].valid;
    start_piece = pieces[0].valid ? PIECE_W'(0) : pieces[1].valid ? PIECE_W'(1) : PIECE_W'(2);
  end

  // Find the next piece that merges anything
  always_comb begin
    next_valid = 1'b0;
    next_piece = piece_q;
    for (int piece = PIECES - 1; piece >= 0; piece--) begin
      if (piece > int'(piece_q) && pieces_q[piece].valid) begin
        next_valid = 1'b1;
        next_piece = PIECE_W'(piece);
      end
    end
  end

  // Source positions of the current piece's fragment
  always_comb begin
    source_low = pieces_q[piece_q].source_second ? source_second_start_i : '0;
    source_high = (source_split_i && !pieces_q[piece_q].source_second) ? source_first_end_i :
        source_end_i;
  end

  always_comb begin
    reading = state_q == MERGE_PRIME || state_q == MERGE_RUN;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      word_t word;
      logic  room;
      word = read_next_q[bank];
      room = word <= read_last_q && word < step_source_q + word_t'(AHEAD);
      read_stored[bank] = word >= 0 &&
          word_position(word + word_t'(1)) > position_t'(source_low) &&
          word_position(word) < position_t'(source_high);
      read_written[bank] = word_position(word + word_t'(1)) <= position_t'(source_end_i);
      read_ready[bank] = reading && room && (read_written[bank] || !source_storing_i) &&
          !(read_stored[bank] && source_bank_busy_i[bank]);
    end
    read_go = |read_ready;
    read_bank = read_ready[1] && (!read_ready[0] || read_next_q[1] < read_next_q[0]);
    step_entry = step_source_q[AHEAD_W-1:0];
    fetch = ((state_q == MERGE_PRIME && hold_q == '0) ||
             (state_q == MERGE_RUN && word_q <= last_word_q)) &&
        ahead_valid_q[step_entry] && !fetch_q;
  end

  assign piece_end  = fetch && state_q == MERGE_RUN && word_q == last_word_q;
  assign last_write = write_q && write_final_q;
  assign load = (state_q == MERGE_IDLE && combine_valid_i && start_valid) ||
      (piece_end && next_valid);
  assign load_index = (state_q == MERGE_IDLE) ? start_piece : next_piece;
  assign load_first_word = (state_q == MERGE_IDLE) ? pieces[start_piece].first_word :
      pieces_q[next_piece].first_word;
  assign load_last_word = (state_q == MERGE_IDLE) ? pieces[start_piece].last_word :
      pieces_q[next_piece].last_word;
  assign load_first_source = (state_q == MERGE_IDLE) ? pieces[start_piece].first_source :
      pieces_q[next_piece].first_source;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= MERGE_IDLE;
      source_q         <= '0;
      target_q         <= '0;
      pieces_q         <= '0;
      piece_q          <= '0;
      word_q           <= '0;
      last_word_q      <= '0;
      hold_q           <= '0;
      read_next_q[0]   <= '0;
      read_next_q[1]   <= '0;
      read_last_q      <= '0;
      step_source_q    <= '0;
      capture_q        <= 1'b0;
      capture_stored_q <= 1'b0;
      capture_bank_q   <= 1'b0;
      capture_entry_q  <= '0;
      ahead_valid_q    <= '0;
      fetch_q          <= 1'b0;
      fetch_prime_q    <= 1'b0;
      fetch_final_q    <= 1'b0;
      fetch_piece_q    <= '0;
      fetch_entry_q    <= '0;
      fetch_word_q     <= '0;
      write_q          <= 1'b0;
      write_final_q    <= 1'b0;
      write_piece_q    <= '0;
      write_word_q     <= '0;
      combine_done_o   <= 1'b0;
    end else if (flush_i) begin
      state_q        <= MERGE_IDLE;
      capture_q      <= 1'b0;
      ahead_valid_q  <= '0;
      fetch_q        <= 1'b0;
      write_q        <= 1'b0;
      write_final_q  <= 1'b0;
      combine_done_o <= 1'b0;
    end else begin
      combine_done_o <= last_write;
      fetch_q        <= fetch;
      write_q        <= fetch_q && !fetch_prime_q;
      write_final_q  <= fetch_q && !fetch_prime_q && fetch_final_q;
      write_piece_q  <= fetch_piece_q;
      write_word_q   <= fetch_word_q;
      capture_q      <= read_go;

      // Read the lower of the two next words, one a clock
      if (read_go) begin
        read_next_q[read_bank] <= read_next_q[read_bank] + word_t'(2);
        capture_stored_q <= read_stored[read_bank];
        capture_bank_q <= read_bank;
        capture_entry_q <= read_next_q[read_bank][AHEAD_W-1:0];
      end

      // Free the entry of each step, and fill the one read a clock before
      if (fetch) begin
        ahead_valid_q[step_entry] <= 1'b0;
        step_source_q <= step_source_q + 1'b1;
        fetch_prime_q <= state_q == MERGE_PRIME;
        fetch_final_q <= piece_end && !next_valid;
        fetch_piece_q <= piece_q;
        fetch_entry_q <= step_entry;
        fetch_word_q <= word_q;
      end
      if (capture_q) ahead_valid_q[capture_entry_q] <= 1'b1;

      unique case (state_q)
        MERGE_IDLE: begin
          // Cut the frame into pieces and start the first one that merges anything
          if (combine_valid_i) begin
            source_q <= combine_source_i;
            target_q <= combine_target_i;
            pieces_q <= pieces;
            if (start_valid) begin
              state_q <= MERGE_PRIME;
            end else begin
              state_q <= MERGE_DONE;
              combine_done_o <= 1'b1;
            end
          end
        end
        MERGE_PRIME: begin
          if (hold_q != '0) hold_q <= hold_q - 1'b1;
          if (fetch) state_q <= MERGE_RUN;
        end
        MERGE_RUN: begin
          if (fetch) word_q <= word_q + 1'b1;

          // Restart the reader on the next piece once the last word of this one is fetched
          if (piece_end && next_valid) state_q <= MERGE_PRIME;
          if (last_write) state_q <= MERGE_DONE;
        end
        default: begin
          // Wait for the request to drop, as it is still high in the done clock
          if (!combine_valid_i) state_q <= MERGE_IDLE;
        end
      endcase

      // Align the source on the held slot by the origins of the piece's fragments
      if (load) begin
        piece_q <= load_index;
        word_q <= load_first_word;
        last_word_q <= load_last_word;
        hold_q <= HOLD_W'(START_CLOCKS - 1);
        read_next_q[load_first_source[0]] <= load_first_source;
        read_next_q[!load_first_source[0]] <= load_first_source + word_t'(1);
        read_last_q <= load_first_source + load_last_word - load_first_word +
            word_t'(1);
        step_source_q <= load_first_source;
      end
    end
  end

  // Decode a source word in the clock after its read, and the held word one clock after the step
  decoded_t  source_decoded;
  decoded_t  target_decoded;
  jh_index_t fetch_held_high;
  jh_index_t write_held_high;
  jh_index_t write_source_high;

  // Extents of the fragments that each stage merges
  always_comb begin
    fetch_held_high = (target_split_i && !pieces_q[fetch_piece_q].held_second) ?
        target_first_end_i : target_end_i;
    write_held_high = (target_split_i && !pieces_q[write_piece_q].held_second) ?
        target_first_end_i : target_end_i;
    write_source_high = (source_split_i && !pieces_q[write_piece_q].source_second) ?
        source_first_end_i : source_end_i;
  end
  assign source_decoded = sample_decode(source_raw_i[capture_bank_q]);
  assign target_decoded = sample_decode(target_raw_i[fetch_word_q[0]]);

  // A source word past the written extent counts as unwritten
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_fields_q <= '0;
      ahead_failed_q <= '0;
    end else if (capture_q) begin
      ahead_fields_q[capture_entry_q] <= capture_stored_q ? source_decoded.fields : '0;
      ahead_failed_q[capture_entry_q] <= capture_stored_q ? source_decoded.failed : '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q            <= '0;
      previous_failed_q     <= '0;
      write_target_q        <= '0;
      write_target_failed_q <= '0;
      write_source_q        <= '0;
      write_source_failed_q <= '0;
      corrected_q           <= 1'b0;
    end else begin
      // A held word past the held read's samples was never written, so its decode means nothing
      corrected_q <= (fetch_q && !fetch_prime_q && target_decoded.corrected &&
                      word_position(fetch_word_q) < position_t'(fetch_held_high)) ||
          (capture_q && capture_stored_q && source_decoded.corrected);
      if (fetch_q) begin
        previous_q <= ahead_fields_q[fetch_entry_q];
        previous_failed_q <= ahead_failed_q[fetch_entry_q];
        write_target_q <= target_decoded.fields;
        write_target_failed_q <= target_decoded.failed;
        write_source_q <= {ahead_fields_q[fetch_entry_q], previous_q};
        write_source_failed_q <= {ahead_failed_q[fetch_entry_q], previous_failed_q};
      end
    end
  end

  // Align the source pair on the held word
  // One logarithmic shifter serves every lane, in place of a 2S-way select per lane.
  field_t [2*S-1:0] source_shifted;
  logic   [2*S-1:0] source_failed_shifted;

  always_comb begin
    source_shifted = write_source_q;
    source_failed_shifted = write_source_failed_q;
    for (int unsigned stage = 0; stage < LANE_W; stage++) begin
      if (pieces_q[write_piece_q].delta[stage]) begin
        source_shifted = source_shifted >> (FIELD_W * (1 << stage));
        source_failed_shifted = source_failed_shifted >> (1 << stage);
      end
    end
  end

  // Add each placed and unflagged source sample to its target position
  // A lane below the held base wraps to a frame position above the piece, so one compare with
  // the piece's high end drops it.
  field_t [S-1:0] merged;

  always_comb begin
    for (int unsigned lane = 0; lane < S; lane++) begin
      field_t    target;
      field_t    source;
      jh_index_t position;
      jh_index_t frame;
      logic      placed;
      logic      usable;
      target = write_target_q[lane];
      source = source_shifted[lane];
      position = jh_index_t'(write_word_q) * jh_index_t'(S) + jh_index_t'(lane);
      frame = position - pieces_q[write_piece_q].held_base;
      placed = frame >= pieces_q[write_piece_q].low && frame < pieces_q[write_piece_q].high &&
          position < write_held_high &&
          position + pieces_q[write_piece_q].delta < write_source_high;
      usable = placed && !source_failed_shifted[lane] &&
          !write_target_failed_q[lane] && !source[FIELD_ASPERITY] &&
          source[FIELD_COUNT+:READ_COUNT_W] != '0;
      merged[lane] = target;

      // A flagged target takes the clean sample alone, and a full count keeps its reads
      if (usable && target[FIELD_ASPERITY]) begin
        merged[lane] = source;
      end else if (usable && target[FIELD_COUNT+:READ_COUNT_W] < COUNT_FULL) begin
        merged[lane][FIELD_SUM+:SUM_W] = target[FIELD_SUM+:SUM_W] + source[FIELD_SUM+:SUM_W];
        merged[lane][FIELD_COUNT+:READ_COUNT_W] =
            target[FIELD_COUNT+:READ_COUNT_W] + source[FIELD_COUNT+:READ_COUNT_W];
      end
    end
  end

  // RAM requests
  assign source_read_o = read_go && read_stored[read_bank];
  assign source_bank_o = read_bank;
  assign source_address_o = SAMPLE_ADDR_W'(read_next_q[read_bank] >>> 1);
  assign target_read_o = fetch && state_q == MERGE_RUN;
  assign target_read_bank_o = word_q[0];
  assign target_read_address_o = SAMPLE_ADDR_W'(word_q >>> 1);
  assign target_write_o = write_q;
  assign target_write_bank_o = write_word_q[0];
  assign target_write_address_o = SAMPLE_ADDR_W'(write_word_q >>> 1);
  assign target_data_o = sample_encode(merged);
  assign busy_o = state_q != MERGE_IDLE;
  // Point the layout lookups at the new request while idle, as its geometry is taken then
  assign source_o = (state_q == MERGE_IDLE) ? combine_source_i : source_q;
  assign target_o = (state_q == MERGE_IDLE) ? combine_target_i : target_q;
  assign corrected_o = corrected_q;

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(MergeOtherSlot_A, clk_i, rst_ni,
             combine_valid_i |-> combine_source_i != combine_target_i)
  `JH_ASSERT(
      MergeRequestHeld_A, clk_i, rst_ni,
      busy_o && state_q != MERGE_DONE && !flush_i |-> combine_valid_i && combine_source_i == source_q && combine_target_i == target_q)
  `JH_ASSERT(MergeTargetOnePort_A, clk_i, rst_ni,
             !(target_read_o && target_write_o && word_q[0] == write_word_q[0]))
  `JH_ASSERT(MergeSourceBankFree_A, clk_i, rst_ni,
             !(source_read_o && source_bank_busy_i[source_bank_o]))
  `JH_ASSERT(MergeSourceWritten_A, clk_i, rst_ni,
             source_read_o && source_storing_i |-> read_written[read_bank])
  `JH_ASSERT(MergeAheadFree_A, clk_i, rst_ni, capture_q |-> !ahead_valid_q[capture_entry_q])
  `JH_ASSERT(MergeStepFilled_A, clk_i, rst_ni, fetch |-> ahead_valid_q[step_entry])
  `JH_ASSERT(MergeAheadEmptyIdle_A, clk_i, rst_ni, state_q == MERGE_IDLE |-> ahead_valid_q == '0)
  `JH_COVER(MergeNextPiece_C, clk_i, rst_ni, piece_end && next_valid)
  `JH_COVER(MergePieceSkipped_C, clk_i, rst_ni,
            state_q == MERGE_IDLE && combine_valid_i && !pieces[0].valid)
  `JH_COVER(
      MergeCatchesStream_C, clk_i, rst_ni,
      state_q == MERGE_RUN && source_storing_i && read_next_q[step_source_q[0]] == step_source_q && !read_written[step_source_q[0]])
  /* verilator lint_on SYNCASYNCNET */

endmodule
