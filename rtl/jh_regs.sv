// APB4 registers

module jh_regs
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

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

    // Datapath control and parameter sets
    output jh_ctrl_t         ctrl_o,
    output jh_pset_t         psets_o     [PSETS],
    input  logic [PSETS-1:0] pset_busy_i,

    // Events and flush report
    input  logic [EVENTS-1:0] events_i,
    input  logic              flush_range_valid_i,
    input  jh_tag_t           flush_first_i,
    input  jh_tag_t           flush_last_i,
    output logic              irq_o
);

  assign pready_o  = 1'b1;
  assign prdata_o  = '0;
  assign pslverr_o = psel_i;
  assign ctrl_o    = '0;
  assign irq_o     = 1'b0;

  always_comb begin
    for (int unsigned index = 0; index < PSETS; index++) begin
      psets_o[index] = '0;
    end
  end

endmodule
