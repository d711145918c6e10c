// RS decoder testbench

module tb_rsdec #(
    parameter int BUILD_ID = 0
);
  import jh_pkg::*;

  localparam int MAX_SECTORS = 16;
  localparam int ENTRY_WORDS = 286;
  localparam int DATA_INDEXES = 264;
  localparam int WATCHDOG = 200000;
  localparam int READ_LATENCY = 2;
  localparam int REARMS = 2;

  logic clk;
  logic rst_n;
  logic flush;
  logic rearm_write;
  logic rearm_taken;
  logic armed;
  logic rd_start;
  jh_tag_t rd_start_tag;
  int start_count;
  jh_tag_t start_tags[MAX_SECTORS];
  int rearm_before[REARMS];
  int rearm_new[REARMS];
  jh_pset_t psets[PSETS];

  logic release_valid;
  logic release_ready;
  jh_release_t release_sector;
  logic rs_read;
  jh_entry_t rs_entry;
  jh_index_t rs_read_index;
  logic rs_read_valid;
  logic [2*DATA_W-1:0] rs_read_data;
  logic [2*DATA_W-1:0] rs_read_erase;
  logic rs_read_error;
  logic rs_read_corrected;
  logic entry_free_valid;
  jh_entry_t entry_free;
  logic rs_success;
  logic rd_tvalid;
  logic rd_tready;
  logic [DATA_W-1:0] rd_tdata;
  logic rd_tlast;
  jh_tag_t rd_tuser;
  logic st_tvalid;
  logic st_tready;
  logic [STATUS_W-1:0] st_tdata;
  logic done_valid;
  jh_fmt_status_t done;
  logic [STATUS_OWED_W-1:0] status_owed;
  logic [EVENTS-1:0] events;

  // Take a rearm only while disarmed, as the recovery unit does
  assign rearm_taken = rearm_write & ~armed;

  jh_rsdec #(
      .BUILD(jh_build_e'(BUILD_ID))
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .rearm_taken_i      (rearm_taken),
      .rd_start_i         (rd_start),
      .rd_start_tag_i     (rd_start_tag),
      .psets_i            (psets),
      .release_valid_i    (release_valid),
      .release_ready_o    (release_ready),
      .release_i          (release_sector),
      .rs_read_o          (rs_read),
      .rs_entry_o         (rs_entry),
      .rs_read_index_o    (rs_read_index),
      .rs_read_valid_i    (rs_read_valid),
      .rs_read_data_i     (rs_read_data),
      .rs_read_erase_i    (rs_read_erase),
      .rs_read_error_i    (rs_read_error),
      .rs_read_corrected_i(rs_read_corrected),
      .entry_free_valid_o (entry_free_valid),
      .entry_free_o       (entry_free),
      .rs_success_o       (rs_success),
      .m_rd_tvalid_o      (rd_tvalid),
      .m_rd_tready_i      (rd_tready),
      .m_rd_tdata_o       (rd_tdata),
      .m_rd_tlast_o       (rd_tlast),
      .m_rd_tuser_o       (rd_tuser),
      .m_st_tvalid_o      (st_tvalid),
      .m_st_tready_i      (st_tready),
      .m_st_tdata_o       (st_tdata),
      .done_valid_o       (done_valid),
      .done_o             (done),
      .status_owed_o      (status_owed),
      .events_o           (events)
  );

  // Case contents
  int sector_count;
  int rd_ready_percent;
  int st_ready_percent;
  int release_gap;
  int flush_sector;
  int flush_beat;
  int status_hold_clocks;
  logic [2*DATA_W-1:0] entry_words[MAX_SECTORS][ENTRY_WORDS];
  logic [DATA_W-1:0] expect_beats[MAX_SECTORS][BEATS];
  jh_release_t sectors[MAX_SECTORS];
  int error_index[MAX_SECTORS];
  int mode[MAX_SECTORS];
  int after_flush[MAX_SECTORS];
  int expect_code[MAX_SECTORS];
  int expect_cause[MAX_SECTORS];
  int expect_errors[MAX_SECTORS];
  int expect_erasures[MAX_SECTORS];
  int expect_success[MAX_SECTORS];
  int corrected_index[MAX_SECTORS];
  int entry_owner[MAX_ENTRIES];

  int passed;
  int failed;
  longint cycle;
  longint release_cycle[MAX_SECTORS];
  longint first_beat_cycle[MAX_SECTORS];
  longint last_beat_cycle[MAX_SECTORS];
  logic flush_done;

  task automatic check(logic condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Load the case file written by the test
  task automatic load_case(string path);
    int fd;
    int count;
    int value;
    logic [LBA_W-1:0] lba;
    int secondary_sync;
    int budget_hit;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open case file %s", path);
    end
    count = $fscanf(
        fd,
        "%d %d %d %d %d %d",
        sector_count,
        rd_ready_percent,
        st_ready_percent,
        release_gap,
        flush_sector,
        flush_beat
    );
    for (int p = 0; p < PSETS; p++) begin
      psets[p] = '0;
      count = $fscanf(fd, "%d", value);
      psets[p].rs_parity = RS_PARITY_W'(value);
      count = $fscanf(fd, "%d", value);
      psets[p].erase_cap = RS_PARITY_W'(value);
    end
    for (int k = 0; k < sector_count; k++) begin
      sectors[k] = '0;
      count = $fscanf(fd, "%d", value);
      sectors[k].tag = jh_tag_t'(value);
      count = $fscanf(fd, "%h", lba);
      sectors[k].lba = lba;
      count = $fscanf(fd, "%d", value);
      sectors[k].pset = jh_pset_id_t'(value);
      count = $fscanf(fd, "%d", value);
      sectors[k].entry = jh_entry_t'(value);
      count = $fscanf(fd, "%d", value);
      sectors[k].stored = value[0];
      count = $fscanf(fd, "%d", value);
      sectors[k].code = jh_code_e'(value);
      count = $fscanf(fd, "%d", value);
      sectors[k].exit_reason = jh_exit_e'(value);
      count = $fscanf(fd, "%d", value);
      sectors[k].iterations = jh_iter_t'(value);
      sectors[k].unsatisfied = 11'(k * 3);
      sectors[k].reads = 2'(k);
      sectors[k].asperity = k[0];
      sectors[k].timing_lost = k[1];
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          error_index[k],
          mode[k],
          after_flush[k],
          expect_code[k],
          expect_cause[k],
          expect_errors[k],
          expect_erasures[k],
          expect_success[k]
      );
      count = $fscanf(fd, "%d %d %d", secondary_sync, budget_hit, corrected_index[k]);
      sectors[k].secondary_sync = secondary_sync[0];
      sectors[k].budget_hit = budget_hit[0];
      for (int i = 0; i < ENTRY_WORDS; i++) begin
        count = $fscanf(fd, "%h", entry_words[k][i]);
      end
      for (int b = 0; b < BEATS; b++) begin
        count = $fscanf(fd, "%h", expect_beats[k][b]);
      end
      if (count != 1) begin
        $fatal(1, "case file %s ends early at sector %0d", path, k);
      end
    end
    $fclose(fd);
    $display("[tb] loaded %0d sectors from %s", sector_count, path);
  endtask

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Entry read port, fixed latency of two clocks
  logic [READ_LATENCY-1:0] pipe_valid;
  jh_entry_t pipe_entry[READ_LATENCY];
  jh_index_t pipe_index[READ_LATENCY];
  logic [2*DATA_W-1:0] noise;

  always @(posedge clk) begin
    pipe_valid[0] <= rs_read;
    pipe_entry[0] <= rs_entry;
    pipe_index[0] <= rs_read_index;
    pipe_valid[1] <= pipe_valid[0];
    pipe_entry[1] <= pipe_entry[0];
    pipe_index[1] <= pipe_index[0];
    noise <= {$urandom, $urandom, $urandom, $urandom};
    if (rs_read) begin
      check(int'(rs_read_index) < ENTRY_WORDS, "read index inside the entry map");
    end
  end

  always_comb begin
    int owner;
    int index;
    owner = entry_owner[pipe_entry[1]];
    index = int'(pipe_index[1]);
    rs_read_valid = pipe_valid[1];
    rs_read_data = noise;
    rs_read_erase = ~noise;
    rs_read_error = 1'b0;
    rs_read_corrected = 1'b0;
    if (pipe_valid[1] && owner >= 0 && index < ENTRY_WORDS) begin
      if (index < DATA_INDEXES) begin
        rs_read_data = entry_words[owner][index];
      end else begin
        rs_read_erase = entry_words[owner][index];
      end
      rs_read_error = (index == error_index[owner]);
      rs_read_corrected = (index == corrected_index[owner]);
    end
  end

  // Read stream monitor and back-pressure
  int out_sector;
  int out_beat;
  int data_errors;
  int flush_countdown;

  function automatic int next_output(int from);
    int k;
    k = from;
    while (k < sector_count && mode[k] == 2) begin
      k++;
    end
    return k;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd_tvalid && rd_tready) begin
      if (out_sector >= sector_count) begin
        check(1'b0, "beat after the last expected sector");
      end else begin
        if (out_beat == 0) begin
          first_beat_cycle[out_sector] = cycle;
          data_errors = 0;
          check(rd_tuser == sectors[out_sector].tag, $sformatf("tag of sector %0d", out_sector));
        end
        if (mode[out_sector] == 0 && rd_tdata != expect_beats[out_sector][out_beat]) begin
          if (data_errors < 3) begin
            $display("  sector %0d beat %0d: got %h expected %h", out_sector, out_beat, rd_tdata,
                     expect_beats[out_sector][out_beat]);
          end
          data_errors++;
        end
        if (out_sector == flush_sector && out_beat == flush_beat) begin
          flush_countdown = 1;
        end
        if (rd_tlast != (out_beat == BEATS - 1)) begin
          check(1'b0, $sformatf("TLAST of sector %0d at beat %0d", out_sector, out_beat));
        end
        if (rd_tlast) begin
          last_beat_cycle[out_sector] = cycle;
          check(data_errors == 0, $sformatf(
                "data of sector %0d (%0d bad beats)", out_sector, data_errors));
          $display("[tb] sector %0d: last beat at cycle %0d, latency %0d clocks", out_sector,
                   cycle, cycle - release_cycle[out_sector]);
          $display("latency %0d %0d", out_sector, cycle - release_cycle[out_sector]);
          if (out_sector > 0 && last_beat_cycle[out_sector-1] > 0) begin
            $display("gap %0d %0d", out_sector,
                     first_beat_cycle[out_sector] - last_beat_cycle[out_sector-1] - 1);
          end
          out_sector = next_output(out_sector + 1);
          out_beat   = 0;
        end else begin
          out_beat++;
        end
      end
    end
    rd_tready <= ($urandom_range(99) < rd_ready_percent);
  end

  // Pulse the flush one clock after the chosen beat
  always @(posedge clk) begin
    flush <= 1'b0;
    if (flush_countdown > 0) begin
      flush_countdown = 0;
      flush <= 1'b1;
      flush_done <= 1'b1;
      $display("[tb] flush at cycle %0d", cycle + 1);
    end
  end

  // Status stream monitor
  int status_sector;
  logic status_waiting = 1'b0;
  logic [STATUS_W-1:0] status_waiting_data;
  always @(posedge clk) begin
    jh_status_t status;
    int k;

    // Check that a record offered without ready stays on the bus unchanged
    if (rst_n && status_waiting) begin
      check(st_tvalid && st_tdata == status_waiting_data, "status record held while not ready");
    end
    status_waiting <= rst_n && st_tvalid && !st_tready;
    status_waiting_data <= st_tdata;
    if (rst_n && st_tvalid && st_tready) begin
      status = jh_status_t'(st_tdata[STATUS_BITS-1:0]);
      k = status_sector;
      if (k >= sector_count) begin
        check(1'b0, "status record after the last sector");
      end else begin
        check(st_tdata[STATUS_W-1:STATUS_BITS] == '0, "status upper bits zero");
        check(
            status.tag == sectors[k].tag && status.lba == sectors[k].lba &&
              status.pset == sectors[k].pset && status.exit_reason == sectors[k].exit_reason &&
              status.iterations == sectors[k].iterations &&
              status.unsatisfied == sectors[k].unsatisfied && status.reads == sectors[k].reads,
            $sformatf("status copy fields of sector %0d", k));
        check(
            status.secondary_sync == sectors[k].secondary_sync &&
              status.budget_hit == sectors[k].budget_hit && status.asperity == sectors[k].asperity &&
              status.timing_lost == sectors[k].timing_lost,
            $sformatf(
            "status flags of sector %0d: secondary_sync %0d budget_hit %0d asperity %0d %s %0d",
            k, status.secondary_sync, status.budget_hit, status.asperity, "timing_lost",
            status.timing_lost));
        check(int'(status.code) == expect_code[k] && int'(status.cause) == expect_cause[k],
              $sformatf(
              "status code of sector %0d: got %0d/%0d expected %0d/%0d",
              k,
              status.code,
              status.cause,
              expect_code[k],
              expect_cause[k]
              ));
        if (mode[k] == 0) begin
          check(status.memory_corrected == (sectors[k].stored && corrected_index[k] >= 0), $sformatf(
                "memory_corrected %0d of sector %0d", status.memory_corrected, k));
          check(
              int'(status.rs_errors) == expect_errors[k] &&
                int'(status.rs_erasures) == expect_erasures[k],
              $sformatf(
              "counts of sector %0d: got %0d/%0d expected %0d/%0d",
              k,
              status.rs_errors,
              status.rs_erasures,
              expect_errors[k],
              expect_erasures[k]
              ));
        end
        $display("[tb] status of sector %0d: code %0d cause %0d errors %0d erasures %0d", k,
                 status.code, status.cause, status.rs_errors, status.rs_erasures);
        status_sector = next_output(k + 1);
      end
    end
    st_tready <= cycle >= longint'(status_hold_clocks) && ($urandom_range(99) < st_ready_percent);
  end

  // Records that a flush in this clock would leave owed. A record is queued with each TLAST
  // transfer and leaves with its status transfer, and a packet is open from its first presented
  // beat until its TLAST transfers.
  int records_waiting = 0;
  bit packet_open = 1'b0;
  int owed_clocks = 0;
  int owed_most = 0;
  int owed_errors = 0;
  int owed_at_flush = -1;
  bit last_at_flush = 1'b0;
  always @(posedge clk) begin
    int waiting;
    bit last_transfer;
    bit open;
    if (!rst_n) begin
      records_waiting <= 0;
      packet_open <= 1'b0;
    end else begin
      last_transfer = rd_tvalid && rd_tready && rd_tlast;
      waiting = records_waiting + int'(last_transfer) - int'(st_tvalid && st_tready);
      open = !last_transfer && (rd_tvalid || packet_open);
      owed_clocks++;
      if (waiting + int'(open) > owed_most) owed_most = waiting + int'(open);
      if (int'(status_owed) != waiting + int'(open)) begin
        owed_errors++;
        if (owed_errors <= 3) begin
          $display("  status_owed_o %0d, expected %0d (%0d queued, packet open %0d)",
                   status_owed, waiting + int'(open), waiting, open);
        end
      end
      if (flush) begin
        owed_at_flush = waiting + int'(open);
        last_at_flush = last_transfer;
        $display("[tb] %0d status records owed at the flush, TLAST %0s in its clock",
                 owed_at_flush, last_transfer ? "transferred" : "not transferred");
      end
      records_waiting <= waiting;
      packet_open <= open;
    end
  end

  // Completions to sequencing
  int done_sector;
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      check(
          done_sector < sector_count && done.tag == sectors[done_sector].tag &&
            int'(done.code) == expect_code[done_sector] && done.op == OP_READ &&
            done.timing_lost == sectors[done_sector].timing_lost,
          $sformatf("completion of sector %0d", done_sector));
      check(rd_tvalid && rd_tready && rd_tlast, "completion with the last beat");
      done_sector = next_output(done_sector + 1);
    end
  end

  // Entry release and decode success, checked without flush; a sector
  // without errors may finish before an older one whose search still runs
  int free_count;
  int success_count;
  logic freed[MAX_SECTORS];
  logic released[MAX_SECTORS];
  logic started[MAX_SECTORS];
  always @(posedge clk) begin
    int k;
    if (rst_n && entry_free_valid && flush_sector < 0) begin
      k = 0;
      while (k < sector_count && !(released[k] && sectors[k].stored && !freed[k] &&
                                   sectors[k].entry == entry_free)) begin
        k++;
      end
      check(k < sector_count, $sformatf("entry free of entry %0d", entry_free));
      if (k < sector_count) begin
        freed[k] = 1'b1;
        check(rs_success == expect_success[k][0], $sformatf("decode success of sector %0d", k));
      end
      free_count++;
    end
    if (rst_n && rs_success) begin
      success_count++;
    end
  end

  // Read the tags of the read starts in start order, by default the sectors' own tags
  task automatic load_starts();
    string path;
    int fd;
    int count;
    int value;
    for (int k = 0; k < sector_count; k++) begin
      start_tags[k] = sectors[k].tag;
    end
    if ($value$plusargs("starts=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "cannot open start file %s", path);
      end
      for (int k = 0; k < sector_count; k++) begin
        count = $fscanf(fd, "%d", value);
        if (count != 1) begin
          $fatal(1, "start file %s ends early at start %0d", path, k);
        end
        start_tags[k] = jh_tag_t'(value);
      end
      $fclose(fd);
      $display("[tb] loaded %0d start tags from %s", sector_count, path);
    end
  endtask

  // Start the reads of the sectors below a count, one a clock
  task automatic start_reads(int count);
    for (int k = 0; k < count && k < sector_count; k++) begin
      if (!started[k]) begin
        started[k] = 1'b1;
        rd_start = 1'b1;
        rd_start_tag = start_tags[start_count];
        start_count++;
        @(negedge clk);
        rd_start = 1'b0;
        rd_start_tag = '0;
      end
    end
  endtask

  // Count the started sectors whose completion has not been seen
  function automatic int reads_open();
    int open;
    open = 0;
    for (int k = done_sector; k < sector_count; k++) begin
      if (started[k] && mode[k] == 0) begin
        open++;
      end
    end
    return open;
  endfunction

  // Release sectors in order, driving and sampling at the falling edge
  // A gap of -1 draws 0 to 20 clocks, and -2 waits until the stream is idle
  // Sectors below rearm_new belong to the older sequences, so their reads start before the rearm
  task automatic release_one(int k);
    int gap;
    gap = (release_gap == -1) ? $urandom_range(20) : ((release_gap < 0) ? 0 : release_gap);
    if (release_gap == -2) begin
      while (out_sector < k || status_sector < k) @(negedge clk);
      repeat (4) @(negedge clk);
    end
    repeat (gap) @(negedge clk);
    for (int r = 0; r < REARMS; r++) begin
      if (k == rearm_before[r]) begin
        start_reads(rearm_new[r]);
        rearm_write = 1'b1;
        $display("[tb] rearm written before sector %0d at cycle %0d, %s", k, cycle,
                 armed ? "ignored while armed" : "taken");
        $display("rearm reads open %0d", reads_open());
        @(negedge clk);
        rearm_write = 1'b0;
      end
    end
    // Start a sector after the flush only once the pulse is over, as the recovery unit does
    if (after_flush[k] != 0) begin
      while (!flush_done || flush) @(negedge clk);
    end
    start_reads(k + 1);
    entry_owner[sectors[k].entry] = k;
    release_valid = 1'b1;
    release_sector = sectors[k];
    while (!release_ready && !(mode[k] == 2 && flush_done)) begin
      @(negedge clk);
    end
    @(posedge clk);
    release_cycle[k] = cycle;
    released[k] = 1'b1;
    @(negedge clk);
    release_valid = 1'b0;
  endtask

  // Hold reset with both streams ready and check that every output is 0
  task automatic hold_reset(int clocks);
    rst_n     = 1'b0;
    rd_tready = 1'b1;
    st_tready = 1'b1;
    for (int clock = 0; clock < clocks; clock++) begin
      @(negedge clk);
      check(release_ready === 1'b0, "release_ready_o is 0 in reset");
      check(rs_read === 1'b0 && rs_entry === '0 && rs_read_index === '0,
            "entry read outputs are 0 in reset");
      check(entry_free_valid === 1'b0 && entry_free === '0, "entry free outputs are 0 in reset");
      check(rs_success === 1'b0, "rs_success_o is 0 in reset");
      check(rd_tvalid === 1'b0 && rd_tdata === '0 && rd_tlast === 1'b0 && rd_tuser === '0,
            "read stream outputs are 0 in reset");
      check(st_tvalid === 1'b0, "m_st_tvalid_o is 0 in reset");
      check(st_tdata === '0, $sformatf("m_st_tdata_o is 0 in reset, got %0h", st_tdata));
      check(done_valid === 1'b0 && done === '0, "completion outputs are 0 in reset");
      check(events === '0, "events_o is 0 in reset");
    end
    $display("[tb] every output checked over %0d clocks in reset", clocks);
  endtask

  initial begin
    string path;
    int expected_sectors;
    int success_expected;
    passed = 0;
    failed = 0;
    cycle = 0;
    flush = 1'b0;
    rearm_write = 1'b0;
    rd_start = 1'b0;
    rd_start_tag = '0;
    start_count = 0;
    armed = $test$plusargs("rearm_armed");
    if (!$value$plusargs("rearm_before=%d", rearm_before[0])) rearm_before[0] = -1;
    if (!$value$plusargs("rearm_new=%d", rearm_new[0]) || rearm_new[0] < 0) begin
      rearm_new[0] = rearm_before[0];
    end
    if (!$value$plusargs("rearm_next_before=%d", rearm_before[1])) rearm_before[1] = -1;
    if (!$value$plusargs("rearm_next_new=%d", rearm_new[1]) || rearm_new[1] < 0) begin
      rearm_new[1] = rearm_before[1];
    end
    flush_done = 1'b0;
    flush_countdown = 0;
    release_valid = 1'b0;
    release_sector = '0;
    rd_tready = 1'b0;
    st_tready = 1'b0;
    out_beat = 0;
    free_count = 0;
    success_count = 0;
    for (int e = 0; e < MAX_ENTRIES; e++) begin
      entry_owner[e] = -1;
    end
    for (int k = 0; k < MAX_SECTORS; k++) begin
      release_cycle[k]   = 0;
      last_beat_cycle[k] = 0;
      freed[k]           = 1'b0;
      released[k]        = 1'b0;
      started[k]         = 1'b0;
    end
    if ($test$plusargs("reset_hold")) begin
      hold_reset(8);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) begin
        $fatal(1, "%0d checks failed", failed);
      end
      $finish;
    end
    if (!$value$plusargs("status_hold=%d", status_hold_clocks)) status_hold_clocks = 0;
    if (!$value$plusargs("case=%s", path)) begin
      $fatal(1, "no +case= file given");
    end
    load_case(path);
    load_starts();
    out_sector = next_output(0);
    status_sector = out_sector;
    done_sector = out_sector;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);

    for (int k = 0; k < sector_count; k++) begin
      release_one(k);
      $display("[tb] released sector %0d (tag %0d) at cycle %0d", k, sectors[k].tag, cycle);
    end

    // Wait for every record, then for anything extra
    while (status_sector < sector_count || out_sector < sector_count) @(posedge clk);
    repeat (2000) @(posedge clk);

    expected_sectors = 0;
    success_expected = 0;
    for (int k = 0; k < sector_count; k++) begin
      if (mode[k] != 2) expected_sectors++;
      if (sectors[k].stored && expect_success[k] != 0) success_expected++;
    end
    check(done_sector >= sector_count, "every completion seen");
    if (flush_sector < 0) begin
      for (int k = 0; k < sector_count; k++) begin
        check(freed[k] == sectors[k].stored, $sformatf("entry of sector %0d freed once", k));
      end
      check(success_count == success_expected, "decode success count");
    end
    check(!rd_tvalid && !st_tvalid, "streams idle at the end");
    check(owed_clocks > 0 && owed_errors == 0, $sformatf(
          "status_owed_o in %0d of %0d clocks", owed_clocks - owed_errors, owed_clocks));
    $display("[tb] status_owed_o compared over %0d clocks, at most %0d owed", owed_clocks,
             owed_most);
    $display("[tb] %0d sectors out of %0d released", expected_sectors, sector_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "%0d checks failed", failed);
    end
    $finish;
  end

endmodule
