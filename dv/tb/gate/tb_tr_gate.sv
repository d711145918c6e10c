// Gate-level timing-recovery test

`timescale 1ns / 1ps

module tb_tr_gate;

  // Large build
  localparam int L = 8;
  localparam int LANE_SHIFT = 3;
  localparam int EARLY_LATENCY = 23;
  localparam int FE_LATENCY = 4;
  localparam int HOLD_DELAY = EARLY_LATENCY + 3;
  localparam int ERROR_DELAY = 3;
  localparam int PI_LATENCY = 4;
  localparam int ZPS_FIRST = PI_LATENCY * L;
  localparam int ZPS_LAST = 55;
  localparam int ZPS_CLOCKS = 11;
  localparam int JUMP_BLOCK = (ZPS_LAST + 1) / L + ZPS_CLOCKS - 1;
  localparam int PREAMBLE_GUARD = 4;
  localparam int PIPE_DELAY = 7;
  localparam int FREQ_FRAC = 5;
  localparam int DAMP_SHIFT = 2;
  localparam int EVENTS = 16;

  // Packed layout of jh_pset_t, LSB of each field
  localparam int PSET_BITS = 457;
  localparam int FREQ_LIMIT_LSB = 445;
  localparam int LOCK_THRESHOLD_LSB = 437;
  localparam int LOCK_WINDOW_LSB = 433;
  localparam int PLANT_DELAY_LSB = 79;
  localparam int KI_TRACK_LSB = 82;
  localparam int KP_TRACK_LSB = 86;
  localparam int KI_ACQ_LSB = 90;
  localparam int KP_ACQ_LSB = 94;
  localparam int TARGET_LSB = 286;
  localparam int WINDOW_LSB = 321;
  localparam int TOLERANCE_LSB = 333;
  localparam int OFFSET_LSB = 336;
  localparam int MARK_LEN_LSB = 352;
  localparam int SECONDARY_LSB = 357;
  localparam int PRIMARY_LSB = 381;
  localparam int SPLIT_PREAMBLE_LSB = 413;
  localparam int PREAMBLE_LSB = 421;

  // Parameter set of every read
  localparam int WINDOW = 64;
  localparam int MARK_LEN = 16;
  localparam logic [23:0] MARK_PRIMARY = 24'h00F791;
  localparam logic [23:0] MARK_SECONDARY = 24'h00F748;
  localparam int TOLERANCE = 2;
  localparam int OFFSET = 300;
  localparam int SPLIT_PREAMBLE = 100;
  localparam int SPLIT_BIT = 100;
  localparam int PLANT_DELAY = 4;
  localparam int KP_ACQ = 2;
  localparam int KI_ACQ = 7;
  localparam int KP_TRACK = 4;
  localparam int KI_TRACK = 9;
  localparam int FREQ_LIMIT = 512;
  localparam int LOCK_THRESHOLD = 128;
  localparam int LOCK_WINDOW = 8;
  localparam int LOCK_UNIT_SHIFT = 5;

  // Read plan
  localparam int READS = 6;
  localparam int CLOCKS = 2048;
  localparam int STREAM_MAX = 2048;
  localparam int FIRST_START = 20;
  localparam int READ_GAP = 40;
  localparam int NONE = -1;

  // Sync result kinds
  localparam int PRIMARY = 1;
  localparam int SECONDARY = 2;
  localparam int MISSED = 3;

  // Netlist ports
  logic                 clk;
  logic                 rst_n;
  logic                 flush;
  logic                 rd_start;
  logic                 timing_lost;
  logic                 rd_fragment;
  logic                 rd_gate;
  logic [         76:0] rd_sector;
  logic [PSET_BITS-1:0] pset;
  logic                 eq_valid;
  logic [    L*8-1:0] eq_sample;
  logic                 asperity;
  logic                 early_valid;
  logic [      L-1:0] early_bits;
  logic [          6:0] pi_code;
  logic                 hold;
  logic                 window_start;
  logic                 window_active;
  logic                 sync_valid;
  logic [         18:0] sync;
  logic [   EVENTS-1:0] events;

  jh_tr u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .rd_start_i     (rd_start),
      .rd_fragment_i  (rd_fragment),
      .rd_gate_i      (rd_gate),
      .rd_sector_i    (rd_sector),
      .pset_i         (pset),
      .eq_valid_i     (eq_valid),
      .eq_sample_i    (eq_sample),
      .asperity_i     (asperity),
      .early_valid_i  (early_valid),
      .early_bits_i   (early_bits),
      .pi_code_o      (pi_code),
      .hold_o         (hold),
      .window_start_o (window_start),
      .window_active_o(window_active),
      .sync_valid_o   (sync_valid),
      .sync_o         (sync),
      .timing_lost_o  (timing_lost),
      .events_o       (events)
  );

  // Clock of 3.125 ns
  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  // Plan of each read
  int read_start[READS];
  int read_blocks[READS];
  int read_preamble[READS];
  int read_i_level[READS];
  int read_q_level[READS];
  int read_primary[READS];
  int read_primary_errors[READS];
  int read_secondary[READS];
  int read_flush_block[READS];
  int read_flag_first[READS];
  int read_flag_last[READS];
  int read_single_flag[READS];
  logic read_fragment[READS];
  logic read_split[READS];
  logic read_has_secondary[READS];
  int read_offset[READS];
  int expect_kind[READS];
  int expect_origin[READS];
  int expect_sync_at[READS];
  logic stream[READS*STREAM_MAX];

  // Stimulus, one entry a clock
  logic clock_start[CLOCKS];
  logic clock_fragment[CLOCKS];
  logic clock_flush[CLOCKS];
  logic clock_gate[CLOCKS];
  logic clock_valid[CLOCKS];
  logic [L*8-1:0] clock_sample[CLOCKS];
  logic clock_asperity[CLOCKS];
  logic clock_early[CLOCKS];
  logic [L-1:0] clock_bits[CLOCKS];
  int clock_read[CLOCKS];
  int last_clock;

  // Model state of the specification
  int now;
  int current;
  logic model_sector;
  logic model_ended;
  logic model_window_open;
  int model_block;
  int model_window_blocks;
  int i_sum;
  int q_sum;
  int jump_at;
  int jump_steps;
  int phi;
  int freq;
  longint lock_sum;
  logic lost;
  int last_start;
  int plant;
  int plant_history[CLOCKS];
  int plant_cleared;
  logic running;
  logic second;
  logic tracking;
  logic previous_loaded;
  logic previous_track;
  int previous_y;
  int previous_ideal;
  logic [3:0] decision_history;
  logic error_due[CLOCKS];
  int error_value[CLOCKS];
  logic error_track[CLOCKS];
  logic line_valid[CLOCKS];
  logic line_flag[CLOCKS];
  logic line_before_jump[CLOCKS];
  logic [L*8-1:0] line_sample[CLOCKS];
  int line_cleared;
  logic hold_due[CLOCKS];
  logic searching;
  int received;
  logic received_bits[STREAM_MAX];
  int sync_at;
  logic [18:0] sync_expected;

  // Results
  int passed;
  int failed;
  int mismatches[READS];
  int jump_seen[READS];
  int read_jump[READS];
  int jump_phase[READS];
  int holds_seen[READS];
  int window_starts[READS];
  int sync_seen_at[READS];
  logic [18:0] sync_seen[READS];
  int syncs[READS];

  task automatic check(input string name, input logic ok);
    if (ok === 1'b1) begin
      passed++;
      $display("[gate] ok   %s", name);
    end else begin
      failed++;
      $display("[gate] FAIL %s", name);
    end
  endtask

  // Count a mismatch against the read in progress, the first read before it starts
  task automatic mismatch(input string message);
    int read;
    read = (current < 0) ? 0 : current;
    mismatches[read]++;
    if (mismatches[read] <= 10) $display("[gate] FAIL cycle %0d: %s", now, message);
  endtask

  // Reduce with XOR, because Icarus gives $isunknown of a concatenation as 1
  function automatic logic outputs_known();
    return (^{pi_code, hold, timing_lost, window_start, window_active, sync_valid, sync,
               events}) !== 1'bx;
  endfunction

  function automatic int sign_extend(input int value, input int width);
    int shift;
    shift = 32 - width;
    return (value <<< shift) >>> shift;
  endfunction

  // Target taps of the parameter set
  function automatic int target(input int tap);
    case (tap)
      0: return 16;
      1: return 32;
      2: return 16;
      default: return 0;
    endcase
  endfunction

  // CORDIC angles in 1/16 PI step
  function automatic int angle(input int step);
    case (step)
      0: return 1024;
      1: return 605;
      2: return 319;
      3: return 162;
      4: return 81;
      5: return 41;
      6: return 20;
      default: return 10;
    endcase
  endfunction

  function automatic int symbol(input logic bit_value);
    return bit_value ? 1 : -1;
  endfunction

  // F with its fraction bits, clamped to the limit
  function automatic int clamp_freq(input longint value);
    if (value > FREQ_LIMIT <<< FREQ_FRAC) return FREQ_LIMIT <<< FREQ_FRAC;
    if (value < -(FREQ_LIMIT <<< FREQ_FRAC)) return -(FREQ_LIMIT <<< FREQ_FRAC);
    return int'(value);
  endfunction

  // Return the window block and the nominal mark start of a preamble
  function automatic int window_block(input int preamble);
    return (preamble >= WINDOW / 2) ? (preamble - WINDOW / 2) >>> LANE_SHIFT : 0;
  endfunction

  function automatic int nominal(input int preamble);
    return preamble - window_block(preamble) * L;
  endfunction

  // Zero-phase start jump in PI steps from the I and Q sums
  function automatic int zero_phase_jump(input int i_value, input int q_value);
    int x;
    int y;
    int z;
    int x_next;
    if ((q_value > 0 && i_value >= 0) || (q_value == 0 && i_value == 0)) begin
      x = q_value;
      y = i_value;
    end else if (q_value <= 0 && i_value > 0) begin
      x = i_value;
      y = -q_value;
    end else if (q_value < 0 && i_value <= 0) begin
      x = -q_value;
      y = -i_value;
    end else begin
      x = -i_value;
      y = q_value;
    end
    z = 0;
    for (int step = 0; step < 8; step++) begin
      if (y >= 0) begin
        x_next = x + (y >>> step);
        y = y - (x >>> step);
        z = z + angle(step);
      end else begin
        x_next = x - (y >>> step);
        y = y + (x >>> step);
        z = z - angle(step);
      end
      x = x_next;
    end
    return (1024 - z + 8) >>> 4;
  endfunction

  // Count the mark errors of the bits received up to a stream position
  function automatic int mark_errors(input int position, input logic [23:0] mark);
    int count;
    count = 0;
    for (int j = 0; j < MARK_LEN; j++) begin
      if (received_bits[position-j] !== mark[j]) count++;
    end
    return count;
  endfunction

  // Build the stimulus of one read
  task automatic plan_read(input int index);
    int start;
    int first;
    int window;
    int base;
    int position;
    int lfsr;
    int y;
    logic [7:0] sample;
    logic bit_value;
    logic previous_bit;
    int deliver;
    logic dropped;

    start  = read_start[index];
    first  = start + FE_LATENCY;
    window = window_block(read_preamble[index]);
    base   = index * STREAM_MAX;

    // Write the stream: 2T preamble decisions, then data, then the marks
    // The seed keeps the data of every read free of a false mark inside its regions.
    lfsr = 16'hACE2 + index * 16'h1357;
    for (int q = 0; q < STREAM_MAX; q++) begin
      if (q < nominal(read_preamble[index])) begin
        stream[base+q] = ((q + 2) % 4) < 2;
      end else begin
        stream[base+q] = lfsr[0];
        lfsr = (lfsr >> 1) ^ (lfsr[0] ? 16'hB400 : 16'h0000);
      end
    end
    if (read_primary[index] != NONE) begin
      for (int j = 0; j < MARK_LEN; j++) begin
        stream[base+read_primary[index]+j] = MARK_PRIMARY[MARK_LEN-1-j];
      end
      for (int e = 0; e < read_primary_errors[index]; e++) begin
        position = base + read_primary[index] + 3 + 5 * e;
        stream[position] = !stream[position];
      end
    end
    if (read_secondary[index] != NONE) begin
      for (int j = 0; j < MARK_LEN; j++) begin
        stream[base+read_secondary[index]+j] = MARK_SECONDARY[MARK_LEN-1-j];
      end
    end

    // Gate, blocks and asperity flags
    for (int c = start; c < first + read_blocks[index]; c++) clock_read[c] = index;
    if (read_fragment[index]) clock_fragment[start] = 1'b1;
    else clock_start[start] = 1'b1;
    for (int c = start; c < start + read_blocks[index]; c++) clock_gate[c] = 1'b1;
    for (int b = 0; b < read_blocks[index]; b++) begin
      clock_valid[first+b] = 1'b1;
      for (int k = 0; k < L; k++) begin
        position = b * L + k;
        if (position < read_preamble[index]) begin
          case (position % 4)
            0: y = read_i_level[index];
            1: y = read_q_level[index];
            2: y = -read_i_level[index];
            default: y = -read_q_level[index];
          endcase
        end else begin
          bit_value = stream[base+position-window*L];
          previous_bit = stream[base+position-window*L-1];
          y = 24 * symbol(bit_value) + 12 * symbol(previous_bit) + (position * 5) % 7 - 3;
        end
        sample = 8'(y);
        clock_sample[first+b][k*8+:8] = sample;
      end
      if (b >= read_flag_first[index] && b <= read_flag_last[index]) clock_asperity[first+b] = 1'b1;
      if (b == read_single_flag[index]) clock_asperity[first+b] = 1'b1;
    end

    // Flush in the clock of one block
    if (read_flush_block[index] != NONE) clock_flush[first+read_flush_block[index]] = 1'b1;

    // Return the decisions of the window blocks until the next start or the flush
    for (int b = window; b < read_blocks[index]; b++) begin
      deliver = first + b + EARLY_LATENCY;
      dropped = read_flush_block[index] != NONE && deliver >= first + read_flush_block[index];
      for (int c = first + b + 1; c <= deliver; c++) if (clock_start[c]) dropped = 1'b1;
      if (!dropped) begin
        clock_early[deliver] = 1'b1;
        for (int k = 0; k < L; k++) clock_bits[deliver][k] = stream[base+(b-window)*L+k];
        if (deliver > last_clock) last_clock = deliver;
      end
    end
    if (first + read_blocks[index] > last_clock) last_clock = first + read_blocks[index];
  endtask

  // Lay out the reads and fragments
  task automatic plan();
    for (int c = 0; c < CLOCKS; c++) begin
      clock_start[c] = 1'b0;
      clock_fragment[c] = 1'b0;
      clock_flush[c] = 1'b0;
      clock_gate[c] = 1'b0;
      clock_valid[c] = 1'b0;
      clock_sample[c] = '0;
      clock_asperity[c] = 1'b0;
      clock_early[c] = 1'b0;
      clock_bits[c] = '0;
      clock_read[c] = NONE;
    end
    last_clock = 0;

    // Read 0: acquisition and tracking, primary mark with as many errors as tolerated
    read_start[0] = FIRST_START;
    read_blocks[0] = 160;
    read_preamble[0] = 256;
    read_i_level[0] = 20;
    read_q_level[0] = -35;
    read_primary[0] = nominal(256) + 2;
    read_primary_errors[0] = TOLERANCE;
    read_secondary[0] = NONE;
    read_flush_block[0] = NONE;
    read_flag_first[0] = 80;
    read_flag_last[0] = 82;
    read_single_flag[0] = 26;

    // Read 1: primary with one error too many, secondary found, next read in the first idle clock
    read_blocks[1] = 100;
    read_preamble[1] = 128;
    read_i_level[1] = -30;
    read_q_level[1] = 10;
    read_primary[1] = nominal(128);
    read_primary_errors[1] = TOLERANCE + 1;
    read_secondary[1] = nominal(128) + MARK_LEN + OFFSET + 2;
    read_flush_block[1] = NONE;
    read_flag_first[1] = 60;
    read_flag_last[1] = 60;
    read_single_flag[1] = 90;

    // Read 2: no mark, flushed after its missed result with the gate still high
    read_blocks[2] = 100;
    read_preamble[2] = 128;
    read_i_level[2] = 40;
    read_q_level[2] = 25;
    read_primary[2] = NONE;
    read_primary_errors[2] = 0;
    read_secondary[2] = NONE;
    read_flush_block[2] = 90;
    read_flag_first[2] = 40;
    read_flag_last[2] = 40;
    read_single_flag[2] = 70;

    // Read 3: gate that falls before the search window opens
    read_blocks[3] = 8;
    read_preamble[3] = 128;
    read_i_level[3] = -15;
    read_q_level[3] = -45;
    read_primary[3] = NONE;
    read_primary_errors[3] = 0;
    read_secondary[3] = NONE;
    read_flush_block[3] = NONE;
    read_flag_first[3] = NONE;
    read_flag_last[3] = NONE;
    read_single_flag[3] = NONE;

    // Reads 4 and 5: fragments of a split sector with the secondary mark in the second
    read_blocks[4] = 40;
    read_preamble[4] = 128;
    read_i_level[4] = 35;
    read_q_level[4] = 5;
    read_primary[4] = nominal(128);
    read_primary_errors[4] = TOLERANCE + 1;
    read_secondary[4] = NONE;
    read_flush_block[4] = NONE;
    read_flag_first[4] = NONE;
    read_flag_last[4] = NONE;
    read_single_flag[4] = 30;
    read_blocks[5] = 60;
    read_preamble[5] = SPLIT_PREAMBLE;
    read_i_level[5] = -25;
    read_q_level[5] = 30;
    read_primary[5] = nominal(SPLIT_PREAMBLE);
    read_primary_errors[5] = TOLERANCE + 1;
    read_secondary[5] = nominal(SPLIT_PREAMBLE) + MARK_LEN + OFFSET - SPLIT_BIT + 2;
    read_flush_block[5] = NONE;
    read_flag_first[5] = NONE;
    read_flag_last[5] = NONE;
    read_single_flag[5] = 50;

    // Framing of each read
    for (int index = 0; index < READS; index++) begin
      read_fragment[index] = (index == 5);
      read_split[index] = (index >= 4);
      read_has_secondary[index] = (index != 4);
      read_offset[index] = (index == 5) ? OFFSET - SPLIT_BIT : OFFSET;
    end

    read_start[1] = read_start[0] + FE_LATENCY + read_blocks[0] + READ_GAP;
    read_start[2] = read_start[1] + FE_LATENCY + read_blocks[1];
    read_start[3] = read_start[2] + FE_LATENCY + read_blocks[2] + READ_GAP;
    read_start[4] = read_start[3] + FE_LATENCY + read_blocks[3] + READ_GAP;
    read_start[5] = read_start[4] + FE_LATENCY + read_blocks[4] + READ_GAP;

    // Plan later reads first, so that a start drops the decisions of the read before it
    for (int index = READS - 1; index >= 0; index--) plan_read(index);
    last_clock += READ_GAP;

    // Place a flag outside the gate, which must give no hold
    clock_asperity[read_start[0]+1] = 1'b1;

    // Expected results from the placement
    expect_kind[0] = PRIMARY;
    expect_origin[0] = read_primary[0] + MARK_LEN;
    expect_sync_at[0] = read_start[0] + FE_LATENCY +
        window_block(256) + (read_primary[0] + MARK_LEN - 1) / L + EARLY_LATENCY + 2;
    expect_kind[1] = SECONDARY;
    expect_origin[1] = read_secondary[1] - OFFSET;
    expect_sync_at[1] = read_start[1] + FE_LATENCY +
        window_block(128) + (read_secondary[1] + MARK_LEN - 1) / L + EARLY_LATENCY + 2;
    expect_kind[2] = MISSED;
    expect_origin[2] = 0;
    expect_sync_at[2] = read_start[2] + FE_LATENCY + window_block(128) +
        (nominal(128) + MARK_LEN + OFFSET + WINDOW / 2 + 1 + MARK_LEN - 1) / L + EARLY_LATENCY + 2;
    expect_kind[3] = MISSED;
    expect_origin[3] = 0;
    expect_sync_at[3] = read_start[3] + FE_LATENCY + read_blocks[3] - 1 + 3;
    expect_kind[4] = MISSED;
    expect_origin[4] = 0;
    expect_sync_at[4] = read_start[4] + FE_LATENCY + window_block(128) +
        (nominal(128) + WINDOW / 2 + 1 + MARK_LEN - 1) / L + EARLY_LATENCY + 2;
    expect_kind[5] = SECONDARY;
    expect_origin[5] = read_secondary[5] - (OFFSET - SPLIT_BIT);
    expect_sync_at[5] = read_start[5] + FE_LATENCY + window_block(SPLIT_PREAMBLE) +
        (read_secondary[5] + MARK_LEN - 1) / L + EARLY_LATENCY + 2;
  endtask

  // Load the loop start state
  // A fragment start keeps the delay line, the hold pulses and the errors in flight, which the
  // gate gap has emptied.
  task automatic model_restart(input logic start, input logic clear, input int phi_held);
    model_sector = !clock_flush[now] && (start || model_sector);
    model_ended = 1'b0;
    model_window_open = 1'b0;
    model_block = 0;
    model_window_blocks = 0;
    i_sum = 0;
    q_sum = 0;
    jump_at = NONE;
    // A read start holds Phi from the start of its clock, whatever the loop did in it
    phi = (start && !clock_flush[now]) ? phi_held : 0;
    // A second fragment keeps F unless the read has lost lock
    if (clear || lost) freq = 0;
    lock_sum = 0;
    if (start) last_start = now;
    if (clear) lost = 1'b0;
    plant = 0;
    plant_cleared = now;
    // A second fragment runs on its kept F from the start
    second = !clear;
    running = !clear;
    tracking = 1'b0;
    previous_loaded = 1'b0;
    previous_track = 1'b0;
    previous_y = 0;
    previous_ideal = 0;
    decision_history = '0;
    if (clear) begin
      for (int c = now + 1; c < CLOCKS; c++) error_due[c] = 1'b0;
      line_cleared = now;
      for (int c = now + 1; c <= now + HOLD_DELAY && c < CLOCKS; c++) hold_due[c] = 1'b0;
    end
    searching = ~clock_flush[now];
    received = 0;
    if (sync_at > now) sync_at = NONE;
    if (clock_start[now] || clock_fragment[now]) current = clock_read[now];
  endtask

  // Compare the outputs of this clock with the model
  task automatic model_check();
    logic in_sector;
    logic start_expected;
    logic active_expected;
    logic sync_expected_valid;
    logic [6:0] code_expected;
    int read;

    read = current;
    in_sector = model_sector & clock_valid[now] & (now - last_start >= FE_LATENCY) & ~model_ended;
    start_expected = in_sector & ~model_window_open &
        (model_block == window_block(read_preamble[read < 0 ? 0 : read]));
    active_expected = in_sector & (model_window_open |
        (model_block == window_block(read_preamble[read < 0 ? 0 : read])));
    sync_expected_valid = (now == sync_at);

    if (!outputs_known()) mismatch("output unknown");
    code_expected = 7'(phi >>> 8);
    if (pi_code !== code_expected)
      mismatch($sformatf("pi_code %0d, expected %0d", pi_code, code_expected));
    if (hold !== hold_due[now]) mismatch($sformatf("hold_o %b, expected %b", hold, hold_due[now]));
    if (timing_lost !== lost) mismatch($sformatf("timing_lost_o %b, expected %b", timing_lost, lost));
    if (window_start !== start_expected)
      mismatch($sformatf("window_start_o %b, expected %b", window_start, start_expected));
    if (window_active !== active_expected)
      mismatch($sformatf("window_active_o %b, expected %b", window_active, active_expected));
    if (sync_valid !== sync_expected_valid)
      mismatch($sformatf("sync_valid_o %b, expected %b", sync_valid, sync_expected_valid));
    if (sync_expected_valid && sync !== sync_expected)
      mismatch($sformatf("sync_o 0x%05x, expected 0x%05x", sync, sync_expected));
    if (events !== '0) mismatch($sformatf("events_o 0x%04x, expected 0", events));

    // Record what the named checks need
    if (read >= 0) begin
      if (hold === 1'b1) holds_seen[read]++;
      if (window_start === 1'b1) window_starts[read]++;
      if (sync_valid === 1'b1) begin
        syncs[read]++;
        sync_seen[read] = sync;
        sync_seen_at[read] = now;
      end
      if (now == jump_at + 1) jump_seen[read] = pi_code;
    end
  endtask

  // Search the decisions of this clock for a mark
  task automatic model_search(input logic ended_now);
    int n0;
    int n2;
    int start_position;
    int q;
    logic found;
    logic past;

    if (!searching) return;
    n0 = nominal(read_preamble[current]);
    n2 = n0 + MARK_LEN + read_offset[current];
    if (clock_early[now]) begin
      found = 1'b0;
      past  = 1'b0;
      for (int k = 0; k < L; k++) received_bits[received*L+k] = clock_bits[now][k];
      for (int k = 0; k < L && !found; k++) begin
        q = received * L + k;
        start_position = q - MARK_LEN + 1;
        if (start_position >= 0 && start_position <= n0 + WINDOW / 2 &&
            mark_errors(q, MARK_PRIMARY) <= TOLERANCE) begin
          found = 1'b1;
          sync_expected = {3'b100, 16'(start_position + MARK_LEN)};
        end else if (read_has_secondary[current] && start_position >= 0 &&
                     start_position >= n2 - WINDOW / 2 &&
                     start_position <= n2 + WINDOW / 2 &&
                     mark_errors(q, MARK_SECONDARY) <= TOLERANCE) begin
          found = 1'b1;
          sync_expected = {3'b010, 16'(start_position - read_offset[current])};
        end
        if (start_position > (read_has_secondary[current] ? n2 : n0) + WINDOW / 2) past = 1'b1;
      end
      received++;
      if (!found && past) begin
        found = 1'b1;
        sync_expected = {3'b001, 16'd0};
      end
      if (found) begin
        sync_at   = now + 2;
        searching = 1'b0;
      end
    end else if (ended_now && received == model_window_blocks) begin
      sync_expected = {3'b001, 16'd0};
      sync_at = now + 2;
      searching = 1'b0;
    end
  endtask

  // Advance the model by the inputs of this clock
  task automatic model_step();
    int phi_held;
    logic in_sector;
    logic stopping;
    logic clear;
    logic restart;
    logic tail_valid;
    logic tail_flag;
    logic tail_before_jump;
    logic track_block;
    logic acq_block;
    logic flagged;
    logic error_valid;
    logic run;
    logic ended_now;
    logic own;
    int magnitude;
    logic [L+3:0] decisions;
    int preamble;
    int delay;
    int past;
    int recent;
    int compensated;
    int correction;
    int step;
    int kp;
    int ki;
    int sum;
    int y[L];
    int ideal[L];
    int before_y;
    int before_ideal;

    clear = clock_start[now] | clock_flush[now];
    restart = clear | clock_fragment[now];
    phi_held = phi;
    preamble = read_preamble[current < 0 ? 0 : current];
    own = clock_valid[now] && now - last_start >= FE_LATENCY;
    in_sector = model_sector & own & ~model_ended;
    stopping = model_ended | (model_block != 0 && !clock_valid[now]);
    ended_now = model_ended |
        (model_sector & ~model_window_open & (model_block != 0) & ~clock_valid[now]);

    // Hold pulse of a flagged block
    if (clock_asperity[now] && own && now + HOLD_DELAY < CLOCKS) hold_due[now+HOLD_DELAY] = 1'b1;

    // Block that meets its early decisions
    line_valid[now] = in_sector;
    line_flag[now] = clock_asperity[now] & own;
    line_before_jump[now] = second && model_block < JUMP_BLOCK + PLANT_DELAY + 4;
    line_sample[now] = clock_sample[now];
    tail_valid = now - EARLY_LATENCY > line_cleared && line_valid[now-EARLY_LATENCY];
    tail_flag = tail_valid && line_flag[now-EARLY_LATENCY];
    tail_before_jump = tail_valid && line_before_jump[now-EARLY_LATENCY];

    // Timing error of a tracking or acquisition block
    track_block = clock_early[now] & tail_valid & model_sector;
    acq_block = in_sector && !tracking && model_block >= JUMP_BLOCK + PLANT_DELAY + 4 &&
        model_block * L + L + PREAMBLE_GUARD <= preamble;
    // The second fragment drops the tracking errors of blocks sampled before its jump, and
    // those blocks hold the front-end loops
    flagged = track_block ? (tail_flag || tail_before_jump) : clock_asperity[now];
    if (track_block && tail_before_jump && now + ERROR_DELAY < CLOCKS)
      hold_due[now+ERROR_DELAY] = 1'b1;
    decisions = {clock_bits[now], decision_history};
    if (!restart && (track_block || acq_block)) begin
      for (int k = 0; k < L; k++) begin
        if (track_block) begin
          y[k] = sign_extend(int'(line_sample[now-EARLY_LATENCY][k*8+:8]), 8);
          ideal[k] = 0;
          for (int i = 0; i < 5; i++) ideal[k] += target(i) * symbol(decisions[4+k-i]);
        end else begin
          y[k] = sign_extend(int'(clock_sample[now][k*8+:8]), 8);
          ideal[k] = (y[k] >= 0) ? 32 : -32;
        end
      end
      sum = 0;
      for (int k = 0; k < L; k++) begin
        if (k == 0) begin
          before_y = (previous_loaded && previous_track == track_block) ? previous_y : 0;
          before_ideal = (previous_loaded && previous_track == track_block) ? previous_ideal : 0;
        end else begin
          before_y = y[k-1];
          before_ideal = ideal[k-1];
        end
        sum += before_y * ideal[k] - y[k] * before_ideal;
      end
      if (!flagged) begin
        error_due[now+ERROR_DELAY] = 1'b1;
        error_value[now+ERROR_DELAY] = (sum * 16) >>> LANE_SHIFT;
        error_track[now+ERROR_DELAY] = track_block;
      end
      previous_loaded = !flagged;
      previous_track = track_block;
      previous_y = y[L-1];
      previous_ideal = ideal[L-1];
      if (track_block) tracking = 1'b1;
    end
    if (clock_early[now]) decision_history = clock_bits[now][L-1-:4];

    // Loop filter with the plant model
    error_valid = error_due[now] && !stopping && model_sector;
    run = (running || error_valid) && !stopping && model_sector;
    correction = 0;
    step = 0;
    if (error_valid) begin
      delay = PLANT_DELAY + PIPE_DELAY + (error_track[now] ? EARLY_LATENCY : 0);
      past = (now - delay > plant_cleared) ? plant_history[now-delay] : 0;
      recent = sign_extend((plant - past) & 24'hFFFFFF, 24);
      compensated = error_value[now] + recent;
      kp = error_track[now] ? KP_TRACK : KP_ACQ;
      ki = error_track[now] ? KI_TRACK : KI_ACQ;
      step = (compensated <<< FREQ_FRAC) >>> ki;
      correction = -(compensated >>> kp) - (error_track[now] ? step >>> DAMP_SHIFT : 0);
    end
    if (run) phi = phi + (freq >>> FREQ_FRAC) + correction;
    if (now == jump_at) begin
      phi = phi + 256 * jump_steps;
      if (!second) plant = plant + 256 * jump_steps;
      jump_phase[current] = phi & 16'h7FFF;
    end
    phi = phi & 16'h7FFF;
    if (stopping) phi = 0;
    plant = (plant + correction) & 24'hFFFFFF;
    if (error_valid) begin
      freq = clamp_freq(longint'(freq) - longint'(step));
      running = 1'b1;
    end

    // Lock judgement on the tracking errors
    if (error_valid && error_track[now]) begin
      magnitude = (error_value[now] < 0) ? -error_value[now] : error_value[now];
      if (magnitude > 65535) magnitude = 65535;
      lock_sum = lock_sum - (lock_sum >>> LOCK_WINDOW) + magnitude;
      if (freq == FREQ_LIMIT <<< FREQ_FRAC || freq == -(FREQ_LIMIT <<< FREQ_FRAC) ||
          (lock_sum >>> (LOCK_WINDOW + LOCK_UNIT_SHIFT)) >= LOCK_THRESHOLD)
        lost = 1'b1;
    end
    if (stopping) running = 1'b0;

    // Zero-phase sums and the jump
    if (in_sector && model_block >= ZPS_FIRST / L && model_block <= ZPS_LAST / L) begin
      for (int k = 0; k < L; k++) begin
        case (k % 4)
          0: i_sum += sign_extend(int'(clock_sample[now][k*8+:8]), 8);
          1: q_sum += sign_extend(int'(clock_sample[now][k*8+:8]), 8);
          2: i_sum -= sign_extend(int'(clock_sample[now][k*8+:8]), 8);
          default: q_sum -= sign_extend(int'(clock_sample[now][k*8+:8]), 8);
        endcase
      end
      if (model_block == ZPS_LAST / L) begin
        jump_at = now + ZPS_CLOCKS - 1;
        jump_steps = zero_phase_jump(i_sum, q_sum);
        read_jump[current] = jump_steps;
        $display("[gate] cycle %0d read %0d I %0d Q %0d, jump of %0d PI steps due at cycle %0d",
                 now, current, i_sum, q_sum, jump_steps, jump_at + 1);
      end
    end

    // Sync search, window and block count
    if (current >= 0) model_search(ended_now);
    if (in_sector && model_block == window_block(preamble)) model_window_open = 1'b1;
    if (in_sector && model_window_open) model_window_blocks++;
    if (model_block != 0 && !clock_valid[now]) model_ended = 1'b1;
    if (in_sector) model_block++;

    if (restart) model_restart(clock_start[now], clear, phi_held);
    plant_history[now+1] = plant;
  endtask

  // Drive the inputs of this clock
  task automatic drive();
    rd_start = clock_start[now];
    flush = clock_flush[now];
    rd_gate = clock_gate[now];
    eq_valid = clock_valid[now];
    eq_sample = clock_sample[now];
    asperity = clock_asperity[now];
    early_valid = clock_early[now];
    early_bits = clock_bits[now];
    rd_fragment = clock_fragment[now];

    // Hold the sector and the parameter set from each read start, as the datapath does
    if (clock_start[now]) begin
      rd_sector = '0;
      rd_sector[76:69] = 8'(clock_read[now] + 1);
      rd_sector[16] = read_split[clock_read[now]];
      if (read_split[clock_read[now]]) rd_sector[15:0] = 16'(SPLIT_BIT);
      pset[PREAMBLE_LSB+:12] = 12'(read_preamble[clock_read[now]]);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    for (int index = 0; index < READS; index++) begin
      mismatches[index] = 0;
      jump_seen[index] = NONE;
      read_jump[index] = NONE;
      jump_phase[index] = NONE;
      holds_seen[index] = 0;
      window_starts[index] = 0;
      sync_seen_at[index] = NONE;
      sync_seen[index] = '0;
      syncs[index] = 0;
    end
    plan();
    $display("[gate] %0d reads and fragments over %0d clocks", READS, last_clock);

    // Program the parameter set of every read
    pset = '0;
    pset[PREAMBLE_LSB+:12] = 12'd128;
    pset[SPLIT_PREAMBLE_LSB+:8] = 8'(SPLIT_PREAMBLE);
    pset[PRIMARY_LSB+:24] = MARK_PRIMARY;
    pset[SECONDARY_LSB+:24] = MARK_SECONDARY;
    pset[MARK_LEN_LSB+:5] = 5'(MARK_LEN);
    pset[OFFSET_LSB+:16] = 16'(OFFSET);
    pset[TOLERANCE_LSB+:3] = 3'(TOLERANCE);
    pset[WINDOW_LSB+:12] = 12'(WINDOW);
    for (int i = 0; i < 5; i++) pset[TARGET_LSB+7*i+:7] = 7'(target(i));
    pset[PLANT_DELAY_LSB+:3] = 3'(PLANT_DELAY);
    pset[KP_ACQ_LSB+:4] = 4'(KP_ACQ);
    pset[KI_ACQ_LSB+:4] = 4'(KI_ACQ);
    pset[KP_TRACK_LSB+:4] = 4'(KP_TRACK);
    pset[KI_TRACK_LSB+:4] = 4'(KI_TRACK);
    pset[FREQ_LIMIT_LSB+:12] = 12'(FREQ_LIMIT);
    pset[LOCK_THRESHOLD_LSB+:8] = 8'(LOCK_THRESHOLD);
    pset[LOCK_WINDOW_LSB+:4] = 4'(LOCK_WINDOW);

    // Hold every input at 0 and run two clocks out of reset, so that the flip-flops stay X
    now = 0;
    current = NONE;
    rst_n = 1'b1;
    rd_sector = '0;
    drive();
    repeat (2) @(posedge clk);
    #0.1;
`ifdef VERILATOR
    $display("[gate] skip outputs unknown before the first reset, because Verilator has no X");
