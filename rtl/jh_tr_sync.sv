// Sync mark search

module jh_tr_sync
  import jh_pkg::*;
#(
    parameter int unsigned L = 8,
    parameter int unsigned POS_W = 20,
    parameter int unsigned BLOCK_W = 14
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic restart_i,
    // The search reads only the mark fields of the set
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_pset_t pset_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Framing of the fragment in progress
    input logic                    has_secondary_i,
    input logic signed [POS_W-1:0] secondary_offset_i,
    input logic signed [POS_W-1:0] nominal_i,
    input logic                    window_active_i,
    input logic                    ended_i,

    // Early decisions
    input logic         early_valid_i,
    input logic [L-1:0] early_bits_i,

    output logic     sync_valid_o,
    output jh_sync_t sync_o
);

  `include "jh_assert.svh"

  localparam int unsigned COUNT_W = $clog2(MARK_MAX + 1);

  typedef logic signed [POS_W-1:0] pos_t;

  // Mark windows around the nominal origin
  logic [MARK_MAX-1:0] mark_history_q;
  logic [MARK_MAX+L-1:0] recent_stream;
  logic [MARK_MAX-1:0] mark_mask;
  pos_t early_base_q;
  pos_t primary_last;
  pos_t secondary_first;
  pos_t secondary_last;
  pos_t mark_len;
  logic searching_q;
  logic [BLOCK_W-1:0] window_count_q;
  logic [BLOCK_W-1:0] early_count_q;

  assign recent_stream = {early_bits_i, mark_history_q};
  assign mark_len = pos_t'(pset_i.mark_len);
  assign mark_mask = MARK_MAX'((64'd1 << pset_i.mark_len) - 64'd1);
  assign primary_last = nominal_i + (pos_t'(pset_i.search_window) >>> 1);
  assign secondary_first = nominal_i + mark_len + secondary_offset_i
      - (pos_t'(pset_i.search_window) >>> 1);
  assign secondary_last = nominal_i + mark_len + secondary_offset_i
      + (pos_t'(pset_i.search_window) >>> 1);

  logic [L-1:0] primary_hit;
  logic [L-1:0] secondary_hit;
  logic [L-1:0] past_end;

  always_comb begin
    for (int k = 0; k < L; k++) begin
      logic [MARK_MAX-1:0] recent_bits;
      logic [COUNT_W-1:0] primary_errors;
      logic [COUNT_W-1:0] secondary_errors;
      pos_t start;
      for (int j = 0; j < MARK_MAX; j++) begin
        recent_bits[j] = recent_stream[MARK_MAX+k-j];
      end
      primary_errors = COUNT_W'($countones((recent_bits ^ pset_i.mark_primary) & mark_mask));
      secondary_errors = COUNT_W'($countones((recent_bits ^ pset_i.mark_secondary) & mark_mask));
      start = early_base_q + pos_t'(k) - mark_len + pos_t'(1);
      primary_hit[k] = early_valid_i && start >= 0 && start <= primary_last
          && primary_errors <= COUNT_W'(pset_i.mark_tolerance);
      secondary_hit[k] = early_valid_i && has_secondary_i && start >= 0 && start >= secondary_first
          && start <= secondary_last && secondary_errors <= COUNT_W'(pset_i.mark_tolerance);
      past_end[k] = early_valid_i && (has_secondary_i ? start > secondary_last : start > primary_last);
    end
  end

  // Register the hits of one block
  logic s1_valid_q;
  logic [L-1:0] s1_primary_q;
  logic [L-1:0] s1_secondary_q;
  logic s1_missed_q;
  pos_t s1_base_q;
  logic stream_done;

  assign stream_done = ended_i && (early_count_q == window_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_history_q <= '0;
      early_base_q   <= '0;
      window_count_q <= '0;
      early_count_q  <= '0;
      s1_valid_q     <= 1'b0;
      s1_primary_q   <= '0;
      s1_secondary_q <= '0;
      s1_missed_q    <= 1'b0;
      s1_base_q      <= '0;
    end else if (restart_i) begin
      mark_history_q <= '0;
      early_base_q   <= '0;
      window_count_q <= '0;
      early_count_q  <= '0;
      s1_valid_q     <= 1'b0;
      s1_primary_q   <= '0;
      s1_secondary_q <= '0;
      s1_missed_q    <= 1'b0;
      s1_base_q      <= '0;
    end else begin
      if (window_active_i) begin
        window_count_q <= window_count_q + 1'b1;
      end
      if (early_valid_i) begin
        mark_history_q <= recent_stream[MARK_MAX+L-1-:MARK_MAX];
        early_base_q   <= early_base_q + pos_t'(L);
        early_count_q  <= early_count_q + 1'b1;
      end
      s1_valid_q     <= searching_q & (early_valid_i | stream_done);
      s1_primary_q   <= primary_hit;
      s1_secondary_q <= secondary_hit;
      s1_missed_q    <= (|past_end) | (stream_done & ~early_valid_i);
      s1_base_q      <= early_base_q;
    end
  end

  // Report the first hit in stream order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searching_q  <= 1'b0;
      sync_valid_o <= 1'b0;
      sync_o       <= '0;
    end else if (restart_i) begin
      searching_q  <= ~flush_i;
      sync_valid_o <= 1'b0;
      sync_o       <= '0;
    end else begin
      logic found;
      jh_sync_t result;
      found  = 1'b0;
      result = '0;
      for (int k = 0; k < L; k++) begin
        pos_t start;
        start = s1_base_q + pos_t'(k) - mark_len + pos_t'(1);
        if (!found && s1_primary_q[k]) begin
          found                = 1'b1;
          result.found_primary = 1'b1;
          result.origin        = INDEX_W'(start + mark_len);
        end else if (!found && s1_secondary_q[k]) begin
          found                  = 1'b1;
          result.found_secondary = 1'b1;
          result.origin          = INDEX_W'(start - secondary_offset_i);
        end
      end
      if (!found && s1_missed_q) begin
        found         = 1'b1;
        result.missed = 1'b1;
      end
      sync_valid_o <= s1_valid_q & searching_q & found;
      if (s1_valid_q && searching_q && found) begin
        sync_o      <= result;
        searching_q <= 1'b0;
      end
    end
  end

  // One result a fragment
  `JH_ASSERT(tr_one_result_a, clk_i, rst_ni, sync_valid_o |-> $onehot({sync_o.found_primary,
                                                                       sync_o.found_secondary,
                                                                       sync_o.missed}))

endmodule
