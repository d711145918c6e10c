// Gate-level recovery unit test

`timescale 1ns / 1ps

module tb_recov_gate;

  // Large build
  localparam int L = 8;
  localparam int CW_BITS = 35328;
  localparam int PSETS = 4;
  localparam int PSET_BITS = 457;
  localparam int EVENTS = 17;
  localparam int EV_FLUSHED = 8;
  localparam int EV_GATE_ERROR = 11;
  localparam int FIFO_DEPTH = 8;

  // Packed layout of jh_pset_t, LSB of each field
  localparam int PREAMBLE_LSB = 421;
  localparam int SPLIT_PREAMBLE_LSB = 413;
  localparam int POSTAMBLE_LSB = 405;
  localparam int MARK_LEN_LSB = 352;
  localparam int OFFSET_LSB = 336;
  localparam int WINDOW_LSB = 321;
  localparam int TARGET_LSB = 286;
  localparam int FIR_LSB = 126;
  localparam int MAX_ITERATIONS_LSB = 20;

  // Completion codes and ops
  localparam logic [3:0] SC_OK = 4'd0;
  localparam logic [3:0] SC_FAILED = 4'd1;
  localparam logic [3:0] SC_ABORTED = 4'd4;
  localparam logic [3:0] SC_MEM_ERROR = 4'd6;
  localparam logic [3:0] SC_WRITTEN = 4'd8;
  localparam logic OP_READ = 1'b0;
  localparam logic OP_WRITE = 1'b1;

  // Framing of every set
  localparam int PREAMBLE = 320;
  localparam int SPLIT_PREAMBLE = 64;
  localparam int POSTAMBLE = 32;
  localparam int WINDOW = 128;
  localparam int MARK_LEN = 16;
  localparam int SECONDARY = 17664;
  localparam int SPLIT_BIT = 35000;
  localparam int FIRST_CLOCKS = (PREAMBLE + 2 * MARK_LEN + SPLIT_BIT + L - 1) / L;

  // Plan, with the gates after each split write's first gate moved on by its extra length
  localparam int LATER = FIRST_CLOCKS - 100;
  localparam int CLOCKS = 24800 + 2 * LATER;
  localparam int DESCRIPTORS = 10;
  localparam int SYNC_DELAY = 60;
  localparam int ARRIVAL_DELAY = 80;
  localparam int MERGE_CLOCKS = 40;
  localparam int RESULT_WINDOW = 2;
  localparam int WRITE_DELAY_MAX = 2;
  localparam int NONE = -1;

  // Netlist ports
  logic                       clk;
  logic                       rst_n;
  logic                       flush;
  logic [                4:0] ctrl;
  logic [PSETS*PSET_BITS-1:0] psets;
  logic [          PSETS-1:0] pset_busy;
  logic                       rd_gate;
  logic                       wr_gate;
  logic                       servo_gate;
  logic                       desc_valid;
  logic                       desc_ready;
  logic [               69:0] desc;
  logic                       fmt_status_valid;
  logic [               14:0] fmt_status;
  logic                       wdesc_valid;
  logic [               74:0] wdesc;
  logic                       wr_start;
  logic                       wr_fragment;
  logic                       wr_discard;
  logic [                7:0] wr_tag;
  logic                       wr_gate_out;
  logic                       wr_done_valid;
  logic [               14:0] wr_done;
  logic                       rd_start;
  logic                       rd_fragment;
  logic                       rd_gate_out;
  logic [               76:0] rd_sector;
  logic [      PSET_BITS-1:0] rd_pset;
  logic                       rd_aborted;
  logic                       fe_store;
  logic [                2:0] fe_slot;
  logic                       sync_valid;
  logic                       sync_missed;
  logic [               15:0] sync_origin;
  logic                       rd_tvalid;
  logic                       rd_tready;
  logic                       rd_tlast;
  logic [                7:0] rd_tuser;
  logic                       done_valid;
  logic [               14:0] done;
  logic                       status_done;
  logic [                1:0] status_owed;
  logic                       held_valid;
  logic [                2:0] held_slot;
  logic                       combine_valid;
  logic [                2:0] combine_source;
  logic [                2:0] combine_target;
  logic                       combine_done;
  logic                       release_held;
  logic                       flush_range_valid;
  logic [                7:0] flush_first;
  logic [                7:0] flush_last;
  logic [         EVENTS-1:0] events;

  // Set 0 sits in the top bits, as the front end lays out an unpacked [0:3] array port
`ifdef VERILATOR
  jh_pkg::jh_pset_t psets_array[PSETS];
  for (genvar set = 0; set < PSETS; set++) begin : g_set
    assign psets_array[set] = psets[(PSETS-1-set)*PSET_BITS+:PSET_BITS];
  end
