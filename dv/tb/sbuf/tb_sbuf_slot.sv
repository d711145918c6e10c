// Sample slot and SISO port testbench

module tb_sbuf_slot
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
  localparam int unsigned NEXT_SLOT = SLOT - 1;
  localparam int unsigned HARD_LAG = 30;
  localparam int unsigned NEXT_BLOCKS = HARD_LAG + 8;
  localparam int unsigned CONTEXT = 1;
  localparam int unsigned PSET = 2;
  localparam int unsigned WRITE_LAG = 19;
  localparam int unsigned CONFIG_WORDS = 24;
  localparam int unsigned FRAGMENT_GAP = 12;
  localparam int unsigned HARD_BITS = 64;
  localparam int unsigned SETUP_CLOCKS = 8;
  localparam int unsigned WATCHDOG_CLOCKS = 200_000;
  localparam string TB_NAME = "tb_sbuf_slot";

  // Stimulus and expected values written by the pytest
  logic [L*EQ_W-1:0] fe_sample_second[MAX_STREAM];
  logic fe_asperity_second[MAX_STREAM];
  logic [L-1:0] fe_hard_second[MAX_STREAM];
  logic [S*SUM_W-1:0] want_sample_flip[MAX_BLOCKS];
  logic [S*READ_COUNT_W-1:0] want_count_flip[MAX_BLOCKS];
  logic [S-1:0] want_asperity_flip[MAX_BLOCKS];
  logic [R*LS_W-1:0] want_ls_flip[COLUMNS];

  `include "sbuf/tb_sbuf_siso_port.svh"

  int singles = 0;
  int doubles = 0;

  always @(posedge clk) begin
    if (rst_n && events[EV_SECDED_SINGLE]) singles++;
    if (rst_n && events[EV_SECDED_DOUBLE]) doubles++;
  end

  // Count correction reports by slot and by context
  int slot_reports[slots(BUILD)];
  int context_reports[CONTEXTS];

  always @(posedge clk) begin
    for (int slot = 0; slot < int'(slots(BUILD)); slot++) begin
      if (rst_n && slot_corrected[slot]) slot_reports[slot]++;
    end
    for (int context_index = 0; context_index < int'(CONTEXTS); context_index++) begin
      if (rst_n && context_corrected[context_index]) context_reports[context_index]++;
    end
  end

  // Check that only the named slot or context reported since the last snapshot
  int slot_snapshot[slots(BUILD)];
  int context_snapshot[CONTEXTS];

  task automatic snapshot_reports();
    slot_snapshot = slot_reports;
    context_snapshot = context_reports;
  endtask

  task automatic check_reports(input int slot_want, input int context_want, input string what);
    for (int slot = 0; slot < int'(slots(BUILD)); slot++) begin
      int seen;
      seen = slot_reports[slot] - slot_snapshot[slot];
      check((slot == slot_want) == (seen > 0), $sformatf(
            "%s: slot %0d reported %0d corrections", what, slot, seen));
    end
    for (int context_index = 0; context_index < int'(CONTEXTS); context_index++) begin
      int seen;
      seen = context_reports[context_index] - context_snapshot[context_index];
      check((context_index == context_want) == (seen > 0), $sformatf(
            "%s: context %0d reported %0d corrections", what, context_index, seen));
    end
    $display("[tb_sbuf_slot] %s reported against slot %0d and context %0d", what, slot_want,
             context_want);
  endtask

  // Flip a bit of a hard path word, banked by word parity with words w and w + 2 in a line
  task automatic flip_hard_word(input int word, input int bit_index);
    int bit_in_line;
    bit_in_line = ((word / 2) % 2) * (int'(HARD_BITS) + 8) + bit_index;
    if (word % 2 == 0) dut.u_slot.g_slot[SLOT].g_bank[0].u_hard.flip_bit(word / 4, bit_in_line);
    else dut.u_slot.g_slot[SLOT].g_bank[1].u_hard.flip_bit(word / 4, bit_in_line);
  endtask

  // Stream the sector through the front-end port, with a missed sync first. The hard bits
  // lag the samples by HARD_LAG blocks, so the next sector's window opens in another slot
  // while this sector's last hard blocks still drain into its own.
  task automatic stream_sector(input int blocks, input int sync_block, input int origin);
    fe_store <= 1'b1;
    hard_store <= 1'b1;
    for (int step = 0; step < blocks + int'(NEXT_BLOCKS); step++) begin
      int hard_block;
      bit next;
      next = step >= blocks;
      hard_block = step - int'(HARD_LAG);
      fe_slot <= jh_slot_t'(next ? NEXT_SLOT : SLOT);
      window_start <= step == 0 || step == blocks;
      sample_valid <= 1'b1;
      sample <= next ? ~fe_sample[step-blocks] : fe_sample[step];
      asperity <= next ? 1'b0 : fe_asperity[step];
      hard_valid <= hard_block >= 0;
      hard_first <= hard_block == 0 || hard_block == blocks;
      hard_slot <= jh_slot_t'(hard_block >= blocks ? NEXT_SLOT : SLOT);
      hard_bits <= hard_block >= blocks ? ~fe_hard[hard_block-blocks] :
          fe_hard[hard_block < 0 ? 0 : hard_block];
      sync_valid <= !next && (step == sync_block - 3 || step == sync_block);
      sync.missed <= step == sync_block - 3;
      sync.found_primary <= step == sync_block;
      sync.origin <= step == sync_block ? jh_index_t'(origin) : jh_index_t'(origin + 77);
      @(negedge clk);
      // Leave a gap now and then, which must change nothing
      if (step % 97 == 5) begin
        sample_valid <= 1'b0;
        hard_valid   <= 1'b0;
        hard_first   <= 1'b0;
        window_start <= 1'b0;
        sync_valid   <= 1'b0;
        @(negedge clk);
      end
    end
    window_start <= 1'b0;
    sample_valid <= 1'b0;
    hard_valid   <= 1'b0;
    hard_first   <= 1'b0;
    sync_valid   <= 1'b0;
    fe_slot      <= jh_slot_t'(SLOT);
    @(negedge clk);
  endtask

  // Sync result of a fragment: a missed search first, then the mark found, if any
  task automatic drive_sync(input int block, input int sync_block, input int kind,
                            input int origin);
    sync_valid <= block == sync_block - 3 || block == sync_block;
    sync.missed <= block == sync_block - 3 || kind == 0;
    sync.found_primary <= block == sync_block && kind == 1;
    sync.found_secondary <= block == sync_block && kind == 2;
    sync.origin <= block == sync_block ? jh_index_t'(origin) : jh_index_t'(origin + 77);
  endtask

  // Stream a split sector: the first fragment, a gap with the fragment pulse, the second
  // fragment, then the next sector's window in another slot. The hard bits lag the samples
  // by HARD_LAG clocks and run on from the first fragment into the second without a marker.
  task automatic stream_split(input int first_blocks, input int second_blocks,
                              input int first_sync, input int first_kind, input int first_origin,
                              input int second_sync, input int second_kind,
                              input int second_origin);
    int second_start;
    int second_end;
    int total;
    second_start = first_blocks + int'(FRAGMENT_GAP);
    second_end = second_start + second_blocks;
    total = second_end + int'(NEXT_BLOCKS);
    rd_start <= 1'b1;
    @(negedge clk);
    rd_start <= 1'b0;
    fe_store <= 1'b1;
    hard_store <= 1'b1;
    for (int clock = 0; clock < total; clock++) begin
      int hard_clock;
      int block;
      bit first;
      bit second;
      bit next;
      first = clock < first_blocks;
      second = clock >= second_start && clock < second_end;
      next = clock >= second_end;
      block = second ? clock - second_start : (next ? clock - second_end : clock);
      fe_slot <= jh_slot_t'(next ? NEXT_SLOT : SLOT);
      rd_start <= clock == second_end;
      rd_fragment <= clock == first_blocks + 2;
      window_start <= clock == 0 || clock == second_start || clock == second_end;
      sample_valid <= first || second || next;
      sample <= next ? ~fe_sample[block] : (second ? fe_sample_second[block] : fe_sample[block]);
      asperity <= second ? fe_asperity_second[block] : (first ? fe_asperity[block] : 1'b0);
      if (first) begin
        drive_sync(block, first_sync, first_kind, first_origin);
      end else if (second) begin
        drive_sync(block, second_sync, second_kind, second_origin);
      end else begin
        sync_valid <= 1'b0;
      end

      // Hard bits of the sample clock HARD_LAG earlier
      hard_clock = clock - int'(HARD_LAG);
      hard_valid <= 1'b0;
      hard_first <= 1'b0;
      hard_slot <= jh_slot_t'(SLOT);
      if (hard_clock >= 0 && hard_clock < first_blocks) begin
        hard_valid <= 1'b1;
        hard_first <= hard_clock == 0;
        hard_bits  <= fe_hard[hard_clock];
      end else if (hard_clock >= second_start && hard_clock < second_end) begin
        hard_valid <= 1'b1;
        hard_bits  <= fe_hard_second[hard_clock-second_start];
      end else if (hard_clock >= second_end) begin
        hard_valid <= 1'b1;
        hard_first <= hard_clock == second_end;
        hard_slot  <= jh_slot_t'(NEXT_SLOT);
        hard_bits  <= ~fe_hard[hard_clock-second_end];
      end
      @(negedge clk);
    end
    window_start <= 1'b0;
    sample_valid <= 1'b0;
    hard_valid   <= 1'b0;
    hard_first   <= 1'b0;
    sync_valid   <= 1'b0;
    rd_start     <= 1'b0;
    rd_fragment  <= 1'b0;
    fe_slot      <= jh_slot_t'(SLOT);
    @(negedge clk);
  endtask

  // One SISO pass, reads one block a clock and writes WRITE_LAG blocks behind. The pass starts
  // with the command handshake and SETUP_CLOCKS clocks of set-up, as in jh_siso.
  task automatic siso_pass(input int blocks, input bit write_back, input int variant);
    int received;
    int bad;
    received = 0;
    bad = 0;
    mismatches = 0;
    siso_start <= 1'b1;
    @(negedge clk);
    siso_start <= 1'b0;
    repeat (SETUP_CLOCKS) @(negedge clk);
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
        if (variant == 2) begin
          good &= compare(1024'(siso_sample), 1024'(want_sample_flip[block]), "sample", block);
          good &= compare(1024'(siso_count), 1024'(want_count_flip[block]), "count", block);
          good &= compare(
              1024'(siso_asperity), 1024'(want_asperity_flip[block]), "asperity", block
          );
        end else begin
          good &= compare(1024'(siso_sample), 1024'(want_sample[block]), "sample", block);
          good &= compare(1024'(siso_count), 1024'(want_count[block]), "count", block);
          good &= compare(1024'(siso_asperity), 1024'(want_asperity[block]), "asperity", block);
        end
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

  // Read every column on the decoder port
  task automatic decoder_pass(input bit flipped);
    int received;
    int bad;
    received = 0;
    bad = 0;
    mismatches = 0;
    for (int cycle = 0; cycle < int'(COLUMNS) + 3; cycle++) begin
      dec_read <= cycle < int'(COLUMNS);
      dec_read_column <= jh_index_t'(cycle);
      @(negedge clk);
      if (dec_read_valid) begin
        logic [R*LS_W-1:0] want;
        want = flipped ? want_ls_flip[received] : want_ls[received];
        if (dec_extrinsic !== want || dec_message_sum !== ld_column[received]) begin
          bad++;
          if (bad <= 4) begin
            for (int row = 0; row < int'(R); row++) begin
              if (dec_extrinsic[row] !== want[row*LS_W+:LS_W]) begin
                $display("[tb_sbuf_slot] column %0d row %0d: L_s %0d want %0d", received, row,
                         $signed(dec_extrinsic[row]), $signed(want[row*LS_W+:LS_W]));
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
    check(bad == 0, $sformatf("decoder pass: %0d columns differ", bad));
  endtask

  initial begin
    string cases;
    int origin;
    int blocks;
    int stream_blocks;
    int single_before;
    int double_before;
    int single_word;
    int double_word;
    int double_code;
    int ls_single_column;
    int ls_double_column;
    int ls_double_code;
    int hard_word;

    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "no +cases= folder");
    load_stimulus(cases);
    $readmemh({cases, "/fe_sample_second.hex"}, fe_sample_second);
    $readmemh({cases, "/fe_asperity_second.hex"}, fe_asperity_second);
    $readmemh({cases, "/fe_hard_second.hex"}, fe_hard_second);
    $readmemh({cases, "/want_sample_flip.hex"}, want_sample_flip);
    $readmemh({cases, "/want_count_flip.hex"}, want_count_flip);
    $readmemh({cases, "/want_asperity_flip.hex"}, want_asperity_flip);
    $readmemh({cases, "/want_ls_flip.hex"}, want_ls_flip);

    origin = int'(config_words[0]);
    stream_blocks = int'(config_words[3]);
    blocks = int'(config_words[5]);
    single_word = int'(config_words[6]);
    double_word = int'(config_words[7]);
    double_code = int'(config_words[8]);
    ls_single_column = int'(config_words[9]);
    ls_double_column = int'(config_words[10]);
    ls_double_code = int'(config_words[11]);

    configure_sets();
    $display("[tb_sbuf_slot] build %0d, origin %0d, mark %0d, secondary offset %0d, %0d blocks",
             BUILD, origin, config_words[1], config_words[2], blocks);
    release_reset();

    // Store the sector and the decoder's L_d
    split_bit = jh_index_t'(config_words[13]);
    if (config_words[12] != 0) begin
      $display("[tb_sbuf_slot] split at bit %0d: fragments of %0d and %0d blocks, marks %0d and %0d",
               config_words[13], stream_blocks, config_words[14], config_words[17],
               config_words[18]);
      stream_split(stream_blocks, int'(config_words[14]), int'(config_words[4]),
                   int'(config_words[17]), origin, int'(config_words[15]),
                   int'(config_words[18]), int'(config_words[16]));
    end else begin
      $display("[tb_sbuf_slot] front-end stream of %0d blocks", stream_blocks);
      stream_sector(stream_blocks, int'(config_words[4]), origin);
    end
    fill_ld();

    // First pass reads the front-end data and writes L_s and the new hard path
    $display("[tb_sbuf_slot] SISO pass with write-back");
    siso_pass(blocks, 1'b1, 0);
    check(singles == 0 && doubles == 0, $sformatf(
          "no SECDED event on clean data (%0d, %0d)", singles, doubles));
    $display("[tb_sbuf_slot] SISO pass reading the new hard path");
    siso_pass(blocks, 1'b0, 1);
    $display("[tb_sbuf_slot] decoder pass over L_s");
    decoder_pass(1'b0);
    if (config_words[12] != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "split sector checks failed");
      $finish;
    end

    // Sample words: one single error and one double error
    $display("[tb_sbuf_slot] SECDED in the sample words");
    single_before = singles;
    double_before = doubles;
    snapshot_reports();
    dut.u_slot.g_slot[SLOT].g_bank[0].u_sample.flip_bit(single_word / 2, 3);
    dut.u_slot.g_slot[SLOT].g_bank[0].u_sample.flip_bit(double_word / 2, double_code * 64 + 5);
    dut.u_slot.g_slot[SLOT].g_bank[0].u_sample.flip_bit(double_word / 2, double_code * 64 + 9);
    siso_pass(blocks, 1'b0, 2);
    check(singles > single_before, "sample single error counted");
    check(doubles > double_before, "sample double error counted");
    check_reports(SLOT, -1, "sample word single error");

    // Undo the sample errors, then one single error in a hard path word
    $display("[tb_sbuf_slot] SECDED in a hard path word");
    dut.u_slot.g_slot[SLOT].g_bank[0].u_sample.flip_bit(single_word / 2, 3);
    dut.u_slot.g_slot[SLOT].g_bank[0].u_sample.flip_bit(double_word / 2, double_code * 64 + 5);
    dut.u_slot.g_slot[SLOT].g_bank[0].u_sample.flip_bit(double_word / 2, double_code * 64 + 9);
    single_before = singles;
    double_before = doubles;
    snapshot_reports();
    hard_word = (origin - int'(config_words[1])) / int'(HARD_BITS) + 20;
    flip_hard_word(hard_word, 17);
    siso_pass(blocks, 1'b0, 1);
    check(singles > single_before && doubles == double_before, $sformatf(
          "hard path single error counted (%0d, %0d)", singles - single_before,
          doubles - double_before));
    check_reports(SLOT, -1, "hard path word single error");

    // L_d words read as SISO priors
    $display("[tb_sbuf_slot] SECDED in an L_d word read as a prior");
    flip_hard_word(hard_word, 17);
    single_before = singles;
    snapshot_reports();
    dut.u_llr.flip_ld_bit(CONTEXT, 7, 72 * 2 + 9);
    siso_pass(blocks, 1'b0, 1);
    check(singles > single_before, "L_d single error counted on the SISO pass");
    check_reports(-1, CONTEXT, "L_d word single error");
    dut.u_llr.flip_ld_bit(CONTEXT, 7, 72 * 2 + 9);

    // L_s words: one single error and one double error
    $display("[tb_sbuf_slot] SECDED in the L_s words");
    single_before = singles;
    double_before = doubles;
    snapshot_reports();
    dut.u_llr.g_ls[CONTEXT].u_ls.flip_bit(ls_single_column, 100);
    dut.u_llr.g_ls[CONTEXT].u_ls.flip_bit(ls_double_column, ls_double_code * 72 + 1);
    dut.u_llr.g_ls[CONTEXT].u_ls.flip_bit(ls_double_column, ls_double_code * 72 + 2);
    decoder_pass(1'b1);
    check(singles == single_before + 1, $sformatf(
          "L_s single error counted once (%0d)", singles - single_before));
    check(doubles == double_before + 1, $sformatf(
          "L_s double error counted once (%0d)", doubles - double_before));
    check_reports(-1, CONTEXT, "L_s word single error");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sample slot checks failed");
    $finish;
  end

endmodule
