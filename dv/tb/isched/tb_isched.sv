// Scheduler testbench

module tb_isched
  import jh_pkg::*;
  import jh_isched_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
);

  localparam int unsigned MAX_SECTORS = 256;
  localparam int unsigned MAX_WINDOWS = 32;
  localparam int unsigned MAX_PULSES = 16;
  localparam int FLAG_MERGE = 32;
  localparam int FLAG_RS_FAIL = 64;
  localparam int FLAG_NO_ARRIVAL = 256;
  localparam int unsigned SISO_LENGTH = siso_clocks(BUILD);
  localparam int unsigned DEC_LENGTH = dec_clocks(BUILD);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush;
  jh_pset_t psets[PSETS];

  logic rd_start;
  jh_read_sector_t rd_sector = '0;
  logic rd_fragment;
  logic window_start;
  logic sync_valid;
  logic sync_missed;
  logic sync_secondary;
  logic asperity;
  logic aborted;
  logic timing_lost;
  logic arrival_valid;
  logic arrival_clean;
  logic hard_first;
  logic info_first;
  logic fe_store;
  jh_slot_t fe_slot;
  jh_entry_t fe_entry;
  logic hard_store;
  jh_slot_t hard_slot;
  logic info_store;
  jh_entry_t info_entry;
  logic siso_cmd_valid;
  logic siso_cmd_ready;
  jh_siso_cmd_t siso_cmd;
  logic siso_done;
  logic dec_cmd_valid;
  logic dec_cmd_ready;
  jh_dec_cmd_t dec_cmd;
  logic dec_done;
  jh_dec_result_t dec_result;
  logic release_valid;
  logic release_ready;
  jh_release_t release_sector;
  logic entry_free_valid;
  jh_entry_t entry_free;
  logic held_valid;
  jh_slot_t held_slot;
  logic rs_success;
  logic release_held;
  logic combine_valid;
  logic combine_done;
  logic [EVENTS-1:0] events;

  always #5 clk = ~clk;

  jh_isched #(
      .BUILD(BUILD)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .psets_i           (psets),
      .rd_start_i        (rd_start),
      .rd_sector_i       (rd_sector),
      .rd_fragment_i     (rd_fragment),
      .window_start_i    (window_start),
      .sync_valid_i      (sync_valid),
      .sync_missed_i     (sync_missed),
      .sync_secondary_i  (sync_secondary),
      .asperity_i        (asperity),
      .aborted_i         (aborted),
      .arrival_valid_i   (arrival_valid),
      .arrival_clean_i   (arrival_clean),
      .timing_lost_i     (timing_lost),
      .hard_first_i      (hard_first),
      .info_first_i      (info_first),
      .fe_store_o        (fe_store),
      .fe_slot_o         (fe_slot),
      .fe_entry_o        (fe_entry),
      .hard_store_o      (hard_store),
      .hard_slot_o       (hard_slot),
      .info_store_o      (info_store),
      .info_entry_o      (info_entry),
      .siso_cmd_valid_o  (siso_cmd_valid),
      .siso_cmd_ready_i  (siso_cmd_ready),
      .siso_cmd_o        (siso_cmd),
      .siso_done_i       (siso_done),
      .dec_cmd_valid_o   (dec_cmd_valid),
      .dec_cmd_ready_i   (dec_cmd_ready),
      .dec_cmd_o         (dec_cmd),
      .dec_done_i        (dec_done),
      .dec_result_i      (dec_result),
      .release_valid_o   (release_valid),
      .release_ready_i   (release_ready),
      .release_o         (release_sector),
      .entry_free_valid_i(entry_free_valid),
      .entry_free_i      (entry_free),
      .rs_success_i      (rs_success),
      .release_held_i    (release_held),
      .held_valid_o      (held_valid),
      .held_slot_o       (held_slot),
      .combine_valid_i   (combine_valid),
      .combine_done_i    (combine_done),
      .slot_corrected_i  (slot_corrected),
      .context_corrected_i(context_corrected),
      .events_o          (events)
  );

  // Scenario
  int cycles_total;
  int drain;
  int sector_count;
  int start_at[MAX_SECTORS];
  int arrive_at[MAX_SECTORS];
  int flags[MAX_SECTORS];
  int need[MAX_SECTORS];
  int stall_at[MAX_SECTORS];
  int pset_of[MAX_SECTORS];
  int extended_of[MAX_SECTORS];
  int sync_at[MAX_SECTORS];
  int sync_kind[MAX_SECTORS];
  int abort_at[MAX_SECTORS];
  int asperity_at[MAX_SECTORS];
  int found_at[MAX_SECTORS];
  int hard_at[MAX_SECTORS];
  int info_at[MAX_SECTORS];
  int window_at[MAX_SECTORS];
  int fragment_at[MAX_SECTORS];
  int window2_at[MAX_SECTORS];
  int sync2_kind[MAX_SECTORS];
  int window_count;
  int window_from[MAX_WINDOWS];
  int window_to[MAX_WINDOWS];
  int flush_at;
  int merge_clocks;
  int pulse_count;
  int release_at[MAX_PULSES];
  int lost_count;
  int lost_from[MAX_PULSES];
  int lost_to[MAX_PULSES];
  int out_file;

  // Progress
  int cycle;
  int passed;
  int failed;
  int next_tag;
  int releases;
  int entry_sector[MAX_ENTRIES];
  int free_due[MAX_ENTRIES];
  int siso_end;
  int dec_end;
  int siso_first;
  int dec_first;

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic load_case(input string path);
    int file;
    int code;
    string key;
    int values[18];
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open case file %s", path);
    sector_count = 0;
    window_count = 0;
    flush_at = -1;
    merge_clocks = 8;
    pulse_count = 0;
    lost_count = 0;
    drain = 100;
    cycles_total = 1000;
    for (int index = 0; index < PSETS; index++) psets[index] = '0;
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%s", key);
      if (code != 1) break;
      case (key)
        "cycles": code = $fscanf(file, "%d", cycles_total);
        "drain":  code = $fscanf(file, "%d", drain);
        "flush":  code = $fscanf(file, "%d", flush_at);
        "merge":  code = $fscanf(file, "%d", merge_clocks);
        "release_held": begin
          code = $fscanf(file, "%d", release_at[pulse_count]);
          pulse_count++;
        end
        "lost": begin
          code = $fscanf(file, "%d %d", lost_from[lost_count], lost_to[lost_count]);
          lost_count++;
        end
        "pset": begin
          code = $fscanf(file, "%d %d %d", values[0], values[1], values[2]);
          psets[values[0]].max_iterations = jh_iter_t'(values[1]);
          psets[values[0]].stall_iterations = 4'(values[2]);
        end
        "block": begin
          code = $fscanf(file, "%d %d", window_from[window_count], window_to[window_count]);
          window_count++;
        end
        "sector": begin
          code = $fscanf(
              file,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              values[11],
              values[12],
              values[13],
              values[14],
              values[15],
              values[16],
              values[17]
          );
          start_at[sector_count] = values[0];
          arrive_at[sector_count] = values[1];
          flags[sector_count] = values[2];
          need[sector_count] = values[3];
          stall_at[sector_count] = values[4];
          pset_of[sector_count] = values[5];
          extended_of[sector_count] = values[6];
          sync_at[sector_count] = values[7];
          sync_kind[sector_count] = values[8];
          abort_at[sector_count] = values[9];
          asperity_at[sector_count] = values[10];
          found_at[sector_count] = values[11];
          hard_at[sector_count] = values[12];
          info_at[sector_count] = values[13];
          window_at[sector_count] = values[14];
          fragment_at[sector_count] = values[15];
          window2_at[sector_count] = values[16];
          sync2_kind[sector_count] = values[17];
          sector_count++;
        end
        default:  $fatal(1, "unknown key %s in case file", key);
      endcase
    end
    $fclose(file);
  endtask

  // Drive the read gates, fragments, windows, sync results, aborts, asperities, lock loss and
  // arrivals
  always_ff @(posedge clk) begin
    rd_start <= 1'b0;
    rd_fragment <= 1'b0;
    window_start <= 1'b0;
    sync_valid <= 1'b0;
    sync_missed <= 1'b0;
    sync_secondary <= 1'b0;
    asperity <= 1'b0;
    aborted <= 1'b0;
    timing_lost <= 1'b0;
    arrival_valid <= 1'b0;
    arrival_clean <= 1'b0;
    hard_first <= 1'b0;
    info_first <= 1'b0;
    flush <= (cycle + 1 == flush_at);
    for (int index = 0; index < lost_count; index++) begin
      if (lost_from[index] <= cycle + 1 && cycle + 1 <= lost_to[index]) timing_lost <= 1'b1;
    end
    for (int index = 0; index < sector_count; index++) begin
      if (start_at[index] == cycle + 1) begin
        rd_start <= 1'b1;
        rd_sector.tag <= jh_tag_t'(index);
        rd_sector.lba <= LBA_W'(1000 + index);
        rd_sector.pset <= jh_pset_id_t'(pset_of[index]);
        rd_sector.extended <= extended_of[index][0];
        rd_sector.split <= (fragment_at[index] >= 0);
      end

      // Give the combine flag in the clock after the gate rise, as jh_recov does, and keep the
      // sector until the next rise
      if (start_at[index] == cycle) rd_sector.combine <= flags[index][5] | flags[index][7];
      if (fragment_at[index] == cycle + 1) rd_fragment <= 1'b1;
      if (window_at[index] == cycle + 1 || window2_at[index] == cycle + 1) window_start <= 1'b1;
      if (sync_at[index] == cycle + 1) begin
        sync_valid <= 1'b1;
        sync_missed <= (sync_kind[index] == 2);
        sync_secondary <= (sync_kind[index] == 1);
      end
      if (found_at[index] == cycle + 1) begin
        sync_valid <= 1'b1;
        sync_missed <= (sync2_kind[index] == 2);
        sync_secondary <= (sync2_kind[index] == 1);
      end
      if (hard_at[index] == cycle + 1) hard_first <= 1'b1;
      if (info_at[index] == cycle + 1) info_first <= 1'b1;
      if (abort_at[index] == cycle + 1) aborted <= 1'b1;
      if (asperity_at[index] == cycle + 1) asperity <= 1'b1;
      if (arrive_at[index] == cycle + 1 && (flags[index] & FLAG_NO_ARRIVAL) == 0) begin
        arrival_valid <= 1'b1;
        arrival_clean <= flags[index][0];
      end
    end
  end

  // Combining control stand-in merges a flagged read from the clock after its sync result,
  // as long as a slot is held
  int merge_end;
  always_ff @(posedge clk) begin
    release_held <= 1'b0;
    for (int index = 0; index < pulse_count; index++) begin
      if (release_at[index] == cycle + 1) release_held <= 1'b1;
    end
    if (!rst_n || flush) begin
      combine_valid <= 1'b0;
      combine_done  <= 1'b0;
      merge_end     <= -1;
    end else begin
      combine_done <= (merge_end == cycle + 1);
      if (merge_end == cycle) begin
        combine_valid <= 1'b0;
        merge_end <= -1;
      end
      for (int index = 0; index < sector_count; index++) begin
        if ((flags[index] & FLAG_MERGE) != 0 && sync_at[index] + 1 == cycle + 1 && held_valid) begin
          combine_valid <= 1'b1;
          merge_end <= cycle + merge_clocks;
          combine_done <= (merge_clocks == 1);
        end
      end
    end
  end

  // Remember which sector owns each granted entry
  logic rd_start_q;
  jh_tag_t rd_tag_q;
  always_ff @(posedge clk) begin
    rd_start_q <= rd_start;
    rd_tag_q   <= rd_sector.tag;
    if (rd_start_q && fe_store) begin
      entry_sector[fe_entry] <= int'(rd_tag_q);
    end
  end

  // Decisions of each sector must reach the slot and entry granted at its gate, from its
  // first block to its arrival, and nothing may be written between its arrival and the next
  int grant_slot[MAX_SECTORS];
  int grant_entry[MAX_SECTORS];
  int hard_sector = -1;
  int info_sector = -1;
  int target_clocks = 0;

  function automatic bit target_right(input int sector, input logic store, input int where,
                                      input int granted);
    if (sector < 0 || cycle > arrive_at[sector] || granted < 0) return !store;
    return store && where == granted;
  endfunction

  // Take the grant first, because a sector's first block can come in the clock after its gate
  always @(posedge clk) begin
    int sector;
    if (rst_n && rd_start_q) begin
      for (int index = 0; index < sector_count; index++) begin
        if (start_at[index] == cycle - 1) begin
          grant_slot[index]  = fe_store ? int'(fe_slot) : -1;
          grant_entry[index] = fe_store ? int'(fe_entry) : -1;
        end
      end
    end
    if (rst_n && flush) begin
      for (int index = 0; index < sector_count; index++) begin
        if (start_at[index] <= cycle) begin
          grant_slot[index]  = -1;
          grant_entry[index] = -1;
        end
      end
    end else if (rst_n) begin
      sector = hard_sector;
      for (int index = 0; index < sector_count; index++) begin
        if (hard_at[index] == cycle) sector = index;
      end
      hard_sector <= sector;
      if (sector >= 0) begin
        check(target_right(sector, hard_store, int'(hard_slot), grant_slot[sector]), $sformatf(
              "hard target of sector %0d: store %0d slot %0d, granted %0d", sector, hard_store,
              hard_slot, grant_slot[sector]));
        target_clocks++;
      end
      sector = info_sector;
      for (int index = 0; index < sector_count; index++) begin
        if (info_at[index] == cycle) sector = index;
      end
      info_sector <= sector;
      if (sector >= 0) begin
        check(target_right(sector, info_store, int'(info_entry), grant_entry[sector]), $sformatf(
              "info target of sector %0d: store %0d entry %0d, granted %0d", sector, info_store,
              info_entry, grant_entry[sector]));
        target_clocks++;
      end
    end
  end

  // SISO stand-in finishes at a random time inside its padded length
  always_ff @(posedge clk) begin
    int first;
    siso_done <= 1'b0;
    if (flush || !rst_n) begin
      siso_end   <= -1;
      siso_first <= -1;
    end else begin
      first = (siso_first < 0) ? cycle : siso_first;
      if (siso_cmd_valid && siso_first < 0) siso_first <= cycle;
      if (siso_cmd_valid && siso_cmd_ready) begin
        siso_end <= cycle + 2 + $urandom_range(
            (first + SISO_LENGTH - 1 > cycle + 2) ? first + SISO_LENGTH - 3 - cycle : 0, 0
        );
        siso_first <= -1;
      end
      if (siso_end == cycle + 1) begin
        siso_done <= 1'b1;
        siso_end  <= -1;
      end
    end
    siso_cmd_ready <= ($urandom_range(1, 0) == 0);
  end

  // Decoder stand-in reports the scripted result
  always_ff @(posedge clk) begin
    int sector;
    int first;
    dec_done <= 1'b0;
    if (flush || !rst_n) begin
      dec_end   <= -1;
      dec_first <= -1;
    end else begin
      first = (dec_first < 0) ? cycle : dec_first;
      if (dec_cmd_valid && dec_first < 0) dec_first <= cycle;
      if (dec_cmd_valid && dec_cmd_ready) begin
        dec_end <= cycle + 2 + $urandom_range(
            (first + DEC_LENGTH - 1 > cycle + 2) ? first + DEC_LENGTH - 3 - cycle : 0, 0
        );
        dec_first <= -1;
        sector = entry_sector[dec_cmd.entry];
        dec_result.converged <= (need[sector] > 0) && (int'(dec_cmd.iteration) + 1 >= need[sector]);
        dec_result.stalled <= (stall_at[sector] > 0) &&
            (int'(dec_cmd.iteration) + 1 >= stall_at[sector]);
        dec_result.unsatisfied <= 11'(10 + int'(dec_cmd.iteration));
      end
      if (dec_end == cycle + 1) begin
        dec_done <= 1'b1;
        dec_end  <= -1;
      end
    end
    dec_cmd_ready <= ($urandom_range(1, 0) == 0);
  end

  // Report a buffer correction on the first decoder pass of some sectors, against the context
  // or against the slot of the SISO pass just run in that context
  logic [slots(BUILD)-1:0] slot_corrected;
  logic [CONTEXTS-1:0] context_corrected;
  int context_slot[CONTEXTS];
  bit corrected_sector[MAX_SECTORS];
  int corrections = 0;
  int flagged_releases = 0;

  always_ff @(posedge clk) begin
    int sector;
    slot_corrected <= '0;
    context_corrected <= '0;
    if (flush || !rst_n) begin
      for (int index = 0; index < int'(MAX_SECTORS); index++) corrected_sector[index] <= 1'b0;
    end else begin
      if (siso_cmd_valid && siso_cmd_ready) begin
        context_slot[siso_cmd.llr_context] <= int'(siso_cmd.slot);
      end
      if (dec_cmd_valid && dec_cmd_ready && dec_cmd.iteration == '0) begin
        sector = entry_sector[dec_cmd.entry];
        if (sector % 4 == 1) begin
          context_corrected[dec_cmd.llr_context] <= 1'b1;
          corrected_sector[sector] <= 1'b1;
          corrections <= corrections + 1;
        end else if (sector % 4 == 2) begin
          slot_corrected[context_slot[dec_cmd.llr_context]] <= 1'b1;
          corrected_sector[sector] <= 1'b1;
          corrections <= corrections + 1;
        end
      end
    end
  end

  // RS stand-in takes releases outside the blocked windows
  always_comb begin
    release_ready = 1'b1;
    for (int index = 0; index < window_count; index++) begin
      if (cycle >= window_from[index] && cycle < window_to[index]) release_ready = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    entry_free_valid <= 1'b0;
    entry_free <= '0;
    rs_success <= 1'b0;
    for (int index = 0; index < int'(MAX_ENTRIES); index++) begin
      if (free_due[index] == cycle + 1) begin
        entry_free_valid <= 1'b1;
        entry_free <= jh_entry_t'(index);
        rs_success <= (flags[entry_sector[index]] & FLAG_RS_FAIL) == 0;
        free_due[index] <= -1;
      end
    end
    if (flush || !rst_n) begin
      for (int index = 0; index < int'(MAX_ENTRIES); index++) free_due[index] <= -1;
    end else if (release_valid && release_ready && release_sector.stored) begin
      free_due[release_sector.entry] <= cycle + drain;
    end
  end

  // Check order and log every release and every change of the held slot
  logic [SLOT_W:0] held_seen = '0;
  always_ff @(posedge clk) begin
    if (rst_n && flush) begin
      next_tag <= -1;
    end else if (rst_n && release_valid && release_ready) begin
      if (next_tag >= 0) begin
        check(int'(release_sector.tag) == (next_tag & 8'hff), $sformatf(
              "release tag %0d, expected %0d", release_sector.tag, next_tag & 8'hff));
      end
      next_tag <= int'(release_sector.tag) + 1;
      check(release_sector.stored == (release_sector.code == SC_OK), $sformatf(
            "tag %0d stored flag against code %0d", release_sector.tag, release_sector.code));
      check(release_sector.memory_corrected ==
            (release_sector.stored && corrected_sector[int'(release_sector.tag)]), $sformatf(
            "tag %0d memory_corrected %0d against the reports", release_sector.tag,
            release_sector.memory_corrected));
      if (release_sector.memory_corrected) flagged_releases <= flagged_releases + 1;
      releases <= releases + 1;
      $fdisplay(out_file, "release %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                release_sector.tag, release_sector.stored, release_sector.code,
                release_sector.exit_reason, release_sector.iterations, release_sector.budget_hit,
                release_sector.secondary_sync, release_sector.asperity, release_sector.reads,
                release_sector.timing_lost);
    end
    if (rst_n && {held_valid, held_valid ? held_slot : '0} != held_seen) begin
      $fdisplay(out_file, "held %0d %0d %0d", cycle, held_valid, held_valid ? held_slot : '0);
    end
    held_seen <= {held_valid, held_valid ? held_slot : '0};
    if (rst_n && events[EV_FORCED_STOP]) $fdisplay(out_file, "forced %0d", cycle);
    if (rst_n && events[EV_OVERRUN]) $fdisplay(out_file, "overrun %0d", cycle);
  end

  // Cycle counter
  bit debug;
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (debug && rst_n) begin
      if (rd_start) $display("%0d rd_start", cycle);
      if (arrival_valid) $display("%0d arrival", cycle);
      if (siso_cmd_valid && siso_cmd_ready) $display("%0d siso cmd slot %0d", cycle, siso_cmd.slot);
      if (dec_cmd_valid && dec_cmd_ready)
        $display("%0d dec cmd entry %0d it %0d", cycle, dec_cmd.entry, dec_cmd.iteration);
      if (siso_done) $display("%0d siso done", cycle);
      if (dec_done) $display("%0d dec done", cycle);
      if (!dut.ownership_ok)
        $display(
            "%0d ownership slot %b entry %b ctx %b pair %b",
            cycle,
            dut.u_check.slot_ok,
            dut.u_check.entry_ok,
            dut.u_check.context_ok,
            dut.u_check.pair_ok
        );
    end
  end

  initial begin
    string case_path;
    string out_path;
    cycle = 0;
    passed = 0;
    failed = 0;
    next_tag = -1;
    releases = 0;
    siso_end = -1;
    dec_end = -1;
    siso_first = -1;
    dec_first = -1;
    for (int index = 0; index < int'(MAX_ENTRIES); index++) begin
      free_due[index] = -1;
      entry_sector[index] = 0;
    end
    debug = $test$plusargs("debug");
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "no +case= given");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out= given");
    load_case(case_path);
    out_file = $fopen(out_path, "w");
    $display("[tb_isched] build %0d, %0d sectors, %0d cycles", BUILD, sector_count, cycles_total);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < cycles_total) begin
      @(posedge clk);
      if (cycle % 20000 == 0) $display("[tb_isched] cycle %0d, %0d released", cycle, releases);
    end
    $fclose(out_file);
    check(releases > 0, "no sector was released");
    check(!dut.u_loop.siso_pending_q || siso_end >= 0, "SISO pass lost");
    $display("[tb_isched] %0d sectors released", releases);
    $display("[tb_isched] decision targets checked in %0d clocks", target_clocks);
    $display("[tb_isched] %0d buffer corrections reported, %0d releases flagged", corrections,
             flagged_releases);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scheduler checks failed");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd10 * 64'd2_000_000);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
