// Decoder convergence checker

module jh_ldpc_dec_proof
  import jh_pkg::*;
#(
    localparam int unsigned Z  = jh_code_proof_pkg::Z,
    localparam int unsigned MB = jh_code_proof_pkg::MB,
    localparam int unsigned NB = jh_code_proof_pkg::NB,
    localparam int unsigned KB = jh_code_proof_pkg::KB,
    localparam int unsigned DC = jh_code_proof_pkg::DC
) (
    input  logic                          clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          flush_i,
    input  logic        [  2:0]           offset_i,
    input  logic                          cmd_valid_i,
    input  jh_dec_cmd_t                   cmd_i,
    input  logic        [Z-1:0][LS_W-1:0] extrinsic_i,
    input  logic        [Z-1:0][LD_W-1:0] message_sum_i,
    output logic                          done_o,
    output logic                          converged_o
);

  `include "jh_assert.svh"

  localparam int unsigned COL_W = $clog2(NB);
  localparam int unsigned EDGES = jh_ldpc_table_pkg::edge_count(1'b1);
  localparam int unsigned READ_STAGES = 7;
  localparam int unsigned UPDATE_STAGES = 5;
  localparam logic [2:0] PASS_RUN_CODE = 3'd2;

  typedef logic [Z-1:0] block_t;

  jh_pset_t                                  psets             [PSETS];
  // Ports the proof does not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      cmd_ready;
  jh_dec_result_t                            result;
  logic                                      read;
  logic                                      ls_read;
  jh_ctx_t                                   read_context;
  jh_index_t                                 read_column;
  logic           [           1:0]           read_pipe_q;
  logic                                      write;
  jh_index_t                                 write_column;
  logic           [         Z-1:0][LD_W-1:0] write_message_sum;
  logic                                      entry_write;
  jh_entry_t                                 entry;
  jh_index_t                                 entry_index;
  logic           [GROUP_BITS-1:0]           entry_word;
  logic                                      decision_write;
  logic           [     COL_W-1:0]           decision_column;
  block_t                                    decision_bits;
  logic           [        MB-1:0][   Z-1:0] core_syndrome;
  logic           [          15:0]           stalls;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned index = 0; index < PSETS; index++) begin
      psets[index] = '0;
      psets[index].min_sum_offset = offset_i;
    end
  end

  // Answer every buffer read two clocks later, dropping the answers in flight on a flush as
  // the sample buffer does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pipe_q <= '0;
    end else if (flush_i) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[0], read};
    end
  end

  jh_ldpc_core #(
      .PROOF(1'b1),
      .ROWS (Z)
  ) u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .psets_i            (psets),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready),
      .cmd_i              (cmd_i),
      .done_o             (done_o),
      .result_o           (result),
      .read_o             (read),
      .ls_read_o          (ls_read),
      .context_o          (read_context),
      .read_column_o      (read_column),
      .read_valid_i       (read_pipe_q[1]),
      .extrinsic_i        (extrinsic_i),
      .message_sum_i      (message_sum_i),
      .asperity_i         ('0),
      .write_o            (write),
      .write_column_o     (write_column),
      .write_message_sum_o(write_message_sum),
      .entry_write_o      (entry_write),
      .entry_o            (entry),
      .entry_index_o      (entry_index),
      .entry_word_o       (entry_word),
      .decision_write_o   (decision_write),
      .decision_column_o  (decision_column),
      .decision_bits_o    (decision_bits),
      .syndrome_o         (core_syndrome),
      .stalls_o           (stalls)
  );

  assign converged_o = result.converged;

  // Keep a copy of every released decision
  block_t [NB-1:0] released_q;

  always_ff @(posedge clk_i) begin
    if (decision_write) begin
      released_q[decision_column] <= decision_bits;
    end
  end

  // Recompute the syndrome from the code table
  function automatic block_t align(block_t bits, int unsigned shift);
    block_t result_bits;
    for (int unsigned row = 0; row < Z; row++) begin
      result_bits[row] = bits[(row+shift)%Z];
    end
    return result_bits;
  endfunction

  logic [MB-1:0][Z-1:0] syndrome;
  logic                 entry_released;

  always_comb begin
    syndrome = '0;
    for (int unsigned layer = 0; layer < MB; layer++) begin
      for (int unsigned position = 0; position < DC; position++) begin
        if (jh_code_proof_pkg::LAYER_VALID[layer][position]) begin
          syndrome[layer] ^= align(
              released_q[jh_code_proof_pkg::LAYER_COL[layer][position]],
              int'(jh_code_proof_pkg::LAYER_SHIFT[layer][position])
          );
        end
      end
    end
    entry_released = int'(entry_index) < KB &&
        entry_word == GROUP_BITS'(released_q[entry_index[COL_W-1:0]]);
  end

  // Gather the core state that the induction needs. An idle core holds
  // nothing in flight, the edge pointers stay inside the schedule, and no
  // first-touch issue waits for an L_s read, because the proof code has no
  // last touch in the replay that runs beside its first touches.
  logic edges_in_range;
  logic idle_empty;
  logic no_ls_wait;

  // Compare with the code of PASS_RUN, because the slang frontend of the
  // proof flow rejects an enum name taken from inside the pass unit.
  assign no_ls_wait = !(u_core.u_pass.state_q == PASS_RUN_CODE && u_core.u_pass.issue_hold_i);

  always_comb begin
    edges_in_range = int'(u_core.u_pass.issue_edge_q) < EDGES && int'(u_core.update_edge_q) < EDGES;
    idle_empty = u_core.u_pass.busy_q == '0 && !u_core.update_active_q &&
        !u_core.u_result.u_synd.valid_q && !u_core.u_result.u_synd.counting_q &&
        !u_core.u_result.u_synd.chunk_valid_q && !u_core.u_pass.map_pending_q &&
        u_core.u_pass.drain_q == '0;
    for (int unsigned stage = 0; stage < READ_STAGES; stage++) begin
      idle_empty &= !u_core.stage_q[stage].valid;
    end
    for (int unsigned stage = 0; stage < UPDATE_STAGES; stage++) begin
      idle_empty &= !u_core.update_q[stage].valid;
    end
  end

`ifdef FORMAL
  // Hold reset in the first clock
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q && rst_ni) begin
      assert (!(done_o && result.converged) || syndrome == '0);
      assert (!entry_write || entry_released);
      assert (edges_in_range);
      assert (!cmd_ready || idle_empty);
      assert (no_ls_wait);
    end
    if (started_q && rst_ni) begin
      cover (done_o && result.converged);
      cover (done_o && !result.converged);
    end
  end
`endif

  `JH_ASSERT(proof_converged_zero, clk_i, rst_ni, !(done_o && result.converged) || syndrome == '0)
  `JH_ASSERT(proof_entry_released, clk_i, rst_ni, !entry_write || entry_released)
  `JH_ASSERT(proof_edges_in_range, clk_i, rst_ni, edges_in_range)
  `JH_ASSERT(proof_idle_empty, clk_i, rst_ni, !cmd_ready || idle_empty)
  `JH_ASSERT(proof_no_ls_wait, clk_i, rst_ni, no_ls_wait)

endmodule
