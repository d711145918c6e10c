// Timing recovery and sync marks

module jh_tr
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,

    // Sector
    input logic            rd_start_i,
    input logic            rd_fragment_i,
    input logic            rd_gate_i,
    input jh_read_sector_t rd_sector_i,
    input jh_pset_t        pset_i,

    // Samples and decisions
    input logic            eq_valid_i,
    input jh_eq_t  [L-1:0] eq_sample_i,
    input logic            asperity_i,
    input logic            early_valid_i,
    input logic    [L-1:0] early_bits_i,

    // Timing front end
    output logic [PI_W-1:0] pi_code_o,
    output logic            hold_o,

    // Sync search and codeword origin
    output logic     window_start_o,
    output logic     window_active_o,
    output logic     sync_valid_o,
    output jh_sync_t sync_o,

    output logic [EVENTS-1:0] events_o
);

  assign pi_code_o       = '0;
  assign hold_o          = 1'b0;
  assign window_start_o  = 1'b0;
  assign window_active_o = 1'b0;
  assign sync_valid_o    = 1'b0;
  assign sync_o          = '0;
  assign events_o        = '0;

endmodule
