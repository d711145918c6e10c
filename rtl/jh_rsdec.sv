// Reed-Solomon decoder and read stream

module jh_rsdec
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i [PSETS],

    // Sectors in tag order
    input  logic        release_valid_i,
    output logic        release_ready_o,
    input  jh_release_t release_i,

    // Decision entry
    output logic                rs_read_o,
    output jh_entry_t           rs_entry_o,
    output jh_index_t           rs_read_index_o,
    input  logic                rs_read_valid_i,
    input  logic [2*DATA_W-1:0] rs_read_data_i,
    input  logic [2*DATA_W-1:0] rs_read_erase_i,
    input  logic                rs_read_error_i,
    output logic                entry_free_valid_o,
    output jh_entry_t           entry_free_o,
    output logic                rs_success_o,

    // Read data stream
    output logic              m_rd_tvalid_o,
    input  logic              m_rd_tready_i,
    output logic [DATA_W-1:0] m_rd_tdata_o,
    output logic              m_rd_tlast_o,
    output jh_tag_t           m_rd_tuser_o,

    // Status stream
    output logic                m_st_tvalid_o,
    input  logic                m_st_tready_i,
    output logic [STATUS_W-1:0] m_st_tdata_o,

    // Completion to sequencing
    output logic           done_valid_o,
    output jh_fmt_status_t done_o,

    output logic [EVENTS-1:0] events_o
);

  assign release_ready_o    = 1'b0;
  assign rs_read_o          = 1'b0;
  assign rs_entry_o         = '0;
  assign rs_read_index_o    = '0;
  assign entry_free_valid_o = 1'b0;
  assign entry_free_o       = '0;
  assign rs_success_o       = 1'b0;
  assign m_rd_tvalid_o      = 1'b0;
  assign m_rd_tdata_o       = '0;
  assign m_rd_tlast_o       = 1'b0;
  assign m_rd_tuser_o       = '0;
  assign m_st_tvalid_o      = 1'b0;
  assign m_st_tdata_o       = '0;
  assign done_valid_o       = 1'b0;
  assign done_o             = '0;
  assign events_o           = '0;

endmodule
