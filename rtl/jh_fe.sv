// Read front end

module jh_fe
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,

    // Sector
    input logic     rd_start_i,
    input logic     rd_gate_i,
    input jh_pset_t pset_i,

    // Samples in and out
    input  jh_adc_t [L-1:0] adc_sample_i,
    output logic            eq_valid_o,
    output jh_eq_t  [L-1:0] eq_sample_o,
    output logic            asperity_o,

    // Decision feedback
    input logic         early_valid_i,
    input logic [L-1:0] early_bits_i,
    input logic         hold_i,

    output logic [EVENTS-1:0] events_o
);

  assign eq_valid_o  = 1'b0;
  assign eq_sample_o = '0;
  assign asperity_o  = 1'b0;
  assign events_o    = '0;

endmodule
