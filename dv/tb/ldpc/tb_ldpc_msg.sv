// Message store testbench

module tb_ldpc_msg;
  import jh_pkg::*;

  localparam int unsigned LANES = 8;
  localparam int unsigned LAYERS = 3;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned EXPAND_DELAY = 3;
  localparam int unsigned LAYER_W = $clog2(LAYERS);
  localparam int unsigned POS_W = $clog2(ENTRIES);
  localparam int unsigned MAG_W = MSG_W - 1;
  localparam int unsigned RECORD_W = 2 * MAG_W + POS_W;
  localparam int unsigned STEPS = 4000;

  typedef logic [LANES-1:0][RECORD_W-1:0] record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Device under test, with every edge sign left at zero
  jh_ctx_t                                  context_index = '0;
  logic                                     record_read = 1'b0;
  logic             [ LAYER_W-1:0]          record_read_layer = '0;
  logic                                     record_write = 1'b0;
  logic             [ LAYER_W-1:0]          record_write_layer = '0;
  record_t                                  record_data = '0;
  logic                                     sign_write = 1'b0;
  logic             [ LAYER_W-1:0]          sign_layer = '0;
  logic             [   POS_W-1:0]          sign_entry = '0;
  logic                                     expand_bank = 1'b0;
  logic             [   POS_W-1:0]          expand_entry = '0;
  logic             [   LANES-1:0][MSG_W-1:0] old_message;

  // Announce every record command a clock ahead of its write data
  logic    record_write_now;
  record_t record_data_now;

  always_ff @(posedge clk) begin
    record_write_now <= record_write;
    record_data_now  <= record_data;
  end

  jh_ldpc_msg #(
      .LANES       (LANES),
      .LAYERS      (LAYERS),
      .ENTRIES     (ENTRIES),
      .EXPAND_DELAY(EXPAND_DELAY)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .flush_i             (1'b0),
      .context_i           (context_index),
      .ahead_context_i     (context_index),
      .ahead_read_i        (record_read),
      .ahead_read_layer_i  (record_read_layer),
      .ahead_write_i       (record_write),
      .ahead_write_layer_i (record_write_layer),
      .record_write_i      (record_write_now),
      .record_i            (record_data_now),
      .sign_read_i         (!sign_write),
      .sign_read_layer_i   (sign_layer),
      .sign_read_entry_i   (sign_entry),
      .sign_write_i        (sign_write),
      .sign_write_layer_i  (sign_layer),
      .sign_write_entry_i  (sign_entry),
      .sign_i              ('0),
      .expand_zero_i       (1'b0),
      .expand_bank_i       (expand_bank),
      .expand_entry_i      (expand_entry),
      .old_message_o       (old_message)
  );

  // Records as written, and the clock from which each is in the RAM
  record_t     written   [CONTEXTS][LAYERS];
  logic        known     [CONTEXTS][LAYERS];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned collisions = 0;
  int unsigned pending_writes = 0;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) $display("FAIL: %s", what);
    end
  endtask

  // The magnitudes that the expansion of one record gives for one entry
  function automatic logic [LANES-1:0][MSG_W-1:0] expand(record_t record,
                                                         logic [POS_W-1:0] entry);
    logic [LANES-1:0][MSG_W-1:0] result;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] min1;
      logic [MAG_W-1:0] min2;
      logic [POS_W-1:0] index;
      {min1, min2, index} = record[lane];
      result[lane] = {1'b0, (index == entry) ? min2 : min1};
    end
    return result;
  endfunction

  // Read a layer back and compare both expansions with the record last written
  task automatic read_back(input int unsigned layer, input bit collide);
    record_t want;
    want = written[context_index][layer];
    record_read = 1'b1;
    record_read_layer = LAYER_W'(layer);
    if (collide) begin
      // Write another layer in the same clock, so the write must wait
      int unsigned other;
      other = (layer + 1 + $urandom_range(LAYERS - 2, 0)) % LAYERS;
      record_write = 1'b1;
      record_write_layer = LAYER_W'(other);
      record_data = record_t'({$urandom, $urandom, $urandom});
      written[context_index][other] = record_data;
      known[context_index][other] = 1'b1;
      collisions++;
    end
    @(negedge clk);
    record_read = 1'b0;
    record_write = 1'b0;

    // A second write while the first still waits
    if (collide && $urandom_range(1, 0) == 0) begin
      int unsigned other;
      other = (layer + 1 + $urandom_range(LAYERS - 2, 0)) % LAYERS;
      record_write = 1'b1;
      record_write_layer = LAYER_W'(other);
      record_data = record_t'({$urandom, $urandom, $urandom});
      written[context_index][other] = record_data;
      known[context_index][other] = 1'b1;
      pending_writes++;
      @(negedge clk);
      record_write = 1'b0;
    end

    // Wait for the announced read, then expand the captured record for two entries
    @(negedge clk);
    for (int unsigned entry = 0; entry < 2; entry++) begin
      expand_bank = layer[0];
      expand_entry = POS_W'(entry == 0 ? 0 : ENTRIES - 1);
      @(negedge clk);
      @(negedge clk);
      if (known[context_index][layer]) begin
        check(old_message == expand(want, expand_entry), $sformatf(
              "context %0d layer %0d entry %0d: %h, expected %h", context_index, layer,
              expand_entry, old_message, expand(want, expand_entry)));
      end
    end
  endtask

  initial begin
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        known[index][layer] = 1'b0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Clear every sign word, so each expanded message is a plain magnitude
    $display("[tb_msg] clearing the edge signs");
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      context_index = jh_ctx_t'(index);
      for (int unsigned layer = 0; layer < LAYERS; layer++) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          sign_write = 1'b1;
          sign_layer = LAYER_W'(layer);
          sign_entry = POS_W'(entry);
          @(negedge clk);
        end
      end
    end
    sign_write = 1'b0;
    sign_layer = '0;
    sign_entry = '0;

    // Reads with and without a colliding write, in both contexts
    $display("[tb_msg] %0d reads, many of them with a colliding write", STEPS);
    for (int unsigned step = 0; step < STEPS; step++) begin
      if (step % 500 == 0) begin
        context_index = jh_ctx_t'(step / 500 % CONTEXTS);
      end
      read_back($urandom_range(LAYERS - 1, 0), $urandom_range(2, 0) != 0);
    end
    check(collisions > STEPS / 2 && pending_writes > STEPS / 5, $sformatf(
          "%0d colliding writes and %0d writes while one waited", collisions, pending_writes));

    $display("[tb_msg] %0d colliding writes, %0d while one waited", collisions, pending_writes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "message store test failed");
    $finish;
  end

endmodule
