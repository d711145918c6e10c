// Iteration scheduler

module jh_isched
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i [PSETS],

    // Arrivals
    input  logic            rd_start_i,
    input  jh_read_sector_t rd_sector_i,
    input  logic            arrival_valid_i,
    input  logic            arrival_clean_i,
    input  logic            arrival_sync_missed_i,
    input  logic            arrival_secondary_i,
    input  logic            arrival_asperity_i,
    input  logic            arrival_aborted_i,
    output logic            fe_store_o,
    output jh_slot_t        fe_slot_o,
    output jh_entry_t       fe_entry_o,

    // SISO passes
    output logic         siso_cmd_valid_o,
    input  logic         siso_cmd_ready_i,
    output jh_siso_cmd_t siso_cmd_o,
    input  logic         siso_done_i,

    // Decoder passes
    output logic           dec_cmd_valid_o,
    input  logic           dec_cmd_ready_i,
    output jh_dec_cmd_t    dec_cmd_o,
    input  logic           dec_done_i,
    input  jh_dec_result_t dec_result_i,

    // In-order release to the RS decoder
    output logic        release_valid_o,
    input  logic        release_ready_i,
    output jh_release_t release_o,
    input  logic        entry_free_valid_i,
    input  jh_entry_t   entry_free_i,
    input  logic        rs_success_i,

    // Combining
    input  logic     release_held_i,
    output logic     held_valid_o,
    output jh_slot_t held_slot_o,

    output logic [EVENTS-1:0] events_o
);

  assign fe_store_o       = 1'b0;
  assign fe_slot_o        = '0;
  assign fe_entry_o       = '0;
  assign siso_cmd_valid_o = 1'b0;
  assign siso_cmd_o       = '0;
  assign dec_cmd_valid_o  = 1'b0;
  assign dec_cmd_o        = '0;
  assign release_valid_o  = 1'b0;
  assign release_o        = '0;
  assign held_valid_o     = 1'b0;
  assign held_slot_o      = '0;
  assign events_o         = '0;

endmodule
