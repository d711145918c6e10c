// Error-event SISO detector

module jh_siso
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned S = siso_lanes(BUILD)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i [PSETS],

    // Pass command
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  jh_siso_cmd_t cmd_i,
    output logic         done_o,

    // Sector buffer
    output logic                           read_o,
    output jh_slot_t                       slot_o,
    output jh_ctx_t                        context_o,
    output jh_index_t                      read_position_o,
    input  logic                           read_valid_i,
    input  logic [S-1:0][SUM_W-1:0]        sample_i,
    input  logic [S-1:0][READ_COUNT_W-1:0] count_i,
    input  logic [S-1:0]                   asperity_i,
    input  logic [S-1:0]                   hard_i,
    input  logic [S-1:0][LS_W-1:0]         prior_i,
    output logic                           write_o,
    output jh_index_t                      write_position_o,
    output logic [S-1:0]                   write_hard_o,
    output logic [S-1:0][LS_W-1:0]         write_extrinsic_o
);

  assign cmd_ready_o       = 1'b0;
  assign done_o            = 1'b0;
  assign read_o            = 1'b0;
  assign slot_o            = '0;
  assign context_o         = '0;
  assign read_position_o   = '0;
  assign write_o           = 1'b0;
  assign write_position_o  = '0;
  assign write_hard_o      = '0;
  assign write_extrinsic_o = '0;

endmodule
