// Recovery and sector sequencing

module jh_recov
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  jh_ctrl_t             ctrl_i,
    input  jh_pset_t             psets_i    [PSETS],
    output logic     [PSETS-1:0] pset_busy_o,

    // Formatter
    input  logic           rd_gate_i,
    input  logic           wr_gate_i,
    input  logic           servo_gate_i,
    input  logic           desc_valid_i,
    output logic           desc_ready_o,
    input  jh_desc_t       desc_i,
    output logic           fmt_status_valid_o,
    output jh_fmt_status_t fmt_status_o,

    // Write path
    output logic             wdesc_valid_o,
    input  logic             wdesc_ready_i,
    output jh_write_sector_t wdesc_o,
    output logic             wr_start_o,
    output jh_tag_t          wr_tag_o,
    output logic             wr_gate_o,
    input  logic             wr_done_valid_i,
    input  jh_fmt_status_t   wr_done_i,

    // Read path
    output logic            rd_start_o,
    output logic            rd_fragment_o,
    output logic            rd_gate_o,
    output jh_read_sector_t rd_sector_o,
    output jh_pset_t        rd_pset_o,

    // Sector completion and combining
    input  logic           done_valid_i,
    input  jh_fmt_status_t done_i,
    input  logic           held_valid_i,
    input  jh_slot_t       held_slot_i,
    output logic           combine_valid_o,
    output jh_slot_t       combine_source_o,
    output jh_slot_t       combine_target_o,
    input  logic           combine_done_i,

    // Registers
    output logic                 flush_range_valid_o,
    output jh_tag_t              flush_first_o,
    output jh_tag_t              flush_last_o,
    output logic    [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned BUSY_W = 5;
  localparam int unsigned STATUS_DEPTH = 4;
  localparam int unsigned STATUS_PTR_W = $clog2(STATUS_DEPTH);

  localparam logic [QUEUE_W:0] QUEUE_FULL = (QUEUE_W + 1)'(QUEUE_DEPTH);
  localparam logic [STATUS_PTR_W:0] STATUS_FULL = (STATUS_PTR_W + 1)'(STATUS_DEPTH);

  typedef struct packed {
    jh_tag_t  tag;
    jh_desc_t desc;
  } queue_entry_t;

  // Arming
  logic                               alive_q;
  logic                               armed_q;
  logic                               armed_d;
  logic                               gate_error;

  // Descriptor queue
  queue_entry_t                       queue_q               [ QUEUE_DEPTH];
  logic            [     QUEUE_W-1:0] head_q;
  logic            [     QUEUE_W-1:0] tail_q;
  logic            [       QUEUE_W:0] count_q;
  logic                               push;
  logic                               pop;
  queue_entry_t                       head;
  logic                               head_valid;
  jh_tag_t                            next_tag_q;

  // Gate edges
  logic                               rd_gate_q;
  logic                               wr_gate_q;
  logic                               rd_rise;
  logic                               wr_rise;
  logic                               rd_fall;
  logic                               wr_fall;

  // Active sectors
  logic                               rd_active_q;
  logic                               rd_split_wait_q;
  logic                               rd_fragment_seen_q;
  jh_read_sector_t                    rd_sector_q;
  jh_pset_t                           rd_pset_q;
  logic                               wr_active_q;
  logic                               wr_split_wait_q;
  jh_tag_t                            wr_tag_q;
  logic                               wr_split_q;
  logic                               wr_fragment_seen_q;
  logic                               rd_take;
  logic                               wr_take;
  logic                               rd_second;
  logic                               wr_second;

  // Outstanding tags for the flush report
  logic            [        TAGS-1:0] outstanding_q;
  logic            [        TAGS-1:0] outstanding_rotated_q;
  logic                               flush_stage_q;
  jh_tag_t                            flush_last_q;
  jh_tag_t                            flush_first_q;
  logic                               flush_range_valid_q;
  logic                               flush_found;
  jh_tag_t                            flush_offset;

  // Set usage counters
  logic            [      BUSY_W-1:0] busy_q                [       PSETS];
  jh_pset_id_t                        pset_of_tag_q         [        TAGS];

  // Formatter status queue
  jh_fmt_status_t                     status_q              [STATUS_DEPTH];
  logic            [STATUS_PTR_W-1:0] status_head_q;
  logic            [STATUS_PTR_W-1:0] status_tail_q;
  logic            [  STATUS_PTR_W:0] status_count_q;
  logic            [  STATUS_PTR_W:0] status_count_d;

  // Detect gate edges
  assign rd_rise = rd_gate_i & ~rd_gate_q;
  assign wr_rise = wr_gate_i & ~wr_gate_q;
  assign rd_fall = ~rd_gate_i & rd_gate_q;
  assign wr_fall = ~wr_gate_i & wr_gate_q;

  // Pair a rising gate with the oldest descriptor
  assign head = queue_q[head_q];
  assign head_valid = (count_q != '0);
  assign rd_second = rd_rise & rd_split_wait_q;
  assign wr_second = wr_rise & wr_split_wait_q;
  assign rd_take    = rd_rise & ~rd_split_wait_q & armed_q & ~servo_gate_i & head_valid &
      (head.desc.op == OP_READ);
  assign wr_take    = wr_rise & ~wr_split_wait_q & armed_q & ~servo_gate_i & head_valid &
      (head.desc.op == OP_WRITE);
  assign gate_error = armed_q & ((rd_rise & ~rd_split_wait_q & ~rd_take) |
                                 (wr_rise & ~wr_split_wait_q & ~wr_take));
  assign pop = rd_take | wr_take;

  // Accept a descriptor only while armed, and hand writes on at once
  assign desc_ready_o  = armed_q & ~flush_i & (count_q != QUEUE_FULL) & ~pop &
      ((desc_i.op == OP_READ) | wdesc_ready_i);
  assign push = desc_valid_i & desc_ready_o;
  assign wdesc_valid_o = desc_valid_i & armed_q & ~flush_i & (count_q != QUEUE_FULL) & ~pop &
      (desc_i.op == OP_WRITE);
  assign wdesc_o = '{
          tag: next_tag_q,
          lba: desc_i.lba,
          pset: desc_i.pset,
          split: desc_i.split,
          split_bit: desc_i.split_bit
      };

  // Arm once out of reset, disarm on a soft reset or a gate error, rearm on request
  always_comb begin
    armed_d = armed_q;
    if (!alive_q) begin
      armed_d = 1'b1;
    end else if (flush_i || gate_error) begin
      armed_d = 1'b0;
    end else if (ctrl_i.rearm) begin
      armed_d = 1'b1;
    end
  end

  // Register the queue and tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      alive_q    <= 1'b0;
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      next_tag_q <= '0;
      rd_gate_q  <= 1'b0;
      wr_gate_q  <= 1'b0;
    end else begin
      armed_q   <= armed_d;
      alive_q   <= 1'b1;
      rd_gate_q <= rd_gate_i;
      wr_gate_q <= wr_gate_i;
      if (flush_i) begin
        head_q     <= '0;
        tail_q     <= '0;
        count_q    <= '0;
        next_tag_q <= '0;
      end else begin
        if (push) begin
          tail_q     <= tail_q + 1'b1;
          next_tag_q <= next_tag_q + 1'b1;
        end
        if (pop) begin
          head_q <= head_q + 1'b1;
        end
        count_q <= count_q + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= '{tag: next_tag_q, desc: desc_i};
    end
  end

  // Track the read sector through its fragments
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q     <= 1'b0;
      rd_split_wait_q <= 1'b0;
      rd_sector_q     <= '0;
      rd_pset_q       <= '0;
    end else if (flush_i) begin
      rd_active_q     <= 1'b0;
      rd_split_wait_q <= 1'b0;
    end else begin
      if (rd_take) begin
        rd_active_q <= 1'b1;
        rd_sector_q <= '{
            tag: head.tag,
            lba: head.desc.lba,
            pset: head.desc.pset,
            combine: head.desc.combine,
            extended: head.desc.extended,
            split: head.desc.split,
            split_bit: head.desc.split_bit
        };
        rd_pset_q <= psets_i[head.desc.pset];
      end else if (rd_second) begin
        rd_active_q     <= 1'b1;
        rd_split_wait_q <= 1'b0;
      end else if (rd_fall && rd_active_q) begin
        rd_active_q     <= 1'b0;
        rd_split_wait_q <= rd_sector_q.split & ~rd_split_wait_q & ~rd_fragment_seen_q;
      end
    end
  end

  // Remember that the second fragment has started
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_fragment_seen_q <= 1'b0;
    end else if (flush_i || rd_take) begin
      rd_fragment_seen_q <= 1'b0;
    end else if (rd_second) begin
      rd_fragment_seen_q <= 1'b1;
    end
  end

  assign rd_start_o    = rd_take;
  assign rd_fragment_o = rd_second;
  assign rd_gate_o     = rd_gate_i & (rd_active_q | rd_take | rd_second) & ~flush_i;
  assign rd_sector_o   = rd_sector_q;
  assign rd_pset_o     = rd_pset_q;

  // Track the write sector through its fragments
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_active_q        <= 1'b0;
      wr_split_wait_q    <= 1'b0;
      wr_split_q         <= 1'b0;
      wr_fragment_seen_q <= 1'b0;
      wr_tag_q           <= '0;
    end else if (flush_i) begin
      wr_active_q        <= 1'b0;
      wr_split_wait_q    <= 1'b0;
      wr_fragment_seen_q <= 1'b0;
    end else begin
      if (wr_take) begin
        wr_active_q        <= 1'b1;
        wr_tag_q           <= head.tag;
        wr_split_q         <= head.desc.split;
        wr_fragment_seen_q <= 1'b0;
      end else if (wr_second) begin
        wr_active_q        <= 1'b1;
        wr_split_wait_q    <= 1'b0;
        wr_fragment_seen_q <= 1'b1;
      end else if (wr_fall && wr_active_q) begin
        wr_active_q     <= 1'b0;
        wr_split_wait_q <= wr_split_q & ~wr_fragment_seen_q;
      end
    end
  end

  assign wr_start_o = wr_take | wr_second;
  assign wr_tag_o   = wr_take ? head.tag : wr_tag_q;
  assign wr_gate_o  = wr_gate_i & (wr_active_q | wr_take | wr_second) & ~flush_i;

  // Count sectors in flight per parameter set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < PSETS; set++) begin
        busy_q[set] <= '0;
      end
    end else if (flush_i) begin
      for (int unsigned set = 0; set < PSETS; set++) begin
        busy_q[set] <= '0;
      end
    end else begin
      for (int unsigned set = 0; set < PSETS; set++) begin
        busy_q[set] <= busy_q[set] +
            BUSY_W'(push && desc_i.pset == jh_pset_id_t'(set)) -
            BUSY_W'(done_valid_i && outstanding_q[done_i.tag] &&
                    pset_of_tag_q[done_i.tag] == jh_pset_id_t'(set)) -
            BUSY_W'(wr_done_valid_i && outstanding_q[wr_done_i.tag] &&
                    pset_of_tag_q[wr_done_i.tag] == jh_pset_id_t'(set));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      pset_of_tag_q[next_tag_q] <= desc_i.pset;
    end
  end

  always_comb begin
    for (int unsigned set = 0; set < PSETS; set++) begin
      pset_busy_o[set] = (busy_q[set] != '0);
    end
  end

  // Mark tags outstanding from acceptance to completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
    end else begin
      if (push) begin
        outstanding_q[next_tag_q] <= 1'b1;
      end
      if (done_valid_i) begin
        outstanding_q[done_i.tag] <= 1'b0;
      end
      if (wr_done_valid_i) begin
        outstanding_q[wr_done_i.tag] <= 1'b0;
      end
    end
  end

  // Find the oldest outstanding tag over two clocks after a flush
  always_comb begin
    flush_found  = 1'b0;
    flush_offset = '0;
    for (int unsigned index = 0; index < TAGS; index++) begin
      if (!flush_found && outstanding_rotated_q[index]) begin
        flush_found  = 1'b1;
        flush_offset = jh_tag_t'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_rotated_q <= '0;
      flush_stage_q         <= 1'b0;
      flush_last_q          <= '0;
      flush_first_q         <= '0;
      flush_range_valid_q   <= 1'b0;
    end else begin
      flush_stage_q <= flush_i;
      if (flush_i) begin
        // Rotate so that index 0 is the tag after the newest one
        outstanding_rotated_q <= (outstanding_q >> next_tag_q) |
            (outstanding_q << (TAGS - int'(next_tag_q)));
        flush_last_q <= next_tag_q - 1'b1;
      end
      if (flush_stage_q) begin
        flush_range_valid_q <= flush_found;
        flush_first_q       <= flush_last_q + 1'b1 + flush_offset;
      end
    end
  end

  assign flush_range_valid_o = flush_range_valid_q;
  assign flush_first_o       = flush_first_q;
  assign flush_last_o        = flush_last_q;

  // Merge write and read completions for the formatter
  always_comb begin
    status_count_d = status_count_q + (STATUS_PTR_W + 1)'(wr_done_valid_i) +
        (STATUS_PTR_W + 1)'(done_valid_i) - (STATUS_PTR_W + 1)'(status_count_q != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_head_q  <= '0;
      status_tail_q  <= '0;
      status_count_q <= '0;
    end else begin
      status_count_q <= status_count_d;
      if (status_count_q != '0) begin
        status_head_q <= status_head_q + 1'b1;
      end
      case ({
        wr_done_valid_i, done_valid_i
      })
        2'b10, 2'b01: status_tail_q <= status_tail_q + 1'b1;
        2'b11:        status_tail_q <= status_tail_q + 2'd2;
        default:      status_tail_q <= status_tail_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_done_valid_i) begin
      status_q[status_tail_q] <= wr_done_i;
    end
    if (done_valid_i) begin
      status_q[status_tail_q+STATUS_PTR_W'(wr_done_valid_i)] <= done_i;
    end
  end

  assign fmt_status_valid_o = (status_count_q != '0);
  assign fmt_status_o       = status_q[status_head_q];

  // Combining is not part of this unit yet
  assign combine_valid_o    = 1'b0;
  assign combine_source_o   = '0;
  assign combine_target_o   = '0;

  // Report events
  always_comb begin
    events_o                = '0;
    events_o[EV_GATE_ERROR] = gate_error;
    events_o[EV_FLUSHED]    = flush_i;
  end

  // Queue and status invariants
  `JH_ASSERT(queue_no_overflow, clk_i, rst_ni, !(push && count_q == QUEUE_FULL))
  `JH_ASSERT(queue_no_underflow, clk_i, rst_ni, !(pop && count_q == '0))
  `JH_ASSERT(status_no_overflow, clk_i, rst_ni, status_count_q <= STATUS_FULL)
  `JH_ASSERT(one_gate_take, clk_i, rst_ni, !(rd_take && wr_take))
  `JH_ASSERT(wdesc_handshake, clk_i, rst_ni, !(push && desc_i.op == OP_WRITE && !wdesc_ready_i))

endmodule
