// Sector buffer

module jh_sbuf
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD),
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned R = dec_rows(BUILD),
    localparam int unsigned SLOTS = slots(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Front-end writes
    input logic                     fe_store_i,
    input jh_slot_t                 fe_slot_i,
    input jh_entry_t                fe_entry_i,
    input logic                     rd_start_i,
    input logic                     rd_fragment_i,
    input jh_index_t                split_bit_i,
    input logic                     sync_valid_i,
    input jh_sync_t                 sync_i,
    input jh_pset_t                 psets_i       [PSETS],
    input jh_pset_id_t              fe_pset_i,
    input logic                     window_start_i,
    input logic                     sample_valid_i,
    input jh_eq_t      [     L-1:0] sample_i,
    input logic                     asperity_i,
    input logic                     hard_valid_i,
    // Sector starts in the detector output
    input logic                     hard_first_i,
    input logic        [     L-1:0] hard_bits_i,
    input logic                     info_valid_i,
    input logic                     info_first_i,
    input jh_index_t                info_index_i,
    input logic        [DATA_W-1:0] info_word_i,

    // Decision targets
    input logic                     hard_store_i,
    input jh_slot_t                 hard_slot_i,
    input logic                     info_store_i,
    input jh_entry_t                info_entry_i,

    // Pass starts from the command handshakes
    input logic siso_start_i,
    input logic siso_first_i,
    input logic dec_start_i,
    input logic dec_first_i,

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
    input  logic                                 dec_read_i,
    input  logic                                 dec_ls_read_i,
    input  jh_ctx_t                              dec_context_i,
    input  jh_index_t                            dec_read_column_i,
    output logic                                 dec_read_valid_o,
    output logic      [         R-1:0][LS_W-1:0] dec_extrinsic_o,
    output logic      [         R-1:0][LD_W-1:0] dec_message_sum_o,
    output logic      [         R-1:0]           dec_asperity_o,
    input  logic                                 dec_write_i,
    input  jh_index_t                            dec_write_column_i,
    input  logic      [         R-1:0][LD_W-1:0] dec_write_message_sum_i,
    input  logic                                 dec_entry_write_i,
    input  jh_entry_t                            dec_entry_i,
    input  jh_index_t                            dec_entry_index_i,
    input  logic      [GROUP_BITS-1:0]           dec_entry_word_i,

    // RS decoder port
    input  logic                     rs_read_i,
    input  jh_entry_t                rs_entry_i,
    input  jh_index_t                rs_read_index_i,
    output logic                     rs_read_valid_o,
    output logic      [2*DATA_W-1:0] rs_read_data_o,
    output logic      [2*DATA_W-1:0] rs_read_erase_o,
    output logic                     rs_read_error_o,
    output logic                     rs_read_corrected_o,

    // Combining
    input  logic     combine_valid_i,
    input  jh_slot_t combine_source_i,
    input  jh_slot_t combine_target_i,
    output logic     combine_done_o,

    // Single errors corrected in a slot or context word, by the slot or context read
    output logic [   SLOTS-1:0] slot_corrected_o,
    output logic [CONTEXTS-1:0] context_corrected_o,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  logic                entry_corrected;
  logic                entry_uncorrectable;
  logic [CONTEXTS-1:0] llr_corrected;
  logic                llr_uncorrectable;

  // Decision entries
  jh_sbuf_entry #(
      .BUILD(BUILD)
  ) u_entry (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .info_store_i     (info_store_i),
      .info_entry_i     (info_entry_i),
      .info_valid_i     (info_valid_i),
      .info_first_i     (info_first_i),
      .info_index_i     (info_index_i),
      .info_word_i      (info_word_i),
      .dec_entry_write_i(dec_entry_write_i),
      .dec_entry_i      (dec_entry_i),
      .dec_entry_index_i(dec_entry_index_i),
      .dec_entry_word_i (dec_entry_word_i),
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

  // The write port follows the slot and context of the pass being read
  jh_slot_t                    pass_slot_q;
  jh_ctx_t                     pass_context_q;
  logic                        write_q;
  jh_index_t                   write_position_q;
  logic      [S-1:0]           write_hard_q;
  logic      [S-1:0][LS_W-1:0] write_extrinsic_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_slot_q       <= '0;
      pass_context_q    <= '0;
      write_q           <= 1'b0;
      write_position_q  <= '0;
      write_hard_q      <= '0;
      write_extrinsic_q <= '0;
    end else begin
      if (siso_read_i) begin
        pass_slot_q    <= siso_slot_i;
        pass_context_q <= siso_context_i;
      end
      write_q <= siso_write_i && !flush_i;
      if (siso_write_i) begin
        write_position_q  <= siso_write_position_i;
        write_hard_q      <= siso_write_hard_i;
        write_extrinsic_q <= siso_write_extrinsic_i;
      end
    end
  end

  // Sample slots
  logic      [MARK_LEN_W-1:0] read_mark_len;
  jh_index_t                  read_secondary_offset;
  logic      [MARK_LEN_W-1:0] write_mark_len;
  jh_index_t                  write_secondary_offset;
  logic      [     SLOTS-1:0] slot_corrected;
  logic                       slot_uncorrectable;

  jh_sbuf_slot #(
      .BUILD(BUILD)
  ) u_slot (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .flush_i                 (flush_i),
      .fe_store_i              (fe_store_i),
      .fe_slot_i               (fe_slot_i),
      .rd_start_i              (rd_start_i),
      .rd_fragment_i           (rd_fragment_i),
      .split_bit_i             (split_bit_i),
      .sync_valid_i            (sync_valid_i),
      .sync_i                  (sync_i),
      .psets_i                 (psets_i),
      .fe_pset_i               (fe_pset_i),
      .window_start_i          (window_start_i),
      .sample_valid_i          (sample_valid_i),
      .sample_i                (sample_i),
      .asperity_i              (asperity_i),
      .hard_valid_i            (hard_valid_i),
      .hard_bits_i             (hard_bits_i),
      .hard_store_i            (hard_store_i),
      .hard_slot_i             (hard_slot_i),
      .hard_first_i            (hard_first_i),
      .read_start_i            (siso_start_i),
      .read_i                  (siso_read_i),
      .read_slot_i             (siso_slot_i),
      .read_position_i         (siso_read_position_i),
      .read_valid_o            (siso_read_valid_o),
      .sample_o                (siso_sample_o),
      .count_o                 (siso_count_o),
      .asperity_o              (siso_asperity_o),
      .hard_o                  (siso_hard_o),
      .write_i                 (write_q),
      .write_slot_i            (pass_slot_q),
      .write_position_i        (write_position_q),
      .write_hard_i            (write_hard_q),
      .read_mark_len_o         (read_mark_len),
      .read_secondary_offset_o (read_secondary_offset),
      .write_mark_len_o        (write_mark_len),
      .write_secondary_offset_o(write_secondary_offset),
      .combine_valid_i         (combine_valid_i),
      .combine_source_i        (combine_source_i),
      .combine_target_i        (combine_target_i),
      .combine_done_o          (combine_done_o),
      .corrected_o             (slot_corrected),
      .uncorrectable_o         (slot_uncorrectable)
  );

  // Codeword places of the read and written blocks
  logic      [S-1:0] read_codeword;
  logic      [S-1:0] read_parity;
  jh_index_t         read_index     [S];
  logic      [S-1:0] write_codeword;
  logic      [S-1:0] write_parity;
  jh_index_t         write_index    [S];

  jh_sbuf_place #(
      .LANES(S)
  ) u_read_place (
      .mark_len_i        (read_mark_len),
      .secondary_offset_i(read_secondary_offset),
      .position_i        (siso_read_position_i),
      .codeword_o        (read_codeword),
      .parity_o          (read_parity),
      .index_o           (read_index)
  );

  jh_sbuf_place #(
      .LANES(S)
  ) u_write_place (
      .mark_len_i        (write_mark_len),
      .secondary_offset_i(write_secondary_offset),
      .position_i        (write_position_q),
      .codeword_o        (write_codeword),
      .parity_o          (write_parity),
      .index_o           (write_index)
  );

  // LLR contexts
  jh_sbuf_llr #(
      .BUILD(BUILD)
  ) u_llr (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .siso_start_i           (siso_start_i),
      .siso_first_i           (siso_first_i),
      .dec_start_i            (dec_start_i),
      .dec_first_i            (dec_first_i),
      .siso_read_i            (siso_read_i),
      .siso_read_context_i    (siso_context_i),
      .siso_read_position_i   (siso_read_position_i),
      .siso_read_codeword_i   (read_codeword),
      .siso_read_index_i      (read_index),
      .siso_prior_o           (siso_prior_o),
      .siso_read_asperity_i   (siso_asperity_o),
      .siso_write_i           (write_q),
      .siso_write_context_i   (pass_context_q),
      .siso_write_position_i  (write_position_q),
      .siso_write_codeword_i  (write_codeword),
      .siso_write_parity_i    (write_parity),
      .siso_write_index_i     (write_index),
      .siso_write_extrinsic_i (write_extrinsic_q),
      .dec_read_i             (dec_read_i),
      .dec_ls_read_i          (dec_ls_read_i),
      .dec_context_i          (dec_context_i),
      .dec_read_column_i      (dec_read_column_i),
      .dec_read_valid_o       (dec_read_valid_o),
      .dec_extrinsic_o        (dec_extrinsic_o),
      .dec_message_sum_o      (dec_message_sum_o),
      .dec_asperity_o         (dec_asperity_o),
      .dec_write_i            (dec_write_i),
      .dec_write_column_i     (dec_write_column_i),
      .dec_write_message_sum_i(dec_write_message_sum_i),
      .corrected_o            (llr_corrected),
      .uncorrectable_o        (llr_uncorrectable)
  );

  assign rs_read_corrected_o = entry_corrected;
  assign slot_corrected_o    = slot_corrected;
  assign context_corrected_o = llr_corrected;

  /* verilator lint_off SYNCASYNCNET */
  // Assertions are disabled by the same asynchronous reset that clears the flops
  `JH_ASSERT(HardFirstGranted_A, clk_i, rst_ni,
             hard_first_i && hard_store_i |-> fe_store_i && hard_slot_i == fe_slot_i)
  `JH_ASSERT(InfoFirstGranted_A, clk_i, rst_ni,
             info_first_i && info_store_i |-> fe_store_i && info_entry_i == fe_entry_i)
  /* verilator lint_on SYNCASYNCNET */

  always_comb begin
    events_o = '0;
    events_o[EV_SECDED_SINGLE] = entry_corrected | (|llr_corrected) | (|slot_corrected);
    events_o[EV_SECDED_DOUBLE] = entry_uncorrectable | llr_uncorrectable | slot_uncorrectable;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Reads need no parity flag
  logic unused_inputs;
  assign unused_inputs = ^read_parity;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
