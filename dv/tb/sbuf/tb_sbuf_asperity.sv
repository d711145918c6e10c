// Asperity flags through the LLR contexts testbench

module tb_sbuf_asperity
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD),
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned R = dec_rows(BUILD)
);

  localparam int unsigned COLUMNS = GROUPS * GROUP_BITS / R;
  localparam int unsigned MAX_BLOCKS = 2400;
  localparam int unsigned MAX_STREAM = 12000;
  localparam int unsigned SLOT = slots(BUILD) - 1;
  localparam int unsigned CONTEXT = 1;
  localparam int unsigned PSET = 2;
  localparam int unsigned WRITE_LAG = 19;
  localparam int unsigned CONFIG_WORDS = 16;
  localparam int unsigned WATCHDOG_CLOCKS = 200_000;
  localparam string TB_NAME = "tb_sbuf_asperity";

  // Stimulus and expected values written by the pytest
  logic [R-1:0] want_flag[COLUMNS];

  `include "sbuf/tb_sbuf_siso_port.svh"

  // Stream the sector through the front-end port, with a missed sync first
  task automatic stream_sector(input int blocks, input int sync_block, input int origin);
    fe_store <= 1'b1;
    hard_store <= 1'b1;
    for (int block = 0; block < blocks; block++) begin
      window_start <= block == 0;
      hard_first <= block == 0;
      sample_valid <= 1'b1;
      sample <= fe_sample[block];
      asperity <= fe_asperity[block];
      hard_valid <= 1'b1;
      hard_bits <= fe_hard[block];
      sync_valid <= block == sync_block - 3 || block == sync_block;
      sync.missed <= block == sync_block - 3;
      sync.found_primary <= block == sync_block;
      sync.origin <= block == sync_block ? jh_index_t'(origin) : jh_index_t'(origin + 77);
      @(negedge clk);
      // Leave a gap now and then, which must change nothing
      if (block % 97 == 5) begin
        sample_valid <= 1'b0;
        hard_valid   <= 1'b0;
        window_start <= 1'b0;
        hard_first   <= 1'b0;
        sync_valid   <= 1'b0;
        @(negedge clk);
      end
    end
    window_start <= 1'b0;
    hard_first   <= 1'b0;
    sample_valid <= 1'b0;
    hard_valid   <= 1'b0;
    sync_valid   <= 1'b0;
    @(negedge clk);
  endtask

  // One SISO pass, reads one block a clock and writes WRITE_LAG blocks behind
  task automatic siso_pass(input int blocks, input bit write_back, input int variant);
    int received;
    int bad;
    received = 0;
    bad = 0;
    mismatches = 0;
    for (int cycle = 0; cycle < blocks + int'(WRITE_LAG) + 4; cycle++) begin
      int back;
      siso_read <= cycle < blocks;
      siso_read_position <= jh_index_t'(cycle * S);
      back = cycle - int'(WRITE_LAG);
      siso_write <= write_back && back >= 0 && back < blocks;
      siso_write_position <= jh_index_t'((back < 0 ? 0 : back) * S);
      siso_write_hard <= write_hard[back<0?0 : back];
      siso_write_extrinsic <= write_ls[back<0?0 : back];
      @(negedge clk);
      if (siso_read_valid) begin
        int block;
        bit good;
        block = received;
        received++;
        good = 1'b1;
        good &= compare(1024'(siso_sample), 1024'(want_sample[block]), "sample", block);
        good &= compare(1024'(siso_count), 1024'(want_count[block]), "count", block);
        good &= compare(1024'(siso_asperity), 1024'(want_asperity[block]), "asperity", block);
        good &= compare(
            1024'(siso_hard),
            1024'(variant == 0 ? want_hard[block] : want_hard_back[block]),
            "hard",
            block
        );
        good &= compare(1024'(siso_prior), 1024'(want_prior[block]), "prior", block);
        if (!good) bad++;
      end
    end
    siso_read  <= 1'b0;
    siso_write <= 1'b0;
    repeat (4) @(negedge clk);
    check(received == blocks, $sformatf(
          "pass %0d returned %0d of %0d blocks", variant, received, blocks));
    check(bad == 0, $sformatf("pass %0d: %0d blocks differ", variant, bad));
  endtask

  // Read every column on the decoder port and compare L_s and flags
  int flagged_rows = 0;

  task automatic decoder_pass();
    int received;
    int bad;
    received = 0;
    bad = 0;
    for (int cycle = 0; cycle < int'(COLUMNS) + 3; cycle++) begin
      dec_read <= cycle < int'(COLUMNS);
      dec_read_column <= jh_index_t'(cycle);
      @(negedge clk);
      if (dec_read_valid) begin
        flagged_rows += $countones(dec_asperity);
        if (dec_extrinsic !== want_ls[received] || dec_asperity !== want_flag[received]) begin
          bad++;
          if (bad <= 4) begin
            for (int row = 0; row < int'(R); row++) begin
              if (dec_extrinsic[row] !== want_ls[received][row*LS_W+:LS_W] ||
                  dec_asperity[row] !== want_flag[received][row]) begin
                $display("[tb_sbuf_asperity] column %0d row %0d: L_s %0d flag %0d, want %0d flag %0d",
                         received, row, $signed(dec_extrinsic[row]), dec_asperity[row],
                         $signed(want_ls[received][row*LS_W+:LS_W]), want_flag[received][row]);
                break;
              end
            end
          end
        end
        received++;
      end
    end
    dec_read <= 1'b0;
    repeat (4) @(negedge clk);
    check(received == int'(COLUMNS), "decoder pass returned every column");
    check(bad == 0, $sformatf("decoder pass: %0d columns differ in L_s or flags", bad));
  endtask

  initial begin
    string cases;
    int origin;
    int blocks;
    int stream_blocks;
    int want_flagged;

    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "no +cases= folder");
    load_stimulus(cases);
    $readmemh({cases, "/want_flag.hex"}, want_flag);

    origin = int'(config_words[0]);
    stream_blocks = int'(config_words[3]);
    blocks = int'(config_words[5]);
    want_flagged = int'(config_words[12]);

    configure_sets();
    $display("[tb_sbuf_asperity] build %0d, origin %0d, mark %0d, secondary offset %0d, %0d blocks",
             BUILD, origin, config_words[1], config_words[2], blocks);
    release_reset();

    // Store the sector with its asperity flags and the decoder's L_d
    $display("[tb_sbuf_asperity] front-end stream of %0d blocks", stream_blocks);
    stream_sector(stream_blocks, int'(config_words[4]), origin);
    fill_ld();

    // A pass without write-back must leave no flags behind for the next pass
    $display("[tb_sbuf_asperity] SISO pass without write-back");
    siso_pass(blocks, 1'b0, 0);

    // The SISO writes L_s = 0 for flagged bits, and the decoder must see them flagged
    $display("[tb_sbuf_asperity] SISO pass with write-back");
    siso_pass(blocks, 1'b1, 0);
    $display("[tb_sbuf_asperity] decoder pass over L_s and flags");
    decoder_pass();
    check(want_flagged > 0 && flagged_rows == want_flagged, $sformatf(
          "%0d flagged codeword bits seen, %0d expected", flagged_rows, want_flagged));
    $display("[tb_sbuf_asperity] %0d flagged codeword bits reached the decoder port", flagged_rows);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "asperity checks failed");
    $finish;
  end

endmodule
