// Re-read combining control

module jh_recov_combine
  import jh_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i[PSETS],

    // Read starts, from the gate pairing
    input  logic                                 rd_take_i,
    input  logic                                 rd_fragment_i,
    input  jh_tag_t                              rd_tag_i,
    input  logic                                 rd_combine_i,
    input  logic                                 rd_split_i,
    input  logic [LBA_W-1:0]                     rd_lba_i,
    input  logic [TARGET_TAPS-1:0][TARGET_W-1:0] rd_target_i,
    input  logic [   FIR_TAPS-1:0][FIR_COEF_W-1:0] rd_fir_i,
    output logic                                 rd_combine_o,

    // Slot and data origin of the read in progress
    input logic     fe_store_i,
    input jh_slot_t fe_slot_i,
    input logic     sync_valid_i,
    input logic     sync_missed_i,

    // Held slot
    input  logic     held_valid_i,
    input  jh_slot_t held_slot_i,
    output logic     combine_valid_o,
    output jh_slot_t combine_source_o,
    output jh_slot_t combine_target_o,
    input  logic     combine_done_i,
    input  logic     release_held_i,
    output logic     hold_release_o,

    // Read results in tag order
    input  logic        done_valid_i,
    input  jh_tag_t     done_tag_i,
    input  jh_code_e    done_code_i,
    input  logic        done_lost_i,
    input  jh_pset_id_t done_set_i,
    output logic        done_held_o
);

  `include "jh_assert.svh"

  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned HOLD_READS_W = $clog2(READ_COUNT_MAX);
  localparam logic [HOLD_READS_W-1:0] READS_LAST = HOLD_READS_W'(READ_COUNT_MAX - 1);

  typedef logic [TARGET_TAPS-1:0][TARGET_W-1:0] target_t;
  typedef logic [FIR_TAPS-1:0][FIR_COEF_W-1:0] fir_t;

  typedef enum logic [2:0] {
    RETRY_IDLE,
    RETRY_SLOT,
    RETRY_ORIGIN,
    RETRY_MERGE,
    RETRY_DECODE
  } retry_state_e;

  // Reads by tag, from gate rise to formatter result
  logic         [        TAGS-1:0] combine_q;
  logic         [        TAGS-1:0] stored_q;
  jh_slot_t                        slot_q             [TAGS];
  logic                            take_pending_q;
  jh_tag_t                         take_tag_q;
  logic         [     LBA_W-1:0]   take_lba_q;
  logic         [     LBA_W-1:0]   slot_lba_q         [SLOTS];
  jh_tag_t                         slot_tag_q         [SLOTS];
  logic                            done_read;
  logic                            done_owns_held;

  // Held slot as seen by this unit
  logic                             hold_known_q;
  logic         [HOLD_READS_W-1:0]  hold_reads_q;
  target_t                          hold_target_q;
  fir_t                             hold_fir_q;
  logic         [     LBA_W-1:0]    hold_lba_q;
  logic                             hold_met;
  logic                             other_sector;
  logic                             hold_release_q;

  // The one combining retry in flight
  retry_state_e                     retry_state_q;
  retry_state_e                     retry_state_d;
  jh_tag_t                          retry_tag_q;
  logic                             retry_split_q;
  logic                             retry_fragment_q;
  logic                             retry_found_q;
  logic                             retry_check_q;
  logic                             retry_storing;
  logic                             retry_merged_q;
  logic                             retry_dropped_q;
  logic                             retry_reported_q;
  logic                             retry_released_q;
  jh_slot_t                         retry_source_q;
  jh_slot_t                         retry_target_q;
  logic                             merge;
  logic                             done_retry;
  logic                             merge_finished;
  logic                             merge_dropped;
  logic                             hold_ends;

  // Decide at the gate rise whether the read joins the held slot or releases it
  assign hold_met = rd_combine_i && hold_known_q && held_valid_i && retry_state_q == RETRY_IDLE;
  assign other_sector = hold_met && rd_lba_i != hold_lba_q;
  assign merge = hold_met && rd_lba_i == hold_lba_q && hold_reads_q != READS_LAST &&
      rd_target_i == hold_target_q && rd_fir_i == hold_fir_q;

  // A combining read that meets a held slot it cannot join is decoded alone
  assign rd_combine_o = rd_combine_i && (merge || other_sector || !(hold_known_q && held_valid_i));

  // Release the held slot for a combining read of another sector, by the path of RELEASE_HELD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_release_q <= 1'b0;
    end else begin
      hold_release_q <= rd_take_i && other_sector && !flush_i;
    end
  end

  assign hold_release_o = hold_release_q;

  // Record each read's flag and slot, the slot one clock after the gate rise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_pending_q <= 1'b0;
      take_tag_q     <= '0;
      take_lba_q     <= '0;
    end else begin
      take_pending_q <= rd_take_i && !flush_i;
      if (rd_take_i) begin
        take_tag_q <= rd_tag_i;
        take_lba_q <= rd_lba_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take_i) begin
      combine_q[rd_tag_i] <= rd_combine_o;
      stored_q[rd_tag_i]  <= 1'b0;
    end
    if (take_pending_q && fe_store_i) begin
      stored_q[take_tag_q]  <= 1'b1;
      slot_q[take_tag_q]    <= fe_slot_i;
      slot_lba_q[fe_slot_i] <= take_lba_q;
      slot_tag_q[fe_slot_i] <= take_tag_q;
    end
  end

  // Flag a failed combining read that owns the held slot in its formatter result
  // A read that lost lock is never held, and a merged retry is not either once the slot it
  // joined has been released, because a later sector can hold a slot of the same number.
  // A read that arrives clean gives its slot back before its result, and a read that was not
  // merged owns the held slot only while it is the last read stored there.
  assign done_read  = done_valid_i && done_code_i != SC_FLUSHED;
  assign done_retry = retry_state_q != RETRY_IDLE && done_tag_i == retry_tag_q;
  assign done_owns_held = (done_retry && retry_merged_q) ||
      slot_tag_q[held_slot_i] == done_tag_i;

  always_comb begin
    jh_slot_t decode_slot;
    decode_slot = (done_retry && retry_merged_q) ? retry_target_q : slot_q[done_tag_i];
    done_held_o = done_read && (done_code_i == SC_FAILED || done_code_i == SC_MEM_ERROR) &&
        combine_q[done_tag_i] &&
        stored_q[done_tag_i] && held_valid_i && held_slot_i == decode_slot && done_owns_held &&
        !done_lost_i &&
        !(done_retry && retry_merged_q && (hold_reads_q == READS_LAST || retry_released_q));
  end

  // Step the retry from gate rise through merge to its result
  // A release before combine_done_i leaves the retry to be decoded alone, as the scheduler frees
  // the held slot at the done or ignores a request that rises after the release.
  assign merge_finished = retry_state_q == RETRY_MERGE && combine_done_i && !retry_dropped_q;
  assign merge_dropped  = retry_state_q == RETRY_MERGE && !combine_done_i &&
      (release_held_i || !held_valid_i);

  always_comb begin
    retry_state_d = retry_state_q;
    unique case (retry_state_q)
      RETRY_IDLE: begin
        if (rd_take_i && merge) begin
          retry_state_d = RETRY_SLOT;
        end
      end
      RETRY_SLOT: begin
        retry_state_d = fe_store_i ? RETRY_ORIGIN : RETRY_DECODE;
      end
      // A split retry waits through the servo wedge for the result of its second fragment, and
      // it merges when either fragment found a mark
      RETRY_ORIGIN: begin
        if (done_read && done_retry) begin
          retry_state_d = RETRY_IDLE;
        end else if (rd_take_i || !held_valid_i) begin
          retry_state_d = RETRY_DECODE;
        end else if (sync_valid_i && (!retry_split_q || retry_fragment_q)) begin
          retry_state_d = (sync_missed_i && !retry_found_q) ? RETRY_DECODE : RETRY_MERGE;
        end
      end
      // An aborted retry can give its result before its merge is done, because the merge still
      // walks the rest of the held frame, so the retry ends here if its result has been seen.
      // A second fragment that missed its mark may have opened no window, and the scheduler then
      // closes the sector at that result, so the request is raised only while the store goes on.
      RETRY_MERGE: begin
        if (retry_check_q && !retry_storing) begin
          retry_state_d = RETRY_DECODE;
        end else if (combine_done_i || !held_valid_i) begin
          retry_state_d = (retry_reported_q || (done_read && done_retry)) ? RETRY_IDLE :
              RETRY_DECODE;
        end
      end
      RETRY_DECODE: begin
        if (done_read && done_retry) begin
          retry_state_d = RETRY_IDLE;
        end
      end
      default: retry_state_d = RETRY_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_state_q    <= RETRY_IDLE;
      retry_tag_q      <= '0;
      retry_split_q    <= 1'b0;
      retry_fragment_q <= 1'b0;
      retry_found_q    <= 1'b0;
      retry_check_q    <= 1'b0;
      retry_merged_q   <= 1'b0;
      retry_dropped_q  <= 1'b0;
      retry_reported_q <= 1'b0;
      retry_released_q <= 1'b0;
      retry_source_q   <= '0;
      retry_target_q   <= '0;
    end else if (flush_i) begin
      retry_state_q    <= RETRY_IDLE;
      retry_fragment_q <= 1'b0;
      retry_found_q    <= 1'b0;
      retry_check_q    <= 1'b0;
    end else begin
      retry_state_q <= retry_state_d;
      if (retry_state_q == RETRY_IDLE && rd_take_i && merge) begin
        retry_tag_q      <= rd_tag_i;
        retry_split_q    <= rd_split_i;
        retry_fragment_q <= 1'b0;
        retry_found_q    <= 1'b0;
        retry_check_q    <= 1'b0;
        retry_merged_q   <= 1'b0;
        retry_dropped_q  <= 1'b0;
        retry_reported_q <= 1'b0;
        retry_released_q <= 1'b0;
        retry_target_q   <= held_slot_i;
      end
      if (retry_state_q == RETRY_SLOT) begin
        retry_source_q <= fe_slot_i;
      end
      if (rd_fragment_i) begin
        retry_fragment_q <= 1'b1;
      end

      // Note a first fragment that found its mark, and check the store of a missed second one
      if (retry_state_q == RETRY_ORIGIN && sync_valid_i && !sync_missed_i) begin
        retry_found_q <= 1'b1;
      end
      if (retry_state_q == RETRY_ORIGIN && retry_state_d == RETRY_MERGE) begin
        retry_check_q <= sync_missed_i;
      end
      if (combine_valid_o) begin
        retry_check_q <= 1'b0;
      end
      if (merge_finished) begin
        retry_merged_q <= 1'b1;
      end
      if (merge_dropped) begin
        retry_dropped_q <= 1'b1;
      end
      if (done_read && done_retry) begin
        retry_reported_q <= 1'b1;
      end
      if (retry_state_q != RETRY_IDLE && retry_merged_q && !held_valid_i) begin
        retry_released_q <= 1'b1;
      end
    end
  end

  // Withhold the request while no slot is held, because the scheduler asserts a held slot at its rise
  assign retry_storing    = fe_store_i && fe_slot_i == retry_source_q;
  assign combine_valid_o  = retry_state_q == RETRY_MERGE && held_valid_i &&
      !(retry_check_q && !retry_storing);
  assign combine_source_o = retry_source_q;
  assign combine_target_o = retry_target_q;

  // Follow the held slot, counting its reads up to four
  assign hold_ends = done_read && done_retry && retry_merged_q &&
      (done_code_i == SC_OK || hold_reads_q == READS_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_known_q  <= 1'b0;
      hold_reads_q  <= '0;
    end else if (flush_i || !held_valid_i || hold_ends) begin
      hold_known_q <= 1'b0;
      hold_reads_q <= '0;
    end else begin
      if (done_held_o) begin
        hold_known_q <= 1'b1;
        if (!(done_retry && retry_merged_q)) begin
          hold_reads_q <= '0;
        end
      end
      if (merge_finished && hold_reads_q != READS_LAST) begin
        hold_reads_q <= hold_reads_q + 1'b1;
      end
    end
  end

  // Keep the held read's sector and equalizer values, as its set can be committed again after
  // its result
  always_ff @(posedge clk_i) begin
    if (done_held_o && !(done_retry && retry_merged_q)) begin
      hold_target_q <= psets_i[done_set_i].target;
      hold_fir_q    <= psets_i[done_set_i].fir_init;
      hold_lba_q    <= slot_lba_q[held_slot_i];
    end
  end

  // Combining invariants
  `JH_ASSERT(merge_held_until_done, clk_i, rst_ni,
             combine_valid_o && !combine_done_i |=> !held_valid_i || combine_valid_o &&
             $stable(combine_source_o) && $stable(combine_target_o))
  `JH_ASSERT(done_only_in_merge, clk_i, rst_ni, combine_done_i |-> combine_valid_o)
  `JH_ASSERT(merge_into_other_slot, clk_i, rst_ni,
             combine_valid_o |-> combine_source_o != combine_target_o)
  `JH_ASSERT(release_outside_merge, clk_i, rst_ni, hold_release_o |-> !combine_valid_o)

  // Combining cases
  `JH_COVER(aborted_retry_merged, clk_i, rst_ni,
            done_read && done_retry && done_code_i == SC_ABORTED &&
            (retry_merged_q || retry_state_q == RETRY_MERGE))
  `JH_COVER(release_during_merge, clk_i, rst_ni,
            retry_state_q == RETRY_MERGE && release_held_i && !combine_done_i)
  `JH_COVER(fourth_read_merged, clk_i, rst_ni,
            merge_finished && hold_reads_q == READS_LAST - 1'b1)
  `JH_COVER(retry_cannot_join, clk_i, rst_ni,
            rd_take_i && hold_met && rd_lba_i == hold_lba_q && hold_reads_q != READS_LAST &&
            (rd_target_i != hold_target_q || rd_fir_i != hold_fir_q))
  `JH_COVER(other_sector_releases, clk_i, rst_ni, rd_take_i && other_sector)
  `JH_COVER(merged_retry_released, clk_i, rst_ni,
            done_read && done_retry && retry_merged_q && retry_released_q && held_valid_i &&
            held_slot_i == retry_target_q)
  `JH_COVER(freed_slot_held_by_later_read, clk_i, rst_ni,
            done_read && done_code_i == SC_FAILED && combine_q[done_tag_i] &&
            stored_q[done_tag_i] && held_valid_i && held_slot_i == slot_q[done_tag_i] &&
            !done_owns_held)

endmodule
