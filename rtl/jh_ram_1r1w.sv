// One-read one-write RAM wrapper

module jh_ram_1r1w #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk_i,
    // The assertions sample this reset, the RAM itself has none
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_address_i,
    output logic [ WIDTH-1:0] read_data_o,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_address_i,
    input  logic [ WIDTH-1:0] write_data_i
);

  `include "jh_assert.svh"

`ifdef JH_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;

  // Build arrays of up to eight words from flops at any width, as jh_ram_sp does
  localparam int unsigned FLOP_MAX_WORDS = 8;

  // ASAP7 register-file shapes
  typedef enum int unsigned {
    REGFILE_128X64,
    REGFILE_64X64,
    REGFILE_32X46,
    REGFILE_SHAPES
  } shape_e;

  localparam int unsigned SHAPE_WORDS[REGFILE_SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_BITS[REGFILE_SHAPES] = '{64, 64, 46};

  // Footprints in square microns with the 2 um placement halo on every side
  localparam int unsigned SHAPE_AREA[REGFILE_SHAPES] = '{465, 396, 210};

  // Charge every macro a fixed cost, in the units of SHAPE_AREA, on top of its
  // footprint. Each macro takes its own power straps, pin channel and place in
  // the macro budget, so a partly filled large macro wins over a stack of small ones.
  localparam int unsigned MACRO_COST = 1000;

  // Pick the shape with the least macro cost
  function automatic shape_e best_shape();
    shape_e best;
    int unsigned best_cost;
    best = REGFILE_128X64;
    best_cost = '1;
    for (int unsigned shape = 0; shape < REGFILE_SHAPES; shape++) begin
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

    logic [       ROW_W-1:0]              read_row;
    logic [       ROW_W-1:0]              write_row;
    logic [       ROW_W-1:0]              read_row_q;
    logic [MACRO_ADDR_W-1:0]              read_word;
    logic [MACRO_ADDR_W-1:0]              write_word;
    logic [     TILED_W-1:0]              macro_write_data;
    logic [        ROWS-1:0][TILED_W-1:0] macro_read_data;
    logic                                 read_valid_q;

    // Split each address into macro row and macro word
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign read_row   = read_address_i[ADDR_W-1:MACRO_ADDR_W];
      assign write_row  = write_address_i[ADDR_W-1:MACRO_ADDR_W];
      assign read_word  = read_address_i[MACRO_ADDR_W-1:0];
      assign write_word = write_address_i[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign read_row   = '0;
      assign write_row  = '0;
      assign read_word  = MACRO_ADDR_W'(read_address_i);
      assign write_word = MACRO_ADDR_W'(write_address_i);
    end

    assign macro_write_data = TILED_W'(write_data_i);

    // Tile the array onto macros of one shape
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_select;
      logic write_select;
      assign read_select  = read_i & (read_row == ROW_W'(r));
      assign write_select = write_i & (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_BITS-1:0] write_data;
        logic [MACRO_BITS-1:0] read_data;

        assign write_data = macro_write_data[c*MACRO_BITS+:MACRO_BITS];
        assign macro_read_data[r][c*MACRO_BITS+:MACRO_BITS] = read_data;

        case (SHAPE)
          REGFILE_128X64: begin : g_rf128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_select),
                .wen_in   (write_select),
                .raddr_in (read_word),
                .waddr_in (write_word),
                .wdata_in (write_data),
                .wmask_in ('1),
                .rdata_out(read_data)
            );
          end
          REGFILE_64X64: begin : g_rf64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_select),
                .wen_in   (write_select),
                .raddr_in (read_word),
                .waddr_in (write_word),
                .wdata_in (write_data),
                .wmask_in ('1),
                .rdata_out(read_data)
            );
          end
          default:
          begin : g_rf32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (read_select),
                .wen_in   (write_select),
                .raddr_in (read_word),
                .waddr_in (write_word),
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
      read_valid_q <= read_i;
      if (read_i) begin
        read_row_q <= read_row;
      end
    end

    // Hold the last read word, because the macro output is not defined after
    // a clock without a read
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
      if (write_i) begin
        memory[write_address_i] <= write_data_i;
      end
      if (read_i) begin
        read_q <= memory[read_address_i];
      end
    end

    assign read_data_o = read_q;
  end

  // A read and a write of one word in the same clock has no defined result
  `JH_ASSERT_NEVER(ram_same_word, clk_i, rst_ni,
                   read_i && write_i && read_address_i == write_address_i)

endmodule
