// APB4 registers

module jh_regs
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input logic clk_i,
    // The synchronized reset also gates pready_o, so no transfer completes in reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // Datapath control and parameter sets
    output jh_ctrl_t             ctrl_o,
    output jh_pset_t             psets_o    [PSETS],
    input  logic     [PSETS-1:0] pset_busy_i,

    // Events and flush report
    input  logic    [EVENTS-1:0] events_i,
    input  logic                 flush_range_valid_i,
    input  jh_tag_t              flush_first_i,
    input  jh_tag_t              flush_last_i,
    output logic                 irq_o,

    // Held slot, status records and formatter results for events and statistics
    input logic           held_valid_i,
    input logic           status_valid_i,
    input jh_status_t     status_i,
    input logic           fmt_status_valid_i,
    input jh_fmt_status_t fmt_status_i
);

  `include "jh_assert.svh"

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned STROBES = APB_DATA_W / BYTE_W;
  localparam int unsigned WORD_W = 5;
  localparam int unsigned WINDOW_W = APB_ADDR_W - WORD_W - 2;
  localparam int unsigned COUNTERS = 8;
  localparam int unsigned COUNTER_W = 32;
  localparam logic [15:0] ID_MAGIC = 16'h4A48;
  localparam logic [7:0] ID_VERSION = 8'h01;
  localparam int unsigned PSET_WORDS = 19;

  // Events taken from the units, the others come from status records, write results and commits
  localparam logic [EVENTS-1:0] UNIT_EVENTS = EVENTS'((1 << EV_FLUSHED) |
      (1 << EV_SECDED_SINGLE) | (1 << EV_SECDED_DOUBLE) | (1 << EV_GATE_ERROR));

  // Address windows of 32 words
  localparam logic [WINDOW_W-1:0] WINDOW_CONTROL = 5'd0;
  localparam logic [WINDOW_W-1:0] WINDOW_SHADOW = 5'd4;
  localparam logic [WINDOW_W-1:0] WINDOW_ACTIVE = 5'd8;

  // Words of the control window
  typedef enum logic [WORD_W-1:0] {
    REG_ID          = 5'd0,
    REG_CTRL        = 5'd1,
    REG_STATUS      = 5'd2,
    REG_IRQ_STATUS  = 5'd3,
    REG_IRQ_ENABLE  = 5'd4,
    REG_FLUSH_RANGE = 5'd5,
    REG_COMMIT      = 5'd6,
    REG_STAT_FIRST  = 5'd8
  } reg_e;

  // Statistics counters in address order
  typedef enum int unsigned {
    STAT_READS         = 0,
    STAT_FAILED        = 1,
    STAT_CORRECTED     = 2,
    STAT_OVERRUNS      = 3,
    STAT_SECDED_SINGLE = 4,
    STAT_SECDED_DOUBLE = 5,
    STAT_ITERATIONS    = 6,
    STAT_TIMING_LOST   = 7
  } stat_e;

  // Bit positions of CTRL, STATUS and FLUSH_RANGE
  localparam int unsigned CTRL_READ_ENABLE = 0;
  localparam int unsigned CTRL_WRITE_ENABLE = 1;
  localparam int unsigned CTRL_SOFT_RESET = 2;
  localparam int unsigned CTRL_REARM = 3;
  localparam int unsigned CTRL_RELEASE_HELD = 4;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_ARMED = 1;
  localparam int unsigned STATUS_HELD = 2;
  localparam int unsigned STATUS_FLUSHING = 3;
  localparam int unsigned FLUSH_LAST_LSB = 8;
  localparam int unsigned FLUSH_VALID = 31;

  // APB decode
  logic                  access;
  logic                  write_access;
  logic                  read_access;
  logic [  WINDOW_W-1:0] window;
  logic [    WORD_W-1:0] word;
  logic                  aligned;
  logic                  control_window;
  logic                  shadow_window;
  logic                  active_window;
  logic [    PSET_W-1:0] set_index;
  logic                  pset_word_mapped;
  logic                  mapped;
  logic                  read_only;
  logic                  error;
  logic                  write_ok;
  logic [APB_DATA_W-1:0] byte_mask;
  logic [APB_DATA_W-1:0] set_bits;
  logic [APB_DATA_W-1:0] read_data;

  // Control state
  logic read_enable_d, read_enable_q;
  logic write_enable_d, write_enable_q;
  logic soft_reset_d, soft_reset_q;
  logic rearm_d, rearm_q;
  logic release_held_d, release_held_q;
  logic armed_d, armed_q;
  logic flushing_d, flushing_q;
  logic [EVENTS-1:0] irq_status_d, irq_status_q;
  logic [EVENTS-1:0] irq_enable_d, irq_enable_q;
  logic [EVENTS-1:0] event_set;
  logic [EVENTS-1:0] result_events;
  logic flush_valid_d, flush_valid_q;
  jh_tag_t flush_first_d, flush_first_q;
  jh_tag_t flush_last_d, flush_last_q;
  logic [PSETS-1:0] pending_d, pending_q;
  logic [PSETS-1:0] commit;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_d, counter_q;
  logic [COUNTERS-1:0][ COUNTER_W-1:0] increment;

  // Parameter set words
  logic [   PSETS-1:0][APB_DATA_W-1:0] shadow_word;
  logic [   PSETS-1:0][APB_DATA_W-1:0] active_word;
  logic [   PSETS-1:0]                 shadow_write;

  assign access = psel_i & penable_i;
  assign write_access = access & pwrite_i;
  assign read_access = access & ~pwrite_i;
  assign window = paddr_i[APB_ADDR_W-1-:WINDOW_W];
  assign word = paddr_i[2+:WORD_W];
  assign aligned = (paddr_i[1:0] == 2'b00);
  assign control_window = (window == WINDOW_CONTROL);
  assign shadow_window = (window >= WINDOW_SHADOW) && (window < WINDOW_SHADOW + WINDOW_W'(PSETS));
  assign active_window = (window >= WINDOW_ACTIVE) && (window < WINDOW_ACTIVE + WINDOW_W'(PSETS));
  assign set_index = window[PSET_W-1:0];
  assign pset_word_mapped = (word < WORD_W'(PSET_WORDS));

  // Classify the address
  always_comb begin
    mapped    = 1'b0;
    read_only = 1'b0;
    if (control_window) begin
      case (word)
        REG_ID, REG_STATUS: begin
          mapped    = 1'b1;
          read_only = 1'b1;
        end
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_FLUSH_RANGE, REG_COMMIT: begin
          mapped = 1'b1;
        end
        default: begin
          mapped = (word >= REG_STAT_FIRST) && (word < REG_STAT_FIRST + WORD_W'(COUNTERS));
        end
      endcase
    end else if (shadow_window) begin
      mapped = pset_word_mapped;
    end else if (active_window) begin
      mapped    = pset_word_mapped;
      read_only = 1'b1;
    end
  end

  assign error    = ~aligned | ~mapped | (pwrite_i & read_only);
  assign write_ok = write_access & ~error;

  // Expand the strobes to bit masks
  always_comb begin
    for (int unsigned lane = 0; lane < STROBES; lane++) begin
      byte_mask[BYTE_W*lane+:BYTE_W] = {BYTE_W{pstrb_i[lane]}};
    end
  end

  assign set_bits = pwdata_i & byte_mask;

  // Select the read word
  always_comb begin
    read_data = '0;
    if (control_window) begin
      case (word)
        REG_ID: begin
          read_data[31:16] = ID_MAGIC;
          read_data[15:8]  = ID_VERSION;
          read_data[1:0]   = BUILD;
        end
        REG_CTRL: begin
          read_data[CTRL_READ_ENABLE]  = read_enable_q;
          read_data[CTRL_WRITE_ENABLE] = write_enable_q;
        end
        REG_STATUS: begin
          read_data[STATUS_BUSY]     = |pset_busy_i;
          read_data[STATUS_ARMED]    = armed_q;
          read_data[STATUS_HELD]     = held_valid_i;
          read_data[STATUS_FLUSHING] = flushing_q;
        end
        REG_IRQ_STATUS: read_data[EVENTS-1:0] = irq_status_q;
        REG_IRQ_ENABLE: read_data[EVENTS-1:0] = irq_enable_q;
        REG_FLUSH_RANGE: begin
          read_data[0+:TAG_W]              = flush_first_q;
          read_data[FLUSH_LAST_LSB+:TAG_W] = flush_last_q;
          read_data[FLUSH_VALID]           = flush_valid_q;
        end
        REG_COMMIT:     read_data[PSETS-1:0] = pending_q;
        default: begin
          for (int unsigned index = 0; index < COUNTERS; index++) begin
            if (word == REG_STAT_FIRST + WORD_W'(index)) begin
              read_data = counter_q[index];
            end
          end
        end
      endcase
    end else if (shadow_window) begin
      read_data = shadow_word[set_index];
    end else if (active_window) begin
      read_data = active_word[set_index];
    end
  end

  assign pready_o  = rst_ni;
  assign prdata_o  = (read_access && !error) ? read_data : '0;
  assign pslverr_o = access & error;

  // Decode CTRL writes
  logic ctrl_write;
  assign ctrl_write = write_ok && control_window && (word == REG_CTRL);

  always_comb begin
    read_enable_d  = read_enable_q;
    write_enable_d = write_enable_q;
    soft_reset_d   = 1'b0;
    rearm_d        = 1'b0;
    release_held_d = 1'b0;
    if (ctrl_write) begin
      if (pstrb_i[0]) begin
        read_enable_d  = pwdata_i[CTRL_READ_ENABLE];
        write_enable_d = pwdata_i[CTRL_WRITE_ENABLE];
      end
      soft_reset_d   = set_bits[CTRL_SOFT_RESET] & ~flushing_q;
      rearm_d        = set_bits[CTRL_REARM] & ~set_bits[CTRL_SOFT_RESET] & ~armed_q & ~flushing_q;
      release_held_d = set_bits[CTRL_RELEASE_HELD];
    end
  end

  // Track arming and flushing
  always_comb begin
    armed_d = armed_q;
    if (rearm_d) begin
      armed_d = 1'b1;
    end
    if (soft_reset_d || events_i[EV_GATE_ERROR]) begin
      armed_d = 1'b0;
    end

    flushing_d = flushing_q;
    if (events_i[EV_FLUSHED]) begin
      flushing_d = 1'b0;
    end
    if (soft_reset_d) begin
      flushing_d = 1'b1;
    end
  end

  // Commit when the set is idle
  assign commit = pending_q & ~pset_busy_i;

  always_comb begin
    pending_d = pending_q & ~commit;
    if (write_ok && control_window && (word == REG_COMMIT)) begin
      pending_d |= set_bits[PSETS-1:0];
    end
  end

  // Raise one event per transferred status record and per write result
  always_comb begin
    result_events = '0;
    if (status_valid_i) begin
      result_events[EV_READ_DONE]   = 1'b1;
      result_events[EV_READ_FAILED] = (status_i.code != SC_OK) && (status_i.code != SC_FLUSHED);
      result_events[EV_OVERRUN]     = (status_i.code == SC_OVERRUN);
      result_events[EV_SYNC_MISSED] = (status_i.code == SC_SYNC_MISSED);
      result_events[EV_ASPERITY]    = status_i.asperity;
      result_events[EV_FORCED_STOP] = (status_i.exit_reason == EXIT_STOPPED);
      result_events[EV_STALLED]     = (status_i.exit_reason == EXIT_STALLED);
      result_events[EV_CORRECTED]   = (status_i.code == SC_OK) && (status_i.rs_errors != '0);
      result_events[EV_TIMING_LOST] = status_i.timing_lost;
    end
    if (fmt_status_valid_i && fmt_status_i.op == OP_WRITE) begin
      result_events[EV_WRITE_DONE] = (fmt_status_i.code == SC_WRITTEN);
      result_events[EV_UNDERRUN] = (fmt_status_i.code == SC_UNDERRUN);
      result_events[EV_WRITE_ERROR] = (fmt_status_i.code == SC_WRITE_ERROR) ||
          (fmt_status_i.code == SC_ABORTED);
    end
  end

  // Set and clear interrupt bits
  always_comb begin
    event_set = (events_i & UNIT_EVENTS) | result_events;
    event_set[EV_COMMIT_DONE] = |commit;

    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (write_ok && control_window && (word == REG_IRQ_STATUS)) begin
      irq_status_d &= ~set_bits[EVENTS-1:0];
    end
    if (write_ok && control_window && (word == REG_IRQ_ENABLE)) begin
      irq_enable_d = (irq_enable_q & ~byte_mask[EVENTS-1:0]) | set_bits[EVENTS-1:0];
    end
    irq_status_d |= event_set;
  end

  // Capture the flush range
  always_comb begin
    flush_valid_d = flush_valid_q;
    flush_first_d = flush_first_q;
    flush_last_d  = flush_last_q;
    if (write_ok && control_window && (word == REG_FLUSH_RANGE) && set_bits[FLUSH_VALID]) begin
      flush_valid_d = 1'b0;
    end
    if (flush_range_valid_i) begin
      flush_valid_d = 1'b1;
      flush_first_d = flush_first_i;
      flush_last_d  = flush_last_i;
    end
  end

  // Count events and status record sums
  always_comb begin
    increment = '0;
    increment[STAT_READS] = COUNTER_W'(event_set[EV_READ_DONE]);
    increment[STAT_FAILED] = COUNTER_W'(event_set[EV_READ_FAILED]);
    increment[STAT_OVERRUNS] = COUNTER_W'(event_set[EV_OVERRUN]);
    increment[STAT_SECDED_SINGLE] = COUNTER_W'(event_set[EV_SECDED_SINGLE]);
    increment[STAT_SECDED_DOUBLE] = COUNTER_W'(event_set[EV_SECDED_DOUBLE]);
    increment[STAT_TIMING_LOST] = COUNTER_W'(event_set[EV_TIMING_LOST]);
    if (status_valid_i) begin
      increment[STAT_CORRECTED]  = COUNTER_W'(status_i.rs_errors);
      increment[STAT_ITERATIONS] = COUNTER_W'(status_i.iterations);
    end
  end

  // Saturate, and let a clear keep this clock's increment
  always_comb begin
    logic [COUNTER_W:0] sum;
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      if (write_ok && control_window && (word == REG_STAT_FIRST + WORD_W'(index)) &&
          (pstrb_i != '0)) begin
        sum = {1'b0, increment[index]};
      end else begin
        sum = {1'b0, counter_q[index]} + {1'b0, increment[index]};
      end
      counter_d[index] = sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_enable_q  <= 1'b0;
      write_enable_q <= 1'b0;
      soft_reset_q   <= 1'b0;
      rearm_q        <= 1'b0;
      release_held_q <= 1'b0;
      armed_q        <= 1'b1;
      flushing_q     <= 1'b0;
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      flush_valid_q  <= 1'b0;
      flush_first_q  <= '0;
      flush_last_q   <= '0;
      pending_q      <= '0;
      counter_q      <= '0;
      irq_o          <= 1'b0;
    end else begin
      read_enable_q  <= read_enable_d;
      write_enable_q <= write_enable_d;
      soft_reset_q   <= soft_reset_d;
      rearm_q        <= rearm_d;
      release_held_q <= release_held_d;
      armed_q        <= armed_d;
      flushing_q     <= flushing_d;
      irq_status_q   <= irq_status_d;
      irq_enable_q   <= irq_enable_d;
      flush_valid_q  <= flush_valid_d;
      flush_first_q  <= flush_first_d;
      flush_last_q   <= flush_last_d;
      pending_q      <= pending_d;
      counter_q      <= counter_d;
      irq_o          <= |(irq_status_d & irq_enable_d);
    end
  end

  assign ctrl_o.read_enable  = read_enable_q;
  assign ctrl_o.write_enable = write_enable_q;
  assign ctrl_o.soft_reset   = soft_reset_q;
  assign ctrl_o.rearm        = rearm_q;
  assign ctrl_o.release_held = release_held_q;

  // Parameter sets
  for (genvar set = 0; set < PSETS; set++) begin : g_pset
    assign shadow_write[set] = write_ok && shadow_window && (set_index == PSET_W'(set));

    jh_regs_pset u_pset (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (shadow_write[set]),
        .word_i       (word),
        .write_data_i (pwdata_i),
        .strobe_i     (pstrb_i),
        .shadow_word_o(shadow_word[set]),
        .active_word_o(active_word[set]),
        .commit_i     (commit[set]),
        .active_o     (psets_o[set])
    );
  end

  // APB4 protocol
  `JH_ASSERT(apb_enable_needs_select, clk_i, rst_ni, penable_i |-> psel_i)
  `JH_ASSERT(apb_setup_then_access, clk_i, rst_ni, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `JH_ASSERT(apb_access_then_idle_or_setup, clk_i, rst_ni, (psel_i && penable_i) |=> !penable_i)
  `JH_ASSERT(apb_stable_in_access, clk_i, rst_ni, (psel_i && !penable_i) |=> ($stable(paddr_i)
                                                  && $stable(pwrite_i) && $stable(pwdata_i)
                                                  && $stable(pstrb_i)))
  `JH_ASSERT_KNOWN(apb_select_known, clk_i, rst_ni, psel_i)
  `JH_ASSERT(apb_address_known, clk_i, rst_ni, !psel_i || !$isunknown
             ({penable_i, pwrite_i, paddr_i}))
  `JH_ASSERT(apb_ready_out_of_reset, clk_i, rst_ni, pready_o)

  // Command pulses and state
  `JH_ASSERT(soft_reset_one_clock, clk_i, rst_ni, soft_reset_q |=> !soft_reset_q)
  `JH_ASSERT(soft_reset_starts_flush, clk_i, rst_ni, soft_reset_q |-> flushing_q)
  `JH_ASSERT(rearm_one_clock, clk_i, rst_ni, rearm_q |=> !rearm_q)
  `JH_ASSERT(rearm_not_with_soft_reset, clk_i, rst_ni, rearm_q |-> !soft_reset_q)
  `JH_ASSERT(commit_only_idle_set, clk_i, rst_ni, (commit & pset_busy_i) == '0)
  `JH_ASSERT(irq_matches_state, clk_i, rst_ni, irq_o == |(irq_status_q & irq_enable_q))
  `JH_ASSERT_KNOWN(ctrl_known, clk_i, rst_ni, ctrl_o)
  `JH_COVER(commit_waited, clk_i, rst_ni, (pending_q != '0) && ((pending_q & pset_busy_i) != '0))

