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
    output jh_write_sector_t wdesc_o,
    output logic             wr_start_o,
    output logic             wr_fragment_o,
    output logic             wr_discard_o,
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
    output logic            rd_aborted_o,
    input  logic            fe_store_i,
    input  jh_slot_t        fe_slot_i,
    input  logic            sync_valid_i,
    input  logic            sync_missed_i,
    input  jh_index_t       sync_origin_i,

    // Read stream, to find the packet that a soft reset closes
    input logic    rd_tvalid_i,
    input logic    rd_tready_i,
    input logic    rd_tlast_i,
    input jh_tag_t rd_tuser_i,

    // Sector completion and combining
    input  logic                     done_valid_i,
    input  jh_fmt_status_t           done_i,
    input  logic                     status_done_i,
    input  logic [STATUS_OWED_W-1:0] status_owed_i,
    input  logic                     held_valid_i,
    input  jh_slot_t                 held_slot_i,
    output logic                     combine_valid_o,
    output jh_slot_t                 combine_source_o,
    output jh_slot_t                 combine_target_o,
    input  logic                     combine_done_i,
    output logic                     release_held_o,
    output logic                     rearm_taken_o,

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
  localparam int unsigned READS_MAX = 16;
  localparam int unsigned READS_W = $clog2(READS_MAX) + 1;
  localparam int unsigned STATUS_DEPTH = 4;
  localparam int unsigned STATUS_PTR_W = $clog2(STATUS_DEPTH);
  localparam logic [QUEUE_W:0] QUEUE_FULL = (QUEUE_W + 1)'(QUEUE_DEPTH);
  localparam logic [READS_W-1:0] READS_FULL = READS_W'(READS_MAX);
  localparam logic [STATUS_PTR_W:0] STATUS_FULL = (STATUS_PTR_W + 1)'(STATUS_DEPTH);

  typedef struct packed {
    jh_tag_t  tag;
    jh_desc_t desc;
  } queue_entry_t;

  typedef struct packed {
    logic rise;
    logic second;
    logic take;
    logic error;
  } gate_event_t;

  // Arming
  logic                               armed_q;
  logic                               armed_d;
  logic                               disarm;
  logic                               rearm;

  // Descriptor queues, one per op, sharing one depth
  queue_entry_t                       read_queue_q       [ QUEUE_DEPTH];
  queue_entry_t                       write_queue_q      [ QUEUE_DEPTH];
  logic            [     QUEUE_W-1:0] read_head_q;
  logic            [     QUEUE_W-1:0] read_tail_q;
  logic            [       QUEUE_W:0] read_count_q;
  logic            [     QUEUE_W-1:0] write_head_q;
  logic            [     QUEUE_W-1:0] write_tail_q;
  logic            [       QUEUE_W:0] write_count_q;
  logic            [       QUEUE_W:0] total_count;
  logic                               push;
  logic                               push_read;
  logic                               push_write;
  queue_entry_t                       read_head;
  queue_entry_t                       write_head;
  jh_tag_t                            next_tag_q;

  // Gates
  logic                               rd_gate_q;
  logic                               wr_gate_q;
  gate_event_t                        rd;
  gate_event_t                        wr;
  logic            [     READS_W-1:0] reads_in_flight_q;

  // Active sectors
  jh_read_sector_t                    head_sector;
  jh_read_sector_t                    start_sector;
  logic                               start_combine;
  logic                               rd_active_q;
  logic                               rd_split_wait_q;
  logic                               rd_fragment_seen_q;
  jh_read_sector_t                    rd_sector_q;
  jh_pset_t                           rd_pset_q;
  logic                               wr_active_q;
  logic                               wr_split_wait_q;
  logic                               wr_split_q;
  logic                               wr_fragment_seen_q;
  jh_tag_t                            wr_tag_q;
  jh_pset_id_t                        wr_set_q;
  jh_index_t                          wr_split_bit_q;


  // Gate falls and the sets that the abort check reads
  jh_pset_t                           head_set;
  jh_pset_t                           write_set;
  logic                               rd_fall;
  logic                               rd_last_fall;
  logic                               wr_fall;
  logic                               wr_last_fall;
  logic                               wr_first_short;
  logic                               wr_first_cut;
  jh_fmt_status_t                     wr_result;

  // Disarm report
  logic            [        TAGS-1:0] discard;
  logic                               flush_quiet;

  // Set usage
  logic            [        TAGS-1:0] holding_q;
  logic            [        TAGS-1:0] holding_d;
  jh_pset_id_t                        pset_of_tag_q      [        TAGS];

  // Formatter status queue
  jh_fmt_status_t                     status_q           [STATUS_DEPTH];
  logic            [STATUS_PTR_W-1:0] status_head_q;
  logic            [STATUS_PTR_W-1:0] status_tail_q;
  logic            [  STATUS_PTR_W:0] status_count_q;
  jh_fmt_status_t                     read_result;
  logic                               read_held;
  logic                               hold_release;

  // Look at both queue heads
  assign read_head   = read_queue_q[read_head_q];
  assign write_head  = write_queue_q[write_head_q];
  assign total_count = read_count_q + write_count_q;

  // Classify read gate rises
  always_comb begin
    rd.rise = rd_gate_i & ~rd_gate_q;
    rd.second = rd.rise & rd_split_wait_q & ~flush_i;
    rd.error  = rd.rise & ~rd_split_wait_q & armed_q & ~flush_i &
        ((read_count_q == '0) | ~ctrl_i.read_enable | wr_gate_i | servo_gate_i |
         (reads_in_flight_q == READS_FULL));
    rd.take = rd.rise & ~rd_split_wait_q & armed_q & ~flush_i & ~rd.error;
  end

  // Classify write gate rises
  always_comb begin
    wr.rise = wr_gate_i & ~wr_gate_q;
    wr.second = wr.rise & wr_split_wait_q & ~flush_i;
    wr.error  = wr.rise & ~wr_split_wait_q & armed_q & ~flush_i &
        ((write_count_q == '0) | ~ctrl_i.write_enable | rd_gate_i | servo_gate_i);
    wr.take = wr.rise & ~wr_split_wait_q & armed_q & ~flush_i & ~wr.error;
  end

  // Accept a descriptor only while armed, and hand writes on at once
  assign desc_ready_o = rst_ni & armed_q & ~flush_i & (total_count != QUEUE_FULL);
  assign push = desc_valid_i & desc_ready_o;
  assign push_read = push & (desc_i.op == OP_READ);
  assign push_write = push & (desc_i.op == OP_WRITE);
  assign wdesc_valid_o = push_write;
  assign wdesc_o = '{
          tag: next_tag_q,
          lba: desc_i.lba,
          pset: desc_i.pset,
          split: desc_i.split,
          split_bit: desc_i.split_bit
      };

  // Disarm on a soft reset or a gate error, rearm on request
  assign disarm = flush_i | rd.error | wr.error;
  assign rearm = ctrl_i.rearm & ~armed_q & ~flush_i;
  assign rearm_taken_o = rearm;

  always_comb begin
    armed_d = armed_q;
    if (disarm) begin
      armed_d = 1'b0;
    end else if (rearm) begin
      armed_d = 1'b1;
    end
  end

  // Advance the queues and the tag counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b1;
      rd_gate_q     <= 1'b0;
      wr_gate_q     <= 1'b0;
      read_head_q   <= '0;
      read_tail_q   <= '0;
      read_count_q  <= '0;
      write_head_q  <= '0;
      write_tail_q  <= '0;
      write_count_q <= '0;
      next_tag_q    <= '0;
    end else begin
      armed_q   <= armed_d;
      rd_gate_q <= rd_gate_i;
      wr_gate_q <= wr_gate_i;
      if (disarm) begin
        read_head_q   <= '0;
        read_tail_q   <= '0;
        read_count_q  <= '0;
        write_head_q  <= '0;
        write_tail_q  <= '0;
        write_count_q <= '0;
      end else begin
        if (push_read) begin
          read_tail_q <= read_tail_q + 1'b1;
        end
        if (push_write) begin
          write_tail_q <= write_tail_q + 1'b1;
        end
        if (rd.take) begin
          read_head_q <= read_head_q + 1'b1;
        end
        if (wr.take) begin
          write_head_q <= write_head_q + 1'b1;
        end
        read_count_q  <= read_count_q + (QUEUE_W + 1)'(push_read) - (QUEUE_W + 1)'(rd.take);
        write_count_q <= write_count_q + (QUEUE_W + 1)'(push_write) - (QUEUE_W + 1)'(wr.take);
      end
      if (rearm) begin
        next_tag_q <= '0;
      end else if (push) begin
        next_tag_q <= next_tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_read) begin
      read_queue_q[read_tail_q] <= '{tag: next_tag_q, desc: desc_i};
    end
    if (push_write) begin
      write_queue_q[write_tail_q] <= '{tag: next_tag_q, desc: desc_i};
    end
  end

  // Count reads from gate rise to status record
  // Load the count at a flush with the records that the read stream still owes, because each of
  // them lowers the count when it transfers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_in_flight_q <= '0;
    end else if (flush_i) begin
      reads_in_flight_q <= READS_W'(status_owed_i);
    end else begin
      reads_in_flight_q <= reads_in_flight_q + READS_W'(rd.take) -
          READS_W'(status_done_i && (reads_in_flight_q != '0));
    end
  end

  // Follow the read sector through its fragments
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q        <= 1'b0;
      rd_split_wait_q    <= 1'b0;
      rd_fragment_seen_q <= 1'b0;
      rd_sector_q        <= '0;
      rd_pset_q          <= '0;
    end else if (flush_i) begin
      rd_active_q        <= 1'b0;
      rd_split_wait_q    <= 1'b0;
      rd_fragment_seen_q <= 1'b0;
    end else if (rd.take) begin
      rd_active_q        <= 1'b1;
      rd_fragment_seen_q <= 1'b0;
      rd_sector_q        <= start_sector;
      rd_pset_q          <= head_set;
    end else if (rd.second) begin
      rd_active_q        <= 1'b1;
      rd_split_wait_q    <= 1'b0;
      rd_fragment_seen_q <= 1'b1;
    end else if (rd_fall) begin
      rd_active_q     <= 1'b0;
      rd_split_wait_q <= rd_sector_q.split & ~rd_fragment_seen_q;
    end
  end

  // Give the paired descriptor and its set to the units in the clock of the gate rise
  assign head_set = psets_i[read_head.desc.pset];
  assign head_sector = '{
          tag: read_head.tag,
          lba: read_head.desc.lba,
          pset: read_head.desc.pset,
          combine: read_head.desc.combine,
          extended: read_head.desc.extended,
          split: read_head.desc.split,
          split_bit: read_head.desc.split_bit
      };

  // Hand over the combine flag as decided at the gate rise
  always_comb begin
    start_sector = head_sector;
    start_sector.combine = start_combine;
  end

  assign rd_start_o = rd.take;
  assign rd_fragment_o = rd.second;
  assign rd_gate_o = rd_gate_i & (rd_active_q | rd.take | rd.second) & ~flush_i;
  // Give the combine flag from the clock after the gate rise. The join decision compares the
  // queue head's LBA and the set's taps with the held slot's, too deep to reach the scheduler's
  // row in the rise clock.
  always_comb begin
    rd_sector_o = rd.take ? start_sector : rd_sector_q;
    rd_sector_o.combine = rd_sector_q.combine;
  end
  assign rd_pset_o = rd.take ? head_set : rd_pset_q;

  // Follow the write sector through its fragments
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_active_q        <= 1'b0;
      wr_split_wait_q    <= 1'b0;
      wr_split_q         <= 1'b0;
      wr_fragment_seen_q <= 1'b0;
      wr_tag_q           <= '0;
      wr_set_q           <= '0;
      wr_split_bit_q     <= '0;
    end else if (flush_i) begin
      wr_active_q        <= 1'b0;
      wr_split_wait_q    <= 1'b0;
      wr_fragment_seen_q <= 1'b0;
    end else if (wr.take) begin
      wr_active_q        <= 1'b1;
      wr_tag_q           <= write_head.tag;
      wr_set_q           <= write_head.desc.pset;
      wr_split_q         <= write_head.desc.split;
      wr_split_bit_q     <= write_head.desc.split_bit;
      wr_fragment_seen_q <= 1'b0;
    end else if (wr.second) begin
      wr_active_q        <= 1'b1;
      wr_split_wait_q    <= 1'b0;
      wr_fragment_seen_q <= 1'b1;
    end else if (wr_fall) begin
      wr_active_q     <= 1'b0;
      wr_split_wait_q <= wr_split_q & ~wr_fragment_seen_q & ~wr_first_cut;
    end
  end

  // Find gates that fall before the end of their sector
  assign write_set = psets_i[wr.take?write_head.desc.pset : wr_set_q];
  assign rd_fall = ~rd_gate_i & rd_gate_q & rd_active_q;
  assign rd_last_fall = rd_fall & ~(rd_sector_q.split & ~rd_fragment_seen_q) & ~flush_i;
  assign wr_fall = ~wr_gate_i & wr_gate_q & wr_active_q;
  // A first fragment that falls before bit split_bit-1 is written ends its sector there
  assign wr_first_cut = wr_fall & wr_split_q & ~wr_fragment_seen_q & wr_first_short;
  assign wr_last_fall = wr_fall & (~(wr_split_q & ~wr_fragment_seen_q) | wr_first_cut) & ~flush_i;

  jh_recov_abort #(
      .BUILD(BUILD)
  ) u_abort (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_take_i     (rd.take),
      .rd_fragment_i (rd.second),
      .rd_split_i    (head_sector.split),
      .rd_gate_i     (rd_gate_i),
      .rd_last_fall_i(rd_last_fall),
      .flush_i       (flush_i),
      .sync_valid_i  (sync_valid_i),
      .sync_missed_i (sync_missed_i),
      .sync_origin_i (sync_origin_i),
      .rd_start_set_i(head_set),
      .rd_set_i      (rd_pset_q),
      .rd_split_bit_i(rd_sector_q.split_bit),
      .rd_aborted_o  (rd_aborted_o),
      .wr_take_i     (wr.take),
      .wr_fragment_i (wr.second),
      .wr_gate_i     (wr_gate_i),
      .wr_last_fall_i(wr_last_fall),
      .wr_set_i      (write_set),
      .wr_split_bit_i(wr_split_bit_q),
      .wr_start_bit_i(write_head.desc.split_bit),
      .wr_start_tag_i(write_head.tag),
      .wr_tag_i      (wr_tag_q),
      .wr_done_i     (wr_done_i),
      .wr_first_cut_o(wr_first_short),
      .wr_result_o   (wr_result)
  );

  // Empty the write path's queue along with this one on a gate error
  assign wr_start_o = wr.take | wr.second;
  assign wr_fragment_o = wr.second;
  assign wr_discard_o = rd.error | wr.error;
  assign wr_tag_o   = wr.take ? write_head.tag : wr_tag_q;
  assign wr_gate_o  = wr_gate_i & (wr_active_q | wr.take | wr.second) & ~flush_i;

  // Hold a set from write acceptance or read start until the formatter result
  always_comb begin
    holding_d = holding_q;
    if (push_write) begin
      holding_d[next_tag_q] = 1'b1;
    end
    if (rd.take) begin
      holding_d[read_head.tag] = 1'b1;
    end
    if (fmt_status_valid_o) begin
      holding_d[fmt_status_o.tag] = 1'b0;
    end
    if (flush_i) begin
      holding_d = '0;
    end else if (rd.error || wr.error) begin
      holding_d = holding_d & ~discard;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holding_q <= '0;
    end else begin
      holding_q <= holding_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      pset_of_tag_q[next_tag_q] <= desc_i.pset;
    end
  end

  // A sector starting in this clock already holds its set against a commit
  always_comb begin
    for (int unsigned set = 0; set < PSETS; set++) begin
      logic held;
      held = 1'b0;
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        held |= holding_q[tag] && (pset_of_tag_q[tag] == jh_pset_id_t'(set));
      end
      pset_busy_o[set] = held |
          (rd.take && read_head.desc.pset == jh_pset_id_t'(set)) |
          (push_write && desc_i.pset == jh_pset_id_t'(set));
    end
  end

  // Report the tags that a disarm discards
  jh_recov_flush u_flush (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .push_i             (push),
      .push_tag_i         (next_tag_q),
      .rd_take_i          (rd.take),
      .rd_tag_i           (read_head.tag),
      .wr_take_i          (wr.take),
      .wr_tag_i           (write_head.tag),
      .gate_error_i       (rd.error | wr.error),
      .disarm_i           (disarm),
      .armed_i            (armed_q),
      .done_valid_i       (done_valid_i),
      .done_tag_i         (done_i.tag),
      .wr_done_valid_i    (wr_done_valid_i),
      .wr_done_tag_i      (wr_done_i.tag),
      .rd_tvalid_i        (rd_tvalid_i),
      .rd_tready_i        (rd_tready_i),
      .rd_tlast_i         (rd_tlast_i),
      .rd_tuser_i         (rd_tuser_i),
      .discard_o          (discard),
      .flush_range_valid_o(flush_range_valid_o),
      .flush_first_o      (flush_first_o),
      .flush_last_o       (flush_last_o),
      .flush_quiet_o      (flush_quiet)
  );


  // Merge write and read results for the formatter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_head_q  <= '0;
      status_tail_q  <= '0;
      status_count_q <= '0;
    end else begin
      status_count_q <= status_count_q + (STATUS_PTR_W + 1)'(wr_done_valid_i) +
          (STATUS_PTR_W + 1)'(done_valid_i) - (STATUS_PTR_W + 1)'(status_count_q != '0);
      if (status_count_q != '0) begin
        status_head_q <= status_head_q + 1'b1;
      end
      status_tail_q <= status_tail_q + STATUS_PTR_W'(wr_done_valid_i) + STATUS_PTR_W'(done_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_done_valid_i) begin
      status_q[status_tail_q] <= wr_result;
    end
    if (done_valid_i) begin
      status_q[status_tail_q+STATUS_PTR_W'(wr_done_valid_i)] <= read_result;
    end
  end

  assign fmt_status_valid_o = (status_count_q != '0);
  // Give zero outside a result, because the queue words have no reset
  assign fmt_status_o = fmt_status_valid_o ? status_q[status_head_q] : '0;

  // Combine retries into the held slot
  jh_recov_combine u_combine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .psets_i         (psets_i),
      .rd_take_i       (rd.take),
      .rd_fragment_i   (rd.second),
      .rd_tag_i        (head_sector.tag),
      .rd_combine_i    (head_sector.combine),
      .rd_split_i      (head_sector.split),
      .rd_lba_i        (head_sector.lba),
      .rd_target_i     (head_set.target),
      .rd_fir_i        (head_set.fir_init),
      .rd_combine_o    (start_combine),
      .fe_store_i      (fe_store_i),
      .fe_slot_i       (fe_slot_i),
      .sync_valid_i    (sync_valid_i),
      .sync_missed_i   (sync_missed_i),
      .held_valid_i    (held_valid_i),
      .held_slot_i     (held_slot_i),
      .combine_valid_o (combine_valid_o),
      .combine_source_o(combine_source_o),
      .combine_target_o(combine_target_o),
      .combine_done_i  (combine_done_i),
      .release_held_i  (ctrl_i.release_held),
      .hold_release_o  (hold_release),
      .done_valid_i    (done_valid_i),
      .done_tag_i      (done_i.tag),
      .done_code_i     (done_i.code),
      .done_lost_i     (done_i.timing_lost),
      .done_set_i      (pset_of_tag_q[done_i.tag]),
      .done_held_o     (read_held)
  );

  // Release the held slot on request or for a combining read of another sector
  assign release_held_o = ctrl_i.release_held | hold_release;

  // Mark a held read in its formatter result
  always_comb begin
    read_result      = done_i;
    read_result.held = read_held;
  end

  // Report events
  // EV_FLUSHED is raised here only when no packet was open at the pulse. The read stream raises it
  // when it closes an open packet.
  always_comb begin
    events_o                = '0;
    events_o[EV_GATE_ERROR] = rd.error | wr.error;
    events_o[EV_FLUSHED]    = flush_quiet;
  end

  // Queue and status invariants
  `JH_ASSERT(read_queue_no_overflow, clk_i, rst_ni, read_count_q <= QUEUE_FULL)
  `JH_ASSERT(write_queue_no_overflow, clk_i, rst_ni, write_count_q <= QUEUE_FULL)
  `JH_ASSERT(queue_total_bounded, clk_i, rst_ni, total_count <= QUEUE_FULL)
  `JH_ASSERT(read_take_has_entry, clk_i, rst_ni, !(rd.take && read_count_q == '0))
  `JH_ASSERT(write_take_has_entry, clk_i, rst_ni, !(wr.take && write_count_q == '0))
  `JH_ASSERT(status_no_overflow, clk_i, rst_ni, status_count_q <= STATUS_FULL)
  `JH_ASSERT(one_gate_take, clk_i, rst_ni, !(rd.take && wr.take))
  `JH_ASSERT(no_accept_disarmed, clk_i, rst_ni, !(push && !armed_q))

  // Records owed and transferred belong to reads in flight
  `JH_ASSERT(owed_reads_in_flight, clk_i, rst_ni,
             !flush_i || READS_W'(status_owed_i) + READS_W'(status_done_i) <= reads_in_flight_q)
  `JH_ASSERT_NEVER(status_without_read, clk_i, rst_ni,
                   status_done_i && !flush_i && reads_in_flight_q == '0)
  `JH_COVER(flush_records_owed, clk_i, rst_ni, flush_i && status_owed_i != '0)

endmodule
