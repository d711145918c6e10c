// Single-port RAM wrapper

module jh_ram_sp #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk_i,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] address_i,
    input  logic [ WIDTH-1:0] write_data_i,
    output logic [ WIDTH-1:0] read_data_o
);

`ifdef JH_ASAP7_MACROS
  // Put arrays from this size up on macros, because a 64 x 64 bank in flops
  // takes several times the area of its macros.
  localparam int unsigned MACRO_MIN_BITS = 4096;

  // Build arrays of up to eight words from flops at any width. A macro row
  // holds 32 words or more, so it would stay almost empty and take more area
  // than the flops.
  localparam int unsigned FLOP_MAX_WORDS = 8;

  // ASAP7 fakeram and fakeregfile shapes
  typedef enum int unsigned {
    RAM_256X256,
    RAM_2048X39,
    RAM_256X32,
    RAM_256X34,
    RAM_128X64,
    RAM_64X256,
    RAM_64X21,
    RAM_64X25,
    RAM_64X28,
    REGFILE_128X64,
    REGFILE_64X64,
    REGFILE_32X46,
    RAM_SHAPES
  } shape_e;

  localparam int unsigned SHAPE_WORDS[RAM_SHAPES] = '{
      256,
      2048,
      256,
      256,
      128,
      64,
      64,
      64,
      64,
      128,
      64,
      32
  };
  localparam int unsigned SHAPE_BITS[RAM_SHAPES] = '{
      256,
      39,
      32,
      34,
      64,
      256,
      21,
      25,
      28,
      64,
      64,
      46
  };

  // Footprints in square microns with the 2 um placement halo on every side,
  // so that a few large macros win over many small ones of the same bit area.
  localparam int unsigned SHAPE_AREA[RAM_SHAPES] = '{
      3278,
      4151,
      569,
      595,
      530,
      1892,
      145,
      171,
      186,
      465,
      396,
      210
  };

  // Charge every macro a fixed cost, in the units of SHAPE_AREA, on top of its
  // footprint. Each macro takes its own power straps, pin channel and place in
  // the macro budget, so a partly filled large macro wins over a stack of small ones.
  localparam int unsigned MACRO_COST = 1000;

  // Pick the shape with the least macro cost
  function automatic shape_e best_shape();
    shape_e best;
    int unsigned best_cost;
    best = RAM_256X256;
    best_cost = '1;
    for (int unsigned shape = 0; shape < RAM_SHAPES; shape++) begin
      int unsigned rows;
      int unsigned columns;
      int unsigned cost;
      rows = (WORDS + SHAPE_WORDS[shape] - 1) / SHAPE_WORDS[shape];
      columns = (WIDTH + SHAPE_BITS[shape] - 1) / SHAPE_BITS[shape];
      cost = rows * columns * (SHAPE_AREA[shape] + MACRO_COST);
      if (cost < best_cost) begin
        best = shape_e'(shape);
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (WORDS * WIDTH) >= MACRO_MIN_BITS && WORDS > FLOP_MAX_WORDS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic [WIDTH-1:0] memory [WORDS];
  logic [WIDTH-1:0] read_q;

  if (USE_MACRO) begin : g_macro
`ifdef JH_ASAP7_MACROS
    localparam shape_e SHAPE = best_shape();
    localparam int unsigned MACRO_WORDS = SHAPE_WORDS[SHAPE];
    localparam int unsigned MACRO_BITS = SHAPE_BITS[SHAPE];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
    localparam int unsigned TILED_W = COLUMNS * MACRO_BITS;

    logic [       ROW_W-1:0]              row;
    logic [       ROW_W-1:0]              read_row_q;
    logic [MACRO_ADDR_W-1:0]              macro_address;
    logic [     TILED_W-1:0]              macro_write_data;
    logic [        ROWS-1:0][TILED_W-1:0] macro_read_data;
    logic                                 read;
    logic                                 read_valid_q;

    // Split the address into macro row and macro word
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign row           = address_i[ADDR_W-1:MACRO_ADDR_W];
      assign macro_address = address_i[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row           = '0;
      assign macro_address = MACRO_ADDR_W'(address_i);
    end

    assign macro_write_data = TILED_W'(write_data_i);
    assign read             = enable_i & ~write_i;

    // Tile the array onto macros of one shape
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = enable_i & (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_BITS-1:0] write_data;
        logic [MACRO_BITS-1:0] read_data;

        assign write_data = macro_write_data[c*MACRO_BITS+:MACRO_BITS];
        assign macro_read_data[r][c*MACRO_BITS+:MACRO_BITS] = read_data;

        case (SHAPE)
          RAM_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          RAM_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          RAM_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          RAM_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          RAM_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          RAM_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          RAM_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          RAM_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          RAM_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (write_i),
                .addr_in(macro_address),
                .wd_in  (write_data),
                .rd_out (read_data)
            );
          end
          // Drive both ports of a register file from the one address, so that
          // it serves one access a clock like the single-port macros.
          REGFILE_128X64: begin : g_rf128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (select & ~write_i),
                .wen_in   (select & write_i),
                .raddr_in (macro_address),
                .waddr_in (macro_address),
                .wdata_in (write_data),
                .wmask_in ('1),
                .rdata_out(read_data)
            );
          end
          REGFILE_64X64: begin : g_rf64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (select & ~write_i),
                .wen_in   (select & write_i),
                .raddr_in (macro_address),
                .waddr_in (macro_address),
                .wdata_in (write_data),
                .wmask_in ('1),
                .rdata_out(read_data)
            );
          end
          REGFILE_32X46: begin : g_rf32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (select & ~write_i),
                .wen_in   (select & write_i),
                .raddr_in (macro_address),
                .waddr_in (macro_address),
                .wdata_in (write_data),
                .wmask_in ('1),
                .rdata_out(read_data)
            );
          end
        endcase
      end
    end

    // Remember which row was read
    always_ff @(posedge clk_i) begin
      read_valid_q <= read;
      if (read) begin
        read_row_q <= row;
      end
    end

    // Hold the last read word in flops, because the macro output is not
    // defined after an idle or write cycle and the wrapper must hold it.
    always_ff @(posedge clk_i) begin
      if (read_valid_q) begin
        read_q <= macro_read_data[read_row_q][WIDTH-1:0];
      end
    end

    assign read_data_o = read_valid_q ? macro_read_data[read_row_q][WIDTH-1:0] : read_q;
`endif
  end else begin : g_model
    // Flop array, one clock of read latency
    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          memory[address_i] <= write_data_i;
        end else begin
          read_q <= memory[address_i];
        end
      end
    end

    assign read_data_o = read_q;
  end

`ifndef SYNTHESIS
  // Flip one stored bit, for SECDED tests
  function automatic void flip_bit(int unsigned address, int unsigned bit_index);
    memory[address][bit_index] = ~memory[address][bit_index];
  endfunction
`endif

endmodule
