// Sector buffer set-up

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Port signals
  logic fe_store;
  jh_slot_t fe_slot;
  logic rd_start;
  logic rd_fragment;
  jh_index_t split_bit;
  logic hard_store;
  jh_slot_t hard_slot;
  logic hard_first;
  logic sync_valid;
  jh_sync_t sync;
  jh_pset_t psets[PSETS];
  logic window_start;
  logic sample_valid;
  jh_eq_t [L-1:0] sample;
  logic asperity;
  logic hard_valid;
  logic [L-1:0] hard_bits;
  logic siso_start;
  logic siso_read;
  jh_index_t siso_read_position;
  logic siso_read_valid;
  logic [S-1:0][SUM_W-1:0] siso_sample;
  logic [S-1:0][READ_COUNT_W-1:0] siso_count;
  logic [S-1:0] siso_asperity;
  logic [S-1:0] siso_hard;
  logic [S-1:0][LS_W-1:0] siso_prior;
  logic siso_write;
  jh_index_t siso_write_position;
  logic [S-1:0] siso_write_hard;
  logic [S-1:0][LS_W-1:0] siso_write_extrinsic;
  logic dec_read;
  jh_index_t dec_read_column;
  logic dec_read_valid;
  logic [R-1:0][LS_W-1:0] dec_extrinsic;
  logic [R-1:0][LD_W-1:0] dec_message_sum;
  logic [R-1:0] dec_asperity;
  logic dec_write;
  jh_index_t dec_write_column;
  logic [R-1:0][LD_W-1:0] dec_write_message_sum;
  logic [EVENTS-1:0] events;
  logic rs_read_valid;
  logic [2*DATA_W-1:0] rs_read_data;
  logic [2*DATA_W-1:0] rs_read_erase;
  logic rs_read_error;
  logic rs_read_corrected;
  logic combine_valid;
  jh_slot_t combine_source;
  jh_slot_t combine_target;
  logic combine_done;
  logic [slots(BUILD)-1:0] slot_corrected;
  logic [CONTEXTS-1:0] context_corrected;

  jh_sbuf #(
      .BUILD(BUILD)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .flush_i                (1'b0),
      .fe_store_i             (fe_store),
      .fe_slot_i              (fe_slot),
      .fe_entry_i             ('0),
      .rd_start_i             (rd_start),
      .rd_fragment_i          (rd_fragment),
      .split_bit_i            (split_bit),
      .sync_valid_i           (sync_valid),
      .sync_i                 (sync),
      .psets_i                (psets),
      .fe_pset_i              (jh_pset_id_t'(PSET)),
      .window_start_i         (window_start),
      .sample_valid_i         (sample_valid),
      .sample_i               (sample),
      .asperity_i             (asperity),
      .hard_valid_i           (hard_valid),
      .hard_first_i           (hard_first),
      .hard_bits_i            (hard_bits),
      .info_valid_i           (1'b0),
      .info_first_i           (1'b0),
      .info_index_i           ('0),
      .info_word_i            ('0),
      .hard_store_i           (hard_store),
      .hard_slot_i            (hard_slot),
      .info_store_i           (1'b0),
      .info_entry_i           ('0),
      .siso_start_i           (siso_start),
      .siso_first_i           (1'b0),
      .dec_start_i            (1'b0),
      .dec_first_i            (1'b0),
      .siso_read_i            (siso_read),
      .siso_slot_i            (jh_slot_t'(SLOT)),
      .siso_context_i         (jh_ctx_t'(CONTEXT)),
      .siso_read_position_i   (siso_read_position),
      .siso_read_valid_o      (siso_read_valid),
      .siso_sample_o          (siso_sample),
      .siso_count_o           (siso_count),
      .siso_asperity_o        (siso_asperity),
      .siso_hard_o            (siso_hard),
      .siso_prior_o           (siso_prior),
      .siso_write_i           (siso_write),
      .siso_write_position_i  (siso_write_position),
      .siso_write_hard_i      (siso_write_hard),
      .siso_write_extrinsic_i (siso_write_extrinsic),
      .dec_read_i             (dec_read),
      .dec_ls_read_i          (1'b0),
      .dec_context_i          (jh_ctx_t'(CONTEXT)),
      .dec_read_column_i      (dec_read_column),
      .dec_read_valid_o       (dec_read_valid),
      .dec_extrinsic_o        (dec_extrinsic),
      .dec_message_sum_o      (dec_message_sum),
      .dec_asperity_o         (dec_asperity),
      .dec_write_i            (dec_write),
      .dec_write_column_i     (dec_write_column),
      .dec_write_message_sum_i(dec_write_message_sum),
      .dec_entry_write_i      (1'b0),
      .dec_entry_i            ('0),
      .dec_entry_index_i      ('0),
      .dec_entry_word_i       ('0),
      .rs_read_i              (1'b0),
      .rs_entry_i             ('0),
      .rs_read_index_i        ('0),
      .rs_read_valid_o        (rs_read_valid),
      .rs_read_data_o         (rs_read_data),
      .rs_read_erase_o        (rs_read_erase),
      .rs_read_error_o        (rs_read_error),
      .rs_read_corrected_o    (rs_read_corrected),
      .combine_valid_i        (combine_valid),
      .combine_source_i       (combine_source),
      .combine_target_i       (combine_target),
      .combine_done_o         (combine_done),
      .slot_corrected_o       (slot_corrected),
      .context_corrected_o    (context_corrected),
      .events_o               (events)
  );

  int passed = 0;
  int failed = 0;

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%s] FAIL %s", TB_NAME, message);
    end
  endtask

  // Release the reset over three clocks
  task automatic release_reset();
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  // Watchdog
  initial begin
    #(64'd10 * 64'(WATCHDOG_CLOCKS));
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end
