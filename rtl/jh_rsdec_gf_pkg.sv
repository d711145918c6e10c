// RS decoder field arithmetic and types

package jh_rsdec_gf_pkg;
  import jh_pkg::*;

  // Field and code sizes
  localparam int unsigned GF_W = SYM_W;
  localparam logic [GF_W:0] GF_POLY = 13'h1053;
  localparam int unsigned GF_ORDER = (1 << GF_W) - 1;
  localparam int unsigned SYN_MAX = RS_PARITY_MAX;
  localparam int unsigned LOC_LEN = RS_PARITY_MAX + 1;

  // Entry address map
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned DATA_WORDS_MAX = INFO_BITS / WORD_W;
  localparam int unsigned ERASE_BASE = DATA_WORDS_MAX;
  localparam int unsigned WORD_COUNT_W = 9;

  // Syndrome chunks, three entry words give chunks of 10, 11 and 11 symbols
  localparam int unsigned CHUNK_SLOTS = 11;
  localparam int unsigned CHUNK_W = CHUNK_SLOTS * GF_W;

  // Every entry holds whole symbols up to this count, and the search frame
  // puts the first symbol of the longest codeword at alpha^0
  localparam int unsigned FRAME_SYMS = INFO_BITS / GF_W;
  localparam int unsigned FRAME_TOP = FRAME_SYMS - 1;
  localparam int unsigned FRAME_W = 12;
  localparam int unsigned OFFSET_W = 7;

  // Codeword buffer of 256-bit lines, three banks
  localparam int unsigned LINE_W = 2 * WORD_W;
  localparam int unsigned LINE_SHIFT = $clog2(LINE_W);
  localparam int unsigned UNITS_PER_LINE = LINE_W / MOD_WORD_W;
  localparam int unsigned LINES_USED = (MOD_WORDS + SUPERBLOCKS + UNITS_PER_LINE - 1) /
      UNITS_PER_LINE;
  localparam int unsigned LINE_COUNT_W = 8;
  localparam int unsigned BANK_LINES = DATA_WORDS_MAX / 2;
  localparam int unsigned BANKS = 3;
  localparam int unsigned BUF_LINES = BANKS * BANK_LINES;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_LINES);
  localparam int unsigned BANK_W = 2;

  // Correction list shared by two sectors, up to 63 corrections and an end
  // marker each
  localparam int unsigned LIST_DEPTH = 2 * RS_PARITY_MAX;
  localparam int unsigned LIST_PTR_W = $clog2(LIST_DEPTH);
  localparam int unsigned LIST_SECTOR = RS_PARITY_MAX;

  // Clocks from a Chien root to its correction
  localparam int unsigned FORNEY_STAGES = 8;

  // Read stream
  localparam int unsigned BEATS_PER_SUPERBLOCK = SUPERBLOCK_WORDS * MOD_WORD_W / DATA_W;
  localparam int unsigned UNITS_PER_BEAT = DATA_W / MOD_WORD_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h04C11DB7;

  typedef logic [GF_W-1:0] gf_t;

  // Column b of a linear map is the image of input bit b
  typedef logic [GF_W-1:0][GF_W-1:0] gf_matrix_t;

  // Correction in stream bits, or the end marker of a sector
  typedef struct packed {
    logic                    marker;
    logic [LINE_COUNT_W-1:0] line;
    logic [LINE_SHIFT-1:0]   offset;
    gf_t                     value;
  } jh_rs_fix_t;

  // RS result of one sector
  typedef struct packed {
    logic                   fail;
    logic [5:0]             errors;
    logic [RS_PARITY_W-1:0] erasures;
  } jh_rs_result_t;

  // Sector handed to the read stream
  typedef struct packed {
    jh_status_t        status;
    logic              stored;
    logic              searched;
    logic              pending;
    logic [BANK_W-1:0] bank;
  } jh_rs_sector_t;

  // Multiply by alpha
  function automatic gf_t gf_xtime(gf_t value);
    return {value[GF_W-2:0], 1'b0} ^ (value[GF_W-1] ? GF_POLY[GF_W-1:0] : '0);
  endfunction

  // Product bits 12 to 22 folded back into the field
  typedef logic [GF_W-2:0][GF_W-1:0] gf_fold_t;

  function automatic gf_fold_t gf_fold_table();
    gf_fold_t value;
    gf_t power;
    power = GF_POLY[GF_W-1:0];
    for (int unsigned k = 0; k < GF_W - 1; k++) begin
      value[k] = power;
      power = gf_xtime(power);
    end
    return value;
  endfunction

  localparam gf_fold_t GF_FOLD = gf_fold_table();

  // Carry-less products, split twice by Karatsuba to save partial products
  function automatic logic [4:0] clmul3(logic [2:0] a, logic [2:0] b);
    logic [4:0] product;
    product = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      product ^= 5'(a & {3{b[i]}}) << i;
    end
    return product;
  endfunction

  function automatic logic [10:0] clmul6(logic [5:0] a, logic [5:0] b);
    logic [4:0] low;
    logic [4:0] high;
    logic [4:0] middle;
    low    = clmul3(a[2:0], b[2:0]);
    high   = clmul3(a[5:3], b[5:3]);
    middle = clmul3(a[2:0] ^ a[5:3], b[2:0] ^ b[5:3]) ^ low ^ high;
    return 11'(low) ^ (11'(middle) << 3) ^ (11'(high) << 6);
  endfunction

  // General multiply, Karatsuba product and fixed fold
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [10:0] low;
    logic [10:0] high;
    logic [10:0] middle;
    logic [2*GF_W-2:0] product;
    gf_t result;
    low = clmul6(a[5:0], b[5:0]);
    high = clmul6(a[11:6], b[11:6]);
    middle = clmul6(a[5:0] ^ a[11:6], b[5:0] ^ b[11:6]) ^ low ^ high;
    product = (2 * GF_W - 1)'(low) ^ ((2 * GF_W - 1)'(middle) << 6) ^ ((2 * GF_W - 1)'(high) << 12);
    result = product[GF_W-1:0];
    for (int unsigned k = 0; k < GF_W - 1; k++) begin
      result ^= GF_FOLD[k] & {GF_W{product[GF_W+k]}};
    end
    return result;
  endfunction

  // Index of alpha^power in the power table
  function automatic int unsigned power_index(int power);
    int reduced;
    reduced = power % int'(GF_ORDER);
    return (reduced < 0) ? int'(GF_ORDER) + reduced : reduced;
  endfunction

  // Linear map of a symbol
  function automatic gf_t gf_apply(gf_matrix_t matrix, gf_t value);
    gf_t result;
    result = '0;
    for (int unsigned b = 0; b < GF_W; b++) begin
      result ^= matrix[b] & {GF_W{value[b]}};
    end
    return result;
  endfunction

  // Multiply by a constant as a matrix
  function automatic gf_matrix_t gf_const_matrix(gf_t factor);
    gf_matrix_t matrix;
    gf_t column;
    column = factor;
    for (int unsigned b = 0; b < GF_W; b++) begin
      matrix[b] = column;
      column = {column[GF_W-2:0], 1'b0} ^ ({GF_W{column[GF_W-1]}} & GF_POLY[GF_W-1:0]);
    end
    return matrix;
  endfunction

  // Raise to 2^count as a matrix
  function automatic gf_matrix_t gf_square_matrix(int unsigned count);
    gf_matrix_t matrix;
    gf_t basis;
    gf_t column;
    basis = gf_t'(1);
    for (int unsigned b = 0; b < GF_W; b++) begin
      column = basis;
      for (int unsigned k = 0; k < count; k++) begin
        column = gf_mul(column, column);
      end
      matrix[b] = column;
      basis = gf_xtime(basis);
    end
    return matrix;
  endfunction

  // Symbols past the shortest codeword, and the offset of the first symbol
  // in the search frame, for each parity count
  function automatic int unsigned frame_offset(int unsigned parity);
    int unsigned length;
    int unsigned words;
    length = RS_K + parity;
    words  = (length * GF_W + WORD_W - 1) / WORD_W;
    return FRAME_SYMS - (words * WORD_W) / GF_W;
  endfunction

  typedef logic [RS_PARITY_MAX/2:0][OFFSET_W-1:0] offset_table_t;

  function automatic offset_table_t offset_table();
    offset_table_t value;
    for (int unsigned half = 0; half <= RS_PARITY_MAX / 2; half++) begin
      value[half] = OFFSET_W'(frame_offset(2 * half));
    end
    return value;
  endfunction

  localparam offset_table_t FRAME_OFFSET = offset_table();

  // Frame offset of a legal parity count, given as half the count
  function automatic logic [OFFSET_W-1:0] offset_of(logic [RS_PARITY_W-2:0] half_parity);
    logic [OFFSET_W-1:0] value;
    value = '0;
    for (int unsigned half = 0; half <= RS_PARITY_MAX / 2; half++) begin
      if (half_parity == (RS_PARITY_W - 1)'(half)) begin
        value = FRAME_OFFSET[half];
      end
    end
    return value;
  endfunction

  // Reverse a symbol taken from the bit stream, first bit is the MSB
  function automatic gf_t symbol_from_stream(logic [GF_W-1:0] bits);
    gf_t value;
    for (int unsigned i = 0; i < GF_W; i++) begin
      value[GF_W-1-i] = bits[i];
    end
    return value;
  endfunction

  // CRC over 64 bits as two matrices, stream bit 0 first
  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_state_matrix_t;
  typedef logic [CRC_W-1:0][DATA_W-1:0] crc_data_matrix_t;

  function automatic logic [CRC_W-1:0] crc_serial(logic [CRC_W-1:0] crc, logic [DATA_W-1:0] bits);
    logic [CRC_W-1:0] value;
    logic feedback;
    value = crc;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      feedback = value[CRC_W-1] ^ bits[i];
      value = {value[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return value;
  endfunction

  function automatic crc_state_matrix_t crc_state_matrix();
    crc_state_matrix_t matrix;
    logic [CRC_W-1:0] column;
    for (int unsigned b = 0; b < CRC_W; b++) begin
      column = crc_serial(CRC_W'(1) << b, '0);
      for (int unsigned r = 0; r < CRC_W; r++) begin
        matrix[r][b] = column[r];
      end
    end
    return matrix;
  endfunction

  function automatic crc_data_matrix_t crc_data_matrix();
    crc_data_matrix_t matrix;
    logic [CRC_W-1:0] column;
    for (int unsigned b = 0; b < DATA_W; b++) begin
      column = crc_serial('0, DATA_W'(1) << b);
      for (int unsigned r = 0; r < CRC_W; r++) begin
        matrix[r][b] = column[r];
      end
    end
    return matrix;
  endfunction

  localparam crc_state_matrix_t CRC_STATE = crc_state_matrix();
  localparam crc_data_matrix_t CRC_DATA = crc_data_matrix();

  // Advance the CRC over one beat
  function automatic logic [CRC_W-1:0] crc_update(logic [CRC_W-1:0] crc, logic [DATA_W-1:0] bits);
    logic [CRC_W-1:0] value;
    for (int unsigned r = 0; r < CRC_W; r++) begin
      value[r] = ^(crc & CRC_STATE[r]) ^ ^(bits & CRC_DATA[r]);
    end
    return value;
  endfunction

endpackage
