// Viterbi detector

module jh_vit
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
    input jh_pset_t pset_i,

    // Equalized samples
    input logic           eq_valid_i,
    input jh_eq_t [L-1:0] eq_sample_i,
    input logic           window_start_i,
    input logic           window_active_i,
    input logic           sync_valid_i,
    input jh_sync_t       sync_i,

    // Early decisions
    output logic         early_valid_o,
    output logic [L-1:0] early_bits_o,

    // Final decisions in written order from the window start
    output logic            hard_valid_o,
    output logic    [L-1:0] hard_bits_o,

    // Info bits in codeword order
    output logic              info_valid_o,
    output jh_index_t         info_index_o,
    output logic [DATA_W-1:0] info_word_o,

    // Sector end
    output logic syndrome_valid_o,
    output logic syndrome_zero_o,

    output logic [EVENTS-1:0] events_o
);

  assign early_valid_o    = 1'b0;
  assign early_bits_o     = '0;
  assign hard_valid_o     = 1'b0;
  assign hard_bits_o      = '0;
  assign info_valid_o     = 1'b0;
  assign info_index_o     = '0;
  assign info_word_o      = '0;
  assign syndrome_valid_o = 1'b0;
  assign syndrome_zero_o  = 1'b0;
  assign events_o         = '0;

endmodule