`ifndef SYNTHESIS
  // Mark the first clock after reset
  logic after_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_reset_q <= 1'b1;
    end else begin
      after_reset_q <= 1'b0;
    end
  end

  // Find counters at all-ones and clears beside an increment
  logic [COUNTERS-1:0] counter_held;
  logic [COUNTERS-1:0] clear_beside_increment;

  always_comb begin
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      counter_held[index] = (counter_q[index] == '1) && (increment[index] != '0);
      clear_beside_increment[index] = write_ok && control_window &&
          (word == REG_STAT_FIRST + WORD_W'(index)) && (pstrb_i != '0) && (increment[index] != '0);
    end
  end
`endif

  // Access rules
  `JH_COVER(apb_access_after_reset, clk_i, rst_ni, access && after_reset_q)
  `JH_COVER(apb_unaligned, clk_i, rst_ni, access && !aligned)
  `JH_COVER(apb_unmapped, clk_i, rst_ni, access && aligned && !mapped)
  `JH_COVER(apb_read_only_write, clk_i, rst_ni, write_access && aligned && mapped && read_only)
  `JH_COVER(apb_partial_strobe, clk_i, rst_ni, write_ok && pstrb_i != '0 && pstrb_i != '1)

  // Commands
  `JH_COVER(soft_reset_while_flushing, clk_i, rst_ni,
            ctrl_write && set_bits[CTRL_SOFT_RESET] && flushing_q)
  `JH_COVER(rearm_taken, clk_i, rst_ni, rearm_d)
  `JH_COVER(rearm_ignored, clk_i, rst_ni, ctrl_write && set_bits[CTRL_REARM] && !rearm_d)
  `JH_COVER(gate_error_disarms, clk_i, rst_ni, events_i[EV_GATE_ERROR] && armed_q)

  // Races with a write
  `JH_COVER(irq_set_in_clear, clk_i, rst_ni,
            write_ok && control_window && (word == REG_IRQ_STATUS) &&
            ((set_bits[EVENTS-1:0] & event_set) != '0))
  `JH_COVER(flush_range_in_clear, clk_i, rst_ni,
            flush_range_valid_i && write_ok && control_window && (word == REG_FLUSH_RANGE) &&
            set_bits[FLUSH_VALID])
  `JH_COVER(commit_beside_shadow_write, clk_i, rst_ni, (commit & shadow_write) != '0)
  `JH_COVER(commit_beside_request, clk_i, rst_ni,
            write_ok && control_window && (word == REG_COMMIT) &&
            ((commit & set_bits[PSETS-1:0]) != '0))
  `JH_COVER(counter_clear_beside_increment, clk_i, rst_ni, clear_beside_increment != '0)
  `JH_COVER(counter_saturated, clk_i, rst_ni, counter_held != '0)

endmodule
