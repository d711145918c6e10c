// Recovery and sector sequencing

module jh_recov
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  jh_ctrl_t         ctrl_i,
    input  jh_pset_t         psets_i           [PSETS],
    output logic [PSETS-1:0] pset_busy_o,

    // Formatter
    input  logic           rd_gate_i,
    input  logic           wr_gate_i,
    input  logic           servo_gate_i,
    input  logic           desc_valid_i,
    output logic           desc_ready_o,
    input  jh_desc_t       desc_i,
    output logic           fmt_status_valid_o,
    output jh_fmt_status_t fmt_status_o,

    // Write path
    output logic             wdesc_valid_o,
    input  logic             wdesc_ready_i,
    output jh_write_sector_t wdesc_o,
    output logic             wr_start_o,
    output jh_tag_t          wr_tag_o,
    output logic             wr_gate_o,
    input  logic             wr_done_valid_i,
    input  jh_fmt_status_t   wr_done_i,

    // Read path
    output logic            rd_start_o,
    output logic            rd_fragment_o,
    output logic            rd_gate_o,
    output jh_read_sector_t rd_sector_o,
    output jh_pset_t        rd_pset_o,

    // Sector completion and combining
    input  logic           done_valid_i,
    input  jh_fmt_status_t done_i,
    input  logic           held_valid_i,
    input  jh_slot_t       held_slot_i,
    output logic           combine_valid_o,
    output jh_slot_t       combine_source_o,
    output jh_slot_t       combine_target_o,
    input  logic           combine_done_i,

    // Registers
    output logic             flush_range_valid_o,
    output jh_tag_t          flush_first_o,
    output jh_tag_t          flush_last_o,
    output logic [EVENTS-1:0] events_o
);

  assign pset_busy_o         = '0;
  assign desc_ready_o        = 1'b0;
  assign fmt_status_valid_o  = 1'b0;
  assign fmt_status_o        = '0;
  assign wdesc_valid_o       = 1'b0;
  assign wdesc_o             = '0;
  assign wr_start_o          = 1'b0;
  assign wr_tag_o            = '0;
  assign wr_gate_o           = 1'b0;
  assign rd_start_o          = 1'b0;
  assign rd_fragment_o       = 1'b0;
  assign rd_gate_o           = 1'b0;
  assign rd_sector_o         = '0;
  assign rd_pset_o           = '0;
  assign combine_valid_o     = 1'b0;
  assign combine_source_o    = '0;
  assign combine_target_o    = '0;
  assign flush_range_valid_o = 1'b0;
  assign flush_first_o       = '0;
  assign flush_last_o        = '0;
  assign events_o            = '0;

endmodule
