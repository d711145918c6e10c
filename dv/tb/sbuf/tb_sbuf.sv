// Sector buffer testbench

module tb_sbuf
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD),
    localparam int unsigned S = siso_lanes(BUILD),
    localparam int unsigned R = dec_rows(BUILD)
);

  localparam int unsigned INFO_WORDS = INFO_BITS / DATA_W;
  localparam int unsigned ERASE_WORDS = 44;
  localparam int unsigned READ_WORDS = 286;
  localparam int unsigned COLUMNS = GROUPS * GROUP_BITS / R;
  localparam int unsigned FLIP_ENTRY = 1;
  localparam int unsigned GROUP_WORDS = GROUP_BITS / DATA_W;
  localparam int unsigned INFO_GROUPS = INFO_WORDS / GROUP_WORDS;
  localparam int unsigned ERASE_GROUPS = ERASE_WORDS / GROUP_WORDS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  always #5 clk = ~clk;

  logic fe_store;
  jh_entry_t fe_entry;
  logic info_valid;
  logic info_first;
  logic info_store;
  jh_entry_t info_entry;
  jh_index_t info_index;
  logic [DATA_W-1:0] info_word;
  logic dec_read;
  logic dec_ls_read;
  jh_ctx_t dec_context;
  jh_index_t dec_read_column;
  logic dec_read_valid;
  logic [R-1:0][LS_W-1:0] dec_extrinsic;
  logic [R-1:0][LD_W-1:0] dec_message_sum;
  logic [R-1:0] dec_asperity;
  logic dec_write;
  jh_index_t dec_write_column;
  logic [R-1:0][LD_W-1:0] dec_write_message_sum;
  logic dec_entry_write;
  jh_entry_t dec_entry;
  jh_index_t dec_entry_index;
  logic [GROUP_BITS-1:0] dec_entry_word;
  logic rs_read;
  jh_entry_t rs_entry;
  jh_index_t rs_read_index;
  logic rs_read_valid;
  logic [2*DATA_W-1:0] rs_read_data;
  logic [2*DATA_W-1:0] rs_read_erase;
  logic rs_read_error;
  logic rs_read_corrected;
  logic [EVENTS-1:0] events;
  logic siso_read_valid;
  logic [S-1:0][SUM_W-1:0] siso_sample;
  logic [S-1:0][READ_COUNT_W-1:0] siso_count;
  logic [S-1:0] siso_asperity;
  logic [S-1:0] siso_hard;
  logic [S-1:0][LS_W-1:0] siso_prior;
  logic combine_done;
  logic [slots(BUILD)-1:0] slot_corrected;
  logic [CONTEXTS-1:0] context_corrected;
  logic siso_start;
  logic siso_first;
  logic siso_read;
  jh_ctx_t siso_context;
  jh_index_t siso_read_position;
  logic dec_start;
  logic dec_first;

  jh_sbuf #(
      .BUILD(BUILD)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .flush_i                (flush),
      .fe_store_i             (fe_store),
      .fe_slot_i              ('0),
      .fe_entry_i             (fe_entry),
      .rd_start_i             (1'b0),
      .rd_fragment_i          (1'b0),
      .split_bit_i            ('0),
      .window_start_i         (1'b0),
      .sample_valid_i         (1'b0),
      .sample_i               ('0),
      .asperity_i             (1'b0),
      .hard_valid_i           (1'b0),
      .hard_first_i           (1'b0),
      .hard_bits_i            ('0),
      .info_valid_i           (info_valid),
      .info_first_i           (info_first),
      .info_index_i           (info_index),
      .info_word_i            (info_word),
      .hard_store_i           (1'b0),
      .hard_slot_i            ('0),
      .info_store_i           (info_store),
      .info_entry_i           (info_entry),
      .siso_start_i           (siso_start),
      .siso_first_i           (siso_first),
      .dec_start_i            (dec_start),
      .dec_first_i            (dec_first),
      .siso_read_i            (siso_read),
      .siso_slot_i            ('0),
      .siso_context_i         (siso_context),
      .siso_read_position_i   (siso_read_position),
      .siso_read_valid_o      (siso_read_valid),
      .siso_sample_o          (siso_sample),
      .siso_count_o           (siso_count),
      .siso_asperity_o        (siso_asperity),
      .siso_hard_o            (siso_hard),
      .siso_prior_o           (siso_prior),
      .siso_write_i           (1'b0),
      .siso_write_position_i  ('0),
      .siso_write_hard_i      ('0),
      .siso_write_extrinsic_i ('0),
      .dec_read_i             (dec_read),
      .dec_ls_read_i          (dec_ls_read),
      .dec_context_i          (dec_context),
      .dec_read_column_i      (dec_read_column),
      .dec_read_valid_o       (dec_read_valid),
      .dec_extrinsic_o        (dec_extrinsic),
      .dec_message_sum_o      (dec_message_sum),
      .dec_asperity_o         (dec_asperity),
      .dec_write_i            (dec_write),
      .dec_write_column_i     (dec_write_column),
      .dec_write_message_sum_i(dec_write_message_sum),
      .dec_entry_write_i      (dec_entry_write),
      .dec_entry_i            (dec_entry),
      .dec_entry_index_i      (dec_entry_index),
      .dec_entry_word_i       (dec_entry_word),
      .rs_read_i              (rs_read),
      .rs_entry_i             (rs_entry),
      .rs_read_index_i        (rs_read_index),
      .rs_read_valid_o        (rs_read_valid),
      .rs_read_data_o         (rs_read_data),
      .rs_read_erase_o        (rs_read_erase),
      .rs_read_error_o        (rs_read_error),
      .rs_read_corrected_o    (rs_read_corrected),
      .combine_valid_i        (1'b0),
      .combine_source_i       ('0),
      .combine_target_i       ('0),
      .combine_done_o         (combine_done),
      .slot_corrected_o       (slot_corrected),
      .context_corrected_o    (context_corrected),
      .events_o               (events)
  );

  // Reference contents
  logic [DATA_W-1:0] entry_model[MAX_ENTRIES][INFO_WORDS + ERASE_WORDS];
  logic [R*LD_W-1:0] llr_model[CONTEXTS][COLUMNS];

  int passed = 0;
  int failed = 0;
  int singles = 0;
  int doubles = 0;
  int corrected_reads = 0;

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL: %s", message);
    end
  endtask

  always_ff @(posedge clk) begin
    if (rst_n && events[EV_SECDED_SINGLE]) singles <= singles + 1;
    if (rst_n && events[EV_SECDED_DOUBLE]) doubles <= doubles + 1;
    if (rst_n && rs_read_valid && rs_read_corrected) corrected_reads <= corrected_reads + 1;
  end

  // Count correction reports by slot and by context
  int slot_reports = 0;
  int context_reports[CONTEXTS];

  always_ff @(posedge clk) begin
    if (rst_n && slot_corrected != '0) slot_reports <= slot_reports + 1;
    for (int context_index = 0; context_index < int'(CONTEXTS); context_index++) begin
      if (rst_n && context_corrected[context_index]) begin
        context_reports[context_index] <= context_reports[context_index] + 1;
      end
    end
  end

  task automatic idle();
    fe_store <= 1'b0;
    info_valid <= 1'b0;
    info_first <= 1'b0;
    info_store <= 1'b0;
    dec_entry_write <= 1'b0;
    rs_read <= 1'b0;
    dec_read <= 1'b0;
    dec_ls_read <= 1'b0;
    dec_write <= 1'b0;
    siso_start <= 1'b0;
    siso_read <= 1'b0;
    dec_start <= 1'b0;
  endtask

  // Fill an entry through the Viterbi port, with gaps as at line rate. The next sector's gate
  // moves the front end to another entry part way through, as at full rate, and the info
  // words must still reach their own entry.
  task automatic fill_from_viterbi(input int entry);
    int gap;
    fe_store <= 1'b1;
    fe_entry <= jh_entry_t'(entry);
    info_store <= 1'b1;
    info_entry <= jh_entry_t'(entry);
    for (int word = 0; word < int'(INFO_WORDS); word++) begin
      entry_model[entry][word] = {$urandom, $urandom};
      info_valid <= 1'b1;
      info_first <= word == 0;
      info_index <= jh_index_t'(word);
      info_word  <= entry_model[entry][word];
      @(negedge clk);
      info_first <= 1'b0;
      if (word + 30 == int'(INFO_WORDS)) fe_entry <= jh_entry_t'((entry + 1) % int'(entries(BUILD)));
      gap = $urandom_range(2, 0);
      if (gap != 0 || word + 1 == int'(INFO_WORDS)) begin
        info_valid <= 1'b0;
        repeat (gap) @(negedge clk);
      end
    end
    fe_store <= 1'b0;
    info_store <= 1'b0;
    for (int word = 0; word < int'(ERASE_WORDS); word++) begin
      entry_model[entry][INFO_WORDS+word] = '0;
    end
  endtask

  // Fill an entry from the second fragment of a split read whose first fragment gave no info
  // words, so the first word that leaves is first_word and the words below it are zeros
  task automatic fill_split_from_viterbi(input int entry, input int first_word);
    fe_store <= 1'b1;
    fe_entry <= jh_entry_t'(entry);
    info_store <= 1'b1;
    info_entry <= jh_entry_t'(entry);
    for (int word = 0; word < int'(INFO_WORDS); word++) begin
      entry_model[entry][word] = (word < first_word) ? '0 : {$urandom, $urandom};
    end
    for (int word = first_word; word < int'(INFO_WORDS); word++) begin
      info_valid <= 1'b1;
      info_first <= word == first_word;
      info_index <= jh_index_t'(word);
      info_word  <= entry_model[entry][word];
      @(negedge clk);
    end
    info_valid <= 1'b0;
    info_first <= 1'b0;
    fe_store <= 1'b0;
    info_store <= 1'b0;
    @(negedge clk);
  endtask

  // Read the info RAM words of an entry from first_pair on and compare them
  task automatic read_info_from(input int entry, input int first_pair);
    for (int index = first_pair; index < int'(INFO_WORDS / 2); index++) begin
      rs_read <= 1'b1;
      rs_entry <= jh_entry_t'(entry);
      rs_read_index <= jh_index_t'(index);
      @(negedge clk);
      rs_read <= 1'b0;
      @(negedge clk);
      check(rs_read_valid && rs_read_data ==
            {entry_model[entry][2*index+1], entry_model[entry][2*index]}, $sformatf(
            "entry %0d info word %0d after a missing first fragment: got %h", entry, index,
            rs_read_data));
    end
  endtask

  // Fill an entry through the decoder port, info groups in a shuffled order as
  // their last touches come, then the map groups
  task automatic fill_from_decoder(input int entry, input bit erasures);
    int order[INFO_GROUPS];
    dec_entry <= jh_entry_t'(entry);
    foreach (order[group]) order[group] = group;
    order.shuffle();
    for (int word = 0; word < int'(INFO_WORDS); word++) begin
      entry_model[entry][word] = {$urandom, $urandom};
    end
    foreach (order[position]) begin
      dec_entry_write <= 1'b1;
      dec_entry_index <= jh_index_t'(order[position]);
      for (int part = 0; part < int'(GROUP_WORDS); part++) begin
        dec_entry_word[part*DATA_W+:DATA_W] <= entry_model[entry][order[position]*GROUP_WORDS+part];
      end
      @(negedge clk);
      if ($urandom_range(3, 0) == 0) begin
        dec_entry_write <= 1'b0;
        @(negedge clk);
      end
    end
    dec_entry_write <= 1'b0;
    for (int word = 0; word < int'(ERASE_WORDS); word++) begin
      entry_model[entry][INFO_WORDS+word] = erasures ? {$urandom, $urandom} : '0;
    end
    for (int group = 0; group < int'(ERASE_GROUPS); group++) begin
      if (erasures) begin
        dec_entry_write <= 1'b1;
        dec_entry_index <= jh_index_t'(INFO_GROUPS + group);
        for (int part = 0; part < int'(GROUP_WORDS); part++) begin
          dec_entry_word[part*DATA_W+:DATA_W] <=
              entry_model[entry][INFO_WORDS+group*GROUP_WORDS+part];
        end
        @(negedge clk);
      end
    end
    dec_entry_write <= 1'b0;
    @(negedge clk);
  endtask

  // Read a whole entry at one index a clock and compare 2 clocks later
  task automatic read_entry(input int entry, input bit expect_error, input int error_index);
    int issued;
    int received;
    int index_queue[$];
    issued   = 0;
    received = 0;
    while (received < int'(READ_WORDS)) begin
      if (issued < int'(READ_WORDS)) begin
        rs_read <= 1'b1;
        rs_entry <= jh_entry_t'(entry);
        rs_read_index <= jh_index_t'(issued);
        index_queue.push_back(issued);
        issued++;
      end else begin
        rs_read <= 1'b0;
      end
      @(negedge clk);
      if (rs_read_valid) begin
        int index;
        logic [2*DATA_W-1:0] want;
        index = index_queue.pop_front();
        want  = {entry_model[entry][2*index+1], entry_model[entry][2*index]};
        if (index < int'(INFO_WORDS / 2)) begin
          check(rs_read_data == want && rs_read_erase == '0, $sformatf(
                "entry %0d info word %0d", entry, index));
        end else begin
          check(rs_read_erase == want && rs_read_data == '0, $sformatf(
                "entry %0d erasure word %0d", entry, index));
        end
        check(rs_read_error == (expect_error && index == error_index), $sformatf(
              "entry %0d word %0d error flag %0b", entry, index, rs_read_error));
        received++;
      end
    end
    rs_read <= 1'b0;
    @(negedge clk);
  endtask

  // Check the read latency on a lone read
  task automatic check_latency();
    rs_read <= 1'b1;
    rs_entry <= '0;
    rs_read_index <= '0;
    @(negedge clk);
    rs_read <= 1'b0;
    check(!rs_read_valid, "entry read valid after one clock");
    @(negedge clk);
    check(rs_read_valid, "entry read valid after two clocks");
    @(negedge clk);
  endtask

  // Write every L_d column of a context while reading the other context
  task automatic llr_fill(input int context_index);
    for (int column = 0; column < int'(COLUMNS); column++) begin
      for (int lane = 0; lane < int'(R * LD_W / 32); lane++) begin
        llr_model[context_index][column][32*lane+:32] = $urandom;
      end
      dec_write <= 1'b1;
      dec_context <= jh_ctx_t'(context_index);
      dec_write_column <= jh_index_t'(column);
      dec_write_message_sum <= llr_model[context_index][column];
      @(negedge clk);
    end
    dec_write <= 1'b0;
    @(negedge clk);
  endtask

  // Read columns back; writes to other columns collide on purpose
  task automatic llr_check(input int context_index, input int erased_column, input int erased_word);
    int queue[$];
    int issued;
    int received;
    issued   = 0;
    received = 0;
    while (received < int'(COLUMNS)) begin
      logic read_now;
      logic write_now;
      int   column;
      read_now  = issued < int'(COLUMNS) && $urandom_range(2, 0) != 0;
      write_now = 1'b0;
      if (read_now) begin
        dec_context <= jh_ctx_t'(context_index);
        dec_read_column <= jh_index_t'(issued);
        queue.push_back(issued);
        issued++;
        // Rewrite a column whose answer is back, with new values that the
        // next check reads, so a queued write that is lost shows up there
        column = (issued > 5) ? $urandom_range(issued - 5, 0) : 0;
        if (issued > 5 && column != erased_column && $urandom_range(1, 0) == 0) begin
          write_now = 1'b1;
          for (int lane = 0; lane < int'(R * LD_W / 32); lane++) begin
            llr_model[context_index][column][32*lane+:32] = $urandom;
          end
          dec_write_column <= jh_index_t'(column);
          dec_write_message_sum <= llr_model[context_index][column];
        end
      end
      dec_read  <= read_now;
      dec_write <= write_now;
      @(negedge clk);
      if (dec_read_valid) begin
        int column;
        logic [R*LD_W-1:0] want;
        column = queue.pop_front();
        want   = llr_model[context_index][column];
        if (column == erased_column) want[erased_word*64+:64] = '0;
        check(dec_message_sum == want && dec_extrinsic == '0, $sformatf(
              "context %0d column %0d", context_index, column));
        received++;
      end
    end
    dec_read  <= 1'b0;
    dec_write <= 1'b0;
    repeat (8) @(negedge clk);
  endtask

  initial begin
    int single_before;
    int split_first;
    int double_before;
    int corrected_before;
    int main_address;
    int reports_before[CONTEXTS];
    idle();
    fe_entry = '0;
    dec_entry = '0;
    dec_context = '0;
    siso_first = 1'b0;
    siso_context = '0;
    siso_read_position = '0;
    dec_first = 1'b0;
    $display("[tb_sbuf] build %0d, R %0d, %0d columns", BUILD, R, COLUMNS);
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // First passes over power-up contents, with L_s as a SISO pass of zeros leaves it
    $display("[tb_sbuf] first passes over unwritten L_d");
    clear_extrinsic();
    for (int context_index = 0; context_index < int'(CONTEXTS); context_index++) begin
      siso_pass(context_index, 1'b1, '0);
      dec_first_pass(context_index);
    end
    check(singles == 0 && doubles == 0, $sformatf(
          "no SECDED event on first passes (%0d, %0d)", singles, doubles));

    // An L_s error is still corrected and counted on a first pass
    $display("[tb_sbuf] first pass with an L_s single error");
    dut.u_llr.g_ls[1].u_ls.flip_bit(2, 100);
    dec_first_pass(1);
    check(singles == 1 && doubles == 0, $sformatf(
          "one single event on the first pass (%0d, %0d)", singles, doubles));
    clear_extrinsic();
    if (plusarg_first_only()) begin
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "sector buffer checks failed");
      $finish;
    end
    if ($value$plusargs("split_first=%d", split_first)) begin
      $display("[tb_sbuf] missing first fragment, info words from %0d", split_first);
      fill_from_viterbi(0);
      fill_split_from_viterbi(1, split_first);
      read_info_from(1, split_first / 2);
      $display("[tb_sbuf] info words of a split read without its first fragment");
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "sector buffer checks failed");
      $finish;
    end
    single_before = singles;
    double_before = doubles;

    // Round trips through both writers
    $display("[tb_sbuf] entry round trips");
    for (int entry = 0; entry < int'(entries(BUILD)); entry++) begin
      if (entry % 2 == 0) fill_from_viterbi(entry);
      else fill_from_decoder(entry, entry == 3);
    end
    check_latency();
    for (int entry = 0; entry < int'(entries(BUILD)); entry++) begin
      read_entry(entry, 1'b0, -1);
    end
    check(singles == single_before && doubles == double_before, $sformatf(
          "no SECDED event on clean reads (%0d, %0d)",
          singles - single_before,
          doubles - double_before
          ));

    // Single errors are corrected and counted
    $display("[tb_sbuf] SECDED single errors");
    reports_before = context_reports;
    single_before = singles;
    corrected_before = corrected_reads;
    main_address = 17;
    dut.u_entry.g_entry[FLIP_ENTRY].g_bank[1].u_ram.flip_bit(main_address / 2, 5);
    dut.u_entry.g_entry[FLIP_ENTRY].g_bank[0].u_ram.flip_bit((main_address + 1) / 2, 64 + 72 + 3);
    dut.u_entry.g_entry[FLIP_ENTRY].g_bank[0].u_ram.flip_bit(258 / 2, 70);
    read_entry(FLIP_ENTRY, 1'b0, -1);
    check(singles == single_before + 3, $sformatf("single events %0d", singles - single_before));
    check(corrected_reads == corrected_before + 3, $sformatf(
          "%0d reads flagged corrected", corrected_reads - corrected_before));
    check(slot_reports == 0 && context_reports[0] == reports_before[0] &&
          context_reports[1] == reports_before[1], $sformatf(
          "entry corrections reported on no slot or context (%0d, %0d, %0d)", slot_reports,
          context_reports[0] - reports_before[0], context_reports[1] - reports_before[1]));

    // A double error fails the sector
    $display("[tb_sbuf] SECDED double errors");
    double_before = doubles;
    dut.u_entry.g_entry[FLIP_ENTRY].g_bank[0].u_ram.flip_bit(40 / 2, 72 + 10);
    dut.u_entry.g_entry[FLIP_ENTRY].g_bank[0].u_ram.flip_bit(40 / 2, 72 + 20);
    read_entry_partial(FLIP_ENTRY, 40);
    check(doubles == double_before + 1, $sformatf("double events %0d", doubles - double_before));

    // LLR contexts through the decoder port, with L_s cleared as a pass of zeros leaves it
    $display("[tb_sbuf] LLR round trips");
    clear_extrinsic();
    llr_fill(0);
    llr_fill(1);
    llr_check(0, -1, 0);
    llr_check(1, -1, 0);
    single_before = singles;
    reports_before = context_reports;
    dut.u_llr.flip_ld_bit(1, 7, 72 * 2 + 9);
    llr_check(1, -1, 0);
    check(singles == single_before + 1, "LLR single error counted");
    check(context_reports[1] == reports_before[1] + 1 && context_reports[0] == reports_before[0],
          $sformatf("decoder L_d correction reported on context 1 alone (%0d, %0d)",
                    context_reports[0] - reports_before[0],
                    context_reports[1] - reports_before[1]));
    double_before = doubles;
    dut.u_llr.flip_ld_bit(0, 10, 72 * 4 + 1);
    dut.u_llr.flip_ld_bit(0, 10, 72 * 4 + 2);
    llr_check(0, 10, 4);
    check(doubles == double_before + 1, "LLR double error counted");
    llr_write(0, 10);

    // Columns rewritten behind the reads come back with their new values
    $display("[tb_sbuf] LLR rewrites queued behind reads");
    llr_check(0, -1, 0);
    llr_check(1, -1, 0);
    check(queued_writes > 0, $sformatf("%0d writes queued behind reads", queued_writes));

    // A flush with writes queued leaves the store working
    $display("[tb_sbuf] LLR flush with writes queued");
    llr_flush_queued(1);
    llr_fill(1);
    llr_check(1, -1, 0);
    llr_check(0, -1, 0);

    // L_s-only reads at the last touch, beside first-touch reads and with SECDED errors
    $display("[tb_sbuf] L_s-only reads");
    for (int context_index = 0; context_index < int'(CONTEXTS); context_index++) begin
      ls_fill(context_index);
      ls_check(context_index);
    end
    single_before = singles;
    double_before = doubles;
    reports_before = context_reports;
    dut.u_llr.g_ls[1].u_ls.flip_bit(7, 72 * 3 + 20);
    ls_read_one(1, 7, -1);
    check(singles == single_before + 1 && doubles == double_before, $sformatf(
          "L_s-only read with a single error counted once (%0d, %0d)",
          singles - single_before, doubles - double_before));
    check(context_reports[1] == reports_before[1] + 1 && context_reports[0] == reports_before[0],
          $sformatf("L_s-only read correction reported on context 1 alone (%0d, %0d)",
                    context_reports[0] - reports_before[0],
                    context_reports[1] - reports_before[1]));
    double_before = doubles;
    dut.u_llr.g_ls[0].u_ls.flip_bit(11, 72 * 5 + 3);
    dut.u_llr.g_ls[0].u_ls.flip_bit(11, 72 * 5 + 40);
    ls_read_one(0, 11, 5);
    check(doubles == double_before + 1, $sformatf(
          "L_s-only read with a double error counted once (%0d)", doubles - double_before));
    clear_extrinsic();

    // Later SISO passes read L_d, correct it and count the error
    $display("[tb_sbuf] SISO priors after the first pass");
    llr_fill_constant(0, PRIOR_VALUE);
    single_before = singles;
    double_before = doubles;
    siso_pass(0, 1'b0, LS_W'(PRIOR_VALUE));
    check(singles == single_before && doubles == double_before, "no event on a clean SISO pass");
    reports_before = context_reports;
    dut.u_llr.flip_ld_bit(0, 6, 9);
    siso_pass(0, 1'b0, LS_W'(PRIOR_VALUE));
    check(singles > single_before && doubles == double_before, $sformatf(
          "L_d single error counted on a SISO pass (%0d, %0d)",
          singles - single_before,
          doubles - double_before
          ));
    check(context_reports[0] > reports_before[0] && context_reports[1] == reports_before[1] &&
          slot_reports == 0, $sformatf(
          "SISO prior correction reported on context 0 alone (%0d, %0d, slots %0d)",
          context_reports[0] - reports_before[0], context_reports[1] - reports_before[1],
          slot_reports));

    // A first pass ignores what the context holds
    single_before = singles;
    siso_pass(0, 1'b1, '0);
    check(singles == single_before, "first pass skips the stale L_d");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sector buffer checks failed");
    $finish;
  end

  localparam logic signed [LD_W-1:0] PRIOR_VALUE = -13;

  function automatic bit plusarg_first_only();
    return $test$plusargs("first_only") != 0;
  endfunction

  // Start a pass of the SISO or the decoder
  task automatic pass_start(input bit siso, input bit first);
    siso_start <= siso;
    siso_first <= first;
    dec_start  <= !siso;
    dec_first  <= first;
    @(negedge clk);
    siso_start <= 1'b0;
    dec_start  <= 1'b0;
  endtask

  // Read every codeword block of a context through the SISO port and check each prior
  task automatic siso_pass(input int context_index, input bit first, input logic [LS_W-1:0] prior);
    int issued;
    int received;
    int mismatches;
    pass_start(1'b1, first);
    issued = 0;
    received = 0;
    mismatches = 0;
    siso_context <= jh_ctx_t'(context_index);
    while (received < int'(CW_BITS / S)) begin
      siso_read <= issued < int'(CW_BITS / S);
      siso_read_position <= jh_index_t'(issued * int'(S));
      if (issued < int'(CW_BITS / S)) issued++;
      @(negedge clk);
      if (siso_read_valid) begin
        for (int lane = 0; lane < int'(S); lane++) begin
          if (siso_prior[lane] != prior) mismatches++;
        end
        received++;
      end
    end
    siso_read <= 1'b0;
    check(mismatches == 0, $sformatf(
          "context %0d %s SISO pass, %0d priors differ",
          context_index,
          first ? "first" : "later",
          mismatches
          ));
    repeat (4) @(negedge clk);
  endtask

  // Read every column on a first decoder pass, L_d answering zero
  task automatic dec_first_pass(input int context_index);
    int issued;
    int received;
    int mismatches;
    pass_start(1'b0, 1'b1);
    issued = 0;
    received = 0;
    mismatches = 0;
    dec_context <= jh_ctx_t'(context_index);
    while (received < int'(COLUMNS)) begin
      dec_read <= issued < int'(COLUMNS);
      dec_read_column <= jh_index_t'(issued);
      if (issued < int'(COLUMNS)) issued++;
      @(negedge clk);
      if (dec_read_valid) begin
        if (dec_message_sum != '0 || dec_extrinsic != '0) mismatches++;
        received++;
      end
    end
    dec_read <= 1'b0;
    pass_start(1'b0, 1'b0);
    check(mismatches == 0, $sformatf(
          "context %0d first decoder pass, %0d columns differ", context_index, mismatches));
    repeat (4) @(negedge clk);
  endtask

  // Write one value into every L_d of a context
  task automatic llr_fill_constant(input int context_index, input logic [LD_W-1:0] value);
    for (int column = 0; column < int'(COLUMNS); column++) begin
      llr_model[context_index][column] = {R{value}};
      llr_write(context_index, column);
    end
  endtask

  // Write one column of a context
  task automatic llr_write(input int context_index, input int column);
    dec_write <= 1'b1;
    dec_context <= jh_ctx_t'(context_index);
    dec_write_column <= jh_index_t'(column);
    dec_write_message_sum <= llr_model[context_index][column];
    @(negedge clk);
    dec_write <= 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // Queue writes behind reads of the same bank and flush before they drain
  task automatic llr_flush_queued(input int context_index);
    int depth;
    dec_context <= jh_ctx_t'(context_index);
    for (int step = 0; step < 3; step++) begin
      dec_read <= 1'b1;
      dec_read_column <= jh_index_t'(2 * step);
      dec_write <= 1'b1;
      dec_write_column <= jh_index_t'(2 * step + 8);
      dec_write_message_sum <= '0;
      @(negedge clk);
    end
    depth = int'(dut.u_llr.queue_count_q);
    check(depth > 0, $sformatf("%0d writes queued at the flush", depth));
    dec_write <= 1'b0;
    flush <= 1'b1;
    @(negedge clk);
    flush <= 1'b0;
    dec_read <= 1'b0;
    check(dut.u_llr.queue_count_q == '0, "queue empty after the flush");
    repeat (4) @(negedge clk);
  endtask

  // Count writes that wait behind a read
  int queued_writes = 0;

  always @(posedge clk) begin
    if (rst_n && dec_write && !dut.u_llr.bypass) queued_writes++;
  end

  // L_s contents of the context under test, by column
  localparam int unsigned LS_CODES = R * LS_W / SECDED_DATA_W;
  localparam int unsigned LS_CODE_W = SECDED_DATA_W + SECDED_CHECK_W;
  localparam logic [LS_W-1:0] LS_ASPERITY = {1'b1, {(LS_W - 1) {1'b0}}};

  logic [R*LS_W-1:0] ls_model[CONTEXTS][COLUMNS];

  // Write random L_s into a context behind the port, each 64-bit code with its check bits
  task automatic ls_fill(input int context_index);
    for (int column = 0; column < int'(COLUMNS); column++) begin
      logic [R*LS_W-1:0] data;
      logic [LS_CODES*LS_CODE_W-1:0] word;
      for (int row = 0; row < int'(R); row++) begin
        logic [LS_W-1:0] value;
        value = LS_W'($urandom);
        if (value == LS_ASPERITY) value = '0;
        data[row*LS_W+:LS_W] = value;
      end
      for (int code = 0; code < int'(LS_CODES); code++) begin
        word[code*LS_CODE_W+:LS_CODE_W] = {
          secded_check(data[code*SECDED_DATA_W+:SECDED_DATA_W]),
          data[code*SECDED_DATA_W+:SECDED_DATA_W]
        };
      end
      ls_model[context_index][column] = data;
      if (context_index == 0) dut.u_llr.g_ls[0].u_ls.memory[column] = word;
      else dut.u_llr.g_ls[1].u_ls.memory[column] = word;
    end
  endtask

  // Read every column twice, once with L_d and once for L_s alone in another order, the two
  // kinds mixed at random and never in the same clock
  task automatic ls_check(input int context_index);
    int order[COLUMNS];
    int first_issued;
    int ls_issued;
    int received;
    int previous_kind;
    int previous_column;
    int first_errors;
    int ls_errors;
    logic [R-1:0][LD_W-1:0] held_sum;
    logic [R-1:0] held_flags;
    for (int column = 0; column < int'(COLUMNS); column++) order[column] = column;
    for (int column = int'(COLUMNS) - 1; column > 0; column--) begin
      int other;
      int swap;
      other = $urandom_range(column, 0);
      swap = order[column];
      order[column] = order[other];
      order[other] = swap;
    end
    first_issued = 0;
    ls_issued = 0;
    received = 0;
    previous_kind = 0;
    previous_column = 0;
    first_errors = 0;
    ls_errors = 0;
    held_sum = dec_message_sum;
    held_flags = dec_asperity;
    dec_context <= jh_ctx_t'(context_index);
    while (received < 2 * int'(COLUMNS)) begin
      int kind;
      int column;
      kind = $urandom_range(2, 0);
      if (kind == 1 && first_issued == int'(COLUMNS)) kind = 0;
      if (kind == 2 && ls_issued == int'(COLUMNS)) kind = 0;
      column = 0;
      if (kind == 1) column = first_issued++;
      if (kind == 2) column = order[ls_issued++];
      dec_read <= kind == 1;
      dec_ls_read <= kind == 2;
      dec_read_column <= jh_index_t'(column);
      @(negedge clk);

      // The answer of the read issued a clock earlier
      if (previous_kind == 1) begin
        if (!dec_read_valid || dec_extrinsic != ls_model[context_index][previous_column] ||
            dec_message_sum != llr_model[context_index][previous_column] ||
            dec_asperity != '0) begin
          first_errors++;
        end
        held_sum = dec_message_sum;
        held_flags = dec_asperity;
        received++;
      end else if (previous_kind == 2) begin
        if (dec_read_valid || dec_extrinsic != ls_model[context_index][previous_column] ||
            dec_message_sum != held_sum || dec_asperity != held_flags) begin
          ls_errors++;
        end
        received++;
      end
      previous_kind = kind;
      previous_column = column;
    end
    dec_read <= 1'b0;
    dec_ls_read <= 1'b0;
    check(first_errors == 0, $sformatf(
          "context %0d: %0d first-touch answers wrong beside L_s-only reads", context_index,
          first_errors));
    check(ls_errors == 0, $sformatf(
          "context %0d: %0d L_s-only answers wrong or disturbing L_d and flags", context_index,
          ls_errors));
    repeat (4) @(negedge clk);
  endtask

  // One L_s-only read, with the values that touch a failed code reading zero
  task automatic ls_read_one(input int context_index, input int column, input int failed_code);
    logic [R*LS_W-1:0] want;
    want = ls_model[context_index][column];
    if (failed_code >= 0) begin
      for (int row = 0; row < int'(R); row++) begin
        if ((row * int'(LS_W) + int'(LS_W) - 1) / int'(SECDED_DATA_W) >= failed_code &&
            (row * int'(LS_W)) / int'(SECDED_DATA_W) <= failed_code) begin
          want[row*LS_W+:LS_W] = '0;
        end
      end
    end
    dec_context <= jh_ctx_t'(context_index);
    dec_read_column <= jh_index_t'(column);
    dec_ls_read <= 1'b1;
    @(negedge clk);
    dec_ls_read <= 1'b0;
    @(negedge clk);
    check(!dec_read_valid && dec_extrinsic == want, $sformatf(
          "context %0d column %0d L_s-only read with %s", context_index, column,
          failed_code >= 0 ? "a double error" : "a single error"));
    repeat (4) @(negedge clk);
  endtask

  // Zero data with zero check bits is a valid SECDED word
  task automatic clear_extrinsic();
    for (int column = 0; column < int'((INFO_BITS + PARITY_BITS) / R); column++) begin
      dut.u_llr.g_ls[0].u_ls.memory[column] = '0;
      dut.u_llr.g_ls[1].u_ls.memory[column] = '0;
    end
  endtask

  // Only the word with the double error is flagged
  task automatic read_entry_partial(input int entry, input int error_index);
    int issued;
    int received;
    int index_queue[$];
    issued   = 0;
    received = 0;
    while (received < int'(READ_WORDS)) begin
      if (issued < int'(READ_WORDS)) begin
        rs_read <= 1'b1;
        rs_entry <= jh_entry_t'(entry);
        rs_read_index <= jh_index_t'(issued);
        index_queue.push_back(issued);
        issued++;
      end else begin
        rs_read <= 1'b0;
      end
      @(negedge clk);
      if (rs_read_valid) begin
        int index;
        index = index_queue.pop_front();
        check(rs_read_error == (index == error_index), $sformatf(
              "entry %0d word %0d error flag %0b", entry, index, rs_read_error));
        if (index != error_index && index < int'(INFO_WORDS / 2)) begin
          check(rs_read_data == {entry_model[entry][2*index+1], entry_model[entry][2*index]},
                $sformatf("entry %0d word %0d beside the double error", entry, index));
        end
        if (index == error_index) begin
          check(rs_read_data[DATA_W-1:0] == entry_model[entry][2*index],
                "the clean half of the failing word");
        end
        received++;
      end
    end
    rs_read <= 1'b0;
    @(negedge clk);
  endtask

  // Watchdog
  initial begin
    #(64'd10 * 64'd400_000);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
