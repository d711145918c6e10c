// Top-level register scoreboard

  /* verilator coverage_off */

  localparam int unsigned STAT_COUNT = 8;
  localparam logic [11:0] REG_STAT_BASE = 12'h020;
  localparam int unsigned EVENT_MASK = (1 << EVENTS) - 1;
  localparam int unsigned MAX_FLIGHT = 64;

  localparam int STAT_READS_INDEX = 0;
  localparam int STAT_FAILED_INDEX = 1;
  localparam int STAT_CORRECTED_INDEX = 2;
  localparam int STAT_OVERRUNS_INDEX = 3;
  localparam int STAT_SINGLE_INDEX = 4;
  localparam int STAT_DOUBLE_INDEX = 5;
  localparam int STAT_ITERATIONS_INDEX = 6;
  localparam int STAT_TIMING_LOST_INDEX = 7;

  string stat_names[STAT_COUNT] = '{
      "STAT_READS",
      "STAT_FAILED",
      "STAT_CORRECTED",
      "STAT_OVERRUNS",
      "STAT_SECDED_SINGLE",
      "STAT_SECDED_DOUBLE",
      "STAT_ITERATIONS",
      "STAT_TIMING_LOST"
  };

  // Grouped results for the pytest checks
  int score_fd = 0;
  int group_passed[string];
  int group_failed[string];

  task automatic score_open();
    score_fd = $fopen({case_dir, "/scoreboard.txt"}, "w");
  endtask

  // Kept apart from the main count, so each group is judged by its own pytest case
  function automatic void score_check(input string group, input bit condition, input string name);
    if (!condition) $display("[tb] FAIL at cycle %0d: [%s] %s", cycle, group, name);
    if (!group_passed.exists(group)) begin
      group_passed[group] = 0;
      group_failed[group] = 0;
    end
    if (condition) group_passed[group]++;
    else group_failed[group]++;
    if (score_fd != 0) $fwrite(score_fd, "%s %s %s\n", group, condition ? "PASS" : "FAIL", name);
  endfunction

  function automatic void score_value(input string key, input longint value);
    if (score_fd != 0) $fwrite(score_fd, "value %s %0d\n", key, value);
  endfunction

  task automatic score_close();
    foreach (group_passed[group]) begin
      $display("[score] %s: %0d passed, %0d failed", group, group_passed[group], group_failed[group]);
    end
    if (score_fd != 0) $fclose(score_fd);
    score_fd = 0;
  endtask

  // Register state predicted from the ports
  logic [31:0] stat_model[STAT_COUNT];
  logic [EVENTS-1:0] irq_model;
  logic [EVENTS-1:0] irq_enable_model;
  logic [3:0] commit_model;
  int event_pulses[EVENTS];
  int event_records[EVENTS];
  int late_events[EVENTS];
  bit flush_active = 1'b0;
  bit flush_pulse = 1'b0;
  bit flush_event_next = 1'b0;
  bit flush_waits_packet = 1'b0;
  bit packet_presented = 1'b0;
  bit armed_model = 1'b1;

  // Counter preload of the saturation run
  localparam logic [31:0] PRELOAD = 32'hFFFF_FFFE;
  bit preload_now = 1'b0;
  bit preloaded = 1'b0;
  longint saturate_steps[STAT_COUNT];

  // Clock of the last internal pulse of each event, and of the last record transfer
  longint unsigned event_pulse_cycle[EVENTS];
  longint unsigned record_transfer_cycle = '1;

  // Events that the test itself raises, applied at the next edge
  int directed_requests[EVENTS];
  int directed_applied[EVENTS];

  function automatic logic [31:0] saturating_add(input logic [31:0] value, input logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  function automatic logic [31:0] lane_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < STAT_COUNT; i++) stat_model[i] <= '0;
      irq_model <= '0;
      irq_enable_model <= '0;
      commit_model <= '0;
      flush_active <= 1'b0;
      flush_pulse <= 1'b0;
      flush_event_next <= 1'b0;
      flush_waits_packet <= 1'b0;
      packet_presented <= 1'b0;
      armed_model <= 1'b1;
    end else begin
      automatic jh_status_t record = jh_status_t'(m_st_tdata_o[STATUS_BITS-1:0]);
      automatic bit transfer = m_st_tvalid_o && m_st_tready_i;
      automatic bit last_beat = m_rd_tvalid_o && m_rd_tready_i && m_rd_tlast_o;
      automatic bit access = psel_i && penable_i && pready_o && !pslverr_o;
      automatic bit write = access && pwrite_i && pstrb_i != '0;
      automatic logic [31:0] mask = lane_mask(pstrb_i);
      automatic logic [31:0] step[STAT_COUNT];
      automatic logic [EVENTS-1:0] raised = '0;
      automatic logic [EVENTS-1:0] probe = u_dut.events;
      for (int i = 0; i < EVENTS; i++) begin
        raised[i] = directed_requests[i] != directed_applied[i];
        directed_applied[i] = directed_requests[i];
      end

      // Predict the per-record and per-result events
      if (transfer) begin
        raised[EV_READ_DONE] = 1'b1;
        raised[EV_READ_FAILED] = record.code != SC_OK && record.code != SC_FLUSHED;
        raised[EV_OVERRUN] = record.code == SC_OVERRUN;
        raised[EV_SYNC_MISSED] = record.code == SC_SYNC_MISSED;
        raised[EV_ASPERITY] = record.asperity;
        raised[EV_FORCED_STOP] = record.exit_reason == 2'd3;
        raised[EV_STALLED] = record.exit_reason == 2'd2;
        raised[EV_CORRECTED] = record.code == SC_OK && record.rs_errors != '0;
        raised[EV_TIMING_LOST] = record.timing_lost;
      end
      if (fmt_status_valid_o && fmt_status_o.op == OP_WRITE) begin
        raised[EV_WRITE_DONE] = fmt_status_o.code == SC_WRITTEN;
        raised[EV_UNDERRUN] = fmt_status_o.code == SC_UNDERRUN;
        raised[EV_WRITE_ERROR] = fmt_status_o.code == SC_WRITE_ERROR || fmt_status_o.code == SC_ABORTED;
      end
      raised[EV_SECDED_SINGLE] = probe[EV_SECDED_SINGLE];
      raised[EV_SECDED_DOUBLE] = probe[EV_SECDED_DOUBLE];

      // Follow the soft reset to its EV_FLUSHED, raised in the clock after the pulse when no packet
      // is in progress
      flush_event_next <= flush_pulse && !((packet_presented || m_rd_tvalid_o) && !last_beat);
      if (flush_pulse && (packet_presented || m_rd_tvalid_o) && !last_beat) flush_waits_packet <= 1'b1;
      if (flush_event_next) raised[EV_FLUSHED] = 1'b1;
      if (flush_waits_packet && last_beat) begin
        raised[EV_FLUSHED] = 1'b1;
        flush_waits_packet <= 1'b0;
      end
      if (raised[EV_FLUSHED]) flush_active <= 1'b0;
      if (raised[EV_GATE_ERROR]) armed_model <= 1'b0;
      flush_pulse <= write && paddr_i == REG_CTRL && pwdata_i[2] && pstrb_i[0] && !flush_active;
      if (write && paddr_i == REG_CTRL && pwdata_i[2] && pstrb_i[0] && !flush_active) begin
        flush_active <= 1'b1;
        armed_model  <= 1'b0;
      end else if (write && paddr_i == REG_CTRL && pwdata_i[3] && pstrb_i[0] && !flush_active &&
                   !armed_model) begin
        armed_model <= 1'b1;
      end
      if (m_rd_tvalid_o && !(last_beat)) packet_presented <= 1'b1;
      if (last_beat) packet_presented <= 1'b0;

      // Count pulses and catch per-record events raised after their record
      for (int i = 0; i < EVENTS; i++) begin
        if (probe[i]) event_pulses[i]++;
        if (raised[i]) event_records[i]++;
        if (transfer && raised[i] && i != EV_SECDED_SINGLE && i != EV_SECDED_DOUBLE &&
            event_pulses[i] < event_records[i])
          late_events[i]++;
      end

      // A commit is seen done when COMMIT reads back without its pending bit
      if (access && !pwrite_i && paddr_i == REG_COMMIT) begin
        if ((commit_model & ~prdata_o[3:0]) != '0) raised[EV_COMMIT_DONE] = 1'b1;
        commit_model <= commit_model & prdata_o[3:0];
      end
      if (write && paddr_i == REG_COMMIT && pstrb_i[0]) commit_model <= commit_model | pwdata_i[3:0];

      // Counters, where an increment beats a clear in the same clock
      step[STAT_READS_INDEX] = 32'(raised[EV_READ_DONE]);
      step[STAT_FAILED_INDEX] = 32'(raised[EV_READ_FAILED]);
      step[STAT_CORRECTED_INDEX] = transfer ? 32'(record.rs_errors) : '0;
      step[STAT_OVERRUNS_INDEX] = 32'(raised[EV_OVERRUN]);
      step[STAT_SINGLE_INDEX] = 32'(raised[EV_SECDED_SINGLE]);
      step[STAT_DOUBLE_INDEX] = 32'(raised[EV_SECDED_DOUBLE]);
      step[STAT_ITERATIONS_INDEX] = transfer ? 32'(record.iterations) : '0;
      step[STAT_TIMING_LOST_INDEX] = 32'(transfer && record.timing_lost);
      for (int i = 0; i < STAT_COUNT; i++) begin
        if (preload_now) stat_model[i] <= PRELOAD;
        else if (write && paddr_i == REG_STAT_BASE + 12'(4 * i)) stat_model[i] <= step[i];
        else stat_model[i] <= saturating_add(stat_model[i], step[i]);
        if (preloaded) saturate_steps[i] += longint'(step[i]);
      end
      for (int i = 0; i < EVENTS; i++) begin
        if (probe[i]) event_pulse_cycle[i] = cycle;
      end
      if (transfer) record_transfer_cycle = cycle;

      // Sticky bits, where an event beats its own clear
      begin
        automatic logic [EVENTS-1:0] cleared = '0;
        if (write && paddr_i == REG_IRQ_STATUS) cleared = pwdata_i[EVENTS-1:0] & mask[EVENTS-1:0];
        irq_model <= (irq_model & ~cleared) | raised;
      end
      if (write && paddr_i == REG_IRQ_ENABLE) begin
        irq_enable_model <= (irq_enable_model & ~mask[EVENTS-1:0]) |
            (pwdata_i[EVENTS-1:0] & mask[EVENTS-1:0]);
      end
    end
  end

  initial begin
    for (int i = 0; i < STAT_COUNT; i++) saturate_steps[i] = 0;
    for (int s = 0; s < PSETS; s++) copy_cycle[s] = '1;
    for (int i = 0; i < EVENTS; i++) begin
      directed_requests[i] = 0;
      directed_applied[i] = 0;
      event_pulses[i]  = 0;
      event_pulse_cycle[i] = '1;
      event_records[i] = 0;
      late_events[i]   = 0;
    end
  end

  // Read every counter and compare it with the prediction
  task automatic check_statistics(input string when);
    logic [31:0] data;
    string line;
    line = "";
    for (int i = 0; i < STAT_COUNT; i++) begin
      apb_read(REG_STAT_BASE + 12'(4 * i), data);
      score_check("statistics", data == stat_model[i], $sformatf(
                  "%s: %s read %0d, predicted %0d", when, stat_names[i], data, stat_model[i]));
      score_value($sformatf("%s.%s", when, stat_names[i]), longint'(data));
      line = {line, $sformatf(" %s %0d", stat_names[i], data)};
    end
    $display("[score] %s:%s", when, line);
  endtask

  // Writes with no strobe leave a counter alone, any other write clears it
  task automatic clear_statistics(input string when);
    logic [31:0] data;
    logic [31:0] unused;
    logic error;
    for (int i = 0; i < STAT_COUNT; i++) begin
      automatic logic [11:0] address = REG_STAT_BASE + 12'(4 * i);
      automatic logic [31:0] kept = stat_model[i];
      apb_access(1'b1, address, 32'hFFFF_FFFF, 4'h0, unused, error);
      apb_read(address, data);
      score_check("statistics", data == kept, $sformatf(
                  "%s: %s kept at %0d by a write with no strobe, read %0d", when, stat_names[i],
                  kept, data));
      apb_access(1'b1, address, 32'h0000_0000, 4'(1 << (i % 4)), unused, error);
      score_check("statistics", !error, $sformatf("%s: %s write without PSLVERR", when,
                                                  stat_names[i]));
      apb_read(address, data);
      score_check("statistics", data == 0 && stat_model[i] == 0, $sformatf(
                  "%s: %s cleared by a one-lane write, read %0d", when, stat_names[i], data));
    end
  endtask

  // Byte strobe that holds event bit i, and one that does not
  function automatic logic [3:0] own_lane(input int i);
    return 4'(1) << (i / 8);
  endfunction

  function automatic logic [3:0] other_lane(input int i);
    return 4'(1) << ((i / 8 + 1) % 4);
  endfunction

  // IRQ_STATUS against the prediction, then the enable mask and W1C of every pending bit
  task automatic check_interrupts(input string when);
    logic [31:0] status;
    logic [31:0] enable;
    logic [31:0] data;
    logic [31:0] unused;
    logic error;
    apb_read(REG_IRQ_STATUS, status);
    apb_read(REG_IRQ_ENABLE, enable);
    score_check("interrupts", status[31:EVENTS] == '0 && status[EVENTS-1:0] == irq_model, $sformatf(
                "%s: IRQ_STATUS 0x%08h, predicted 0x%04h", when, status, irq_model));
    score_check("interrupts", enable == 32'(irq_enable_model), $sformatf(
                "%s: IRQ_ENABLE 0x%08h, predicted 0x%04h", when, enable, irq_enable_model));
    score_check("interrupts", irq_o == ((status & enable) != 0), $sformatf(
                "%s: irq_o %0d with IRQ_STATUS 0x%04h and IRQ_ENABLE 0x%04h", when, irq_o,
                status, enable));
    score_value($sformatf("%s.IRQ_STATUS", when), longint'(status));
    for (int i = 0; i < EVENTS; i++) begin
      if (late_events[i] != 0) begin
        $display("[score] %s: internal event %0d pulsed after its record's transfer %0d times",
                 when, i, late_events[i]);
      end
    end

    // Mask each pending bit on its own, then clear it with and without its byte strobe
    for (int i = 0; i < EVENTS; i++) begin
      if (status[i]) begin
        apb_write(REG_IRQ_ENABLE, 32'(EVENT_MASK) & ~status);
        idle(1);
        score_check("interrupts", !irq_o, $sformatf(
                    "%s: irq_o low with the pending bits masked (bit %0d)", when, i));
        apb_write(REG_IRQ_ENABLE, 32'(1) << i);
        idle(1);
        score_check("interrupts", irq_o, $sformatf("%s: irq_o high with bit %0d enabled", when, i));
        apb_access(1'b1, REG_IRQ_STATUS, 32'(1) << i, other_lane(i), unused, error);
        apb_read(REG_IRQ_STATUS, data);
        score_check("interrupts", data[i], $sformatf(
                    "%s: bit %0d kept by a W1C in the wrong byte lane", when, i));
        apb_access(1'b1, REG_IRQ_STATUS, 32'(1) << i, own_lane(i), unused, error);
        apb_read(REG_IRQ_STATUS, data);
        score_check("interrupts", !data[i] && irq_model[i] == 1'b0, $sformatf(
                    "%s: bit %0d cleared by its W1C, IRQ_STATUS now 0x%08h", when, i, data));
        idle(1);
        score_check("interrupts", !irq_o, $sformatf("%s: irq_o low after bit %0d cleared", when, i
                    ));
      end
    end
    apb_write(REG_IRQ_ENABLE, enable);
    apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));
  endtask

  // Two APB writes back to back, the second access phase one clock after the first
  task automatic apb_write_pair(input logic [11:0] first_address, input logic [31:0] first_data,
                                input logic [11:0] second_address,
                                input logic [31:0] second_data);
    @(negedge clk_i);
    while (apb_in_use) @(negedge clk_i);
    apb_in_use = 1'b1;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b1;
    paddr_i = first_address;
    pwdata_i = first_data;
    pstrb_i = 4'hF;
    @(negedge clk_i);
    penable_i = 1'b1;
    @(posedge clk_i);
    score_check("interrupts", pready_o && !pslverr_o, $sformatf(
                "first write of a pair to 0x%03h completes", first_address));

    // Second setup phase straight after the first access phase
    @(negedge clk_i);
    penable_i = 1'b0;
    paddr_i = second_address;
    pwdata_i = second_data;
    @(negedge clk_i);
    penable_i = 1'b1;
    @(posedge clk_i);
    score_check("interrupts", pready_o && !pslverr_o, $sformatf(
                "second write of a pair to 0x%03h completes", second_address));
    @(negedge clk_i);
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    pstrb_i = '0;
    apb_in_use = 1'b0;
  endtask

  // Soft reset with nothing in flight, then W1C of EV_FLUSHED at a chosen distance
  task automatic flush_clear_race(input int gap, input bit expect_set);
    logic [31:0] data;
    logic [31:0] enables;
    enables = CTRL_READ_ENABLE | CTRL_WRITE_ENABLE;
    apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));
    if (gap == 0) begin
      apb_write_pair(REG_CTRL, enables | CTRL_SOFT_RESET, REG_IRQ_STATUS, 32'(1) << EV_FLUSHED);
    end else begin
      apb_write(REG_CTRL, enables | CTRL_SOFT_RESET);
      apb_write(REG_IRQ_STATUS, 32'(1) << EV_FLUSHED);
    end
    apb_read(REG_IRQ_STATUS, data);
    score_check("interrupts", data[EV_FLUSHED] == expect_set && irq_model[EV_FLUSHED] == expect_set,
                $sformatf("EV_FLUSHED %s by a W1C %0s the clock it is raised (read %0d)",
                          expect_set ? "kept" : "cleared", gap == 0 ? "in" : "after",
                          data[EV_FLUSHED]));
    apb_read(REG_STATUS, data);
    score_check("interrupts", (data & (STATUS_ARMED | STATUS_FLUSHING)) == 0, $sformatf(
                "soft reset with nothing in flight: disarmed and done (STATUS 0x%08h)", data));
    apb_read(REG_FLUSH_RANGE, data);
    score_check("interrupts", (data & FLUSH_VALID) == 0, $sformatf(
                "no flush range reported when nothing was discarded (0x%08h)", data));
    apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));
    rearm();
  endtask

  // A read gate with no read descriptor queued, then one while disarmed
  task automatic gate_error_events();
    logic [31:0] data;
    apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));
    apb_write(REG_FLUSH_RANGE, FLUSH_VALID);
    @(negedge clk_i);
    rd_gate_i = 1'b1;
    idle(20);
    rd_gate_i = 1'b0;
    directed_requests[EV_GATE_ERROR]++;
    idle(20);
    apb_read(REG_IRQ_STATUS, data);
    score_check("interrupts", data[EV_GATE_ERROR] && data[EV_READ_DONE] == 1'b0, $sformatf(
                "read gate without a descriptor raises EV_GATE_ERROR alone (0x%08h)", data));
    apb_read(REG_STATUS, data);
    score_check("interrupts", (data & STATUS_ARMED) == 0, $sformatf(
                "gate error disarms the block (STATUS 0x%08h)", data));
    apb_read(REG_FLUSH_RANGE, data);
    score_check("interrupts", (data & FLUSH_VALID) == 0, $sformatf(
                "gate error with an empty queue reports no range (0x%08h)", data));
    apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));

    // Disarmed: the next gate is ignored with no event
    @(negedge clk_i);
    rd_gate_i = 1'b1;
    idle(20);
    rd_gate_i = 1'b0;
    idle(20);
    apb_read(REG_IRQ_STATUS, data);
    score_check("interrupts", data[EVENTS-1:0] == '0 && irq_model == '0, $sformatf(
                "gate while disarmed raises no event (0x%08h)", data));
    rearm();
    check_statistics("after gate errors");
  endtask

  // Parameter-set ownership and commits
  logic [31:0] shadow_model[PSETS][PSET_WORDS];
  logic [31:0] shadow_before[PSETS][PSET_WORDS];
  jh_pset_t active_seen[PSETS];
  bit hold_valid[256];
  jh_pset_id_t hold_set[256];
  jh_tag_t read_queue[$];
  jh_pset_id_t read_queue_set[$];
  jh_tag_t tag_model = '0;
  bit rd_gate_before = 1'b0;
  int commit_copies[PSETS];
  longint unsigned copy_cycle[PSETS];
  bit track_psets = 1'b0;

  task automatic shadow_reset();
    for (int s = 0; s < PSETS; s++) begin
      for (int w = 0; w < PSET_WORDS; w++) shadow_model[s][w] = pset_reset_words[w];
    end
    for (int t = 0; t < 256; t++) hold_valid[t] = 1'b0;
    read_queue.delete();
    read_queue_set.delete();
    tag_model = '0;
  endtask

  // Follow descriptors, gates and results to know which sets are held
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (track_psets) shadow_reset();
      rd_gate_before <= 1'b0;
    end else if (track_psets) begin
      automatic bit access = psel_i && penable_i && pready_o && !pslverr_o;
      automatic bit write = access && pwrite_i;
      automatic logic [31:0] mask = lane_mask(pstrb_i);
      for (int s = 0; s < PSETS; s++) begin
        for (int w = 0; w < PSET_WORDS; w++) shadow_before[s][w] = shadow_model[s][w];
      end
      if (write && paddr_i >= REG_PSET_SHADOW && paddr_i < REG_PSET_SHADOW + 12'h200 &&
          paddr_i[6:2] < 5'(PSET_WORDS)) begin
        automatic int s = int'(paddr_i[8:7]);
        automatic int w = int'(paddr_i[6:2]);
        shadow_model[s][w] = (shadow_model[s][w] & ~mask) | (pwdata_i & mask);
      end

      // A rise pairs with the oldest queued read, before this clock's descriptor joins
      rd_gate_before <= rd_gate_i;
      if (rd_gate_i && !rd_gate_before && armed_model && !flush_active && read_queue.size() > 0 &&
          !wr_gate_i && !servo_gate_i) begin
        automatic jh_tag_t tag = read_queue.pop_front();
        hold_set[tag] = read_queue_set.pop_front();
        hold_valid[tag] = 1'b1;
      end
      if (desc_valid_i && desc_ready_o) begin
        if (desc_i.op == OP_WRITE) begin
          hold_set[tag_model]   = desc_i.pset;
          hold_valid[tag_model] = 1'b1;
        end else begin
          read_queue.push_back(tag_model);
          read_queue_set.push_back(desc_i.pset);
        end
        tag_model = tag_model + 8'd1;
      end
      if (fmt_status_valid_o) hold_valid[fmt_status_o.tag] = 1'b0;

      // A soft reset keeps only the read whose packet is being closed
      if (flush_pulse) begin
        for (int t = 0; t < 256; t++) begin
          if (!(packet_presented && jh_tag_t'(t) == m_rd_tuser_o)) hold_valid[t] = 1'b0;
        end
        read_queue.delete();
        read_queue_set.delete();
      end
      if (write && paddr_i == REG_CTRL && pwdata_i[3] && pstrb_i[0] && !pwdata_i[2] &&
          !flush_active && !armed_model) begin
        tag_model = '0;
      end
    end
  end

  // Fields of the active copy against the shadow words that were copied
  function automatic string pset_differences(input jh_pset_t p, input logic [31:0] w[PSET_WORDS]);
    string out;
    out = "";
    if (32'(p.preamble_bits) != 32'(w[0][11:0])) out = {out, " preamble_bits"};
    if (32'(p.split_preamble_bits) != 32'(w[0][23:16])) out = {out, " split_preamble_bits"};
    if (32'(p.postamble_bits) != 32'(w[0][31:24])) out = {out, " postamble_bits"};
    if (32'(p.mark_primary) != 32'(w[1][23:0])) out = {out, " mark_primary"};
    if (32'(p.mark_len) != 32'(w[1][28:24])) out = {out, " mark_len"};
    if (32'(p.mark_secondary) != 32'(w[2][23:0])) out = {out, " mark_secondary"};
    if (32'(p.mark_tolerance) != 32'(w[2][26:24])) out = {out, " mark_tolerance"};
    if (32'(p.secondary_offset) != 32'(w[3][15:0])) out = {out, " secondary_offset"};
    if (32'(p.search_window) != 32'(w[3][27:16])) out = {out, " search_window"};
    for (int i = 0; i < 4; i++) begin
      if (7'(p.target[i]) != w[4][8*i+:7]) out = {out, $sformatf(" target[%0d]", i)};
    end
    if (7'(p.target[4]) != w[5][6:0]) out = {out, " target[4]"};
    if (32'(p.lms_shift) != 32'(w[5][11:8])) out = {out, " lms_shift"};
    if (32'(p.gain_shift) != 32'(w[5][15:12])) out = {out, " gain_shift"};
    if (32'(p.baseline_shift) != 32'(w[5][19:16])) out = {out, " baseline_shift"};
    if (32'(p.plant_delay) != 32'(w[5][22:20])) out = {out, " plant_delay"};
    if (32'(p.ta_threshold) != 32'(w[5][29:24])) out = {out, " ta_threshold"};
    if (32'(p.ta_hold) != 32'(w[6][7:0])) out = {out, " ta_hold"};
    if (32'(p.timing_kp_acq) != 32'(w[6][11:8])) out = {out, " timing_kp_acq"};
    if (32'(p.timing_ki_acq) != 32'(w[6][15:12])) out = {out, " timing_ki_acq"};
    if (32'(p.timing_kp_track) != 32'(w[6][19:16])) out = {out, " timing_kp_track"};
    if (32'(p.timing_ki_track) != 32'(w[6][23:20])) out = {out, " timing_ki_track"};
    // Signed fields are compared at their own width, so a negative value is not sign-extended
    if (4'(p.vit_a) != w[7][3:0]) out = {out, " vit_a"};
    if (4'(p.vit_b) != w[7][7:4]) out = {out, " vit_b"};
    if (32'(p.long_filter_off) != 32'(w[7][15:12])) out = {out, " long_filter_off"};
    if (32'(p.min_sum_offset) != 32'(w[7][18:16])) out = {out, " min_sum_offset"};
    if (32'(p.max_iterations) != 32'(w[7][23:20])) out = {out, " max_iterations"};
    if (32'(p.stall_iterations) != 32'(w[7][27:24])) out = {out, " stall_iterations"};
    if (32'(p.event_enable) != 32'(w[8][7:0])) out = {out, " event_enable"};
    if (32'(p.rs_parity) != ((active_word(8, w[8]) >> 8) & 32'h7F)) out = {out, " rs_parity"};
    if (32'(p.erase_policy) != 32'(w[8][17:16])) out = {out, " erase_policy"};
    if (32'(p.erase_cap) != 32'(w[8][30:24])) out = {out, " erase_cap"};
    for (int i = 0; i < EVENT_FILTERS; i++) begin
      if (4'(p.event_bias[i]) != w[9][4*i+:4]) out = {out, $sformatf(" event_bias[%0d]", i)};
    end
    for (int i = 0; i < FIR_TAPS; i++) begin
      if (10'(p.fir_init[i]) != w[10+i/2][16*(i%2)+:10]) begin
        out = {out, $sformatf(" fir_init[%0d]", i)};
      end
    end
    if (32'(p.timing_freq_limit) != 32'(w[18][11:0])) out = {out, " timing_freq_limit"};
    if (32'(p.timing_lock_threshold) != 32'(w[18][23:16])) out = {out, " timing_lock_threshold"};
    if (32'(p.timing_lock_window) != 32'(w[18][27:24])) out = {out, " timing_lock_window"};
    return out;
  endfunction

  // Sample the active sets between edges, so every copy is seen once with its edge settled
  always @(negedge clk_i) begin
    if (rst_ni && track_psets) begin
      for (int s = 0; s < PSETS; s++) begin
        if (u_dut.psets[s] != active_seen[s]) begin
          automatic string holders = "";
          automatic string fields = pset_differences(u_dut.psets[s], shadow_before[s]);
          for (int t = 0; t < 256; t++) begin
            if (hold_valid[t] && hold_set[t] == jh_pset_id_t'(s))
              holders = {holders, $sformatf(" %0d", t)};
          end
          commit_copies[s]++;
          copy_cycle[s] = cycle - 1;
          score_check("commit", holders == "", $sformatf(
                      "set %0d copied in cycle %0d while held by tags%s", s, cycle - 1, holders));
          score_check("commit", fields == "", $sformatf(
                      "set %0d copy carries the shadow words, differs in%s", s, fields));
        end
        active_seen[s] = u_dut.psets[s];
      end
    end else if (!rst_ni) begin
      for (int s = 0; s < PSETS; s++) active_seen[s] = u_dut.psets[s];
    end
  end

  task automatic wait_commit_done(input int set, input int limit, output int waited);
    logic [31:0] data;
    waited = 0;
    do begin
      apb_read(REG_COMMIT, data);
      waited += 3;
    end while (data[set] && waited < limit);
  endtask

  // Commit the first read's set while that read is in the loop and at the RS decoder
  task automatic commit_under_reads();
    logic [31:0] data;
    logic [31:0] original;
    int set;
    int polls;
    int held_polls;
    int waited;
    int copies;
    bit read_done;
    set = read_pset[0];
    while (gates_risen < 1) @(negedge clk_i);
    idle(50);
    original = shadow_model[set][8];
    copies = commit_copies[set];

    // Halve the RS parity, so a copy inside the sector would break its decode
    apb_write(REG_PSET_SHADOW + 12'(128 * set + 4 * 8), original ^ 32'h0000_1000);
    apb_write(REG_COMMIT, 32'(1) << set);
    polls = 0;
    held_polls = 0;
    read_done = 1'b0;
    while (!read_done && polls < 40000) begin
      read_done = !hold_valid[read_tag[0]];
      apb_read(REG_COMMIT, data);
      if (!read_done && hold_valid[read_tag[0]]) begin
        held_polls++;
        if (!data[set]) begin
          score_check("commit", 1'b0, $sformatf(
                      "commit of set %0d pending while read tag %0d holds it", set, read_tag[0]));
          break;
        end
      end
      idle(30);
      polls++;
    end
    score_check("commit", held_polls > 10, $sformatf(
                "commit of set %0d stayed pending over %0d polls while read 0 was in flight", set,
                held_polls));
    wait_commit_done(set, 30000, waited);
    score_check("commit", commit_copies[set] == copies + 1, $sformatf(
                "set %0d copied once after read 0 left (%0d copies, %0d clocks after)", set,
                commit_copies[set] - copies, waited));
    apb_read(REG_PSET_ACTIVE + 12'(128 * set + 4 * 8), data);
    score_check("commit", data == active_word(8, original ^ 32'h0000_1000), $sformatf(
                "PSET_ACTIVE[%0d] word 8 reads the new value 0x%08h", set, data));

    // Put the set back before the next read of it starts
    apb_write(REG_PSET_SHADOW + 12'(128 * set + 4 * 8), original);
    apb_write(REG_COMMIT, 32'(1) << set);
    wait_commit_done(set, 30000, waited);
    apb_read(REG_PSET_ACTIVE + 12'(128 * set + 4 * 8), data);
    score_check("commit", data == active_word(8, original), $sformatf(
                "set %0d restored before its next read (0x%08h, gates risen %0d)", set, data,
                gates_risen));
    score_value("commit.restored_before_gate", gates_risen);
  endtask

  // Commits with nothing in flight, with a queued read, with a write holding the set, and in the
  // first cycle after a soft reset
  task automatic commit_directed();
    logic [31:0] data;
    logic [31:0] original;
    int waited;
    int copies;
    bit accepted;
    $display("[tb] commits around soft resets and queued descriptors");
    original = shadow_model[3][7];
    apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));

    // Queued read descriptor of the set: the commit goes ahead
    push_desc(make_desc(OP_READ, 48'h0000_0000_0777, 3, 0, 0), accepted);
    score_check("commit", accepted, "read descriptor of set 3 accepted");
    copies = commit_copies[3];
    apb_write(REG_PSET_SHADOW + 12'(128 * 3 + 4 * 7), original ^ 32'h0010_0000);
    apb_write(REG_COMMIT, 32'h8);
    wait_commit_done(3, 200, waited);
    score_check("commit", commit_copies[3] == copies + 1 && waited < 200, $sformatf(
                "commit with only a queued read of the set is done in %0d clocks", waited));
    apb_read(REG_IRQ_STATUS, data);
    score_check("commit", data[EV_COMMIT_DONE], "EV_COMMIT_DONE raised by the copy");

    // Write descriptor of the set: the commit waits for its result
    push_desc(make_desc(OP_WRITE, 48'h0000_0000_0778, 3, 0, 0), accepted);
    score_check("commit", accepted, "write descriptor of set 3 accepted");
    copies = commit_copies[3];
    apb_write(REG_PSET_SHADOW + 12'(128 * 3 + 4 * 7), original ^ 32'h0020_0000);
    apb_write(REG_COMMIT, 32'h8);
    idle(300);
    apb_read(REG_COMMIT, data);
    score_check("commit", data[3] && commit_copies[3] == copies, $sformatf(
                "commit of set 3 waits while a write descriptor holds it (COMMIT 0x%08h)", data));

    // Soft reset discards both descriptors, and a commit in the first cycle after it goes ahead
    apb_write(REG_PSET_SHADOW + 12'(128 * 3 + 4 * 7), original);
    apb_write_pair(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE | CTRL_SOFT_RESET, REG_COMMIT,
                   32'h8);
    wait_commit_done(3, 200, waited);
    score_check("commit", commit_copies[3] >= copies + 1 && waited < 200, $sformatf(
                "commit in the first cycle after a soft reset done in %0d clocks", waited));
    apb_read(REG_PSET_ACTIVE + 12'(128 * 3 + 4 * 7), data);
    score_check("commit", data == original, $sformatf(
                "PSET_ACTIVE[3] word 7 back to 0x%08h, read 0x%08h", original, data));
    apb_read(REG_FLUSH_RANGE, data);
    score_check("commit", data[31] && data[7:0] != data[15:8], $sformatf(
                "FLUSH_RANGE names the two discarded descriptors (0x%08h)", data));
    apb_write(REG_FLUSH_RANGE, FLUSH_VALID);
    apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));
    rearm();
  endtask

  // SECDED errors placed in the buffer RAMs by hierarchical path
  int arrivals_seen = 0;
  int releases_seen = 0;
  int siso_done_seen = 0;

  always @(posedge clk_i) begin
    if (rst_ni && reads_active) begin
      if (u_dut.u_isched.arrival_valid_i) arrivals_seen++;
      if (u_dut.u_isched.release_valid_o && u_dut.u_isched.release_ready_i) releases_seen++;
      if (u_dut.u_isched.siso_done_i) siso_done_seen++;
    end
  end

  task automatic flip_sample(input int slot, input int address, input int bit_index);
    case (slot)
      0: u_dut.u_sbuf.u_slot.g_slot[0].g_bank[0].u_sample.flip_bit(address, bit_index);
      1: u_dut.u_sbuf.u_slot.g_slot[1].g_bank[0].u_sample.flip_bit(address, bit_index);
      2: u_dut.u_sbuf.u_slot.g_slot[2].g_bank[0].u_sample.flip_bit(address, bit_index);
      3: u_dut.u_sbuf.u_slot.g_slot[3].g_bank[0].u_sample.flip_bit(address, bit_index);
      4: u_dut.u_sbuf.u_slot.g_slot[4].g_bank[0].u_sample.flip_bit(address, bit_index);
      default: u_dut.u_sbuf.u_slot.g_slot[5].g_bank[0].u_sample.flip_bit(address, bit_index);
    endcase
  endtask

  task automatic flip_entry(input int entry, input int bank, input int address, input int bit_index);
    if (bank == 0) begin
      case (entry)
        0: u_dut.u_sbuf.u_entry.g_entry[0].g_bank[0].u_ram.flip_bit(address, bit_index);
        1: u_dut.u_sbuf.u_entry.g_entry[1].g_bank[0].u_ram.flip_bit(address, bit_index);
        2: u_dut.u_sbuf.u_entry.g_entry[2].g_bank[0].u_ram.flip_bit(address, bit_index);
        3: u_dut.u_sbuf.u_entry.g_entry[3].g_bank[0].u_ram.flip_bit(address, bit_index);
        4: u_dut.u_sbuf.u_entry.g_entry[4].g_bank[0].u_ram.flip_bit(address, bit_index);
        5: u_dut.u_sbuf.u_entry.g_entry[5].g_bank[0].u_ram.flip_bit(address, bit_index);
        6: u_dut.u_sbuf.u_entry.g_entry[6].g_bank[0].u_ram.flip_bit(address, bit_index);
        default: u_dut.u_sbuf.u_entry.g_entry[7].g_bank[0].u_ram.flip_bit(address, bit_index);
      endcase
    end else begin
      case (entry)
        0: u_dut.u_sbuf.u_entry.g_entry[0].g_bank[1].u_ram.flip_bit(address, bit_index);
        1: u_dut.u_sbuf.u_entry.g_entry[1].g_bank[1].u_ram.flip_bit(address, bit_index);
        2: u_dut.u_sbuf.u_entry.g_entry[2].g_bank[1].u_ram.flip_bit(address, bit_index);
        3: u_dut.u_sbuf.u_entry.g_entry[3].g_bank[1].u_ram.flip_bit(address, bit_index);
        4: u_dut.u_sbuf.u_entry.g_entry[4].g_bank[1].u_ram.flip_bit(address, bit_index);
        5: u_dut.u_sbuf.u_entry.g_entry[5].g_bank[1].u_ram.flip_bit(address, bit_index);
        6: u_dut.u_sbuf.u_entry.g_entry[6].g_bank[1].u_ram.flip_bit(address, bit_index);
        default: u_dut.u_sbuf.u_entry.g_entry[7].g_bank[1].u_ram.flip_bit(address, bit_index);
      endcase
    end
  endtask

  task automatic flip_hard(input int slot, input int address, input int bit_index);
    case (slot)
      0: u_dut.u_sbuf.u_slot.g_slot[0].g_bank[0].u_hard.flip_bit(address, bit_index);
      1: u_dut.u_sbuf.u_slot.g_slot[1].g_bank[0].u_hard.flip_bit(address, bit_index);
      2: u_dut.u_sbuf.u_slot.g_slot[2].g_bank[0].u_hard.flip_bit(address, bit_index);
      3: u_dut.u_sbuf.u_slot.g_slot[3].g_bank[0].u_hard.flip_bit(address, bit_index);
      4: u_dut.u_sbuf.u_slot.g_slot[4].g_bank[0].u_hard.flip_bit(address, bit_index);
      default: u_dut.u_sbuf.u_slot.g_slot[5].g_bank[0].u_hard.flip_bit(address, bit_index);
    endcase
  endtask

  task automatic flip_extrinsic(input int context_index, input int column, input int bit_index);
    if (context_index == 0) u_dut.u_sbuf.u_llr.g_ls[0].u_ls.flip_bit(column, bit_index);
    else u_dut.u_sbuf.u_llr.g_ls[1].u_ls.flip_bit(column, bit_index);
  endtask

  // Slot and entry that the buffer stores a read into, from its first store after the gate
  task automatic stored_at(input int read, output int slot, output int entry);
    int waited;
    while (gates_risen < read + 1) @(negedge clk_i);
    waited = 0;
    while (!u_dut.u_sbuf.fe_store_i && waited < 2000) begin
      @(negedge clk_i);
      waited++;
    end
    slot  = int'(u_dut.u_sbuf.fe_slot_i);
    entry = int'(u_dut.u_sbuf.fe_entry_i);
    $display("[secded] read %0d stored in slot %0d, entry %0d", read, slot, entry);
  endtask

  // Single errors go to a read that iterates when there is one, else to a clean read, and the
  // double error in an entry goes to another clean read
  bit secded_single_iterates = 1'b0;

  function automatic void secded_choose();
    for (int k = read_count - 1; k >= 0; k--) begin
      if (read_status[k].iterations == 0 && read_status[k].code == SC_OK) secded_clean_read = k;
    end
    for (int k = read_count - 1; k >= 0; k--) begin
      if (read_status[k].iterations != 0 && read_status[k].code == SC_OK) begin
        secded_loop_read = k;
        secded_single_iterates = 1'b1;
      end
    end
    for (int k = read_count - 1; k >= 0 && !secded_single_iterates; k--) begin
      if (read_status[k].iterations == 0 && read_status[k].code == SC_OK && k != secded_clean_read)
        secded_loop_read = k;
    end
  endfunction

  task automatic secded_clean_single();
    int slot;
    int entry;
    int read;
    read = secded_loop_read;
    stored_at(read, slot, entry);
    while (arrivals_seen < read + 1) @(negedge clk_i);
    flip_entry(entry, 1, 100, 5);
    $display("[secded] cycle %0d: single error in entry %0d (%0d, %0d events so far)", cycle, entry,
             event_pulses[EV_SECDED_SINGLE], event_pulses[EV_SECDED_DOUBLE]);
  endtask

  task automatic secded_loop_injection();
    int slot;
    int entry;
    int context_index;
    int read;
    read = secded_loop_read;
    stored_at(read, slot, entry);

    // Sample words once the codeword has arrived
    while (arrivals_seen < read + 1) @(negedge clk_i);
    flip_sample(slot, 100, 3);
    flip_sample(slot, 150, 5);
    flip_sample(slot, 150, 9);
    $display("[secded] cycle %0d: single and double error in slot %0d samples (%0d, %0d events so far)",
             cycle, slot, event_pulses[EV_SECDED_SINGLE], event_pulses[EV_SECDED_DOUBLE]);

    // L_s of the first SISO pass, before the decoder reads it
    while (!(u_dut.u_isched.siso_cmd_valid_o && u_dut.u_isched.siso_cmd_ready_i)) @(posedge clk_i);
    context_index = int'(u_dut.u_isched.siso_cmd_o.llr_context);
    while (!u_dut.u_isched.siso_done_i) @(posedge clk_i);
    @(negedge clk_i);
    flip_extrinsic(context_index, 3, 100);
    flip_extrinsic(context_index, 7, 73);
    flip_extrinsic(context_index, 7, 74);
    $display("[secded] cycle %0d: single and double error in context %0d L_s (%0d, %0d events so far)",
             cycle, context_index, event_pulses[EV_SECDED_SINGLE], event_pulses[EV_SECDED_DOUBLE]);

    // Decisions once the sector goes to the RS decoder
    while (releases_seen < read + 1) @(negedge clk_i);
    flip_entry(entry, 1, 100, 5);
    $display("[secded] cycle %0d: single error in entry %0d (%0d, %0d events so far)", cycle, entry,
             event_pulses[EV_SECDED_SINGLE], event_pulses[EV_SECDED_DOUBLE]);
  endtask

  task automatic secded_clean_injection();
    int slot;
    int entry;
    int read;
    read = secded_clean_read;
    stored_at(read, slot, entry);
    while (arrivals_seen < read + 1) @(negedge clk_i);
    flip_entry(entry, 0, 100, 72 + 10);
    flip_entry(entry, 0, 100, 72 + 20);
    $display("[secded] cycle %0d: double error in entry %0d (%0d, %0d events so far)", cycle, entry,
             event_pulses[EV_SECDED_SINGLE], event_pulses[EV_SECDED_DOUBLE]);
  endtask

  // One single error in one word kind of the loop read, chosen by +secded_place
  string secded_place = "mixed";

  initial begin
    if (!$value$plusargs("secded_place=%s", secded_place)) secded_place = "mixed";
  end

  // Wait for the first SISO pass of a slot to be commanded, before it reads any word
  task automatic wait_first_pass(input int slot, output int context_index);
    do begin
      @(posedge clk_i);
    end while (!(u_dut.u_isched.siso_cmd_valid_o && u_dut.u_isched.siso_cmd_ready_i &&
             int'(u_dut.u_isched.siso_cmd_o.slot) == slot &&
             u_dut.u_isched.siso_cmd_o.iteration == '0));
    context_index = int'(u_dut.u_isched.siso_cmd_o.llr_context);
    @(negedge clk_i);
  endtask

  task automatic secded_single_placement();
    int slot;
    int entry;
    int context_index;
    int read;
    secded_choose();
    secded_clean_read = -1;
    read = secded_loop_read;
    $display("[secded] single error in a %s word of read %0d", secded_place, read);
    score_check("secded", read >= 0 && (secded_single_iterates || secded_place == "entry"),
                $sformatf("the scenario has a read that %s for the %s word",
                          secded_place == "entry" ? "decodes" : "iterates", secded_place));
    if (read < 0 || !(secded_single_iterates || secded_place == "entry")) return;
    stored_at(read, slot, entry);
    while (arrivals_seen < read + 1) @(negedge clk_i);
    case (secded_place)
      "slot": begin
        wait_first_pass(slot, context_index);
        flip_sample(slot, 100, 3);
      end
      "hard": begin
        wait_first_pass(slot, context_index);
        flip_hard(slot, 25, 7);
      end
      "context": begin
        wait_first_pass(slot, context_index);
        while (!u_dut.u_isched.siso_done_i) @(posedge clk_i);
        @(negedge clk_i);
        flip_extrinsic(context_index, 3, 100);
      end
      "entry": begin
        while (releases_seen < read + 1) @(negedge clk_i);
        flip_entry(entry, 1, 100, 5);
      end
      default: score_check("secded", 1'b0, $sformatf("unknown placement %s", secded_place));
    endcase
    $display("[secded] cycle %0d: single error in the %s word of slot %0d, entry %0d (%0d events so far)",
             cycle, secded_place, slot, entry, event_pulses[EV_SECDED_SINGLE]);
  endtask

  task automatic secded_injections();
    if (secded_place != "mixed") begin
      secded_single_placement();
      return;
    end
    secded_choose();
    $display("[secded] loop read %0d, clean read %0d", secded_loop_read, secded_clean_read);
    score_check("secded", secded_loop_read >= 0 && secded_clean_read >= 0,
                "the scenario has two reads that decode");
    if (!secded_single_iterates) begin
      $display("[secded] no read iterates, so the slot and L_s errors are left out");
    end
    fork
      if (secded_loop_read >= 0 && secded_single_iterates) secded_loop_injection();
      if (secded_loop_read >= 0 && !secded_single_iterates) secded_clean_single();
      if (secded_clean_read >= 0) secded_clean_injection();
    join
  endtask

  // Outcome of a read that took errors: corrected and flagged, or failed with SC_MEM_ERROR
  task automatic secded_compare(input int read, input jh_status_t seen, input string name);
    jh_status_t want;
    if (secded_place != "mixed") begin
      want = read_status[read];
      want.memory_corrected = 1'b1;
      score_check("secded", seen.memory_corrected, $sformatf(
                  "%s: memory_corrected %0d after a single error in its %s word", name,
                  seen.memory_corrected, secded_place));
      score_check("secded", seen == want, $sformatf(
                  "%s: status record as the model's with memory_corrected set (code %0d, rs_errors %0d, iterations %0d)",
                  name, seen.code, seen.rs_errors, seen.iterations));
      compare_status(seen, want, name);
      compare_packet(read_tag[read], read, 1'b0, BEATS, name, "");
      expect_fmt(read_tag[read], OP_READ, jh_code_e'(read_code[read]), name);
      return;
    end
    if (read == secded_loop_read) begin
      score_check("secded", seen.code == SC_OK && seen.memory_corrected, $sformatf(
                  "%s: code %0d memory_corrected %0d after single errors in its %s", name, seen.code,
                  seen.memory_corrected, secded_single_iterates ? "slot, L_s and entry" : "entry"));
      compare_packet(read_tag[read], read, 1'b0, BEATS, name, "");
      expect_fmt(read_tag[read], OP_READ, SC_OK, name);
    end else begin
      score_check("secded", seen.code == SC_MEM_ERROR && seen.tag == read_tag[read], $sformatf(
                  "%s: code %0d after a double error in its decision entry", name, seen.code));
      if (u_read_sink.packet_tag.size() > 0) begin
        void'(u_read_sink.packet_data.pop_front());
        void'(u_read_sink.packet_errors.pop_front());
        void'(u_read_sink.packet_tag.pop_front());
      end
      expect_fmt(read_tag[read], OP_READ, SC_MEM_ERROR, name);
    end
  endtask

  task automatic secded_counts();
    logic [31:0] single;
    logic [31:0] double;
    logic [31:0] status;
    apb_read(REG_STAT_BASE + 12'(4 * STAT_SINGLE_INDEX), single);
    apb_read(REG_STAT_BASE + 12'(4 * STAT_DOUBLE_INDEX), double);

    // A single error alone: one event clock per read of the word, and no double error
    if (secded_place != "mixed") begin
      apb_read(REG_IRQ_STATUS, status);
      score_check("secded", single >= 1 && (secded_place != "entry" || single == 1), $sformatf(
                  "STAT_SECDED_SINGLE %0d after a single error in a %s word (the RS decoder reads an entry word once)",
                  single, secded_place));
      score_check("secded", double == 0, $sformatf(
                  "STAT_SECDED_DOUBLE %0d with no double error placed", double));
      score_check("secded", status[EV_SECDED_SINGLE] && !status[EV_SECDED_DOUBLE], $sformatf(
                  "IRQ_STATUS 0x%08h has EV_SECDED_SINGLE alone of the SECDED events", status));
      score_value("secded.sites", 1);
      score_value("secded.single", longint'(single));
      score_value("secded.double", longint'(double));
      return;
    end
    score_check("secded", single >= (secded_single_iterates ? 3 : 1), $sformatf(
                "STAT_SECDED_SINGLE %0d, at least one clock for each single error", single));
    score_check("secded", double >= (secded_single_iterates ? 3 : 1), $sformatf(
                "STAT_SECDED_DOUBLE %0d, at least one clock for each double error", double));
    score_value("secded.sites", secded_single_iterates ? 3 : 1);
    $display("[secded] %0d single and %0d double event clocks seen on the internal event vector",
             event_pulses[EV_SECDED_SINGLE], event_pulses[EV_SECDED_DOUBLE]);
    score_value("secded.single", longint'(single));
    score_value("secded.double", longint'(double));
  endtask

  // Hold the status stream until a record is offered, then transfer it with an access phase in
  // the clock given by delay (0 is the transfer clock itself)
  // Give up on a record after as long as the read phase waits for its packets
  function automatic int record_wait_limit();
    return 40000 + 30000 * read_count;
  endfunction

  task automatic wait_record_offered(output bit offered);
    int waited;
    waited = 0;
    while (!m_st_tvalid_o && waited < record_wait_limit()) begin
      @(negedge clk_i);
      waited++;
    end
    offered = m_st_tvalid_o;
  endtask

  task automatic transfer_with_access(input bit write, input logic [11:0] address, input int delay,
                                      output jh_status_t record, output logic [31:0] rdata);
    while (!m_st_tvalid_o) @(negedge clk_i);
    while (apb_in_use) @(negedge clk_i);
    apb_in_use = 1'b1;
    record = jh_status_t'(m_st_tdata_o[STATUS_BITS-1:0]);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = address;
    pwdata_i = '0;
    pstrb_i = write ? 4'hF : 4'h0;
    u_status_sink.force_ready = delay == 1;
    @(negedge clk_i);
    u_status_sink.force_ready = delay == 0;
    penable_i = 1'b1;
    @(posedge clk_i);
    rdata = prdata_o;
    @(negedge clk_i);
    u_status_sink.force_ready = 1'b0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    pstrb_i = '0;
    apb_in_use = 1'b0;
  endtask

  // Clear each record's events in the clock after its transfer, so that an event raised a clock
  // late is caught. The saturation run reads STAT_READS there instead for every other record.
  task automatic record_timing(input int records);
    jh_status_t record;
    logic [31:0] data;
    for (int k = 0; k < records; k++) begin
      bit offered;
      wait_record_offered(offered);
      score_check("interrupts", offered, $sformatf("status record %0d of the reads offered", k + 2));
      if (!offered) break;
      if (k == records - 1 || !saturate_mode || k % 2 == 0) begin
        record_clear_race(read_count - records + k, k == records - 1);
        continue;
      end
      transfer_with_access(1'b0, REG_STAT_BASE + 12'(4 * STAT_READS_INDEX), 1, record, data);
      score_check("interrupts", data == stat_model[STAT_READS_INDEX], $sformatf(
                  "record of tag %0d (code %0d) counted in STAT_READS by the clock after its transfer: read %0d, predicted %0d",
                  record.tag, record.code, data, stat_model[STAT_READS_INDEX]));
    end
    u_status_sink.hold = 1'b0;
  endtask

  // Clear a counter in the clock its first status record transfers
  task automatic clear_on_transfer();
    jh_status_t record;
    logic [31:0] data;
    logic [31:0] expected;
    int index;
    bit offered;
    u_status_sink.hold = 1'b1;

    // The saturation run preloads before any record, so every record steps the counters
    if (saturate_mode) begin
      preload_counters();
      record_timing(read_count);
      return;
    end
    wait_record_offered(offered);
    score_check("statistics", offered, "first status record of the reads offered");
    if (!offered) begin
      u_status_sink.hold = 1'b0;
      return;
    end
    record = jh_status_t'(m_st_tdata_o[STATUS_BITS-1:0]);
    index = (record.iterations == 0 && record.rs_errors != 0) ? STAT_CORRECTED_INDEX :
        STAT_ITERATIONS_INDEX;
    expected = (index == STAT_CORRECTED_INDEX) ? 32'(record.rs_errors) : 32'(record.iterations);
    transfer_with_access(1'b1, REG_STAT_BASE + 12'(4 * index), 0, record, data);
    apb_read(REG_STAT_BASE + 12'(4 * index), data);
    score_check("statistics", data == expected && stat_model[index] == expected, $sformatf(
                "%s takes the increment alone when cleared in the same clock: read %0d, expected %0d",
                stat_names[index], data, expected));
    score_value("statistics.clear_race_expected", longint'(expected));
    record_timing(read_count - 1);
  endtask

  // Commit of set 0 offered in the first cycle after a hardware reset, beside a write of set 0
  task automatic commit_after_hardware_reset();
    logic [31:0] data;
    bit accepted;
    int waited;
    $display("[tb] commit in the first cycle after a hardware reset");
    hardware_reset(5);
    fork
      apb_write(REG_COMMIT, 32'h1);
      push_desc(make_desc(OP_WRITE, 48'h0000_0000_0779, 0, 0, 0), accepted);
    join
    score_check("commit", accepted, "write descriptor of set 0 accepted after the reset");
    idle(200);
    apb_read(REG_COMMIT, data);
    score_check("commit", data[0], $sformatf(
                "first-cycle commit of set 0 waits for the write that holds it (COMMIT 0x%08h)",
                data));
    apb_read(REG_IRQ_STATUS, data);
    score_check("commit", !data[EV_COMMIT_DONE], $sformatf(
                "no EV_COMMIT_DONE while the commit waits (IRQ_STATUS 0x%08h)", data));

    // Discard the write, after which the commit goes ahead
    apb_write(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE | CTRL_SOFT_RESET);
    wait_commit_done(0, 200, waited);
    score_check("commit", waited < 200, $sformatf(
                "commit of set 0 done %0d clocks after the soft reset freed the set", waited));
    apb_read(REG_IRQ_STATUS, data);
    score_check("commit", data[EV_COMMIT_DONE], $sformatf(
                "EV_COMMIT_DONE after the commit (IRQ_STATUS 0x%08h)", data));
    apb_write(REG_FLUSH_RANGE, FLUSH_VALID);
    rearm();
  endtask

  // With no error placed, neither SECDED counter moves
  task automatic secded_quiet();
    logic [31:0] single;
    logic [31:0] double;
    apb_read(REG_STAT_BASE + 12'(4 * STAT_SINGLE_INDEX), single);
    apb_read(REG_STAT_BASE + 12'(4 * STAT_DOUBLE_INDEX), double);
    score_check("statistics", single == 0 && double == 0, $sformatf(
                "no SECDED event without a placed error: STAT_SECDED_SINGLE %0d, STAT_SECDED_DOUBLE %0d",
                single, double));
  endtask

  // Saturation run

  // Hold every counter just below all-ones for one clock, then let the records count on
  task automatic preload_counters();
    logic [STAT_COUNT-1:0][31:0] value;
    for (int i = 0; i < STAT_COUNT; i++) value[i] = PRELOAD;
    @(negedge clk_i);
    force u_dut.u_regs.counter_q = value;
    preload_now = 1'b1;
    @(negedge clk_i);
    release u_dut.u_regs.counter_q;
    preload_now = 1'b0;
    preloaded = 1'b1;
    $display("[score] cycle %0d: counters preloaded to 0x%08h", cycle, PRELOAD);
  endtask

  // Every counter against its saturating prediction, all-ones once it was stepped past the top
  task automatic saturation_counts();
    logic [31:0] data;
    for (int i = 0; i < STAT_COUNT; i++) begin
      apb_read(REG_STAT_BASE + 12'(4 * i), data);
      score_check("saturation", preloaded && data == stat_model[i], $sformatf(
                  "%s read 0x%08h after %0d counts from the preload, predicted 0x%08h", stat_names[i],
                  data, saturate_steps[i], stat_model[i]));
      if (saturate_steps[i] > longint'(32'hFFFF_FFFF - PRELOAD)) begin
        score_check("saturation", data == 32'hFFFF_FFFF, $sformatf(
                    "%s holds at all-ones after %0d counts from 0x%08h (read 0x%08h)",
                    stat_names[i], saturate_steps[i], PRELOAD, data));
      end
      score_value($sformatf("saturation.%s", stat_names[i]), longint'(data));
      score_value($sformatf("saturation.%s.steps", stat_names[i]), saturate_steps[i]);
    end
  endtask

  // Interrupt races

  // Events of one status record, as the specification raises them
  function automatic logic [EVENTS-1:0] record_event_bits(input jh_status_t record);
    logic [EVENTS-1:0] bits;
    bits = '0;
    bits[EV_READ_DONE] = 1'b1;
    bits[EV_READ_FAILED] = record.code != SC_OK && record.code != SC_FLUSHED;
    bits[EV_OVERRUN] = record.code == SC_OVERRUN;
    bits[EV_SYNC_MISSED] = record.code == SC_SYNC_MISSED;
    bits[EV_ASPERITY] = record.asperity;
    bits[EV_FORCED_STOP] = record.exit_reason == 2'd3;
    bits[EV_STALLED] = record.exit_reason == 2'd2;
    bits[EV_CORRECTED] = record.code == SC_OK && record.rs_errors != '0;
    bits[EV_TIMING_LOST] = record.timing_lost;
    return bits;
  endfunction

  // A record's events are raised no later than its transfer clock, so a W1C of them one clock
  // later must leave every one of them clear
  task automatic record_clear_race(input int read, input bit last);
    jh_status_t record;
    logic [31:0] data;
    logic [31:0] unused;
    logic [EVENTS-1:0] bits;
    logic error;
    while (apb_in_use) @(negedge clk_i);
    apb_in_use = 1'b1;
    record = jh_status_t'(m_st_tdata_o[STATUS_BITS-1:0]);
    bits = record_event_bits(record);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b1;
    paddr_i = REG_IRQ_STATUS;
    pwdata_i = 32'(bits);
    pstrb_i = 4'hF;
    u_status_sink.force_ready = 1'b1;
    @(negedge clk_i);
    u_status_sink.force_ready = 1'b0;
    penable_i = 1'b1;
    @(posedge clk_i);
    @(negedge clk_i);
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    pstrb_i = '0;
    apb_in_use = 1'b0;
    apb_read(REG_IRQ_STATUS, data);
    score_check("races", (data[EVENTS-1:0] & bits) == '0, $sformatf(
                "events 0x%04h of read %0d (tag %0d) cleared by a W1C one clock after its transfer in cycle %0d, IRQ_STATUS 0x%08h",
                bits, read, record.tag, record_transfer_cycle, data));
    score_value($sformatf("races.read.%0d", read), longint'(bits));
    if (last) score_value("races.record_bits", longint'(bits));

    // Clear what the race left, so the prediction and the register agree again
    apb_access(1'b1, REG_IRQ_STATUS, 32'(bits), 4'hF, unused, error);
  endtask

  // Two writes with the second access phase a chosen number of idle clocks after the earliest one
  longint unsigned race_access_cycle[2];

  task automatic apb_write_spaced(input logic [11:0] first_address, input logic [31:0] first_data,
                                  input logic [11:0] second_address,
                                  input logic [31:0] second_data, input int gap);
    @(negedge clk_i);
    while (apb_in_use) @(negedge clk_i);
    apb_in_use = 1'b1;
    for (int k = 0; k < 2; k++) begin
      psel_i = 1'b1;
      penable_i = 1'b0;
      pwrite_i = 1'b1;
      paddr_i = k == 0 ? first_address : second_address;
      pwdata_i = k == 0 ? first_data : second_data;
      pstrb_i = 4'hF;
      @(negedge clk_i);
      penable_i = 1'b1;
      @(posedge clk_i);
      race_access_cycle[k] = cycle;
      @(negedge clk_i);
      psel_i = 1'b0;
      penable_i = 1'b0;
      pwrite_i = 1'b0;
      pstrb_i = '0;

      // The second setup phase follows at once when gap is 0
      if (k == 0) repeat (gap) @(negedge clk_i);
    end
    apb_in_use = 1'b0;
  endtask

  // A write descriptor holds set 1 while its commit waits, and a soft reset frees the set. A W1C
  // of EV_COMMIT_DONE follows the soft reset at several distances, so one of them falls in the
  // clock of the copy, where the event must win.
  localparam int RACE_GAPS = 4;

  task automatic commit_clear_race();
    logic [31:0] data;
    logic [31:0] word;
    int hits;
    int waited;
    bit accepted;
    $display("[tb] EV_COMMIT_DONE beside its W1C");
    hits = 0;
    for (int gap = 0; gap < RACE_GAPS; gap++) begin
      automatic int copies = commit_copies[1];
      apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));
      push_desc(make_desc(OP_WRITE, 48'h0000_0000_0790 + 48'(gap), 1, 0, 0), accepted);
      word = shadow_model[1][9] ^ 32'h0000_0011;
      apb_write(REG_PSET_SHADOW + 12'(128 + 4 * 9), word);
      apb_write(REG_COMMIT, 32'h2);
      idle(20);
      apb_read(REG_COMMIT, data);
      score_check("races", accepted && data[1] && commit_copies[1] == copies, $sformatf(
                  "commit of set 1 waits while write descriptor %0d holds it (COMMIT 0x%08h)", gap,
                  data));
      apb_write_spaced(REG_CTRL, CTRL_READ_ENABLE | CTRL_WRITE_ENABLE | CTRL_SOFT_RESET,
                       REG_IRQ_STATUS, 32'(1) << EV_COMMIT_DONE, gap);
      waited = 0;
      while (commit_copies[1] == copies && waited < 200) begin
        @(negedge clk_i);
        waited++;
      end
      apb_read(REG_IRQ_STATUS, data);
      score_check("races", commit_copies[1] == copies + 1 &&
                  data[EV_COMMIT_DONE] == (copy_cycle[1] >= race_access_cycle[1]), $sformatf(
                  "EV_COMMIT_DONE %0d after a copy at the end of cycle %0d and a W1C access in cycle %0d (soft reset access in %0d)",
                  data[EV_COMMIT_DONE], copy_cycle[1], race_access_cycle[1], race_access_cycle[0]));
      if (commit_copies[1] == copies + 1 && copy_cycle[1] == race_access_cycle[1]) hits++;
      apb_read(REG_PSET_ACTIVE + 12'(128 + 4 * 9), data);
      score_check("races", data == word, $sformatf("set 1 word 9 copied as 0x%08h (read 0x%08h)",
                                                   word, data));
      idle(20);
      apb_write(REG_IRQ_STATUS, 32'(EVENT_MASK));
      apb_write(REG_FLUSH_RANGE, FLUSH_VALID);
      rearm();
    end
    score_value("races.commit_hits", hits);
    score_check("races", hits > 0, $sformatf(
                "a W1C fell in the clock of the copy in %0d of %0d tries", hits, RACE_GAPS));
  endtask

  // Zone commits

  localparam int unsigned MAX_ZONES = 16;
  localparam int ZONE_AT_ONCE = 0;
  localparam int ZONE_GATE = 1;
  localparam int ZONE_ARRIVAL = 2;
  localparam int ZONE_RELEASE = 3;
  localparam int ZONE_POLL_LIMIT = 200000;

  int zone_count = 0;
  int zone_kind[MAX_ZONES];
  int zone_read[MAX_ZONES];
  int zone_delay[MAX_ZONES];
  int zone_set[MAX_ZONES];
  int zone_next[MAX_ZONES];
  logic [31:0] zone_words[MAX_ZONES][PSET_WORDS];
  bit zone_done[MAX_ZONES];

  // Each line: trigger, read, delay, set, first read of the new values, then the 18 shadow words
  function automatic bit load_zones();
    int fd;
    int count;
    fd = $fopen({case_dir, "/zones.txt"}, "r");
    if (fd == 0) return 1'b0;
    count = $fscanf(fd, "%d", zone_count);
    if (zone_count > int'(MAX_ZONES)) $fatal(1, "case lists %0d zone commits", zone_count);
    for (int z = 0; z < zone_count; z++) begin
      count = $fscanf(fd, "%d %d %d %d %d", zone_kind[z], zone_read[z], zone_delay[z], zone_set[z],
                      zone_next[z]);
      for (int w = 0; w < PSET_WORDS; w++) count = $fscanf(fd, "%h", zone_words[z][w]);
      if (count != 1) $fatal(1, "zone commit %0d ends early", z);
      zone_done[z] = 1'b0;
    end
    $fclose(fd);
    $display("[tb] %0d zone commits", zone_count);
    return 1'b1;
  endfunction

  function automatic string set_holders(input int set);
    string holders;
    holders = "";
    for (int t = 0; t < 256; t++) begin
      if (hold_valid[t] && hold_set[t] == jh_pset_id_t'(set)) holders = {holders, $sformatf(" %0d", t)};
    end
    return holders;
  endfunction

  task automatic zone_commit(input int z);
    logic [31:0] data;
    string holders;
    int copies;
    int waited;
    int set;
    set = zone_set[z];
    case (zone_kind[z])
      ZONE_GATE: while (gates_risen < zone_read[z] + 1) @(negedge clk_i);
      ZONE_ARRIVAL: while (arrivals_seen < zone_read[z] + 1) @(negedge clk_i);
      ZONE_RELEASE: while (releases_seen < zone_read[z] + 1) @(negedge clk_i);
      default: ;
    endcase
    idle(zone_delay[z]);

    // Write the whole shadow while sectors run, then request the commit
    copies = commit_copies[set];
    for (int w = 0; w < PSET_WORDS; w++) begin
      apb_write(REG_PSET_SHADOW + 12'(128 * set + 4 * w), zone_words[z][w]);
    end
    score_check("zones", commit_copies[set] == copies, $sformatf(
                "zone %0d: shadow writes of set %0d leave its active copy alone", z, set));
    apb_write(REG_COMMIT, 32'(1) << set);
    holders = set_holders(set);
    $display("[tb] cycle %0d: zone %0d commit of set %0d requested, gates %0d, held by tags%s", cycle,
             z, set, gates_risen, holders);
    if (holders != "") begin
      apb_read(REG_COMMIT, data);
      score_check("zones", data[set] || commit_copies[set] != copies, $sformatf(
                  "zone %0d: commit of set %0d pending while tags%s hold it (COMMIT 0x%08h)", z, set,
                  holders, data));
    end

    // The copy must land before the gate of the first read that uses the new values
    waited = 0;
    while (commit_copies[set] == copies && waited < ZONE_POLL_LIMIT) begin
      @(negedge clk_i);
      waited++;
    end
    score_check("zones", commit_copies[set] == copies + 1, $sformatf(
                "zone %0d: set %0d copied once, %0d clocks after the request", z, set, waited));
    score_check("zones", gates_risen <= zone_next[z], $sformatf(
                "zone %0d: set %0d copied before the gate of read %0d (gates risen %0d)", z, set,
                zone_next[z], gates_risen));
    score_value($sformatf("zones.%0d.wait", z), waited);
    score_value($sformatf("zones.%0d.held", z), holders != "");
    for (int w = 0; w < PSET_WORDS; w++) begin
      apb_read(REG_PSET_ACTIVE + 12'(128 * set + 4 * w), data);
      score_check("zones", data == zone_words[z][w], $sformatf(
                  "zone %0d: PSET_ACTIVE[%0d] word %0d reads 0x%08h, written 0x%08h", z, set, w, data,
                  zone_words[z][w]));
    end
    zone_done[z] = 1'b1;
  endtask

  // Offer every zone commit at its own trigger, in parallel
  task automatic zone_commits();
    for (int z = 0; z < zone_count; z++) begin
      fork
        automatic int index = z;
        zone_commit(index);
      join_none
    end
    wait fork;
    for (int z = 0; z < zone_count; z++) begin
      score_check("zones", zone_done[z], $sformatf("zone %0d commit finished", z));
    end
  endtask