`else
  wire [PSETS*PSET_BITS-1:0] psets_array = psets;
`endif

  jh_recov u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .ctrl_i             (ctrl),
      .psets_i            (psets_array),
      .pset_busy_o        (pset_busy),
      .rd_gate_i          (rd_gate),
      .wr_gate_i          (wr_gate),
      .servo_gate_i       (servo_gate),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_i             (desc),
      .fmt_status_valid_o (fmt_status_valid),
      .fmt_status_o       (fmt_status),
      .wdesc_valid_o      (wdesc_valid),
      .wdesc_o            (wdesc),
      .wr_start_o         (wr_start),
      .wr_fragment_o      (wr_fragment),
      .wr_discard_o       (wr_discard),
      .wr_tag_o           (wr_tag),
      .wr_gate_o          (wr_gate_out),
      .wr_done_valid_i    (wr_done_valid),
      .wr_done_i          (wr_done),
      .rd_start_o         (rd_start),
      .rd_fragment_o      (rd_fragment),
      .rd_gate_o          (rd_gate_out),
      .rd_sector_o        (rd_sector),
      .rd_pset_o          (rd_pset),
      .rd_aborted_o       (rd_aborted),
      .fe_store_i         (fe_store),
      .fe_slot_i          (fe_slot),
      .sync_valid_i       (sync_valid),
      .sync_missed_i      (sync_missed),
      .sync_origin_i      (sync_origin),
      .rd_tvalid_i        (rd_tvalid),
      .rd_tready_i        (rd_tready),
      .rd_tlast_i         (rd_tlast),
      .rd_tuser_i         (rd_tuser),
      .done_valid_i       (done_valid),
      .done_i             (done),
      .status_done_i      (status_done),
      .status_owed_i      (status_owed),
      .held_valid_i       (held_valid),
      .held_slot_i        (held_slot),
      .combine_valid_o    (combine_valid),
      .combine_source_o   (combine_source),
      .combine_target_o   (combine_target),
      .combine_done_i     (combine_done),
      .release_held_o     (release_held),
      .flush_range_valid_o(flush_range_valid),
      .flush_first_o      (flush_first),
      .flush_last_o       (flush_last),
      .events_o           (events)
  );

  // Clock of 3.125 ns
  initial clk = 1'b0;
  always #1.5625 clk = !clk;

  // Descriptors in the order offered, and the clock from which each is offered
  logic desc_op[DESCRIPTORS];
  logic [47:0] desc_lba[DESCRIPTORS];
  int desc_set[DESCRIPTORS];
  logic desc_combine[DESCRIPTORS];
  logic desc_split[DESCRIPTORS];
  int desc_offer[DESCRIPTORS];

  // Stimulus, one entry a clock
  logic clock_rd_gate[CLOCKS];
  logic clock_wr_gate[CLOCKS];
  logic clock_sync[CLOCKS];
  int clock_origin[CLOCKS];
  logic clock_store[CLOCKS];
  int clock_slot[CLOCKS];
  logic clock_held[CLOCKS];
  int clock_held_slot[CLOCKS];
  logic clock_merge_done[CLOCKS];
  logic clock_done[CLOCKS];
  int clock_done_tag[CLOCKS];
  logic [3:0] clock_done_code[CLOCKS];
  logic clock_done_lost[CLOCKS];
  logic clock_wr_done[CLOCKS];
  int clock_wr_done_tag[CLOCKS];

  // Model state: descriptor queue and tags
  int now;
  int offered;
  int next_tag;
  int read_queue[DESCRIPTORS];
  int read_head;
  int read_tail;
  int write_queue[DESCRIPTORS];
  int write_head;
  int write_tail;
  int forward_queue[DESCRIPTORS];
  int forward_head;
  int forward_tail;
  int tag_of[DESCRIPTORS];
  int accepted_at[DESCRIPTORS];
  int result_at[DESCRIPTORS];
  int started_at[DESCRIPTORS];
  int index_of_tag[256];
  int combine_check = -1;
  localparam int COMBINE_BIT = 18;
  localparam logic [76:0] COMBINE_MASK = 77'(1) << COMBINE_BIT;

  // Model state: read sector in its gate
  logic previous_rd_gate;
  int read_current;
  int read_fragments;
  int read_rise;
  int read_fall;
  int read_sync;
  int read_origin;
  int abort_due;
  logic start_sync;
  logic read_join[DESCRIPTORS];
  logic read_merged[DESCRIPTORS];
  logic read_combine[DESCRIPTORS];
  int read_slot[DESCRIPTORS];

  // Model state: write sector and its gate
  logic previous_wr_gate;
  int write_current;
  int write_fragments;
  int write_rise;
  int write_last_length;
  logic write_short[DESCRIPTORS];
  int wr_start_from;
  int wr_start_tag;
  logic wr_start_optional;
  logic wr_start_seen;
  int wr_gate_high;
  int wr_gate_low;
  int wr_gate_in_clocks;
  int wr_gate_out_clocks;
  logic write_popped;
  logic forwarded_now;

  // Model state: held slot and merge
  logic hold_active;
  int hold_slot;
  int hold_reads;
  logic [34:0] hold_target;
  logic [159:0] hold_fir;
  logic [47:0] hold_lba;
  int release_due;
  logic merging;
  int merge_reader;

  // Expected formatter results, each with the first clock it may appear
  int result_tag[2*DESCRIPTORS];
  logic result_op[2*DESCRIPTORS];
  logic [3:0] result_code[2*DESCRIPTORS];
  logic result_held[2*DESCRIPTORS];
  logic result_lost[2*DESCRIPTORS];
  int result_from[2*DESCRIPTORS];
  int result_head;
  int result_tail;

  // Busy sets, compared once the expectation has held for a few clocks
  logic [PSETS-1:0] busy_expected;
  logic [PSETS-1:0] busy_previous;
  int busy_stable;

  // Results
  int passed;
  int failed;
  int mismatches;
  int read_starts;
  int fragments_seen;
  int aborts_seen;
  int merges_seen;
  int results_seen;
  int forwards_seen;
  int full_clocks;
  int ninth_wait;
  int idle_unknown;
  int idle_changes;
  string idle_names;

  task automatic check(input string name, input logic ok);
    if (ok === 1'b1) begin
      passed++;
      $display("[gate] ok   %s", name);
    end else begin
      failed++;
      $display("[gate] FAIL %s", name);
    end
  endtask

  task automatic mismatch(input string message);
    mismatches++;
    if (mismatches <= 20) $display("[gate] FAIL cycle %0d: %s", now, message);
  endtask

  // Reduce with XOR, because Icarus gives $isunknown of a concatenation as 1
  function automatic logic control_known();
    return (^{pset_busy, desc_ready, fmt_status_valid, wdesc_valid, wr_start, wr_gate_out,
              rd_start, rd_fragment, rd_gate_out, rd_aborted, combine_valid, release_held,
              flush_range_valid, events}) !== 1'bx;
  endfunction

  function automatic logic outputs_known();
    return control_known() && (^{fmt_status, wdesc, wr_tag, rd_sector, rd_pset, combine_source,
                                 combine_target, flush_first, flush_last}) !== 1'bx;
  endfunction

  // Name the outputs that hold an unknown bit
  function automatic string unknown_names();
    string names;
    names = "";
    if ((^pset_busy) === 1'bx) names = {names, " pset_busy_o"};
    if ((^desc_ready) === 1'bx) names = {names, " desc_ready_o"};
    if ((^fmt_status_valid) === 1'bx) names = {names, " fmt_status_valid_o"};
    if ((^fmt_status) === 1'bx) names = {names, " fmt_status_o"};
    if ((^wdesc_valid) === 1'bx) names = {names, " wdesc_valid_o"};
    if ((^wdesc) === 1'bx) names = {names, " wdesc_o"};
    if ((^wr_start) === 1'bx) names = {names, " wr_start_o"};
    if ((^wr_tag) === 1'bx) names = {names, " wr_tag_o"};
    if ((^wr_gate_out) === 1'bx) names = {names, " wr_gate_o"};
    if ((^rd_start) === 1'bx) names = {names, " rd_start_o"};
    if ((^rd_fragment) === 1'bx) names = {names, " rd_fragment_o"};
    if ((^rd_gate_out) === 1'bx) names = {names, " rd_gate_o"};
    if ((^rd_sector) === 1'bx) names = {names, " rd_sector_o"};
    if ((^rd_pset) === 1'bx) names = {names, " rd_pset_o"};
    if ((^rd_aborted) === 1'bx) names = {names, " rd_aborted_o"};
    if ((^combine_valid) === 1'bx) names = {names, " combine_valid_o"};
    if ((^combine_source) === 1'bx) names = {names, " combine_source_o"};
    if ((^combine_target) === 1'bx) names = {names, " combine_target_o"};
    if ((^flush_range_valid) === 1'bx) names = {names, " flush_range_valid_o"};
    if ((^flush_first) === 1'bx) names = {names, " flush_first_o"};
    if ((^flush_last) === 1'bx) names = {names, " flush_last_o"};
    if ((^events) === 1'bx) names = {names, " events_o"};
    return names;
  endfunction

  function automatic logic control_idle();
    return pset_busy === '0 && desc_ready === 1'b0 && fmt_status_valid === 1'b0 &&
        wdesc_valid === 1'b0 && wr_start === 1'b0 && wr_gate_out === 1'b0 && rd_start === 1'b0 &&
        rd_fragment === 1'b0 && rd_gate_out === 1'b0 && rd_aborted === 1'b0 &&
        combine_valid === 1'b0 && release_held === 1'b0 && flush_range_valid === 1'b0 &&
        events === '0;
  endfunction

  // Parameter set of a number
  function automatic logic [PSET_BITS-1:0] set_value(input int set);
    logic [PSET_BITS-1:0] value;
    value = '0;
    value[PREAMBLE_LSB+:12] = 12'(PREAMBLE);
    value[SPLIT_PREAMBLE_LSB+:8] = 8'(SPLIT_PREAMBLE);
    value[POSTAMBLE_LSB+:8] = 8'(POSTAMBLE);
    value[MARK_LEN_LSB+:5] = 5'(MARK_LEN);
    value[OFFSET_LSB+:16] = 16'(SECONDARY);
    value[WINDOW_LSB+:12] = 12'(WINDOW);
    value[TARGET_LSB+:35] = {7'd10, 7'd20, 7'd30, 7'd20, 7'd10};
    value[FIR_LSB+7*10+:10] = (set == 0) ? 10'd127 : 10'd128;
    value[MAX_ITERATIONS_LSB+:4] = 4'(set + 4);
    return value;
  endfunction

  function automatic logic [PSET_BITS-1:0] set_of(input int set);
    return psets[(PSETS-1-set)*PSET_BITS+:PSET_BITS];
  endfunction

  // Fewest clocks of a read gate that cover the codeword placed at an origin
  function automatic int read_limit(input int origin, input logic second = 1'b0);
    int preamble;
    int window_block;
    int last;
    preamble = second ? SPLIT_PREAMBLE : PREAMBLE;
    window_block = (preamble > WINDOW / 2) ? (preamble - WINDOW / 2) / L : 0;
    if (second)
      last = origin + (CW_BITS - SPLIT_BIT) - 1 +
          ((SPLIT_BIT <= SECONDARY && SECONDARY < CW_BITS) ? MARK_LEN : 0);
    else last = origin + CW_BITS - 1 + ((SECONDARY < CW_BITS) ? MARK_LEN : 0);
    return (window_block * L + last + 1 + L - 1) / L;
  endfunction

  // A read gate rise that starts the second fragment of the sector in flight
  function automatic logic fragment_rise();
    return clock_rd_gate[now] && !previous_rd_gate && read_current != NONE &&
        desc_split[read_current] && read_fragments == 1;
  endfunction

  function automatic logic start_rise();
    return clock_rd_gate[now] && !previous_rd_gate && !fragment_rise() && read_tail > read_head;
  endfunction

  // Clocks of a write gate that cover a whole sector or a second fragment, postamble included
  function automatic int write_limit(input logic second);
    int bits;
    if (second)
      bits = SPLIT_PREAMBLE + MARK_LEN + (CW_BITS - SPLIT_BIT) +
          ((SPLIT_BIT <= SECONDARY && SECONDARY < CW_BITS) ? MARK_LEN : 0) + POSTAMBLE;
    else bits = PREAMBLE + MARK_LEN + CW_BITS + MARK_LEN + POSTAMBLE;
    return (bits + L - 1) / L;
  endfunction

  task automatic add_descriptor(input int index, input logic op, input logic [47:0] lba,
                                input int set, input logic combine, input logic split,
                                input int offer);
    desc_op[index] = op;
    desc_lba[index] = lba;
    desc_set[index] = set;
    desc_combine[index] = combine;
    desc_split[index] = split;
    desc_offer[index] = offer;
  endtask

  // Lay out a read gate with its sync result and the slot the scheduler grants
  task automatic plan_read(input int rise, input int length, input int origin, input int slot);
    for (int c = rise; c < rise + length; c++) clock_rd_gate[c] = 1'b1;
    clock_sync[rise+SYNC_DELAY] = 1'b1;
    clock_origin[rise+SYNC_DELAY] = origin;
    for (int c = rise + 1; c <= rise + length + ARRIVAL_DELAY; c++) begin
      clock_store[c] = 1'b1;
      clock_slot[c] = slot;
    end
  endtask

  task automatic plan_write(input int rise, input int length);
    for (int c = rise; c < rise + length; c++) clock_wr_gate[c] = 1'b1;
  endtask

  task automatic plan_hold(input int from, input int to, input int slot);
    for (int c = from; c < to; c++) begin
      clock_held[c] = 1'b1;
      clock_held_slot[c] = slot;
    end
  endtask

  task automatic plan_result(input int at, input int tag, input logic [3:0] code,
                             input logic lost = 1'b0);
    clock_done[at] = 1'b1;
    clock_done_tag[at] = tag;
    clock_done_code[at] = code;
    clock_done_lost[at] = lost;
  endtask

  task automatic plan_write_result(input int at, input int tag);
    clock_wr_done[at] = 1'b1;
    clock_wr_done_tag[at] = tag;
  endtask

  // Lay out the descriptors, gates and the stand-ins' answers
  task automatic plan();
    int rise;
    for (int c = 0; c < CLOCKS; c++) begin
      clock_rd_gate[c] = 1'b0;
      clock_wr_gate[c] = 1'b0;
      clock_sync[c] = 1'b0;
      clock_origin[c] = 0;
      clock_store[c] = 1'b0;
      clock_slot[c] = 0;
      clock_held[c] = 1'b0;
      clock_held_slot[c] = 0;
      clock_merge_done[c] = 1'b0;
      clock_done[c] = 1'b0;
      clock_done_tag[c] = 0;
      clock_done_code[c] = SC_OK;
      clock_done_lost[c] = 1'b0;
      clock_wr_done[c] = 1'b0;
      clock_wr_done_tag[c] = 0;
    end

    // Eight descriptors fill the FIFO, and a ninth waits for the first gate
    add_descriptor(0, OP_WRITE, 48'h100, 3, 1'b0, 1'b1, 2);
    add_descriptor(1, OP_READ, 48'h200, 1, 1'b1, 1'b0, 2);
    add_descriptor(2, OP_READ, 48'h200, 2, 1'b1, 1'b0, 2);
    add_descriptor(3, OP_WRITE, 48'h101, 3, 1'b0, 1'b0, 2);
    add_descriptor(4, OP_READ, 48'h200, 0, 1'b1, 1'b0, 2);
    add_descriptor(5, OP_READ, 48'h200, 1, 1'b1, 1'b0, 2);
    add_descriptor(6, OP_READ, 48'h200, 2, 1'b1, 1'b0, 2);
    add_descriptor(7, OP_WRITE, 48'h102, 3, 1'b0, 1'b0, 2);
    add_descriptor(8, OP_WRITE, 48'h103, 3, 1'b0, 1'b1, 2);
    add_descriptor(9, OP_READ, 48'h400, 0, 1'b0, 1'b1, 20000 + 2 * LATER);

    // Tag 1: combining read over the whole codeword that fails and holds slot 2
    rise = 100;
    plan_read(rise, read_limit(80), 80, 2);
    plan_hold(4600, 24410 + 2 * LATER, 2);
    plan_result(4650, 1, SC_FAILED);

    // Tag 0: split write, the second fragment exactly as long as it must be
    plan_write(4700, FIRST_CLOCKS);
    plan_write(4840 + LATER, write_limit(1'b1));
    plan_write_result(4840 + LATER + write_limit(1'b1) + 3, 0);

    // Tag 3: write gate that falls early
    plan_write(5000 + LATER, 300);
    plan_write_result(5303 + LATER, 3);

    // Tag 2: retry on set 2, merged into the held slot, fails again
    rise = 5400 + LATER;
    plan_read(rise, read_limit(80), 80, 4);
    clock_merge_done[rise+SYNC_DELAY+1+MERGE_CLOCKS] = 1'b1;
    plan_result(rise + read_limit(80) + 200, 2, SC_FAILED);

    // Tag 4: retry on set 0, whose FIR taps differ, aborted and decoded alone
    rise = 10200 + LATER;
    plan_read(rise, 200, 80, 0);
    plan_result(rise + 400, 4, SC_ABORTED, 1'b1);

    // Tag 7: whole write gate exactly as long as the sector
    plan_write(10700 + LATER, write_limit(1'b0));
    plan_write_result(10700 + LATER + write_limit(1'b0) + 3, 7);

    // Tag 5: third read of the held slot, merged and then aborted
    rise = 15300 + LATER;
    plan_read(rise, 200, 96, 1);
    clock_merge_done[rise+SYNC_DELAY+1+MERGE_CLOCKS] = 1'b1;
    plan_result(rise + 400, 5, SC_ABORTED, 1'b1);

    // Tag 8: split write whose second fragment is one clock short
    plan_write(15800 + LATER, FIRST_CLOCKS);
    plan_write(15940 + 2 * LATER, write_limit(1'b1) - 1);
    plan_write_result(15940 + 2 * LATER + write_limit(1'b1) - 1 + 3, 8);

    // Tag 6: fourth read, which frees the held slot when it leaves the loop
    rise = 19800 + 2 * LATER;
    plan_read(rise, read_limit(72), 72, 3);
    clock_merge_done[rise+SYNC_DELAY+1+MERGE_CLOCKS] = 1'b1;
    plan_result(rise + read_limit(72) + 200, 6, SC_FAILED);

    // Tag 9: split read whose second fragment just covers its codeword bits
    rise = 24300 + 2 * LATER;
    plan_read(rise, 100, 80, 5);
    plan_read(rise + 140, read_limit(80, 1'b1), 80, 5);
    plan_result(rise + 140 + read_limit(80, 1'b1) + 200, 9, SC_OK, 1'b1);
  endtask

  // Expect one formatter result
  task automatic expect_result(input int tag, input logic op, input logic [3:0] code,
                               input logic held, input logic lost = 1'b0);
    result_tag[result_tail] = tag;
    result_op[result_tail] = op;
    result_code[result_tail] = code;
    result_held[result_tail] = held;
    result_lost[result_tail] = lost;
    result_from[result_tail] = now;
    result_tail++;
    $display("[gate] cycle %0d expect result tag %0d op %0d code %0d held %0d", now, tag, op,
             code, held);
  endtask

  // Compare the outputs of this clock with the model
  task automatic model_check();
    logic rise;
    logic [3:0] code;
    int index;
    int count;
    logic [76:0] sector;
    logic rd_start_due;
    logic busy_event;
    int tag;

`ifndef VERILATOR
    // Control outputs known in every clock, a data output whenever its valid is high
    if (control_known() !== 1'b1) mismatch($sformatf("unknown control output:%s", unknown_names()));
    if ((fmt_status_valid === 1'b1 && (^fmt_status) === 1'bx) ||
        (wdesc_valid === 1'b1 && (^wdesc) === 1'bx) || (wr_start === 1'b1 && (^wr_tag) === 1'bx) ||
        (rd_start === 1'b1 && (^rd_sector) === 1'bx) || (rd_gate_out === 1'b1 && (^rd_pset) === 1'bx) ||
        (combine_valid === 1'b1 && (^{combine_source, combine_target}) === 1'bx) ||
        (flush_range_valid === 1'b1 && (^{flush_first, flush_last}) === 1'bx))
      mismatch($sformatf("unknown data output under its valid:%s", unknown_names()));
    if (outputs_known() !== 1'b1) idle_unknown++;
    if (unknown_names() != idle_names) begin
      idle_names = unknown_names();
      if (idle_changes < 20 && idle_names == "")
        $display("[gate] cycle %0d note, every data output known", now);
      else if (idle_changes < 20)
        $display("[gate] cycle %0d note, data outputs unknown while not valid:%s", now, idle_names);
      idle_changes++;
    end
`endif

    // Descriptor port
    count = (read_tail - read_head) + (write_tail - write_head) + int'(write_popped);
    rise = (clock_rd_gate[now] && !previous_rd_gate) ||
        (clock_wr_gate[now] && !previous_wr_gate);
    if (count >= FIFO_DEPTH) full_clocks++;
    if (!(rise && count >= FIFO_DEPTH) && desc_ready !== (count < FIFO_DEPTH))
      mismatch($sformatf("desc_ready_o %b with %0d descriptors held", desc_ready, count));

    // Combine flag of the read whose gate rose in the clock before
    if (combine_check >= 0) begin
      if (rd_sector[COMBINE_BIT] !== read_combine[combine_check])
        mismatch($sformatf("rd_sector_o combine %b after the rise, expected %b",
                           rd_sector[COMBINE_BIT], read_combine[combine_check]));
      combine_check = -1;
    end

    // Read start and the paired descriptor, the combine flag following in the next clock
    rd_start_due = start_rise();
    if (rd_start_due) begin
      index = read_queue[read_head];
      sector = {8'(tag_of[index]), desc_lba[index], 2'(desc_set[index]), 1'b0,
                1'b0, desc_split[index], desc_split[index] ? 16'(SPLIT_BIT) : 16'd0};
      if (rd_start !== 1'b1) mismatch("no rd_start_o at the read gate rise");
      if ((rd_sector & ~COMBINE_MASK) !== sector)
        mismatch($sformatf("rd_sector_o 0x%020x, expected 0x%020x", rd_sector, sector));
      combine_check = index;
      if (rd_pset !== set_of(desc_set[index]))
        mismatch($sformatf("rd_pset_o is not set %0d", desc_set[index]));
    end else if (rd_start !== 1'b0) begin
      mismatch("rd_start_o without a paired read gate rise");
    end
    if (rd_fragment !== fragment_rise())
      mismatch($sformatf("rd_fragment_o %b, expected %b", rd_fragment, fragment_rise()));
    if (rd_fragment === 1'b1) fragments_seen++;
    if (rd_gate_out !== (clock_rd_gate[now] && (read_current != NONE || rd_start_due)))
      mismatch($sformatf("rd_gate_o %b, rd_gate_i %b", rd_gate_out, clock_rd_gate[now]));
    if (read_current != NONE && clock_rd_gate[now] && rd_pset !== set_of(desc_set[read_current]))
      mismatch("rd_pset_o changed in the gate");

    // Abort judgement
    if (rd_aborted !== (now == abort_due))
      mismatch($sformatf("rd_aborted_o %b, expected at cycle %0d", rd_aborted, abort_due));
    if (rd_aborted === 1'b1) aborts_seen++;

    // Merge command
    if (combine_valid !== merging) begin
      mismatch($sformatf("combine_valid_o %b, expected %b", combine_valid, merging));
    end else if (merging) begin
      if (combine_source !== 3'(read_slot[merge_reader]) || combine_target !== 3'(hold_slot))
        mismatch($sformatf("merge from slot %0d into %0d, expected %0d into %0d",
                           combine_source, combine_target, read_slot[merge_reader], hold_slot));
    end

    // Release request, from a combining read of another sector
    if (release_held !== (now == release_due))
      mismatch($sformatf("release_held_o %b, expected %b", release_held, now == release_due));

    // Write start within a few clocks of the rise, the second fragment's optional
    if (wr_start === 1'b1) begin
      if (wr_start_from == NONE || now > wr_start_from + WRITE_DELAY_MAX || wr_start_seen)
        mismatch("wr_start_o outside a write gate rise");
      else if (wr_tag !== 8'(wr_start_tag))
        mismatch($sformatf("wr_tag_o %0d, expected %0d", wr_tag, wr_start_tag));
      wr_start_seen = 1'b1;
    end else if (wr_start !== 1'b0) begin
      mismatch("wr_start_o unknown");
    end
    if (wr_start_from != NONE && now == wr_start_from + WRITE_DELAY_MAX + 1) begin
      if (!wr_start_seen && !wr_start_optional) mismatch("no wr_start_o at a write gate rise");
      wr_start_from = NONE;
    end

    // Write gate, followed within a few clocks
    if (wr_gate_out === 1'b1) wr_gate_out_clocks++;
    if (clock_wr_gate[now] && wr_gate_high >= WRITE_DELAY_MAX && wr_gate_out !== 1'b1)
      mismatch("wr_gate_o low in the middle of a write gate");
    if (!clock_wr_gate[now] && wr_gate_low >= WRITE_DELAY_MAX && wr_gate_out !== 1'b0)
      mismatch("wr_gate_o high between write gates");

    // Forwarded write descriptors, in order, the one being accepted included
    forwarded_now = 1'b0;
    if (wdesc_valid === 1'b1) begin
      index = NONE;
      if (forward_head < forward_tail) begin
        index = forward_queue[forward_head];
        tag = tag_of[index];
        forward_head++;
      end else if (desc_valid && desc_ready === 1'b1 && desc_op[offered] == OP_WRITE) begin
        index = offered;
        tag = next_tag;
        forwarded_now = 1'b1;
      end
      if (index == NONE) begin
        mismatch("write descriptor forwarded with none accepted");
      end else begin
        forwards_seen++;
        if (wdesc !== {8'(tag), desc_lba[index], 2'(desc_set[index]), desc_split[index],
                       desc_split[index] ? 16'(SPLIT_BIT) : 16'd0})
          mismatch($sformatf("wdesc_o 0x%019x for tag %0d", wdesc, tag));
        if (started_at[index] != NONE) mismatch($sformatf("tag %0d forwarded after its gate rose", tag));
      end
    end

    // Formatter results, in order and within their window
    if (fmt_status_valid === 1'b1) begin
      results_seen++;
      if (result_head == result_tail) begin
        mismatch($sformatf("formatter result 0x%04x with none due", fmt_status));
      end else begin
        // Read results carry timing_lost from the stand-in
        if (fmt_status !== {result_lost[result_head],
                            8'(result_tag[result_head]), result_op[result_head],
                            result_code[result_head], result_held[result_head]})
          mismatch($sformatf("formatter result tag %0d op %0d code %0d held %0d, expected tag %0d op %0d code %0d held %0d",
                             fmt_status[13:6], fmt_status[5], fmt_status[4:1], fmt_status[0],
                             result_tag[result_head], result_op[result_head],
                             result_code[result_head], result_held[result_head]));
        else
          $display("[gate] cycle %0d result tag %0d op %0d code %0d held %0d", now,
                   fmt_status[13:6], fmt_status[5], fmt_status[4:1], fmt_status[0]);
        result_head++;
      end
    end else if (fmt_status_valid !== 1'b0) begin
      mismatch("fmt_status_valid_o unknown");
    end
    if (result_head < result_tail && now > result_from[result_head] + RESULT_WINDOW) begin
      mismatch($sformatf("no formatter result for tag %0d", result_tag[result_head]));
      result_head++;
    end

    // Sets in use, away from the clocks that change them
    busy_event = rise || clock_done[now] || clock_wr_done[now] || (desc_valid && desc_ready === 1'b1);
    if (busy_stable >= 3 && !busy_event && pset_busy !== busy_expected)
      mismatch($sformatf("pset_busy_o %b, expected %b", pset_busy, busy_expected));

    // No gate error, flush or flush range
    if (events[EV_GATE_ERROR] !== 1'b0 || events[EV_FLUSHED] !== 1'b0)
      mismatch($sformatf("events_o 0x%04x", events));
    if (flush_range_valid !== 1'b0) mismatch("flush range with nothing discarded");
  endtask

  // Advance the model by the inputs of this clock
  task automatic model_step();
    int index;
    int length;
    logic held;
    logic [PSET_BITS-1:0] value;

    // Descriptor transfer, with the tag in acceptance order
    if (desc_valid && desc_ready === 1'b1) begin
      index = offered;
      tag_of[index] = next_tag;
      index_of_tag[next_tag] = index;
      accepted_at[index] = now;
      $display("[gate] cycle %0d descriptor %0d accepted with tag %0d", now, index, next_tag);
      next_tag = (next_tag + 1) % 256;
      if (desc_op[index] == OP_READ) begin
        read_queue[read_tail] = index;
        read_tail++;
      end else begin
        write_queue[write_tail] = index;
        write_tail++;
        if (!forwarded_now) begin
          forward_queue[forward_tail] = index;
          forward_tail++;
        end
      end
      offered++;
    end

    // Read gate rise continues a split sector or pairs with the oldest read
    if (fragment_rise()) begin
      read_fragments = 2;
      read_rise = now;
      read_fall = NONE;
      read_sync = NONE;
      $display("[gate] cycle %0d second fragment of tag %0d", now, tag_of[read_current]);
    end else if (start_rise()) begin
      index = read_queue[read_head];
      read_head++;
      read_current = index;
      read_fragments = 1;
      read_rise = now;
      started_at[index] = now;
      read_starts++;
      read_fall = NONE;
      read_sync = NONE;
      read_slot[index] = NONE;
      $display("[gate] cycle %0d read gate of tag %0d, combine %0d, join %0d", now, tag_of[index],
               read_combine[index], read_join[index]);
    end

    // Read gate fall, sync result and the slot granted
    if (read_current != NONE) begin
      if (clock_store[now] && read_slot[read_current] == NONE) read_slot[read_current] = clock_slot[now];
      if (!clock_rd_gate[now] && previous_rd_gate) read_fall = now;
      if (clock_sync[now] && read_sync == NONE && !start_sync) begin
        read_sync = now;
        read_origin = clock_origin[now];
        if (read_join[read_current] && clock_held[now]) begin
          merging = 1'b1;
          merge_reader = read_current;
          read_merged[read_current] = 1'b1;
        end
      end
      // Judge only the last fragment's gate
      if (read_fall != NONE && read_sync != NONE &&
          (!desc_split[read_current] || read_fragments == 2)) begin
        length = read_fall - read_rise;
        if (length < read_limit(read_origin, desc_split[read_current])) begin
          abort_due = ((read_fall > read_sync) ? read_fall : read_sync) + 1;
          $display("[gate] cycle %0d tag %0d gate of %0d clocks, %0d needed, abort due at %0d",
                   now, tag_of[read_current], length,
                   read_limit(read_origin, desc_split[read_current]), abort_due);
        end else begin
          $display("[gate] cycle %0d tag %0d gate of %0d clocks covers the %0d needed", now,
                   tag_of[read_current], length, read_limit(read_origin, desc_split[read_current]));
        end
        read_current = NONE;
      end
    end

    // Merge done adds a read to the held slot
    if (clock_merge_done[now] && merging) begin
      merging = 1'b0;
      hold_reads++;
      merges_seen++;
      $display("[gate] cycle %0d merge of tag %0d done, %0d reads held", now,
               tag_of[merge_reader], hold_reads);
    end

    // Read result and whether its slot stays held
    if (clock_done[now]) begin
      index = index_of_tag[clock_done_tag[now]];
      held = (clock_done_code[now] == SC_FAILED || clock_done_code[now] == SC_MEM_ERROR) &&
          clock_held[now] && !clock_done_lost[now];
      if (read_merged[index]) begin
        held = held && clock_held_slot[now] == hold_slot && hold_reads < 4;
      end else begin
        held = held && read_combine[index] && !hold_active &&
            clock_held_slot[now] == read_slot[index];
        if (held) begin
          value = set_of(desc_set[index]);
          hold_active = 1'b1;
          hold_slot = read_slot[index];
          hold_reads = 1;
          hold_target = value[TARGET_LSB+:35];
          hold_fir = value[FIR_LSB+:160];
          hold_lba = desc_lba[index];
        end
      end
      expect_result(clock_done_tag[now], OP_READ, clock_done_code[now], held,
                    clock_done_lost[now]);
      result_at[index] = now;
    end

    // The held slot ends when the scheduler frees it
    if (hold_active && !clock_held[now]) hold_active = 1'b0;

    if (!clock_wr_gate[now] && previous_wr_gate && write_current != NONE) begin
      write_last_length = now - write_rise;
      if (!desc_split[write_current] || write_fragments == 2) begin
        length = write_limit(desc_split[write_current]);
        write_short[write_current] = write_last_length < length;
        $display("[gate] cycle %0d write tag %0d last gate of %0d clocks, %0d needed", now,
                 tag_of[write_current], write_last_length, length);
      end
    end
    if (clock_wr_gate[now]) begin
      wr_gate_in_clocks++;
      wr_gate_high++;
      wr_gate_low = 0;
    end else begin
      wr_gate_low++;
      wr_gate_high = 0;
    end

    // Write result, aborted when its last gate fell early
    if (clock_wr_done[now]) begin
      index = index_of_tag[clock_wr_done_tag[now]];
      expect_result(clock_wr_done_tag[now], OP_WRITE, write_short[index] ? SC_ABORTED : SC_WRITTEN,
                    1'b0);
      result_at[index] = now;
    end

    // Sets in use: writes from acceptance, reads from their rise, both until the result
    busy_previous = busy_expected;
    busy_expected = '0;
    for (int d = 0; d < offered; d++) begin
      if (result_at[d] == NONE &&
          (desc_op[d] == OP_WRITE || started_at[d] != NONE))
        busy_expected[desc_set[d]] = 1'b1;
    end
    busy_stable = (busy_expected == busy_previous) ? busy_stable + 1 : 0;

    previous_rd_gate = clock_rd_gate[now];
    previous_wr_gate = clock_wr_gate[now];
  endtask

  // Take this clock's gate rises ahead of the checks
  task automatic model_rise();
    int index;
    logic other;
    logic [PSET_BITS-1:0] value;
    write_popped = 1'b0;
    start_sync = 1'b0;

    // A sync result in the clock of a read start still belongs to the read before, and
    // completes its judgement in that clock. With no sync result by then, the read is aborted.
    if (start_rise() && read_current != NONE && read_fall != NONE && read_sync == NONE &&
        (!desc_split[read_current] || read_fragments == 2)) begin
      start_sync = clock_sync[now];
      if (!clock_sync[now] ||
          read_fall - read_rise < read_limit(clock_origin[now], desc_split[read_current])) begin
        abort_due = now;
        $display("[gate] cycle %0d tag %0d judged at the next read start, abort due at %0d",
                 now, tag_of[read_current], abort_due);
      end
    end

    // A combining read joins the held slot of its own sector only by the state at its rise, and
    // a combining read of another sector releases that slot in the next clock
    if (start_rise()) begin
      index = read_queue[read_head];
      value = set_of(desc_set[index]);
      other = desc_combine[index] && !desc_split[index] && hold_active && clock_held[now] &&
          !merging && desc_lba[index] != hold_lba;
      read_join[index] = desc_combine[index] && !desc_split[index] && hold_active &&
          clock_held[now] && hold_reads < 4 && !merging && desc_lba[index] == hold_lba &&
          value[TARGET_LSB+:35] == hold_target && value[FIR_LSB+:160] == hold_fir;
      read_combine[index] = desc_combine[index] && !desc_split[index] &&
          (!hold_active || read_join[index] || other);
      if (other) release_due = now + 1;
    end

    // Write gate rise pairs with the oldest write unless it continues a split sector
    if (clock_wr_gate[now] && !previous_wr_gate) begin
      if (write_current != NONE && desc_split[write_current] && write_fragments == 1) begin
        write_fragments = 2;
        wr_start_optional = 1'b1;
      end else if (write_tail > write_head) begin
        write_current = write_queue[write_head];
        write_head++;
        write_popped = 1'b1;
        write_fragments = 1;
        started_at[write_current] = now;
        wr_start_optional = 1'b0;
      end
      wr_start_from = now;
      wr_start_tag = tag_of[write_current];
      wr_start_seen = 1'b0;
      write_rise = now;
      wr_gate_high = 0;
      $display("[gate] cycle %0d write gate of tag %0d, fragment %0d", now, wr_start_tag,
               write_fragments);
    end
  endtask

  // Drive the inputs of this clock
  task automatic drive();
    rd_gate = clock_rd_gate[now];
    wr_gate = clock_wr_gate[now];
    sync_valid = clock_sync[now];
    sync_missed = 1'b0;
    sync_origin = 16'(clock_origin[now]);
    fe_store = clock_store[now];
    fe_slot = 3'(clock_slot[now]);
    held_valid = clock_held[now];
    held_slot = 3'(clock_held_slot[now]);
    combine_done = clock_merge_done[now];
    done_valid = clock_done[now];
    status_done = clock_done[now];
    done = {clock_done_lost[now], 8'(clock_done_tag[now]), OP_READ, clock_done_code[now], 1'b0};
    wr_done_valid = clock_wr_done[now];
    wr_done = {1'b0, 8'(clock_wr_done_tag[now]), OP_WRITE, SC_WRITTEN, 1'b0};

    // Offer each descriptor from its clock until it is taken
    desc_valid = offered < DESCRIPTORS && now >= desc_offer[offered];
    if (offered < DESCRIPTORS) begin
      desc = {desc_op[offered], desc_lba[offered], 2'(desc_set[offered]), desc_combine[offered],
              1'b0, desc_split[offered], desc_split[offered] ? 16'(SPLIT_BIT) : 16'd0};
    end else begin
      desc = '0;
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    mismatches = 0;
    read_starts = 0;
    aborts_seen = 0;
    merges_seen = 0;
    results_seen = 0;
    forwards_seen = 0;
    full_clocks = 0;
    idle_unknown = 0;
    idle_changes = 0;
    idle_names = "";
    plan();
    $display("[gate] read gate limit %0d clocks at origin 80, write limits %0d and %0d clocks",
             read_limit(80), write_limit(1'b0), write_limit(1'b1));

    // Program the sets, reads and writes enabled
    for (int set = 0; set < PSETS; set++) psets[(PSETS-1-set)*PSET_BITS+:PSET_BITS] = set_value(set);
    ctrl = 5'b11000;

    // Hold every input at 0 and run two clocks out of reset, so that the flip-flops stay X
    // Start in reset under Verilator instead, because its random start state trips the
    // unit's queue assertions.
`ifdef VERILATOR
    rst_n = 1'b0;
`else
    rst_n = 1'b1;
`endif
    // The sequence has no soft reset, and each record transfers with its completion
    flush = 1'b0;
    status_owed = 2'd0;
    servo_gate = 1'b0;
    rd_tvalid = 1'b0;
    rd_tready = 1'b0;
    rd_tlast = 1'b0;
    rd_tuser = '0;
    offered = DESCRIPTORS;
    now = 0;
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
    check($sformatf("control outputs known in reset (unknown:%s)", unknown_names()), control_known());
    check("no transfer, start, gate, pulse, command, event or busy set in reset", control_idle());

    // Check the reset value of fmt_status_o, which leaves the block as a top-level port
    check($sformatf("fmt_status_o 0 in reset, as every top-level output (0x%04x)", fmt_status),
          fmt_status === '0);

    // Leave reset with the model in its reset state
    @(negedge clk);
    rst_n = 1'b1;
    offered = 0;
    next_tag = 0;
    read_head = 0;
    read_tail = 0;
    write_head = 0;
    write_tail = 0;
    forward_head = 0;
    forward_tail = 0;
    previous_rd_gate = 1'b0;
    previous_wr_gate = 1'b0;
    read_current = NONE;
    read_fragments = 0;
    read_rise = NONE;
    fragments_seen = 0;
    read_fall = NONE;
    read_sync = NONE;
    abort_due = NONE;
    start_sync = 1'b0;
    write_current = NONE;
    write_fragments = 0;
    wr_start_from = NONE;
    wr_start_seen = 1'b0;
    wr_start_optional = 1'b0;
    wr_gate_high = 0;
    wr_gate_low = WRITE_DELAY_MAX + 1;
    wr_gate_in_clocks = 0;
    wr_gate_out_clocks = 0;
    hold_active = 1'b0;
    hold_slot = 0;
    hold_reads = 0;
    hold_target = '0;
    hold_fir = '0;
    hold_lba = '0;
    release_due = NONE;
    merging = 1'b0;
    merge_reader = 0;
    result_head = 0;
    result_tail = 0;
    busy_expected = '0;
    busy_previous = '0;
    busy_stable = 0;
    ninth_wait = NONE;
    for (int d = 0; d < DESCRIPTORS; d++) begin
      tag_of[d] = NONE;
      accepted_at[d] = NONE;
      result_at[d] = NONE;
      started_at[d] = NONE;
      read_join[d] = 1'b0;
      read_merged[d] = 1'b0;
      read_combine[d] = 1'b0;
      read_slot[d] = NONE;
      write_short[d] = 1'b0;
    end
    for (int t = 0; t < 256; t++) index_of_tag[t] = 0;

    // Drive each clock at the falling edge, then check it and step the model
    for (now = 1; now < CLOCKS; now++) begin
      drive();
      #0.5;
      model_rise();
      model_check();
      model_step();
      if (now % 2000 == 0)
        $display("[gate] cycle %0d, %0d mismatches, %0d results", now, mismatches, results_seen);
      @(negedge clk);
    end

    // Judge the sequence
    ninth_wait = accepted_at[8] - desc_offer[8];
    check($sformatf("outputs equal to the model in every clock (%0d mismatches)", mismatches),
          mismatches == 0);
    check($sformatf("eight descriptors held the FIFO full for %0d clocks", full_clocks),
          full_clocks > 50);
    check($sformatf("ninth descriptor taken after the first read gate, tag %0d after %0d clocks",
                    tag_of[8], ninth_wait),
          tag_of[8] == 8 && accepted_at[8] >= 100);
    check($sformatf("tags 0 to 9 in acceptance order (%0d descriptors taken)", offered),
          offered == DESCRIPTORS && tag_of[0] == 0 && tag_of[4] == 4 && tag_of[9] == 9);
    check($sformatf("six read starts, the first paired past the older write (%0d)", read_starts),
          read_starts == 6 && started_at[1] == 100 && started_at[0] > 100);
    check($sformatf("split read continued by one fragment start (%0d)", fragments_seen),
          fragments_seen == 1 && started_at[9] == 24300 + 2 * LATER);
    check($sformatf("four writes forwarded in order (%0d)", forwards_seen), forwards_seen == 4);
    check($sformatf("two aborted reads, none at the gates that cover the codeword (%0d)",
                    aborts_seen), aborts_seen == 2);
    check("retry on set 0 with other FIR taps not combined",
          !read_join[4] && !read_combine[4] && !read_merged[4]);
    check($sformatf("three retries merged into slot 2, held slot at %0d reads", hold_reads),
          merges_seen == 3 && read_merged[2] && read_merged[5] && read_merged[6] &&
          hold_reads == 4);
    check($sformatf("ten formatter results (%0d), none left due", results_seen),
          results_seen == 10 && result_head == result_tail);
    check($sformatf("write gate followed for every clock it was high (%0d of %0d)",
                    wr_gate_out_clocks, wr_gate_in_clocks), wr_gate_out_clocks == wr_gate_in_clocks);
    check("no set busy at the end", pset_busy === '0);
    check("control outputs known at the end", control_known());
`ifndef VERILATOR
    $display("[gate] note, data outputs unknown while not valid in %0d clocks, at the end:%s",
             idle_unknown, unknown_names());
`endif

    // Close with the result line that the RTL run of the sequence reads
    $display("gate: %0d passed, %0d failed over %0d clocks", passed, failed, CLOCKS);
    if (failed != 0) $fatal(1, "[gate] FAIL");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #120000;
    $display("[gate] FAIL watchdog");
    $fatal(1, "gate: 0 passed, 1 failed");
  end

endmodule
