// RS decoder field arithmetic and types

package jh_rsdec_gf_pkg;
  import jh_pkg::*;

  // Field and code sizes
  localparam int unsigned GF_W = SYM_W;
  localparam logic [GF_W:0] GF_POLY = 13'h1053;
  localparam int unsigned GF_ORDER = (1 << GF_W) - 1;
  localparam int unsigned SYN_MAX = RS_PARITY_MAX;
  localparam int unsigned LOC_LEN = RS_PARITY_MAX + 1;
  localparam int unsigned POS_W = 12;

  // Entry address map
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned DATA_WORDS_MAX = INFO_BITS / WORD_W;
  localparam int unsigned ERASE_BASE = DATA_WORDS_MAX;

  // Syndrome chunks of 16 symbols, two chunks per three entry words
  localparam int unsigned CHUNK_SYMS = 16;
  localparam int unsigned CHUNK_W = CHUNK_SYMS * GF_W;

  // Codeword buffer of 256-bit words, three banks
  localparam int unsigned LINE_W = 2 * WORD_W;
  localparam int unsigned UNITS_PER_LINE = LINE_W / MOD_WORD_W;
  localparam int unsigned LINES_USED = (MOD_WORDS + SUPERBLOCKS + UNITS_PER_LINE - 1) /
      UNITS_PER_LINE;
  localparam int unsigned BANK_LINES = DATA_WORDS_MAX / 2;
  localparam int unsigned BANKS = 3;
  localparam int unsigned BUF_LINES = BANKS * BANK_LINES;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_LINES);
  localparam int unsigned BANK_W = 2;

  // Chien search from the longest codeword down
  localparam int unsigned CHIEN_TOP = RS_N_MAX - 1;

  // Error list shared by two sectors
  localparam int unsigned LIST_DEPTH = 2 * RS_PARITY_MAX;
  localparam int unsigned LIST_PTR_W = $clog2(LIST_DEPTH);

  // Read stream
  localparam int unsigned BEATS_PER_SUPERBLOCK = SUPERBLOCK_WORDS * MOD_WORD_W / DATA_W;
  localparam int unsigned UNITS_PER_BEAT = DATA_W / MOD_WORD_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h04C11DB7;

  typedef logic [GF_W-1:0] gf_t;

  typedef struct packed {
    logic [POS_W-1:0] position;
    gf_t              value;
  } jh_rs_fix_t;

  // Sector handed to the read stream
  typedef struct packed {
    jh_status_t             status;
    logic                   stored;
    logic                   check_crc;
    logic [BANK_W-1:0]      bank;
    logic [RS_PARITY_W-1:0] fix_count;
  } jh_rs_sector_t;

  // Multiply in GF(2^12)
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [2*GF_W-2:0] product;
    product = '0;
    for (int unsigned i = 0; i < GF_W; i++) begin
      if (b[i]) begin
        product ^= (2 * GF_W - 1)'(a) << i;
      end
    end
    for (int unsigned i = 2 * GF_W - 2; i >= GF_W; i--) begin
      if (product[i]) begin
        product ^= (2 * GF_W - 1)'(GF_POLY) << (i - GF_W);
      end
    end
    return product[GF_W-1:0];
  endfunction

  // Powers of alpha, for constant tables only
  typedef logic [GF_ORDER-1:0][GF_W-1:0] gf_power_table_t;

  function automatic gf_power_table_t gf_power_table();
    gf_power_table_t table_value;
    gf_t value;
    value = gf_t'(1);
    for (int unsigned i = 0; i < GF_ORDER; i++) begin
      table_value[i] = value;
      value = gf_mul(value, gf_t'(2));
    end
    return table_value;
  endfunction

  localparam gf_power_table_t ALPHA = gf_power_table();

  // Alpha to any integer power
  function automatic gf_t gf_alpha(int power);
    int reduced;
    reduced = power % int'(GF_ORDER);
    if (reduced < 0) begin
      reduced += int'(GF_ORDER);
    end
    return ALPHA[reduced];
  endfunction

  // Reverse a symbol taken from the bit stream, first bit is the MSB
  function automatic gf_t symbol_from_stream(logic [GF_W-1:0] bits);
    gf_t value;
    for (int unsigned i = 0; i < GF_W; i++) begin
      value[GF_W-1-i] = bits[i];
    end
    return value;
  endfunction

  // Advance the CRC over 64 bits, stream bit 0 first
  function automatic logic [CRC_W-1:0] crc_update(logic [CRC_W-1:0] crc, logic [DATA_W-1:0] bits);
    logic [CRC_W-1:0] value;
    logic feedback;
    value = crc;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      feedback = value[CRC_W-1] ^ bits[i];
      value = {value[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return value;
  endfunction

endpackage
