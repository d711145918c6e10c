// Layered min-sum decoder core

module jh_ldpc_core
  import jh_pkg::*;
  import jh_ldpc_table_pkg::*;
#(
    parameter bit PROOF = 1'b0,
    parameter int unsigned ROWS = 256,
    localparam int unsigned Z = code_z(PROOF),
    localparam int unsigned NB = code_nb(PROOF),
    localparam int unsigned MB = code_mb(PROOF),
    localparam int unsigned COL_W = (NB > 1) ? $clog2(NB) : 1,
    localparam int unsigned UNSAT_W = 11,
    localparam int unsigned STALL_W = 16
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input jh_pset_t psets_i[PSETS],

    // Pass command
    input  logic           cmd_valid_i,
    output logic           cmd_ready_o,
    input  jh_dec_cmd_t    cmd_i,
    output logic           done_o,
    output jh_dec_result_t result_o,

    // LLR contexts
    output logic                           read_o,
    output logic                           ls_read_o,
    output jh_ctx_t                        context_o,
    output jh_index_t                      read_column_o,
    input  logic                           read_valid_i,
    input  logic      [ROWS-1:0][LS_W-1:0] extrinsic_i,
    input  logic      [ROWS-1:0][LD_W-1:0] message_sum_i,
    input  logic      [ROWS-1:0]           asperity_i,
    output logic                           write_o,
    output jh_index_t                      write_column_o,
    output logic      [ROWS-1:0][LD_W-1:0] write_message_sum_o,

    // Decision entry, one info column or two map words a clock
    output logic                       entry_write_o,
    output jh_entry_t                  entry_o,
    output jh_index_t                  entry_index_o,
    output logic      [GROUP_BITS-1:0] entry_word_o,

    // Observation
    output logic                      decision_write_o,
    output logic [  COL_W-1:0]        decision_column_o,
    output logic [      Z-1:0]        decision_bits_o,
    output logic [     MB-1:0][Z-1:0] syndrome_o,
    output logic [STALL_W-1:0]        stalls_o
);

  `include "jh_assert.svh"

  // Sizes
  localparam int unsigned DC = code_dc(PROOF);
  localparam int unsigned EDGES = edge_count(PROOF);
  localparam int unsigned HALVES = Z / ROWS;
  localparam int unsigned HALF_W = (HALVES > 1) ? $clog2(HALVES) : 1;
  localparam int unsigned EDGE_W = $clog2(EDGES + 1);
  localparam int unsigned LAYER_W = (MB > 1) ? $clog2(MB) : 1;
  localparam int unsigned POS_W = (DC > 1) ? $clog2(DC) : 1;
  localparam int unsigned SHIFT_W = $clog2(Z);
  localparam int unsigned MAG_W = MSG_W - 1;
  localparam int unsigned LAYER_SLOTS = DC + 1;
  localparam int unsigned LAYER_SLOT_W = $clog2(LAYER_SLOTS);
  localparam int unsigned PIPE = HALVES + 6;
  localparam int unsigned PIPE2 = 5;

  // Stages of the read pipeline, counted from the clock after the issue
  localparam int unsigned ST_RAM = HALVES - 1;
  localparam int unsigned ST_FORM = HALVES + 1;
  localparam int unsigned ST_ROTATE = HALVES + 2;
  localparam int unsigned ST_OLD = HALVES + 3;
  localparam int unsigned ST_SUBTRACT = HALVES + 4;
  localparam int unsigned ST_CHECK = HALVES + 5;

  // Stages of the update pipeline, counted from the clock after the FIFO read
  localparam int unsigned ST2_ADD = 0;
  localparam int unsigned ST2_ROTATE = 1;
  localparam int unsigned ST2_STORE = 3;
  localparam int unsigned ST2_WRITE = 4;

  typedef struct packed {
    logic [LAYER_W-1:0]      layer;
    logic [POS_W-1:0]        entry;
    logic [COL_W-1:0]        column;
    logic [SHIFT_W-1:0]      shift;
    logic [LAYER_SLOT_W-1:0] slot;
    logic                    first;
    logic                    last;
    logic                    layer_start;
    logic                    layer_end;
  } edge_t;

  typedef edge_t [EDGES-1:0] edge_table_t;
  typedef logic [MB-1:0][EDGE_W-1:0] layer_table_t;

  typedef struct packed {
    logic              valid;
    logic [EDGE_W-1:0] index;
    edge_t             info;
  } stage_t;

  typedef logic [Z-1:0][POST_W-1:0] column_word_t;

  // Flatten the schedule into one list of valid edges
  function automatic edge_table_t edge_table();
    edge_table_t table_bits;
    int unsigned edge_index;
    edge_index = 0;
    for (int unsigned layer = 0; layer < MB; layer++) begin
      int unsigned layer_edges;
      int unsigned seen;
      layer_edges = 0;
      for (int unsigned entry = 0; entry < DC; entry++) begin
        if (layer_valid(PROOF, layer, entry)) begin
          layer_edges++;
        end
      end
      seen = 0;
      for (int unsigned entry = 0; entry < DC; entry++) begin
        if (layer_valid(PROOF, layer, entry)) begin
          table_bits[edge_index].layer = LAYER_W'(layer);
          table_bits[edge_index].entry = POS_W'(entry);
          table_bits[edge_index].column = COL_W'(layer_col(PROOF, layer, entry));
          table_bits[edge_index].shift = SHIFT_W'(layer_shift(PROOF, layer, entry));
          table_bits[edge_index].slot = LAYER_SLOT_W'(edge_index % LAYER_SLOTS);
          table_bits[edge_index].first = layer_first(PROOF, layer, entry);
          table_bits[edge_index].last = layer_last(PROOF, layer, entry);
          table_bits[edge_index].layer_start = (seen == 0);
          table_bits[edge_index].layer_end = (seen == layer_edges - 1);
          seen++;
          edge_index++;
        end
      end
    end
    return table_bits;
  endfunction

  function automatic layer_table_t layer_start_table();
    layer_table_t table_bits;
    int unsigned  edge_index;
    edge_index = 0;
    for (int unsigned layer = 0; layer < MB; layer++) begin
      table_bits[layer] = EDGE_W'(edge_index);
      for (int unsigned entry = 0; entry < DC; entry++) begin
        if (layer_valid(PROOF, layer, entry)) begin
          edge_index++;
        end
      end
    end
    return table_bits;
  endfunction

  localparam edge_table_t EDGE = edge_table();
  localparam layer_table_t LAYER_START = layer_start_table();



  // Pass control
  jh_ctx_t                            pass_context;
  jh_entry_t                          pass_entry;
  logic                               first_pass;
  logic             [            2:0] pass_offset;
  logic             [            3:0] stall_limit;
  logic             [RS_PARITY_W-1:0] pass_parity;
  jh_erase_policy_e                   pass_policy;
  logic             [RS_PARITY_W-1:0] pass_cap;
  logic                               pass_load;
  logic             [     EDGE_W-1:0] issue_edge;
  logic             [     HALF_W-1:0] issue_half;
  edge_t                              issue_info;
  logic                               issue;
  logic                               issue_step;
  logic                               accept;
  logic                               store;
  logic             [      COL_W-1:0] store_column;
  logic                               store_ahead;
  logic             [      COL_W-1:0] store_column_ahead;
  logic                               drain_event;
  logic                               count_start;
  logic                               count_done;
  logic                               count_converged;
  logic             [    UNSAT_W-1:0] count_unsatisfied;
  logic                               stall_hit;
  logic                               map_done;
  logic                               ls_busy;
  jh_index_t                          first_column;

  assign issue_info = EDGE[issue_edge];

  jh_ldpc_pass #(
      .EDGES  (EDGES),
      .HALVES (HALVES),
      .COLUMNS(NB),
      .UNSAT_W(UNSAT_W),
      .STALL_W(STALL_W)
  ) u_pass (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .psets_i            (psets_i),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready_o),
      .cmd_i              (cmd_i),
      .accept_o           (accept),
      .done_o             (done_o),
      .result_o           (result_o),
      .context_o          (pass_context),
      .entry_o            (pass_entry),
      .first_pass_o       (first_pass),
      .offset_o           (pass_offset),
      .stall_limit_o      (stall_limit),
      .parity_o           (pass_parity),
      .policy_o           (pass_policy),
      .cap_o              (pass_cap),
      .issue_first_i      (issue_info.first),
      .issue_column_i     (issue_info.column),
      .issue_hold_i       (issue_info.first && ls_busy),
      .load_o             (pass_load),
      .issue_edge_o       (issue_edge),
      .issue_half_o       (issue_half),
      .issue_step_o       (issue_step),
      .issue_o            (issue),
      .store_i            (store),
      .store_column_i     (store_column),
      .store_ahead_i      (store_ahead),
      .store_column_ahead_i(store_column_ahead),
      .drain_event_i      (drain_event),
      .count_start_o      (count_start),
      .count_done_i       (count_done),
      .count_converged_i  (count_converged),
      .count_unsatisfied_i(count_unsatisfied),
      .stall_i            (stall_hit),
      .map_done_i         (map_done),
      .stalls_o           (stalls_o)
  );

  // Read the buffer at a column's first touch
  assign read_o = issue_step && issue_info.first && !flush_i;
  assign context_o = pass_context;
  assign first_column = jh_index_t'(int'(issue_info.column) * HALVES + int'(issue_half));

  // Carry each edge down the read pipeline
  stage_t [PIPE-1:0] stage_q;
  stage_t            stage_in;

  always_comb begin
    stage_in.valid = issue && !flush_i;
    stage_in.index = issue_edge;
    stage_in.info  = issue_info;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (flush_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[PIPE-2:0], stage_in};
    end
  end

  // Posterior store and message store
  logic                     post_read;
  column_word_t             post_read_data;
  logic                     post_write;
  logic         [COL_W-1:0] post_write_column;
  column_word_t             post_write_data;

  assign post_read = stage_q[ST_RAM].valid && !stage_q[ST_RAM].info.first;

  jh_ram_1r1w #(
      .WORDS(NB),
      .WIDTH(Z * POST_W)
  ) u_post (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_i         (post_read),
      .read_address_i (stage_q[ST_RAM].info.column),
      .read_data_o    (post_read_data),
      .write_i        (post_write),
      .write_address_i(post_write_column),
      .write_data_i   (post_write_data)
  );

  logic                                     read_ahead;
  logic    [LAYER_W-1:0]                    read_layer_ahead;
  jh_ctx_t                                  context_ahead;
  logic                                     write_ahead;
  logic    [      Z-1:0][        MSG_W-1:0] old_message_q;
  logic                                     record_write;
  logic    [      Z-1:0][2*MAG_W+POS_W-1:0] record_write_data;
  logic                                     sign_write;
  logic    [      Z-1:0]                    sign_write_data;
  stage_t  [  PIPE2-1:0]                    update_q;

  jh_ldpc_msg #(
      .LANES   (Z),
      .LAYERS  (MB),
      .ENTRIES (DC),
      .EXPAND_DELAY(ST_OLD - ST_RAM - 1)
  ) u_msg (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .context_i          (pass_context),
      .record_write_i     (record_write),
      .record_i           (record_write_data),
      .ahead_context_i    (context_ahead),
      .ahead_read_i       (read_ahead),
      .ahead_read_layer_i (read_layer_ahead),
      .ahead_write_i      (write_ahead),
      .ahead_write_layer_i(stage_q[ST_CHECK].info.layer),
      .sign_read_i        (stage_q[ST_RAM].valid),
      .sign_read_layer_i  (stage_q[ST_RAM].info.layer),
      .sign_read_entry_i  (stage_q[ST_RAM].info.entry),
      .sign_write_i       (sign_write),
      .sign_write_layer_i (update_q[ST2_ADD].info.layer),
      .sign_write_entry_i (update_q[ST2_ADD].info.entry),
      .sign_i             (sign_write_data),
      .expand_zero_i      (first_pass),
      .expand_bank_i      (stage_q[ST_OLD].info.layer[0]),
      .expand_entry_i     (stage_q[ST_OLD].info.entry),
      .old_message_o      (old_message_q)
  );

  // Read the next layer's record while this layer runs. Decide it a clock
  // ahead, because the record RAM takes its address from registers.
  always_comb begin
    read_ahead = 1'b0;
    read_layer_ahead = '0;
    if (accept) begin
      read_ahead = 1'b1;
    end else if (!flush_i && stage_q[ST_ROTATE-1].valid && stage_q[ST_ROTATE-1].info.layer_start &&
                 stage_q[ST_ROTATE-1].info.layer != LAYER_W'(MB - 1)) begin
      read_ahead = 1'b1;
      read_layer_ahead = stage_q[ST_ROTATE-1].info.layer + 1'b1;
    end
  end

  // Form the column at its first touch or take it from the store
  column_word_t form_q;

  jh_ldpc_form #(
      .LANES  (Z),
      .ROWS   (ROWS),
      .COLUMNS(NB),
      .KB     (code_kb(PROOF))
  ) u_form (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .load_i        (pass_load),
      .parity_i      (pass_parity),
      .read_i        (read_o),
      .read_half_i   (issue_half),
      .read_valid_i  (read_valid_i),
      .extrinsic_i   (extrinsic_i),
      .message_sum_i (message_sum_i),
      .post_i        (post_read_data),
      .column_ahead_i(stage_q[ST_FORM-1].info.column),
      .first_touch_i (stage_q[ST_FORM].info.first),
      .first_pass_i  (first_pass),
      .form_o        (form_q)
  );

  // Align the column to the check rows
  column_word_t aligned;

  jh_ldpc_rotate #(
      .LANES(Z),
      .WIDTH(POST_W)
  ) u_rotate_in (
      .clk_i  (clk_i),
      .shift_i(stage_q[ST_ROTATE].info.shift),
      .data_i (form_q),
      .data_o (aligned)
  );

  // Subtract the old message and find both minima of every check row
  logic                      record_valid;
  logic                      fifo_read;
  edge_t                     fifo_read_info;
  logic         [EDGE_W-1:0] fifo_read_index;
  column_word_t              updated_q;

  jh_ldpc_check #(
      .LANES  (Z),
      .ENTRIES(DC),
      .SLOTS  (LAYER_SLOTS)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .offset_i      (pass_offset),
      .aligned_i     (aligned),
      .old_message_i (old_message_q),
      .write_i       (stage_q[ST_SUBTRACT].valid),
      .write_slot_i  (stage_q[ST_SUBTRACT].info.slot),
      .check_valid_i (stage_q[ST_CHECK].valid),
      .check_first_i (stage_q[ST_CHECK].info.layer_start),
      .check_last_i  (stage_q[ST_CHECK].info.layer_end),
      .check_entry_i (stage_q[ST_CHECK].info.entry),
      .read_i        (fifo_read),
      .read_slot_i   (fifo_read_info.slot),
      .add_entry_i   (update_q[ST2_ADD].info.entry),
      .record_valid_o(record_valid),
      .record_o      (record_write_data),
      .sign_o        (sign_write_data),
      .updated_o     (updated_q)
  );

  // Store the finished record
  assign context_ahead = accept ? cmd_i.llr_context : pass_context;
  assign write_ahead   = stage_q[ST_CHECK].valid && stage_q[ST_CHECK].info.layer_end && !flush_i;
  assign record_write  = record_valid;

  // Replay the layer once its check nodes are done
  logic              update_active_q;
  logic [EDGE_W-1:0] update_edge_q;
  logic [HALF_W-1:0] update_half_q;
  logic              update_start;

  assign update_start = stage_q[ST_CHECK].valid && stage_q[ST_CHECK].info.layer_end;

  always_comb begin
    fifo_read = 1'b0;
    fifo_read_index = update_edge_q;
    if (update_start) begin
      fifo_read = 1'b1;
      fifo_read_index = LAYER_START[stage_q[ST_CHECK].info.layer];
    end else if (update_active_q && update_half_q == '0) begin
      fifo_read = 1'b1;
    end
    fifo_read_info = EDGE[fifo_read_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_active_q <= 1'b0;
      update_edge_q   <= '0;
      update_half_q   <= '0;
    end else if (flush_i) begin
      update_active_q <= 1'b0;
      update_edge_q   <= '0;
      update_half_q   <= '0;
    end else begin
      if (fifo_read) begin
        update_active_q <= !fifo_read_info.layer_end;
        update_edge_q   <= fifo_read_info.layer_end ? '0 : fifo_read_index + 1'b1;
      end
      if (fifo_read || update_half_q != '0) begin
        update_half_q <= (update_half_q == HALF_W'(HALVES - 1)) ? '0 : update_half_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
    end else if (flush_i) begin
      update_q <= '0;
    end else begin
      update_q <= {update_q[PIPE2-2:0], stage_t'{fifo_read, fifo_read_index, fifo_read_info}};
    end
  end

  assign sign_write = update_q[ST2_ADD].valid;

  // Read L_s again at the last touch, one half a clock, so that the last half
  // arrives at the store stage. The buffer has one L_s port per context, so a
  // first-touch read that would meet one of these reads waits and counts as a
  // stall.
  localparam int unsigned LS_STAGE = ST2_STORE - 2 - (HALVES - 1);

  if (HALVES > 2) begin : g_halves_check
    $error("the L_s read of a last touch fits one or two halves a column");
  end

  logic [HALVES-1:0]           ls_want;
  logic                        ls_read;
  logic [ COL_W-1:0]           ls_column;
  logic [HALF_W-1:0]           ls_half;
  logic [     Z-1:0][LS_W-1:0] last_extrinsic;

  always_comb begin
    ls_read   = 1'b0;
    ls_column = '0;
    ls_half   = '0;
    for (int unsigned half = 0; half < HALVES; half++) begin
      ls_want[half] = update_q[LS_STAGE+half].valid && update_q[LS_STAGE+half].info.last;
      if (ls_want[half]) begin
        ls_read   = 1'b1;
        ls_column = update_q[LS_STAGE+half].info.column;
        ls_half   = HALF_W'(half);
      end
    end
  end

  assign ls_read_o = ls_read && !flush_i;
  assign read_column_o = ls_read ? jh_index_t'(int'(ls_column) * HALVES + int'(ls_half)) :
      first_column;

  // Look ahead over the clocks that a first-touch issue would read in. Stage
  // -1 is the edge that leaves the layer buffer in this clock.
  always_comb begin
    ls_busy = 1'b0;
    for (int ahead = 0; ahead < int'(HALVES); ahead++) begin
      for (int half = 0; half < int'(HALVES); half++) begin
        if (int'(LS_STAGE) + half - ahead == -1) begin
          ls_busy |= fifo_read && fifo_read_info.last;
        end else if (int'(LS_STAGE) + half - ahead >= 0) begin
          ls_busy |= update_q[int'(LS_STAGE)+half-ahead].valid &&
              update_q[int'(LS_STAGE)+half-ahead].info.last;
        end
      end
    end
  end

  // Keep the earlier halves until the last one arrives
  if (HALVES > 1) begin : g_ls_gather
    logic [Z-ROWS-1:0][LS_W-1:0] early_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned half = 0; half + 1 < HALVES; half++) begin
        if (update_q[LS_STAGE+half+2].valid && update_q[LS_STAGE+half+2].info.last) begin
          early_q[half*ROWS+:ROWS] <= extrinsic_i;
        end
      end
    end

    assign last_extrinsic = {extrinsic_i, early_q};
  end else begin : g_ls_direct
    assign last_extrinsic = extrinsic_i;
  end

  // Return to column order
  column_word_t               restored;
  logic         [SHIFT_W-1:0] restore_shift;

  assign restore_shift = SHIFT_W'(Z - int'(update_q[ST2_ROTATE].info.shift));

  jh_ldpc_rotate #(
      .LANES(Z),
      .WIDTH(POST_W)
  ) u_rotate_out (
      .clk_i  (clk_i),
      .shift_i(restore_shift),
      .data_i (updated_q),
      .data_o (restored)
  );

  // Keep the posterior or finish the column
  /* verilator lint_off UNUSEDSIGNAL */
  // The store stage needs only the column and its last flag
  stage_t store_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  assign store_stage = update_q[ST2_STORE];
  assign post_write = store_stage.valid && !store_stage.info.last;
  assign post_write_column = store_stage.info.column;
  assign post_write_data = restored;
  assign store = store_stage.valid;
  assign store_column = store_stage.info.column;
  assign store_ahead = update_q[ST2_STORE-1].valid;
  assign store_column_ahead = update_q[ST2_STORE-1].info.column;

  // Write the new message sums and keep the decisions
  stage_t         write_stage;
  logic   [Z-1:0] decision_q;

  assign write_stage = update_q[ST2_WRITE];

  jh_ldpc_finish #(
      .LANES(Z),
      .ROWS (ROWS),
      .COL_W(COL_W)
  ) u_finish (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .finish_i           (store_stage.valid && store_stage.info.last),
      .column_i           (restored),
      .extrinsic_i        (last_extrinsic),
      .write_i            (write_stage.valid && write_stage.info.last),
      .write_column_i     (write_stage.info.column),
      .write_o            (write_o),
      .write_column_o     (write_column_o),
      .write_message_sum_o(write_message_sum_o),
      .decision_o         (decision_q)
  );

  assign drain_event = write_stage.valid && write_stage.index == EDGE_W'(EDGES - 1);

  // Decisions, syndrome and entry write
  assign decision_write_o = write_stage.valid && write_stage.info.last && !flush_i;
  assign decision_column_o = write_stage.info.column;
  assign decision_bits_o = decision_q;

  jh_ldpc_result #(
      .PROOF(PROOF),
      .ROWS (ROWS)
  ) u_result (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .clear_i          (accept),
      .context_i        (pass_context),
      .first_i          (first_pass),
      .stall_limit_i    (stall_limit),
      .entry_i          (pass_entry),
      .parity_i         (pass_parity),
      .policy_i         (pass_policy),
      .cap_i            (pass_cap),
      .read_i           (read_o),
      .read_column_i    (first_column),
      .read_valid_i     (read_valid_i),
      .asperity_i       (asperity_i),
      .decision_write_i (decision_write_o),
      .decision_column_i(decision_column_o),
      .decision_bits_i  (decision_q),
      .count_i          (count_start),
      .count_done_o     (count_done),
      .unsatisfied_o    (count_unsatisfied),
      .converged_o      (count_converged),
      .syndrome_o       (syndrome_o),
      .stall_o          (stall_hit),
      .map_done_o       (map_done),
      .entry_write_o    (entry_write_o),
      .entry_o          (entry_o),
      .entry_index_o    (entry_index_o),
      .entry_word_o     (entry_word_o)
  );

  // Replay and result checks
  `JH_ASSERT_NEVER(ldpc_update_overlap, clk_i, rst_ni, update_start && update_active_q)
  // The context's L_s RAM serves one read a clock
  `JH_ASSERT_NEVER(ldpc_extrinsic_read_alone, clk_i, rst_ni, read_o && ls_read_o)
  `JH_ASSERT_NEVER(ldpc_extrinsic_read_one, clk_i, rst_ni, $countones(ls_want) > 1)
  // The record read of a pass load is announced in the accept clock
  `JH_ASSERT(ldpc_load_after_accept, clk_i, rst_ni, accept |=> pass_load)
  `JH_ASSERT(ldpc_load_only_after_accept, clk_i, rst_ni, pass_load |-> $past(accept))
  `JH_ASSERT(ldpc_converged_zero, clk_i, rst_ni,
             !(done_o && result_o.converged) || syndrome_o == '0)
  `JH_ASSERT(ldpc_unsatisfied_zero, clk_i, rst_ni,
             !(done_o && result_o.converged) || result_o.unsatisfied == '0)

endmodule
