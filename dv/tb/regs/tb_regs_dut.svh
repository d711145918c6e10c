// Register block under test

  logic                  clk;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  jh_ctrl_t              ctrl;
  jh_pset_t              psets             [PSETS];
  logic [     PSETS-1:0] pset_busy;
  logic [    EVENTS-1:0] events;
  logic                  flush_range_valid;
  jh_tag_t               flush_first;
  jh_tag_t               flush_last;
  logic                  irq;
  logic                  held_valid;
  logic                  status_valid;
  jh_status_t            status;
  logic                  fmt_status_valid;
  jh_fmt_status_t        fmt_status;

  jh_regs #(
      .BUILD(jh_build_e'(BUILD_ID))
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .pready_o           (pready),
      .prdata_o           (prdata),
      .pslverr_o          (pslverr),
      .ctrl_o             (ctrl),
      .psets_o            (psets),
      .pset_busy_i        (pset_busy),
      .events_i           (events),
      .flush_range_valid_i(flush_range_valid),
      .flush_first_i      (flush_first),
      .flush_last_i       (flush_last),
      .irq_o              (irq),
      .held_valid_i       (held_valid),
      .status_valid_i     (status_valid),
      .status_i           (status),
      .fmt_status_valid_i (fmt_status_valid),
      .fmt_status_i       (fmt_status)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Drive every input idle
  task automatic quiet();
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    pset_busy         = '0;
    events            = '0;
    flush_range_valid = 1'b0;
    flush_first       = '0;
    flush_last        = '0;
    held_valid        = 1'b0;
    status_valid      = 1'b0;
    status            = '0;
    fmt_status_valid  = 1'b0;
    fmt_status        = '0;
  endtask
