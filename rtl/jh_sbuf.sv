// Sector buffer

module jh_sbuf
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD),
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned R = dec_rows(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Front-end writes
    input logic                   fe_store_i,
    input jh_slot_t               fe_slot_i,
    input jh_entry_t              fe_entry_i,
    input logic                   window_start_i,
    input logic                   sample_valid_i,
    input jh_eq_t    [     L-1:0] sample_i,
    input logic                   asperity_i,
    input logic                   hard_valid_i,
    input logic      [     L-1:0] hard_bits_i,
    input logic                   info_valid_i,
    input jh_index_t              info_index_i,
    input logic      [DATA_W-1:0] info_word_i,

    // SISO port, written order
    input  logic                                siso_read_i,
    input  jh_slot_t                            siso_slot_i,
    input  jh_ctx_t                             siso_context_i,
    input  jh_index_t                           siso_read_position_i,
    output logic                                siso_read_valid_o,
    output logic      [S-1:0][       SUM_W-1:0] siso_sample_o,
    output logic      [S-1:0][READ_COUNT_W-1:0] siso_count_o,
    output logic      [S-1:0]                   siso_asperity_o,
    output logic      [S-1:0]                   siso_hard_o,
    output logic      [S-1:0][        LS_W-1:0] siso_prior_o,
    input  logic                                siso_write_i,
    input  jh_index_t                           siso_write_position_i,
    input  logic      [S-1:0]                   siso_write_hard_i,
    input  logic      [S-1:0][        LS_W-1:0] siso_write_extrinsic_i,

    // Decoder port, codeword order by block column
    input  logic                             dec_read_i,
    input  jh_ctx_t                          dec_context_i,
    input  jh_index_t                        dec_read_column_i,
    output logic                             dec_read_valid_o,
    output logic      [     R-1:0][LS_W-1:0] dec_extrinsic_o,
    output logic      [     R-1:0][LD_W-1:0] dec_message_sum_o,
    input  logic                             dec_write_i,
    input  jh_index_t                        dec_write_column_i,
    input  logic      [     R-1:0][LD_W-1:0] dec_write_message_sum_i,
    input  logic                             dec_entry_write_i,
    input  jh_entry_t                        dec_entry_i,
    input  jh_index_t                        dec_entry_index_i,
    input  logic      [DATA_W-1:0]           dec_entry_word_i,
    input  logic                             dec_erase_write_i,
    input  jh_index_t                        dec_erase_index_i,
    input  logic      [DATA_W-1:0]           dec_erase_word_i,

    // RS decoder port
    input  logic                     rs_read_i,
    input  jh_entry_t                rs_entry_i,
    input  jh_index_t                rs_read_index_i,
    output logic                     rs_read_valid_o,
    output logic      [2*DATA_W-1:0] rs_read_data_o,
    output logic      [2*DATA_W-1:0] rs_read_erase_o,
    output logic                     rs_read_error_o,

    // Combining
    input  logic     combine_valid_i,
    input  jh_slot_t combine_source_i,
    input  jh_slot_t combine_target_i,
    output logic     combine_done_o,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  logic entry_corrected;
  logic entry_uncorrectable;
  logic llr_corrected;
  logic llr_uncorrectable;

  // Decision entries
  jh_sbuf_entry #(
      .BUILD(BUILD)
  ) u_entry (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fe_store_i       (fe_store_i),
      .fe_entry_i       (fe_entry_i),
      .info_valid_i     (info_valid_i),
      .info_index_i     (info_index_i),
      .info_word_i      (info_word_i),
      .dec_entry_write_i(dec_entry_write_i),
      .dec_entry_i      (dec_entry_i),
      .dec_entry_index_i(dec_entry_index_i),
      .dec_entry_word_i (dec_entry_word_i),
      .dec_erase_write_i(dec_erase_write_i),
      .dec_erase_index_i(dec_erase_index_i),
      .dec_erase_word_i (dec_erase_word_i),
      .rs_read_i        (rs_read_i),
      .rs_entry_i       (rs_entry_i),
      .rs_read_index_i  (rs_read_index_i),
      .rs_read_valid_o  (rs_read_valid_o),
      .rs_read_data_o   (rs_read_data_o),
      .rs_read_erase_o  (rs_read_erase_o),
      .rs_read_error_o  (rs_read_error_o),
      .corrected_o      (entry_corrected),
      .uncorrectable_o  (entry_uncorrectable)
  );

  // LLR contexts, decoder side
  jh_sbuf_llr #(
      .BUILD(BUILD)
  ) u_llr (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .dec_read_i             (dec_read_i),
      .dec_context_i          (dec_context_i),
      .dec_read_column_i      (dec_read_column_i),
      .dec_read_valid_o       (dec_read_valid_o),
      .dec_extrinsic_o        (dec_extrinsic_o),
      .dec_message_sum_o      (dec_message_sum_o),
      .dec_write_i            (dec_write_i),
      .dec_write_column_i     (dec_write_column_i),
      .dec_write_message_sum_i(dec_write_message_sum_i),
      .corrected_o            (llr_corrected),
      .uncorrectable_o        (llr_uncorrectable)
  );

  // Sample slots and the SISO port are not built, so the SISO sees no data
  assign siso_read_valid_o = 1'b0;
  assign siso_sample_o     = '0;
  assign siso_count_o      = '0;
  assign siso_asperity_o   = '0;
  assign siso_hard_o       = '0;
  assign siso_prior_o      = '0;

  // Combining merges need the held-slot owner
  assign combine_done_o    = 1'b0;

  always_comb begin
    events_o = '0;
    events_o[EV_SECDED_SINGLE] = entry_corrected | llr_corrected;
    events_o[EV_SECDED_DOUBLE] = entry_uncorrectable | llr_uncorrectable;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Inputs of the sample slots and the SISO port wait for their logic
  logic unused_slot_inputs;
  assign unused_slot_inputs = ^{fe_slot_i, window_start_i, sample_valid_i, sample_i, asperity_i,
      hard_valid_i, hard_bits_i, siso_read_i, siso_slot_i, siso_context_i, siso_read_position_i,
      siso_write_i, siso_write_position_i, siso_write_hard_i, siso_write_extrinsic_i,
      combine_valid_i, combine_source_i, combine_target_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