`else
    check("outputs unknown before the first reset", outputs_known() === 1'b0);
`endif

    // Enter reset
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1;
    check("outputs known in reset", outputs_known());
    check("pi_code 0, no hold, lock loss, window, sync or event in reset",
          pi_code === '0 && hold === 1'b0 && timing_lost === 1'b0 && window_start === 1'b0 &&
          window_active === 1'b0 && sync_valid === 1'b0 && events === '0);

    // Leave reset with the model in its reset state
    @(negedge clk);
    rst_n = 1'b1;
    model_sector = 1'b0;
    model_ended = 1'b0;
    model_window_open = 1'b0;
    model_block = 0;
    model_window_blocks = 0;
    i_sum = 0;
    q_sum = 0;
    jump_at = NONE;
    jump_steps = 0;
    phi = 0;
    freq = 0;
    lock_sum = 0;
    lost = 1'b0;
    last_start = -FE_LATENCY;
    plant = 0;
    plant_cleared = 0;
    running = 1'b0;
    second = 1'b0;
    tracking = 1'b0;
    previous_loaded = 1'b0;
    previous_track = 1'b0;
    previous_y = 0;
    previous_ideal = 0;
    decision_history = '0;
    line_cleared = 0;
    searching = 1'b0;
    received = 0;
    sync_at = NONE;
    sync_expected = '0;
    for (int c = 0; c < CLOCKS; c++) begin
      error_due[c] = 1'b0;
      error_value[c] = 0;
      error_track[c] = 1'b0;
      hold_due[c] = 1'b0;
      line_valid[c] = 1'b0;
      line_flag[c] = 1'b0;
      line_before_jump[c] = 1'b0;
      line_sample[c] = '0;
      plant_history[c] = 0;
    end

    // Drive each clock at the falling edge, then check it and step the model
    for (now = 1; now <= last_clock; now++) begin
      if (clock_start[now]) $display("[gate] cycle %0d start of read %0d", now, clock_read[now]);
      if (clock_fragment[now]) $display("[gate] cycle %0d second fragment", now);
      if (clock_flush[now]) $display("[gate] cycle %0d flush", now);
      drive();
      #1;
      model_check();
      model_step();
      if (now % 200 == 0) $display("[gate] cycle %0d, pi_code %0d", now, pi_code);
      @(negedge clk);
    end

    // Judge each read
    for (int index = 0; index < READS; index++) begin
      check($sformatf("read %0d outputs equal to the model in every clock (%0d mismatches)", index,
                      mismatches[index]), mismatches[index] == 0);
      check($sformatf("read %0d one sync result at cycle %0d (seen at %0d)", index,
                      expect_sync_at[index], sync_seen_at[index]),
            syncs[index] == 1 && sync_seen_at[index] == expect_sync_at[index]);
      check($sformatf("read %0d sync result kind %0d origin %0d (seen 0x%05x)", index,
                      expect_kind[index], expect_origin[index], sync_seen[index]),
            sync_seen[index] === {expect_kind[index] == PRIMARY, expect_kind[index] == SECONDARY,
                                  expect_kind[index] == MISSED, 16'(expect_origin[index])});
    end
    check($sformatf("read 0 jump of %0d PI steps seen %0d clocks after block %0d", read_jump[0],
                    ZPS_CLOCKS, ZPS_LAST / L), jump_seen[0] == (read_jump[0] & 7'h7F) && read_jump[0] != 0);
    check($sformatf("read 1 restarted from zero phase, jump of %0d PI steps", read_jump[1]),
          jump_seen[1] == (read_jump[1] & 7'h7F) && read_jump[1] != read_jump[0]);
    check("read 0 one window start", window_starts[0] == 1);
    check("read 0 hold for its tracking and acquisition flags, none outside the gate",
          holds_seen[0] == 4);
    check("read 1 hold for its first flag, the second lost at the next start", holds_seen[1] == 1);
    check("read 2 hold for its first flag, the second lost at the flush", holds_seen[2] == 1);
    check("read 3 no window start and no hold", window_starts[3] == 0 && holds_seen[3] == 0);
    check("split sector, hold of the first fragment, and of the second's window before its jump",
          holds_seen[4] == 1 &&
          holds_seen[5] == 1 + JUMP_BLOCK + PLANT_DELAY + 4 - window_block(SPLIT_PREAMBLE));
    check($sformatf("second fragment restarted from zero phase on the kept F, jump of %0d PI steps",
                    read_jump[5]), jump_seen[5] == 7'(jump_phase[5] >>> 8) &&
          jump_phase[5] != ((256 * read_jump[5]) & 16'h7FFF));
    check("pi_code 0 after the last read", pi_code === '0);
    check("outputs known at the end", outputs_known());

    // Close with the result line that the RTL run of the sequence reads
    $display("gate: %0d passed, %0d failed over %0d clocks", passed, failed, last_clock);
    if (failed != 0) $fatal(1, "[gate] FAIL");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #20000;
    $display("[gate] FAIL watchdog");
    $fatal(1, "gate: 0 passed, 1 failed");
  end

endmodule
