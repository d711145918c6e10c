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
  localparam int unsigned CONFIG_WORDS = 4 + 4 * READS;
  localparam int unsigned WRITE_LAG = 19;
  localparam int unsigned SLOT = TARGET;
  localparam int unsigned CONTEXT = 0;
  localparam int unsigned WATCHDOG_CLOCKS = 400_000;
  localparam string TB_NAME = "tb_sbuf_merge";

  // Stimulus written by the pytest, one stream per read
  logic [31:0] config_words[CONFIG_WORDS];
  logic [L*EQ_W-1:0] fe_sample[READS*MAX_STREAM];
  logic fe_asperity[READS*MAX_STREAM];

  `include "sbuf/tb_sbuf_dut.svh"

  // Ports this test ties off or takes from the front-end stream
  logic merge_go;

  assign rd_start = 1'b0;
  assign rd_fragment = 1'b0;
  assign split_bit = '0;
  assign hard_valid = sample_valid;
  assign hard_first = window_start;
  assign hard_bits = '0;
  assign hard_store = fe_store;
  assign hard_slot = fe_slot;
  assign siso_start = 1'b0;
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
  // of its store are known: window start, request, store end, done
  int window_clock;
  int request_clock;
  int store_end_clock;
  int done_clock;
  logic storing = 1'b0;
  logic requested = 1'b0;
  logic reported = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fe_store && window_start && sample_valid) begin
        window_clock = cycle;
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
        $fdisplay(out_file, "merge %0d %0d %0d %0d", window_clock, request_clock,
                  store_end_clock, done_clock);
      end
    end
  end

  // Stream one read into a slot, and for a combining read raise the request in the clock after
  // the given block, which can come after the last sample
  task automatic stream_read(input int read, input int slot, input int blocks, input int sync_block,
                             input int origin, input int request_block, input bit merge);
    int clocks;
    clocks = (merge && request_block >= blocks) ? request_block + 1 : blocks;
    fe_slot <= jh_slot_t'(slot);
    combine_source <= jh_slot_t'(slot);
    for (int block = 0; block < clocks; block++) begin
      fe_store <= block < blocks;
      window_start <= block == 0;
      sample_valid <= block < blocks;
      sample <= fe_sample[read*MAX_STREAM+(block < blocks ? block : 0)];
      asperity <= fe_asperity[read*MAX_STREAM+(block < blocks ? block : 0)];
      sync_valid <= block == sync_block;
      sync.found_primary <= block == sync_block;
      sync.origin <= jh_index_t'(origin);
      merge_go <= merge && block == request_block;
      @(negedge clk);
    end
    merge_go <= 1'b0;
    fe_store <= 1'b0;
    window_start <= 1'b0;
    sample_valid <= 1'b0;
    sync_valid <= 1'b0;
    @(negedge clk);
  endtask

  // Read the whole frame of the target slot on the SISO port and log every block. Each block
  // is written back behind the reads, as the SISO does, which leaves the samples alone.
  task automatic dump_target(input int blocks);
    int received;
    received = 0;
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
      int origin;
      int stream_blocks;
      int sync_block;
      int request_block;
      origin = int'(config_words[4+4*read]);
      stream_blocks = int'(config_words[5+4*read]);
      sync_block = int'(config_words[6+4*read]);
      request_block = int'(config_words[7+4*read]);
      $display("[tb_sbuf_merge] read %0d into slot %0d: origin %0d, %0d clocks of samples",
               read, read == 0 ? TARGET : read, origin, stream_blocks);
      stream_read(read, read == 0 ? int'(TARGET) : read, stream_blocks, sync_block, origin,
                  request_block, read != 0);
      @(negedge clk);
      while (combine_valid) @(negedge clk);

      // Give the held slot one single error for the first merge to correct
      if (read == 0) begin
        int word;
        word = (origin - int'(config_words[1])) / int'(S) + 10;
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
