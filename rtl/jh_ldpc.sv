// Layered min-sum decoder

module jh_ldpc
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned R = dec_rows(BUILD)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i [PSETS],

    // Pass command
    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  jh_dec_cmd_t    cmd_i,
    output logic           done_o,
    output jh_dec_result_t result_o,

    // LLR contexts
    output logic                   read_o,
    output jh_ctx_t                context_o,
    output jh_index_t              read_column_o,
    input  logic                   read_valid_i,
    input  logic [R-1:0][LS_W-1:0] extrinsic_i,
    input  logic [R-1:0][LD_W-1:0] message_sum_i,
    output logic                   write_o,
    output jh_index_t              write_column_o,
    output logic [R-1:0][LD_W-1:0] write_message_sum_o,

    // Decision entry
    output logic              entry_write_o,
    output jh_entry_t         entry_o,
    output jh_index_t         entry_index_o,
    output logic [DATA_W-1:0] entry_word_o,
    output logic              erase_write_o,
    output jh_index_t         erase_index_o,
    output logic [DATA_W-1:0] erase_word_o
);

  assign cmd_ready_o         = 1'b0;
  assign done_o              = 1'b0;
  assign result_o            = '0;
  assign read_o              = 1'b0;
  assign context_o           = '0;
  assign read_column_o       = '0;
  assign write_o             = 1'b0;
  assign write_column_o      = '0;
  assign write_message_sum_o = '0;
  assign entry_write_o       = 1'b0;
  assign entry_o             = '0;
  assign entry_index_o       = '0;
  assign entry_word_o        = '0;
  assign erase_write_o       = 1'b0;
  assign erase_index_o       = '0;
  assign erase_word_o        = '0;

endmodule
