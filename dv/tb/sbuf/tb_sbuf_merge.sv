// Re-read merge testbench

module tb_sbuf_merge
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD),
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned R = dec_rows(BUILD)
);

  localparam int unsigned READS = 5;
  localparam int unsigned MAX_STREAM = 12000;
  localparam int unsigned MAX_BLOCKS = 2400;
  localparam int unsigned TARGET = 0;
  localparam int unsigned PSET = 1;
  localparam int unsigned READ_WORDS = 10;
  localparam int unsigned CONFIG_WORDS = 5 + READ_WORDS * READS;
  localparam int unsigned WRITE_LAG = 19;
  localparam int unsigned SETUP_CLOCKS = 9;
  localparam int unsigned FRAGMENT_GAP = 40;
  localparam int unsigned SLOT = TARGET;
  localparam int unsigned CONTEXT = 0;
  localparam int unsigned WATCHDOG_CLOCKS = 400_000;
  localparam string TB_NAME = "tb_sbuf_merge";

  // Stimulus written by the pytest, one stream per read with a split read's fragments in turn
  logic [31:0] config_words[CONFIG_WORDS];
  logic [L*EQ_W-1:0] fe_sample[READS*MAX_STREAM];
  logic fe_asperity[READS*MAX_STREAM];

  `include "sbuf/tb_sbuf_dut.svh"

  // Ports this test ties off or takes from the front-end stream
  logic merge_go;

  assign rd_start = 1'b0;
  assign hard_valid = sample_valid;
  assign hard_bits = '0;
  assign hard_store = fe_store;
  assign hard_slot = fe_slot;
  assign siso_write_hard = '0;
  assign siso_write_extrinsic = '0;
  assign dec_read = 1'b0;
  assign dec_read_column = '0;
  assign dec_write = 1'b0;
  assign dec_write_column = '0;
  assign dec_write_message_sum = '0;
  assign combine_target = jh_slot_t'(TARGET);

  int out_file;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Count correction reports by slot
  int slot_reports[slots(BUILD)];

  always @(posedge clk) begin
    for (int slot = 0; slot < int'(slots(BUILD)); slot++) begin
      if (rst_n && slot_corrected[slot]) slot_reports[slot]++;
    end
  end

  // Raise the request on the stimulus, drop it in the clock after the done pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      combine_valid <= 1'b0;
    end else if (merge_go) begin
      combine_valid <= 1'b1;
    end else if (combine_valid && combine_done) begin
      combine_valid <= 1'b0;
    end
  end

  // Log the clocks of each merge as the buffer sees them, once both its done pulse and the end
  // of its store are known: both window starts, request, store end, done
  int window_clock;
  int second_window_clock;
  int request_clock;
  int store_end_clock;
  int done_clock;
  logic storing = 1'b0;
  logic requested = 1'b0;
  logic reported = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fe_store && window_start && sample_valid && !hard_first) begin
        second_window_clock = cycle;
      end else if (fe_store && window_start && sample_valid) begin
        window_clock = cycle;
        second_window_clock = -1;
        storing = 1'b1;
      end else if (storing && !fe_store) begin
        store_end_clock = cycle;
        storing = 1'b0;
      end
      if (combine_valid && !requested) begin
        request_clock = cycle;
        requested = 1'b1;
        reported = 1'b0;
      end
      if (combine_valid && combine_done) begin
        done_clock = cycle;
        requested = 1'b0;
      end
      if (!requested && !reported && !storing) begin
        reported = 1'b1;
        $display("[tb_sbuf_merge] merge into slot %0d done %0d clocks after its request, %0d after the last sample",
                 TARGET, done_clock - request_clock, done_clock - store_end_clock + 1);
        $fdisplay(out_file, "merge %0d %0d %0d %0d %0d", window_clock, second_window_clock,
                  request_clock, store_end_clock, done_clock);
      end
    end
  end

  // Drive the sync result of one fragment: 0 no mark, 1 primary, 2 secondary
  task automatic drive_sync(input bit now, input int kind, input int origin);
    sync_valid <= now;
    sync.missed <= now && kind == 0;
    sync.found_primary <= now && kind == 1;
    sync.found_secondary <= now && kind == 2;
    sync.origin <= jh_index_t'(kind == 0 ? 0 : origin);
  endtask

  // Stream one read into a slot, a split read's second fragment after a gate gap, and for a
  // combining read raise the request at the given clock, which can come after the last sample
  task automatic stream_read(input int read, input int slot, input bit merge);
    int base;
    int first_blocks;
    int second_start;
    int second_end;
    int request;
    int clocks;
    bit split;
    base = 5 + int'(READ_WORDS) * read;
    first_blocks = int'(config_words[base+1]);
    request = int'(config_words[base+3]);
    split = config_words[base+4] != 0;
    second_start = first_blocks + int'(FRAGMENT_GAP);
    second_end = split ? second_start + int'(config_words[base+7]) : first_blocks;
    clocks = (merge && request >= second_end) ? request + 1 : second_end;
    fe_slot <= jh_slot_t'(slot);
    combine_source <= jh_slot_t'(slot);
    split_bit <= jh_index_t'(config_words[base+5]);
    for (int clock = 0; clock < clocks; clock++) begin
      bit first;
      bit second;
      int block;
      first = clock < first_blocks;
      second = split && clock >= second_start && clock < second_end;
      block = second ? clock - int'(FRAGMENT_GAP) : (first ? clock : 0);
      fe_store <= clock < second_end;
      rd_fragment <= split && clock == first_blocks + 2;
      window_start <= clock == 0 || (second && clock == second_start);
      hard_first <= clock == 0;
      sample_valid <= first || second;
      sample <= fe_sample[read*MAX_STREAM+block];
      asperity <= (first || second) && fe_asperity[read*MAX_STREAM+block];
      if (second) begin
        drive_sync(clock - second_start == int'(config_words[base+8]),
                   int'(config_words[base+9] >> 2) & 3, int'(config_words[base+6]));
      end else begin
        drive_sync(first && clock == int'(config_words[base+2]), int'(config_words[base+9]) & 3,
                   int'(config_words[base]));
      end
      merge_go <= merge && clock == request;
      @(negedge clk);
    end
    merge_go <= 1'b0;
    fe_store <= 1'b0;
    window_start <= 1'b0;
    hard_first <= 1'b0;
    sample_valid <= 1'b0;
    sync_valid <= 1'b0;
    rd_fragment <= 1'b0;
    @(negedge clk);
  endtask

  // Read the whole frame of the target slot on the SISO port and log every block. Each block
  // is written back behind the reads, as the SISO does, which leaves the samples alone.
  task automatic dump_target(input int blocks);
    int received;
    received = 0;
    siso_start <= 1'b1;
    @(negedge clk);
    siso_start <= 1'b0;
    repeat (SETUP_CLOCKS) @(negedge clk);
    for (int step = 0; step < blocks + int'(WRITE_LAG) + 4; step++) begin
      int back;
      back = step - int'(WRITE_LAG);
      siso_read <= step < blocks;
      siso_read_position <= jh_index_t'(step * S);
      siso_write <= back >= 0 && back < blocks;
      siso_write_position <= jh_index_t'((back < 0 ? 0 : back) * S);
      @(negedge clk);
      if (siso_read_valid) begin
        $fdisplay(out_file, "block %0d %h %h %h", received, siso_sample, siso_count,
                  siso_asperity);
        received++;
      end
    end
    siso_read <= 1'b0;
    siso_write <= 1'b0;
    check(received == blocks, $sformatf("dump returned %0d of %0d blocks", received, blocks));
  endtask

  initial begin
    string cases;
    string out_path;
    int reads;
    int blocks;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "no +cases= folder");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out= file");
    $readmemh({cases, "/config.hex"}, config_words);
    $readmemh({cases, "/fe_sample.hex"}, fe_sample);
    $readmemh({cases, "/fe_asperity.hex"}, fe_asperity);
    reads = int'(config_words[0]);
    blocks = int'(config_words[2]);
    out_file = $fopen(out_path, "w");

    fe_store = 1'b0;
    fe_slot = '0;
    rd_fragment = 1'b0;
    split_bit = '0;
    hard_first = 1'b0;
    siso_start = 1'b0;
    sync_valid = 1'b0;
    sync = '0;
    window_start = 1'b0;
    sample_valid = 1'b0;
    sample = '0;
    asperity = 1'b0;
    siso_read = 1'b0;
    siso_read_position = '0;
    siso_write = 1'b0;
    siso_write_position = '0;
    merge_go = 1'b0;
    combine_source = '0;
    for (int index = 0; index < int'(PSETS); index++) psets[index] = '0;
    psets[PSET].mark_len = MARK_LEN_W'(config_words[1]);
    psets[PSET].secondary_offset = jh_index_t'(config_words[3]);
    $display("[tb_sbuf_merge] build %0d, %0d reads, mark %0d, %0d SISO blocks", BUILD, reads,
             config_words[1], blocks);
    release_reset();

    // The held read, then each retry merged into it while it streams
    for (int read = 0; read < reads; read++) begin
      int base;
      base = 5 + int'(READ_WORDS) * read;
      $display("[tb_sbuf_merge] read %0d into slot %0d: origin %0d, %0d clocks of samples%s",
               read, read == 0 ? TARGET : read, config_words[base], config_words[base+1],
               config_words[base+4] == 0 ? "" : $sformatf(
               ", split at bit %0d, second origin %0d, %0d clocks", config_words[base+5],
               config_words[base+6], config_words[base+7]));
      stream_read(read, read == 0 ? int'(TARGET) : read, read != 0);
      @(negedge clk);
      while (combine_valid) @(negedge clk);

      // Give the held slot one single error for the first merge to correct
      if (read == 0) begin
        int word;
        word = int'(config_words[4]);
        if (word % 2 == 0) dut.u_slot.g_slot[TARGET].g_bank[0].u_sample.flip_bit(word / 2, 3);
        else dut.u_slot.g_slot[TARGET].g_bank[1].u_sample.flip_bit(word / 2, 3);
        $display("[tb_sbuf_merge] single error in word %0d of the held slot", word);
      end
    end

    // Only the merges report the error, each against its source slot
    for (int slot = 0; slot < int'(slots(BUILD)); slot++) begin
      check((slot == 1) == (slot_reports[slot] > 0), $sformatf(
            "slot %0d reported %0d corrections", slot, slot_reports[slot]));
    end
    $display("[tb_sbuf_merge] merge correction reported against source slot 1 (%0d clocks)",
             slot_reports[1]);

    $display("[tb_sbuf_merge] SISO read of the held slot");
    dump_target(blocks);
    check(events[EV_SECDED_DOUBLE] == 1'b0, "no double error");
    $fclose(out_file);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "merge checks failed");
    $finish;
  end

endmodule
