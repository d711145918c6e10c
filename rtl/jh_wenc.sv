// Write encoder

module jh_wenc
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i [PSETS],

    // Host write stream
    input  logic                 s_wr_tvalid_i,
    output logic                 s_wr_tready_o,
    input  logic [   DATA_W-1:0] s_wr_tdata_i,
    input  logic                 s_wr_tlast_i,
    input  logic [LBA_TAG_W-1:0] s_wr_tuser_i,

    // Descriptors and gate
    input  logic             wdesc_valid_i,
    output logic             wdesc_ready_o,
    input  jh_write_sector_t wdesc_i,
    input  logic             wr_start_i,
    input  jh_tag_t          wr_tag_i,
    input  logic             wr_gate_i,
    output logic             wr_done_valid_o,
    output jh_fmt_status_t   wr_done_o,

    // Write driver
    output logic [L-1:0] nrz_o,
    output logic         nrz_enable_o,

    output logic [EVENTS-1:0] events_o
);

  assign s_wr_tready_o   = 1'b0;
  assign wdesc_ready_o   = 1'b0;
  assign wr_done_valid_o = 1'b0;
  assign wr_done_o       = '0;
  assign nrz_o           = '0;
  assign nrz_enable_o    = 1'b0;
  assign events_o        = '0;

endmodule
