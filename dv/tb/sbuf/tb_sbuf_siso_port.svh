// SISO port testbench set-up

  `include "sbuf/tb_sbuf_dut.svh"

  // Merge port left idle
  assign combine_valid  = 1'b0;
  assign combine_source = '0;
  assign combine_target = '0;

  // Stimulus and expected values written by the pytest
  logic [31:0] config_words[CONFIG_WORDS];
  logic [L*EQ_W-1:0] fe_sample[MAX_STREAM];
  logic fe_asperity[MAX_STREAM];
  logic [L-1:0] fe_hard[MAX_STREAM];
  logic [R*LD_W-1:0] ld_column[COLUMNS];
  logic [S-1:0] write_hard[MAX_BLOCKS];
  logic [S*LS_W-1:0] write_ls[MAX_BLOCKS];
  logic [S*SUM_W-1:0] want_sample[MAX_BLOCKS];
  logic [S*READ_COUNT_W-1:0] want_count[MAX_BLOCKS];
  logic [S-1:0] want_asperity[MAX_BLOCKS];
  logic [S-1:0] want_hard[MAX_BLOCKS];
  logic [S*LS_W-1:0] want_prior[MAX_BLOCKS];
  logic [S-1:0] want_hard_back[MAX_BLOCKS];
  logic [R*LS_W-1:0] want_ls[COLUMNS];

  task automatic load_stimulus(input string cases);
    $readmemh({cases, "/config.hex"}, config_words);
    $readmemh({cases, "/fe_sample.hex"}, fe_sample);
    $readmemh({cases, "/fe_asperity.hex"}, fe_asperity);
    $readmemh({cases, "/fe_hard.hex"}, fe_hard);
    $readmemh({cases, "/ld.hex"}, ld_column);
    $readmemh({cases, "/write_hard.hex"}, write_hard);
    $readmemh({cases, "/write_ls.hex"}, write_ls);
    $readmemh({cases, "/want_sample.hex"}, want_sample);
    $readmemh({cases, "/want_count.hex"}, want_count);
    $readmemh({cases, "/want_asperity.hex"}, want_asperity);
    $readmemh({cases, "/want_hard.hex"}, want_hard);
    $readmemh({cases, "/want_prior.hex"}, want_prior);
    $readmemh({cases, "/want_hard_back.hex"}, want_hard_back);
    $readmemh({cases, "/want_ls.hex"}, want_ls);
  endtask

  // Idle ports and the sync fields of the set under test
  task automatic configure_sets();
    idle();
    for (int index = 0; index < int'(PSETS); index++) psets[index] = '0;
    psets[PSET].mark_len = MARK_LEN_W'(config_words[1]);
    psets[PSET].secondary_offset = jh_index_t'(config_words[2]);
    psets[PSET].mark_primary = 24'hA5C3F0;
    psets[PSET].mark_secondary = 24'h3C5A0F;
  endtask

  int mismatches = 0;

  // Report only the first few lane mismatches of a pass
  function automatic bit compare(input logic [1023:0] got, input logic [1023:0] want,
                                 input string what, input int block);
    if (got !== want) begin
      mismatches++;
      if (mismatches <= 8) begin
        $display("[%s] %s of block %0d: got %h want %h", TB_NAME, what, block, got,
                 want);
      end
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic idle();
    fe_store = 1'b0;
    fe_slot = jh_slot_t'(SLOT);
    rd_start = 1'b0;
    rd_fragment = 1'b0;
    split_bit = '0;
    hard_store = 1'b0;
    hard_slot = jh_slot_t'(SLOT);
    hard_first = 1'b0;
    sync_valid = 1'b0;
    sync = '0;
    window_start = 1'b0;
    sample_valid = 1'b0;
    sample = '0;
    asperity = 1'b0;
    hard_valid = 1'b0;
    hard_bits = '0;
    siso_start = 1'b0;
    siso_read = 1'b0;
    siso_read_position = '0;
    siso_write = 1'b0;
    siso_write_position = '0;
    siso_write_hard = '0;
    siso_write_extrinsic = '0;
    dec_read = 1'b0;
    dec_read_column = '0;
    dec_write = 1'b0;
    dec_write_column = '0;
    dec_write_message_sum = '0;
  endtask

  // Fill the context's L_d through the decoder port
  task automatic fill_ld();
    for (int column = 0; column < int'(COLUMNS); column++) begin
      dec_write <= 1'b1;
      dec_write_column <= jh_index_t'(column);
      dec_write_message_sum <= ld_column[column];
      @(negedge clk);
    end
    dec_write <= 1'b0;
    repeat (8) @(negedge clk);
  endtask
