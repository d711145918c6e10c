// Erasure map of the RS symbols

module jh_ldpc_erase
  import jh_pkg::*;
  import jh_ldpc_table_pkg::*;
#(
    parameter  int unsigned ROWS     = 256,
    localparam int unsigned Z        = code_z(1'b0),
    localparam int unsigned MB       = code_mb(1'b0),
    localparam int unsigned KB       = code_kb(1'b0),
    localparam int unsigned POLICY_W = $bits(jh_erase_policy_e)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Asperity flags of the first-touch answers
    input logic                 clear_i,
    input logic                 read_i,
    input jh_index_t            read_column_i,
    input logic                 read_valid_i,
    input logic      [ROWS-1:0] asperity_i,

    // Parameters of the pass
    input logic [RS_PARITY_W-1:0] parity_i,
    input logic [   POLICY_W-1:0] policy_i,
    input logic [RS_PARITY_W-1:0] cap_i,

    // Final syndrome and the convergence verdict
    input logic                 start_i,
    input logic [MB-1:0][Z-1:0] syndrome_i,
    input logic                 converged_valid_i,
    input logic                 converged_i,

    // Map groups into the entry after the info groups
    output logic                       write_o,
    output jh_index_t                  write_index_o,
    output logic      [GROUP_BITS-1:0] write_word_o,
    output logic                       done_o
);

  `include "jh_assert.svh"

  // Geometry of the map
  localparam int unsigned NB = code_nb(1'b0);
  localparam int unsigned DV = code_dv(1'b0);
  localparam int unsigned DC = code_dc(1'b0);
  localparam int unsigned LAYER_W = $clog2(MB);
  localparam int unsigned SHIFT_W = $clog2(Z);
  localparam int unsigned SYMBOLS = KB * Z / SYM_W;
  localparam int unsigned WORD_SYMBOLS = 2 * DATA_W;
  localparam int unsigned WORDS = SYMBOLS / WORD_SYMBOLS;
  localparam int unsigned WORD_BITS = WORD_SYMBOLS * SYM_W;
  localparam int unsigned WORD_COLUMNS = WORD_BITS / Z;
  localparam int unsigned STEP_COLUMNS = 2;
  localparam int unsigned STEPS = KB / STEP_COLUMNS;
  localparam int unsigned WORD_STEPS = WORD_COLUMNS / STEP_COLUMNS;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned WORD_SLOT_W = $clog2(WORD_STEPS);
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned UNITS = KB * Z / ROWS;
  localparam int unsigned COUNT_W = $clog2(SYMBOLS + 1);
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned LEVELS = 3;
  localparam int unsigned BLOCK = 8;
  localparam int unsigned BLOCKS = WORD_SYMBOLS / BLOCK;
  localparam int unsigned INNER_W = $clog2(BLOCK);
  localparam int unsigned PREFIX_W = $clog2(WORD_SYMBOLS + 1);
  localparam int unsigned TOUCH_W = 1 + LAYER_W + SHIFT_W;
  localparam int unsigned ROTATORS = STEP_COLUMNS * DV;

  typedef logic [NB-1:0][DV-1:0][TOUCH_W-1:0] touch_table_t;
  typedef logic [WORD_SYMBOLS-1:0][LEVEL_W-1:0] level_word_t;

  typedef enum logic [LEVEL_W-1:0] {
    LEVEL_NONE     = 2'd0,
    LEVEL_ASPERITY = 2'd1,
    LEVEL_TWO      = 2'd2,
    LEVEL_THREE    = 2'd3
  } level_e;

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
        if (layer_valid(1'b0, layer, entry)) begin
          int unsigned column;
          column = layer_col(1'b0, layer, entry);
          table_bits[column][count[column]] = {
            1'b1, LAYER_W'(layer), SHIFT_W'(layer_shift(1'b0, layer, entry))
          };
          count[column]++;
        end
      end
    end
    return table_bits;
  endfunction

  localparam touch_table_t TOUCH = touch_table();

  typedef logic [PREFIX_W-1:0] count_t;
  typedef logic [BLOCKS-1:0][PREFIX_W-1:0] block_counts_t;

  // Count the set bits of a word with a tree of adders
  function automatic count_t count_word(logic [WORD_SYMBOLS-1:0] bits);
    count_t partial[WORD_SYMBOLS];
    for (int unsigned index = 0; index < WORD_SYMBOLS; index++) begin
      partial[index] = count_t'(bits[index]);
    end
    for (int unsigned width = WORD_SYMBOLS / 2; width >= 1; width /= 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    return partial[0];
  endfunction

  // Sum the blocks before each block in log2(BLOCKS) adder levels
  function automatic block_counts_t block_bases(block_counts_t counts);
    block_counts_t inclusive;
    block_counts_t bases;
    inclusive = counts;
    for (int unsigned distance = 1; distance < BLOCKS; distance *= 2) begin
      block_counts_t previous;
      previous = inclusive;
      for (int unsigned block = distance; block < BLOCKS; block++) begin
        inclusive[block] = previous[block] + previous[block-distance];
      end
    end
    bases[0] = '0;
    for (int unsigned block = 1; block < BLOCKS; block++) begin
      bases[block] = inclusive[block-1];
    end
    return bases;
  endfunction

  // Note the asperity symbols of every first-touch answer
  jh_index_t               answer_unit_q[2];
  logic      [  UNITS-1:0] unit_match;
  logic      [SYMBOLS-1:0] asperity_hit;
  logic      [SYMBOLS-1:0] asperity_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      answer_unit_q[0] <= read_column_i;
    end
    answer_unit_q[1] <= answer_unit_q[0];
  end

  always_comb begin
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      unit_match[unit] = read_valid_i && answer_unit_q[1] == jh_index_t'(unit);
    end
    for (int unsigned symbol = 0; symbol < SYMBOLS; symbol++) begin
      logic hit;
      hit = 1'b0;
      for (int unsigned offset = 0; offset < SYM_W; offset++) begin
        hit = hit | (unit_match[(symbol*SYM_W+offset)/ROWS] &
                     asperity_i[(symbol*SYM_W+offset)%ROWS]);
      end
      asperity_hit[symbol] = hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asperity_q <= '0;
    end else if (clear_i) begin
      asperity_q <= '0;
    end else begin
      asperity_q <= asperity_q | asperity_hit;
    end
  end

  // Limits of the pass
  logic [RS_PARITY_W-1:0] parity;
  logic [RS_PARITY_W-1:0] parity_limit;
  logic [RS_PARITY_W-1:0] cap;
  logic [    COUNT_W-1:0] codeword_symbols;

  always_comb begin
    parity = parity_i;
    parity_limit = (parity >= RS_PARITY_W'(2)) ? parity - RS_PARITY_W'(2) : '0;
    cap = (cap_i < parity_limit) ? cap_i : parity_limit;
    codeword_symbols = COUNT_W'(RS_K) + COUNT_W'(parity);
  end

  // Walk the info columns two at a time
  logic                   scan_q;
  logic [     STEP_W-1:0] step_q;
  logic [WORD_SLOT_W-1:0] step_slot_q;
  logic [     WORD_W-1:0] step_word_q;
  logic                   converged_seen_q;
  logic                   converged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q           <= 1'b0;
      step_q           <= '0;
      step_slot_q      <= '0;
      step_word_q      <= '0;
      converged_seen_q <= 1'b0;
      converged_q      <= 1'b0;
    end else if (flush_i) begin
      scan_q           <= 1'b0;
      step_q           <= '0;
      converged_seen_q <= 1'b0;
    end else begin
      if (start_i) begin
        scan_q <= 1'b1;
        step_q <= '0;
        step_slot_q <= '0;
        step_word_q <= '0;
        converged_seen_q <= 1'b0;
      end else if (scan_q) begin
        step_q <= step_q + 1'b1;
        if (step_slot_q == WORD_SLOT_W'(WORD_STEPS - 1)) begin
          step_slot_q <= '0;
          step_word_q <= step_word_q + 1'b1;
        end else begin
          step_slot_q <= step_slot_q + 1'b1;
        end
        if (step_q == STEP_W'(STEPS - 1)) begin
          scan_q <= 1'b0;
        end
      end
      if (converged_valid_i) begin
        converged_seen_q <= 1'b1;
        converged_q <= converged_i;
      end
    end
  end

  // Pick the syndrome rows of each touch
  logic [ROTATORS-1:0]                  touch_valid_q;
  logic [ROTATORS-1:0][          Z-1:0] touch_row_q;
  logic [ROTATORS-1:0][    SHIFT_W-1:0] touch_shift_q;
  logic [         2:0]                  scan_valid_q;
  logic [         2:0][WORD_SLOT_W-1:0] scan_slot_q;
  logic [         2:0][     WORD_W-1:0] scan_word_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned column = 0; column < STEP_COLUMNS; column++) begin
      for (int unsigned touch = 0; touch < DV; touch++) begin
        logic               valid;
        logic [LAYER_W-1:0] layer;
        logic [SHIFT_W-1:0] shift;
        {valid, layer, shift} = TOUCH[int'(step_q)*STEP_COLUMNS+column][touch];
        touch_valid_q[column*DV+touch] <= valid;
        touch_row_q[column*DV+touch]   <= syndrome_i[layer];
        // Bit z meets row (z - s) mod Z, which is a rotation by Z - s
        touch_shift_q[column*DV+touch] <= SHIFT_W'(Z - int'(shift));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q <= '0;
      scan_slot_q  <= '0;
      scan_word_q  <= '0;
    end else if (flush_i) begin
      scan_valid_q <= '0;
    end else begin
      scan_valid_q <= {scan_valid_q[1:0], scan_q};
      scan_slot_q  <= {scan_slot_q[1:0], step_slot_q};
      scan_word_q  <= {scan_word_q[1:0], step_word_q};
    end
  end

  // Rotate each row into column order
  logic [ROTATORS-1:0][Z-1:0] column_check;
  logic [ROTATORS-1:0]        touch_valid_pipe_q[2];

  for (genvar rotator = 0; rotator < ROTATORS; rotator++) begin : g_rotate
    logic [Z-1:0][0:0] rotated;

    jh_ldpc_rotate #(
        .LANES(Z),
        .WIDTH(1)
    ) u_rotate (
        .clk_i  (clk_i),
        .shift_i(touch_shift_q[rotator]),
        .data_i (touch_row_q[rotator]),
        .data_o (rotated)
    );

    assign column_check[rotator] = rotated;
  end

  always_ff @(posedge clk_i) begin
    touch_valid_pipe_q[0] <= touch_valid_q;
    touch_valid_pipe_q[1] <= touch_valid_pipe_q[0];
  end

  // Count each bit's unsatisfied checks and gather a word of columns
  logic [  WORD_BITS-1:0] three_q;
  logic [  WORD_BITS-1:0] two_q;
  logic                   gathered_q;
  logic [     WORD_W-1:0] gathered_word_q;
  logic [WORD_SLOT_W-1:0] slot;

  assign slot = scan_slot_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gathered_q      <= 1'b0;
      gathered_word_q <= '0;
    end else if (flush_i) begin
      gathered_q <= 1'b0;
    end else begin
      gathered_q      <= scan_valid_q[2] && slot == WORD_SLOT_W'(WORD_STEPS - 1);
      gathered_word_q <= scan_word_q[2];
    end
  end

  logic [STEP_COLUMNS*Z-1:0] three_step;
  logic [STEP_COLUMNS*Z-1:0] two_step;

  always_comb begin
    for (int unsigned column = 0; column < STEP_COLUMNS; column++) begin
      for (int unsigned lane = 0; lane < Z; lane++) begin
        logic [DV-1:0] hits;
        for (int unsigned touch = 0; touch < DV; touch++) begin
          hits[touch] = touch_valid_pipe_q[1][column*DV+touch] &
              column_check[column*DV+touch][lane];
        end
        three_step[column*Z+lane] = &hits;
        two_step[column*Z+lane]   = (hits[0] & hits[1]) | (hits[0] & hits[2]) | (hits[1] & hits[2]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned word_slot = 0; word_slot < WORD_STEPS; word_slot++) begin
      if (scan_valid_q[2] && slot == WORD_SLOT_W'(word_slot)) begin
        three_q[word_slot*STEP_COLUMNS*Z+:STEP_COLUMNS*Z] <= three_step;
        two_q[word_slot*STEP_COLUMNS*Z+:STEP_COLUMNS*Z]   <= two_step;
      end
    end
  end

  // Rank each symbol of the gathered word
  level_word_t               level_d;
  level_word_t               level_q;
  logic                      level_valid_q;
  logic        [ WORD_W-1:0] level_word_q;
  logic        [COUNT_W-1:0] word_base;

  assign word_base = COUNT_W'(gathered_word_q) << $clog2(WORD_SYMBOLS);

  always_comb begin
    for (int unsigned symbol = 0; symbol < WORD_SYMBOLS; symbol++) begin
      logic three;
      logic two;
      logic asperity;
      logic in_codeword;
      three = |three_q[symbol*SYM_W+:SYM_W];
      two = |two_q[symbol*SYM_W+:SYM_W];
      asperity = asperity_q[int'(gathered_word_q)*WORD_SYMBOLS+symbol];
      in_codeword = (word_base + COUNT_W'(symbol)) < codeword_symbols;
      level_d[symbol] = LEVEL_NONE;
      if (in_codeword) begin
        if (policy_i[0] && three) begin
          level_d[symbol] = LEVEL_THREE;
        end else if (policy_i[0] && two) begin
          level_d[symbol] = LEVEL_TWO;
        end else if (policy_i[1] && asperity) begin
          level_d[symbol] = LEVEL_ASPERITY;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_valid_q <= 1'b0;
      level_word_q  <= '0;
    end else if (flush_i) begin
      level_valid_q <= 1'b0;
    end else begin
      level_valid_q <= gathered_q;
      level_word_q  <= gathered_word_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gathered_q) begin
      level_q <= level_d;
    end
  end

  // Count the candidates of each level
  logic                          tally_valid_q;
  logic                          tally_last_q;
  logic [LEVELS:1][PREFIX_W-1:0] tally_q;
  logic [LEVELS:1][ COUNT_W-1:0] total_q;
  logic                          total_done_q;

  always_ff @(posedge clk_i) begin
    if (level_valid_q) begin
      for (int unsigned level = 1; level <= LEVELS; level++) begin
        logic [WORD_SYMBOLS-1:0] match;
        for (int unsigned symbol = 0; symbol < WORD_SYMBOLS; symbol++) begin
          match[symbol] = level_q[symbol] == LEVEL_W'(level);
        end
        tally_q[level] <= count_word(match);
      end
    end
  end

  // Keep the level words until the second scan reads them back
  logic                     ram_enable;
  logic                     ram_write;
  logic        [WORD_W-1:0] ram_address;
  level_word_t              ram_read_data;
  logic                     select_q;
  logic        [WORD_W-1:0] select_word_q;

  always_comb begin
    ram_enable  = level_valid_q || select_q;
    ram_write   = level_valid_q;
    ram_address = level_valid_q ? level_word_q : select_word_q;
  end

  jh_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WORD_SYMBOLS * LEVEL_W)
  ) u_levels (
      .clk_i       (clk_i),
      .enable_i    (ram_enable),
      .write_i     (ram_write),
      .address_i   (ram_address),
      .write_data_i(level_q),
      .read_data_o (ram_read_data)
  );

  // Add up the tallies and find the level at which the cap falls
  logic [    LEVEL_W-1:0] threshold_q;
  logic [RS_PARITY_W-1:0] quota_q;
  logic                   threshold_valid_q;
  logic [    COUNT_W-1:0] limit;
  logic [    COUNT_W-1:0] above_two;
  logic [    COUNT_W-1:0] above_one;
  logic                   quota_step;
  logic [RS_PARITY_W-1:0] quota_next;

  assign limit = converged_q ? '0 : COUNT_W'(cap);
  assign above_two = total_q[3] + total_q[2];
  assign above_one = above_two + total_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_valid_q     <= 1'b0;
      tally_last_q      <= 1'b0;
      total_q           <= '0;
      total_done_q      <= 1'b0;
      threshold_valid_q <= 1'b0;
      threshold_q       <= '0;
      quota_q           <= '0;
    end else if (flush_i) begin
      tally_valid_q     <= 1'b0;
      tally_last_q      <= 1'b0;
      total_done_q      <= 1'b0;
      threshold_valid_q <= 1'b0;
    end else begin
      tally_valid_q     <= level_valid_q;
      tally_last_q      <= level_valid_q && level_word_q == WORD_W'(WORDS - 1);
      total_done_q      <= tally_valid_q && tally_last_q;
      threshold_valid_q <= total_done_q;
      if (start_i) begin
        total_q <= '0;
      end else if (tally_valid_q) begin
        for (int unsigned level = 1; level <= LEVELS; level++) begin
          total_q[level] <= total_q[level] + COUNT_W'(tally_q[level]);
        end
      end
      if (total_done_q) begin
        if (total_q[3] >= limit) begin
          threshold_q <= LEVEL_THREE;
          quota_q     <= RS_PARITY_W'(limit);
        end else if (above_two >= limit) begin
          threshold_q <= LEVEL_TWO;
          quota_q     <= RS_PARITY_W'(limit - total_q[3]);
        end else if (above_one >= limit) begin
          threshold_q <= LEVEL_ASPERITY;
          quota_q     <= RS_PARITY_W'(limit - above_two);
        end else begin
          threshold_q <= LEVEL_NONE;
          quota_q     <= '0;
        end
      end else if (quota_step) begin
        quota_q <= quota_next;
      end
    end
  end

  // Read the level words back in symbol order
  logic [2:0]             pick_valid_q;
  logic [2:0][WORD_W-1:0] pick_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q      <= 1'b0;
      select_word_q <= '0;
      pick_valid_q  <= '0;
      pick_word_q   <= '0;
    end else if (flush_i) begin
      select_q      <= 1'b0;
      select_word_q <= '0;
      pick_valid_q  <= '0;
    end else begin
      if (threshold_valid_q) begin
        select_q      <= 1'b1;
        select_word_q <= '0;
      end else if (select_q) begin
        select_word_q <= select_word_q + 1'b1;
        if (select_word_q == WORD_W'(WORDS - 1)) begin
          select_q <= 1'b0;
        end
      end
      pick_valid_q <= {pick_valid_q[1:0], select_q};
      pick_word_q  <= {pick_word_q[1:0], select_word_q};
    end
  end

  // Split the candidates at the threshold into blocks and rank inside each
  logic          [WORD_SYMBOLS-1:0]              above_q;
  logic          [WORD_SYMBOLS-1:0]              at_q;
  logic          [WORD_SYMBOLS-1:0][INNER_W-1:0] inner_q;
  block_counts_t                                 block_count_q;

  always_ff @(posedge clk_i) begin
    if (pick_valid_q[0]) begin
      for (int unsigned block = 0; block < BLOCKS; block++) begin
        logic [INNER_W:0] count;
        count = '0;
        for (int unsigned offset = 0; offset < BLOCK; offset++) begin
          logic [LEVEL_W-1:0] level;
          logic               at;
          level = ram_read_data[block*BLOCK+offset];
          at = level == threshold_q && threshold_q != LEVEL_NONE;
          above_q[block*BLOCK+offset] <= level > threshold_q;
          at_q[block*BLOCK+offset] <= at;
          inner_q[block*BLOCK+offset] <= INNER_W'(count);
          count = count + (INNER_W + 1)'(at);
        end
        block_count_q[block] <= PREFIX_W'(count);
      end
    end
  end

  // Rank each block among the blocks before it
  logic [WORD_SYMBOLS-1:0]               above_b_q;
  logic [WORD_SYMBOLS-1:0]               at_b_q;
  logic [WORD_SYMBOLS-1:0][ INNER_W-1:0] inner_b_q;
  logic [      BLOCKS-1:0][PREFIX_W-1:0] block_base_q;
  logic [    PREFIX_W-1:0]               word_count_q;

  always_ff @(posedge clk_i) begin
    if (pick_valid_q[1]) begin
      block_base_q <= block_bases(block_count_q);
      word_count_q <= block_bases(block_count_q) [BLOCKS-1] + block_count_q[BLOCKS-1];
      above_b_q    <= above_q;
      at_b_q       <= at_q;
      inner_b_q    <= inner_q;
    end
  end

  // Flag the candidates above the threshold and the first ones at it
  logic [WORD_SYMBOLS-1:0] flags;
  logic [WORD_SYMBOLS-1:0] even_flags_q;

  always_comb begin
    for (int unsigned symbol = 0; symbol < WORD_SYMBOLS; symbol++) begin
      logic [PREFIX_W:0] rank;
      rank = (PREFIX_W + 1)'(block_base_q[symbol/BLOCK]) + (PREFIX_W + 1)'(inner_b_q[symbol]);
      flags[symbol] = above_b_q[symbol] || (at_b_q[symbol] && rank < (PREFIX_W + 1)'(quota_q));
    end
    quota_step = pick_valid_q[2];
    quota_next = (PREFIX_W'(quota_q) > word_count_q) ? quota_q - RS_PARITY_W'(word_count_q) : '0;
  end

  // Write two map words a clock, after the info groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_flags_q  <= '0;
      write_o       <= 1'b0;
      write_index_o <= '0;
      write_word_o  <= '0;
      done_o        <= 1'b0;
    end else if (flush_i) begin
      write_o <= 1'b0;
      done_o  <= 1'b0;
    end else begin
      write_o <= 1'b0;
      done_o  <= 1'b0;
      if (pick_valid_q[2]) begin
        if (!pick_word_q[2][0]) begin
          even_flags_q <= flags;
        end else begin
          write_o       <= 1'b1;
          write_index_o <= jh_index_t'(KB) + jh_index_t'(pick_word_q[2][WORD_W-1:1]);
          write_word_o  <= {flags, even_flags_q};
          done_o        <= pick_word_q[2] == WORD_W'(WORDS - 1);
        end
      end
    end
  end

  // Check the geometry and the order of the steps
  if (WORD_COLUMNS % STEP_COLUMNS != 0 || WORDS % 2 != 0 || KB % STEP_COLUMNS != 0 ||
      WORD_BITS % Z != 0 || Z % ROWS != 0) begin : g_shape_error
    $error("erasure map: the symbol words do not tile the info columns");
  end

  `JH_ASSERT(erase_parity_legal, clk_i, rst_ni,
             start_i |-> !parity_i[0] && (parity_i <= RS_PARITY_W'(RS_PARITY_MAX)))
  `JH_ASSERT_NEVER(erase_restart, clk_i, rst_ni, start_i && (scan_q || select_q))
  `JH_ASSERT_NEVER(erase_verdict_late, clk_i, rst_ni, total_done_q && !converged_seen_q)
  `JH_ASSERT_NEVER(erase_ram_overlap, clk_i, rst_ni, level_valid_q && select_q)

endmodule
