// Jinghu-RDC top level

module jh_rdc
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD),
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned R = dec_rows(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC and phase interpolator
    input jh_adc_t [L-1:0] adc_sample_i,
    output logic [PI_W-1:0] pi_code_o,

    // Write driver
    output logic [L-1:0] nrz_o,
    output logic         nrz_enable_o,

    // Formatter
    input  logic           rd_gate_i,
    input  logic           wr_gate_i,
    input  logic           servo_gate_i,
    input  logic           desc_valid_i,
    output logic           desc_ready_o,
    input  jh_desc_t       desc_i,
    output logic           fmt_status_valid_o,
    output jh_fmt_status_t fmt_status_o,

    // Host write stream
    input  logic                 s_wr_tvalid_i,
    output logic                 s_wr_tready_o,
    input  logic [   DATA_W-1:0] s_wr_tdata_i,
    input  logic                 s_wr_tlast_i,
    input  logic [LBA_TAG_W-1:0] s_wr_tuser_i,

    // Host read stream
    output logic                 m_rd_tvalid_o,
    input  logic                 m_rd_tready_i,
    output logic    [DATA_W-1:0] m_rd_tdata_o,
    output logic                 m_rd_tlast_o,
    output jh_tag_t              m_rd_tuser_o,

    // Status stream
    output logic                m_st_tvalid_o,
    input  logic                m_st_tready_i,
    output logic [STATUS_W-1:0] m_st_tdata_o,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  // Reset and control
  logic                                              rst_n;
  jh_ctrl_t                                          ctrl;
  logic                                              flush;
  jh_pset_t                                          psets                 [PSETS];
  logic             [   PSETS-1:0]                   pset_busy;
  logic                                              flush_range_valid;
  jh_tag_t                                           flush_first;
  jh_tag_t                                           flush_last;

  // Sequencing
  logic                                              wdesc_valid;
  jh_write_sector_t                                  wdesc;
  logic                                              wr_start;
  logic                                              wr_fragment;
  logic                                              wr_discard;
  jh_tag_t                                           wr_tag;
  logic                                              wr_gate;
  logic                                              wr_done_valid;
  jh_fmt_status_t                                    wr_done;
  logic                                              rd_start;
  logic                                              rd_fragment;
  logic                                              rd_gate;
  jh_read_sector_t                                   rd_sector;
  jh_pset_t                                          rd_pset;
  logic                                              rd_aborted;
  logic                                              done_valid;
  jh_fmt_status_t                                    done;
  logic                                              combine_valid;
  jh_slot_t                                          combine_source;
  jh_slot_t                                          combine_target;
  logic                                              combine_done;

  // Front end
  logic                                              eq_valid;
  jh_eq_t           [       L-1:0]                   eq_sample;
  logic                                              asperity;
  logic                                              early_valid;
  logic             [       L-1:0]                   early_bits;
  logic                                              hold;
  logic                                              window_start;
  logic                                              window_active;
  logic                                              sync_valid;
  jh_sync_t                                          sync;
  logic                                              timing_lost;
  logic                                              hard_valid;
  logic                                              hard_first;
  logic             [       L-1:0]                   hard_bits;
  logic                                              info_valid;
  logic                                              info_first;
  jh_index_t                                         info_index;
  logic             [  DATA_W-1:0]                   info_word;
  logic                                              syndrome_valid;
  logic                                              syndrome_zero;

  // Scheduler
  logic                                              fe_store;
  jh_slot_t                                          fe_slot;
  jh_entry_t                                         fe_entry;
  logic                                              hard_store;
  jh_slot_t                                          hard_slot;
  logic                                              info_store;
  jh_entry_t                                         info_entry;
  logic                                              siso_cmd_valid;
  logic                                              siso_cmd_ready;
  jh_siso_cmd_t                                      siso_cmd;
  logic                                              siso_done;
  logic                                              dec_cmd_valid;
  logic                                              dec_cmd_ready;
  jh_dec_cmd_t                                       dec_cmd;
  logic                                              dec_done;
  jh_dec_result_t                                    dec_result;
  logic                                              release_valid;
  logic                                              release_ready;
  jh_release_t                                       release_sector;
  logic                                              entry_free_valid;
  jh_entry_t                                         entry_free;
  logic                                              rs_success;
  logic                                              held_valid;
  jh_slot_t                                          held_slot;
  logic                                              release_held;
  logic                                              rearm_taken;
  logic             [STATUS_OWED_W-1:0]               status_owed;

  // SISO to buffer
  logic                                              siso_read;
  jh_slot_t                                          siso_slot;
  jh_ctx_t                                           siso_context;
  jh_index_t                                         siso_read_position;
  logic                                              siso_read_valid;
  logic             [       S-1:0][       SUM_W-1:0] siso_sample;
  logic             [       S-1:0][READ_COUNT_W-1:0] siso_count;
  logic             [       S-1:0]                   siso_asperity;
  logic             [       S-1:0]                   siso_hard;
  logic             [       S-1:0][        LS_W-1:0] siso_prior;
  logic                                              siso_write;
  jh_index_t                                         siso_write_position;
  logic             [       S-1:0]                   siso_write_hard;
  logic             [       S-1:0][        LS_W-1:0] siso_write_extrinsic;

  // Decoder to buffer
  logic                                              dec_read;
  logic                                              dec_ls_read;
  jh_ctx_t                                           dec_context;
  jh_index_t                                         dec_read_column;
  logic                                              dec_read_valid;
  logic             [       R-1:0][        LS_W-1:0] dec_extrinsic;
  logic             [       R-1:0][        LD_W-1:0] dec_message_sum;
  logic                                              dec_write;
  jh_index_t                                         dec_write_column;
  logic             [       R-1:0][        LD_W-1:0] dec_write_message_sum;
  logic                                              dec_entry_write;
  jh_entry_t                                         dec_entry;
  jh_index_t                                         dec_entry_index;
  logic             [4*DATA_W-1:0]                   dec_entry_word;
  logic             [       R-1:0]                   dec_asperity;

  // RS decoder to buffer
  logic                                              rs_read;
  jh_entry_t                                         rs_entry;
  jh_index_t                                         rs_read_index;
  logic                                              rs_read_valid;
  logic             [2*DATA_W-1:0]                   rs_read_data;
  logic             [2*DATA_W-1:0]                   rs_read_erase;
  logic                                              rs_read_error;
  logic                                              rs_read_corrected;

  // Buffer corrections to the scheduler
  logic             [ slots(BUILD)-1:0]               slot_corrected;
  logic             [     CONTEXTS-1:0]               context_corrected;

  // Events
  logic             [  EVENTS-1:0]                   events_recov;
  logic             [  EVENTS-1:0]                   events_wenc;
  logic             [  EVENTS-1:0]                   events_fe;
  logic             [  EVENTS-1:0]                   events_tr;
  logic             [  EVENTS-1:0]                   events_vit;
  logic             [  EVENTS-1:0]                   events_isched;
  logic             [  EVENTS-1:0]                   events_sbuf;
  logic             [  EVENTS-1:0]                   events_rsdec;
  logic             [  EVENTS-1:0]                   events;

  assign flush = ctrl.soft_reset;
  assign events = events_recov | events_wenc | events_fe | events_tr | events_vit |
      events_isched | events_sbuf | events_rsdec;

  jh_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  jh_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .pready_o           (pready_o),
      .prdata_o           (prdata_o),
      .pslverr_o          (pslverr_o),
      .ctrl_o             (ctrl),
      .psets_o            (psets),
      .pset_busy_i        (pset_busy),
      .events_i           (events),
      .flush_range_valid_i(flush_range_valid),
      .flush_first_i      (flush_first),
      .flush_last_i       (flush_last),
      .held_valid_i       (held_valid),
      .status_valid_i     (m_st_tvalid_o & m_st_tready_i),
      .status_i           (jh_status_t'(m_st_tdata_o[STATUS_BITS-1:0])),
      .fmt_status_valid_i (fmt_status_valid_o),
      .fmt_status_i       (fmt_status_o),
      .irq_o              (irq_o)
  );

  jh_recov #(
      .BUILD(BUILD)
  ) u_recov (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .ctrl_i             (ctrl),
      .psets_i            (psets),
      .pset_busy_o        (pset_busy),
      .rd_gate_i          (rd_gate_i),
      .wr_gate_i          (wr_gate_i),
      .servo_gate_i       (servo_gate_i),
      .desc_valid_i       (desc_valid_i),
      .desc_ready_o       (desc_ready_o),
      .desc_i             (desc_i),
      .fmt_status_valid_o (fmt_status_valid_o),
      .fmt_status_o       (fmt_status_o),
      .wdesc_valid_o      (wdesc_valid),
      .wdesc_o            (wdesc),
      .wr_start_o         (wr_start),
      .wr_fragment_o      (wr_fragment),
      .wr_discard_o       (wr_discard),
      .wr_tag_o           (wr_tag),
      .wr_gate_o          (wr_gate),
      .wr_done_valid_i    (wr_done_valid),
      .wr_done_i          (wr_done),
      .rd_start_o         (rd_start),
      .rd_fragment_o      (rd_fragment),
      .rd_gate_o          (rd_gate),
      .rd_sector_o        (rd_sector),
      .rd_pset_o          (rd_pset),
      .rd_aborted_o       (rd_aborted),
      .fe_store_i         (fe_store),
      .fe_slot_i          (fe_slot),
      .sync_valid_i       (sync_valid),
      .sync_missed_i      (sync.missed),
      .sync_origin_i      (sync.origin),
      .rd_tvalid_i        (m_rd_tvalid_o),
      .rd_tready_i        (m_rd_tready_i),
      .rd_tlast_i         (m_rd_tlast_o),
      .rd_tuser_i         (m_rd_tuser_o),
      .done_valid_i       (done_valid),
      .done_i             (done),
      .status_done_i      (m_st_tvalid_o & m_st_tready_i),
      .status_owed_i      (status_owed),
      .held_valid_i       (held_valid),
      .held_slot_i        (held_slot),
      .combine_valid_o    (combine_valid),
      .combine_source_o   (combine_source),
      .combine_target_o   (combine_target),
      .combine_done_i     (combine_done),
      .release_held_o     (release_held),
      .rearm_taken_o      (rearm_taken),
      .flush_range_valid_o(flush_range_valid),
      .flush_first_o      (flush_first),
      .flush_last_o       (flush_last),
      .events_o           (events_recov)
  );

  jh_wenc #(
      .BUILD(BUILD)
  ) u_wenc (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .psets_i        (psets),
      .s_wr_tvalid_i  (s_wr_tvalid_i),
      .s_wr_tready_o  (s_wr_tready_o),
      .s_wr_tdata_i   (s_wr_tdata_i),
      .s_wr_tlast_i   (s_wr_tlast_i),
      .s_wr_tuser_i   (s_wr_tuser_i),
      .wdesc_valid_i  (wdesc_valid),
      .wdesc_i        (wdesc),
      .wr_start_i     (wr_start),
      .wr_fragment_i  (wr_fragment),
      .wr_discard_i   (wr_discard),
      .wr_tag_i       (wr_tag),
      .wr_gate_i      (wr_gate),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done),
      .nrz_o          (nrz_o),
      .nrz_enable_o   (nrz_enable_o),
      .events_o       (events_wenc)
  );

  jh_fe #(
      .BUILD(BUILD)
  ) u_fe (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .rd_start_i   (rd_start),
      .rd_gate_i    (rd_gate),
      .pset_i       (rd_pset),
      .adc_sample_i (adc_sample_i),
      .eq_valid_o   (eq_valid),
      .eq_sample_o  (eq_sample),
      .asperity_o   (asperity),
      .early_valid_i(early_valid),
      .early_bits_i (early_bits),
      .hold_i       (hold),
      .events_o     (events_fe)
  );

  jh_tr #(
      .BUILD(BUILD)
  ) u_tr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .rd_start_i     (rd_start),
      .rd_fragment_i  (rd_fragment),
      .rd_gate_i      (rd_gate),
      .rd_sector_i    (rd_sector),
      .pset_i         (rd_pset),
      .eq_valid_i     (eq_valid),
      .eq_sample_i    (eq_sample),
      .asperity_i     (asperity),
      .early_valid_i  (early_valid),
      .early_bits_i   (early_bits),
      .pi_code_o      (pi_code_o),
      .hold_o         (hold),
      .window_start_o (window_start),
      .window_active_o(window_active),
      .sync_valid_o   (sync_valid),
      .sync_o         (sync),
      .timing_lost_o  (timing_lost),
      .events_o       (events_tr)
  );

  jh_vit #(
      .BUILD(BUILD)
  ) u_vit (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .rd_start_i      (rd_start),
      .rd_fragment_i   (rd_fragment),
      .rd_sector_i     (rd_sector),
      .pset_i          (rd_pset),
      .eq_valid_i      (eq_valid),
      .eq_sample_i     (eq_sample),
      .window_start_i  (window_start),
      .window_active_i (window_active),
      .sync_valid_i    (sync_valid),
      .sync_i          (sync),
      .early_valid_o   (early_valid),
      .early_bits_o    (early_bits),
      .hard_valid_o    (hard_valid),
      .hard_first_o    (hard_first),
      .hard_bits_o     (hard_bits),
      .info_valid_o    (info_valid),
      .info_first_o    (info_first),
      .info_index_o    (info_index),
      .info_word_o     (info_word),
      .syndrome_valid_o(syndrome_valid),
      .syndrome_zero_o (syndrome_zero),
      .events_o        (events_vit)
  );

  jh_isched #(
      .BUILD(BUILD)
  ) u_isched (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .flush_i              (flush),
      .psets_i              (psets),
      .rd_start_i           (rd_start),
      .rd_sector_i          (rd_sector),
      .rd_fragment_i        (rd_fragment),
      .window_start_i       (window_start),
      .sync_valid_i         (sync_valid),
      .sync_missed_i        (sync.missed),
      .sync_secondary_i     (sync.found_secondary),
      .asperity_i           (asperity & eq_valid),
      .aborted_i            (rd_aborted),
      .arrival_valid_i      (syndrome_valid),
      .arrival_clean_i      (syndrome_zero),
      .timing_lost_i        (timing_lost),
      .hard_first_i         (hard_first),
      .info_first_i         (info_first),
      .fe_store_o           (fe_store),
      .fe_slot_o            (fe_slot),
      .fe_entry_o           (fe_entry),
      .hard_store_o         (hard_store),
      .hard_slot_o          (hard_slot),
      .info_store_o         (info_store),
      .info_entry_o         (info_entry),
      .siso_cmd_valid_o     (siso_cmd_valid),
      .siso_cmd_ready_i     (siso_cmd_ready),
      .siso_cmd_o           (siso_cmd),
      .siso_done_i          (siso_done),
      .dec_cmd_valid_o      (dec_cmd_valid),
      .dec_cmd_ready_i      (dec_cmd_ready),
      .dec_cmd_o            (dec_cmd),
      .dec_done_i           (dec_done),
      .dec_result_i         (dec_result),
      .release_valid_o      (release_valid),
      .release_ready_i      (release_ready),
      .release_o            (release_sector),
      .entry_free_valid_i   (entry_free_valid),
      .entry_free_i         (entry_free),
      .rs_success_i         (rs_success),
      .release_held_i       (release_held),
      .held_valid_o         (held_valid),
      .held_slot_o          (held_slot),
      .combine_valid_i      (combine_valid),
      .combine_done_i       (combine_done),
      .slot_corrected_i     (slot_corrected),
      .context_corrected_i  (context_corrected),
      .events_o             (events_isched)
  );

  jh_sbuf #(
      .BUILD(BUILD)
  ) u_sbuf (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .flush_i                (flush),
      .fe_store_i             (fe_store),
      .fe_slot_i              (fe_slot),
      .fe_entry_i             (fe_entry),
      .rd_start_i             (rd_start),
      .rd_fragment_i          (rd_fragment),
      .split_bit_i            (rd_sector.split_bit),
      .sync_valid_i           (sync_valid),
      .sync_i                 (sync),
      .psets_i                (psets),
      .fe_pset_i              (rd_sector.pset),
      .window_start_i         (window_start),
      .sample_valid_i         (eq_valid & window_active),
      .sample_i               (eq_sample),
      .asperity_i             (asperity),
      .hard_valid_i           (hard_valid),
      .hard_first_i           (hard_first),
      .hard_bits_i            (hard_bits),
      .info_valid_i           (info_valid),
      .info_first_i           (info_first),
      .info_index_i           (info_index),
      .info_word_i            (info_word),
      .hard_store_i           (hard_store),
      .hard_slot_i            (hard_slot),
      .info_store_i           (info_store),
      .info_entry_i           (info_entry),
      .siso_start_i           (siso_cmd_valid & siso_cmd_ready),
      .siso_first_i           (siso_cmd.iteration == '0),
      .dec_start_i            (dec_cmd_valid & dec_cmd_ready),
      .dec_first_i            (dec_cmd.first),
      .siso_read_i            (siso_read),
      .siso_slot_i            (siso_slot),
      .siso_context_i         (siso_context),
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
      .dec_ls_read_i          (dec_ls_read),
      .dec_context_i          (dec_context),
      .dec_read_column_i      (dec_read_column),
      .dec_read_valid_o       (dec_read_valid),
      .dec_extrinsic_o        (dec_extrinsic),
      .dec_message_sum_o      (dec_message_sum),
      .dec_asperity_o         (dec_asperity),
      .dec_write_i            (dec_write),
      .dec_write_column_i     (dec_write_column),
      .dec_write_message_sum_i(dec_write_message_sum),
      .dec_entry_write_i      (dec_entry_write),
      .dec_entry_i            (dec_entry),
      .dec_entry_index_i      (dec_entry_index),
      .dec_entry_word_i       (dec_entry_word),
      .rs_read_i              (rs_read),
      .rs_entry_i             (rs_entry),
      .rs_read_index_i        (rs_read_index),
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
      .events_o               (events_sbuf)
  );

  jh_siso #(
      .BUILD(BUILD)
  ) u_siso (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .psets_i          (psets),
      .cmd_valid_i      (siso_cmd_valid),
      .cmd_ready_o      (siso_cmd_ready),
      .cmd_i            (siso_cmd),
      .done_o           (siso_done),
      .read_o           (siso_read),
      .slot_o           (siso_slot),
      .context_o        (siso_context),
      .read_position_o  (siso_read_position),
      .read_valid_i     (siso_read_valid),
      .sample_i         (siso_sample),
      .count_i          (siso_count),
      .asperity_i       (siso_asperity),
      .hard_i           (siso_hard),
      .prior_i          (siso_prior),
      .write_o          (siso_write),
      .write_position_o (siso_write_position),
      .write_hard_o     (siso_write_hard),
      .write_extrinsic_o(siso_write_extrinsic)
  );

  jh_ldpc #(
      .BUILD(BUILD)
  ) u_ldpc (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .psets_i            (psets),
      .cmd_valid_i        (dec_cmd_valid),
      .cmd_ready_o        (dec_cmd_ready),
      .cmd_i              (dec_cmd),
      .done_o             (dec_done),
      .result_o           (dec_result),
      .read_o             (dec_read),
      .ls_read_o          (dec_ls_read),
      .context_o          (dec_context),
      .read_column_o      (dec_read_column),
      .read_valid_i       (dec_read_valid),
      .extrinsic_i        (dec_extrinsic),
      .message_sum_i      (dec_message_sum),
      .asperity_i         (dec_asperity),
      .write_o            (dec_write),
      .write_column_o     (dec_write_column),
      .write_message_sum_o(dec_write_message_sum),
      .entry_write_o      (dec_entry_write),
      .entry_o            (dec_entry),
      .entry_index_o      (dec_entry_index),
      .entry_word_o       (dec_entry_word)
  );

  jh_rsdec #(
      .BUILD(BUILD)
  ) u_rsdec (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .rearm_taken_i      (rearm_taken),
      .rd_start_i         (rd_start),
      .rd_start_tag_i     (rd_sector.tag),
      .psets_i            (psets),
      .release_valid_i    (release_valid),
      .release_ready_o    (release_ready),
      .release_i          (release_sector),
      .rs_read_o          (rs_read),
      .rs_entry_o         (rs_entry),
      .rs_read_index_o    (rs_read_index),
      .rs_read_valid_i    (rs_read_valid),
      .rs_read_data_i     (rs_read_data),
      .rs_read_erase_i    (rs_read_erase),
      .rs_read_error_i    (rs_read_error),
      .rs_read_corrected_i(rs_read_corrected),
      .entry_free_valid_o (entry_free_valid),
      .entry_free_o       (entry_free),
      .rs_success_o       (rs_success),
      .m_rd_tvalid_o      (m_rd_tvalid_o),
      .m_rd_tready_i      (m_rd_tready_i),
      .m_rd_tdata_o       (m_rd_tdata_o),
      .m_rd_tlast_o       (m_rd_tlast_o),
      .m_rd_tuser_o       (m_rd_tuser_o),
      .m_st_tvalid_o      (m_st_tvalid_o),
      .m_st_tready_i      (m_st_tready_i),
      .m_st_tdata_o       (m_st_tdata_o),
      .done_valid_o       (done_valid),
      .done_o             (done),
      .status_owed_o      (status_owed),
      .events_o           (events_rsdec)
  );

endmodule
