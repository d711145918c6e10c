// Reed-Solomon decoder and read stream

module jh_rsdec
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input logic     rearm_taken_i,
    input logic     rd_start_i,
    input jh_tag_t  rd_start_tag_i,
    input jh_pset_t psets_i[PSETS],

    // Sectors in tag order
    input  logic        release_valid_i,
    output logic        release_ready_o,
    input  jh_release_t release_i,

    // Decision entry
    output logic                     rs_read_o,
    output jh_entry_t                rs_entry_o,
    output jh_index_t                rs_read_index_o,
    input  logic                     rs_read_valid_i,
    input  logic      [2*DATA_W-1:0] rs_read_data_i,
    input  logic      [2*DATA_W-1:0] rs_read_erase_i,
    input  logic                     rs_read_error_i,
    input  logic                     rs_read_corrected_i,
    output logic                     entry_free_valid_o,
    output jh_entry_t                entry_free_o,
    output logic                     rs_success_o,

    // Read data stream
    output logic                 m_rd_tvalid_o,
    input  logic                 m_rd_tready_i,
    output logic    [DATA_W-1:0] m_rd_tdata_o,
    output logic                 m_rd_tlast_o,
    output jh_tag_t              m_rd_tuser_o,

    // Status stream
    output logic                m_st_tvalid_o,
    input  logic                m_st_tready_i,
    output logic [STATUS_W-1:0] m_st_tdata_o,

    // Completion to sequencing
    output logic                     done_valid_o,
    output jh_fmt_status_t           done_o,
    output logic [STATUS_OWED_W-1:0] status_owed_o,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned CHIEN_LANES = (BUILD == BUILD_LARGE) ? 16 : 8;

  // Read step: one sector at a time
  logic read_busy_q;
  jh_release_t read_sector_q;
  logic [RS_PARITY_W-1:0] read_parity_q;
  logic [BANK_W-1:0] read_bank_q;
  logic [BANKS-1:0] bank_busy_q;
  logic bank_available;
  logic [BANK_W-1:0] bank_pick;
  logic release_take;
  logic read_start;
  logic read_done;
  logic read_finished;
  logic read_to_decode;

  // Lowest free bank
  always_comb begin
    bank_available = 1'b0;
    bank_pick      = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (!bank_busy_q[b]) begin
        bank_available = 1'b1;
        bank_pick      = BANK_W'(b);
      end
    end
  end

  // Hold the release port low in reset, since the read step is idle and would offer ready
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  logic closing;
  assign release_ready_o = running_q && !read_busy_q && !closing && !flush_i &&
      (bank_available || !release_i.stored);
  assign release_take = release_valid_i && release_ready_o;
  assign read_start = release_take && release_i.stored;

  // Erasures only for a sector that did not converge, capped below 2t
  // Only the RS fields of the parameter set are used here
  /* verilator lint_off UNUSEDSIGNAL */
  jh_pset_t release_pset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RS_PARITY_W-1:0] release_parity;
  logic [RS_PARITY_W-1:0] erase_limit;
  logic [RS_PARITY_W-1:0] erase_cap;
  logic erase_enable;
  assign release_pset = psets_i[release_i.pset];
  assign release_parity = release_pset.rs_parity;
  assign erase_limit = (release_parity >= RS_PARITY_W'(2)) ? release_parity - RS_PARITY_W'(2) : '0;
  assign erase_cap = (release_pset.erase_cap < erase_limit) ? release_pset.erase_cap : erase_limit;
  assign erase_enable = erase_cap != '0 && release_i.exit_reason != EXIT_CLEAN &&
      release_i.exit_reason != EXIT_CONVERGED;
  // Entry reader, syndromes and erasure scan
  logic line_write;
  logic [$clog2(BANK_LINES)-1:0] line_index;
  logic [LINE_W-1:0] line_data;
  gf_t [SYN_MAX-1:0] syndromes;
  gf_t [SYN_MAX-1:0] erasures;
  logic [RS_PARITY_W-1:0] erase_count;
  logic erase_use;
  logic mem_error;
  logic mem_corrected;

  jh_rsdec_read u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .start_i            (read_start),
      .parity_i           (release_parity),
      .erase_enable_i     (erase_enable),
      .erase_cap_i        (erase_cap),
      .rs_read_o          (rs_read_o),
      .rs_read_index_o    (rs_read_index_o),
      .rs_read_valid_i    (rs_read_valid_i),
      .rs_read_data_i     (rs_read_data_i),
      .rs_read_erase_i    (rs_read_erase_i),
      .rs_read_error_i    (rs_read_error_i),
      .rs_read_corrected_i(rs_read_corrected_i),
      .line_write_o       (line_write),
      .line_index_o       (line_index),
      .line_data_o        (line_data),
      .done_o             (read_done),
      .syndromes_o        (syndromes),
      .erasures_o         (erasures),
      .erase_count_o      (erase_count),
      .erase_use_o        (erase_use),
      .mem_error_o        (mem_error),
      .mem_corrected_o    (mem_corrected)
  );

  assign rs_entry_o = read_sector_q.entry;
  assign read_finished = read_busy_q && (!read_sector_q.stored || read_done);

  // Decode step, then a search that runs alongside the sector's stream
  jh_release_t bm_sector_q;
  logic [BANK_W-1:0] bm_bank_q;
  logic bm_mem_error_q;
  logic bm_mem_corrected_q;
  jh_entry_t search_entry_q;
  logic search_mem_error_q;
  logic decode_ready;
  logic record_valid;
  logic record_ready;
  logic record_pending;
  logic record_searched;
  jh_rs_result_t record_result;
  logic move;
  logic result_valid;
  jh_rs_result_t result;
  logic finish_valid;
  logic finish_search;
  logic finish_success;
  logic fix_room;
  logic fix_mark;
  logic fix_push;
  jh_rs_fix_t fix_push_data;
  logic fix_rewind;
  logic [LINE_COUNT_W-1:0] progress_line;

  assign read_to_decode = read_finished && decode_ready;

  jh_rsdec_decode #(
      .LANES(CHIEN_LANES)
  ) u_decode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_valid_i    (read_finished),
      .start_ready_o    (decode_ready),
      .stored_i         (read_sector_q.stored),
      .parity_i         (read_parity_q),
      .syndromes_i      (syndromes),
      .erasures_i       (erasures),
      .erase_count_i    (erase_use ? erase_count : '0),
      .record_valid_o   (record_valid),
      .record_ready_i   (record_ready),
      .record_pending_o (record_pending),
      .record_searched_o(record_searched),
      .record_result_o  (record_result),
      .move_o           (move),
      .result_valid_o   (result_valid),
      .result_o         (result),
      .finish_valid_o   (finish_valid),
      .finish_search_o  (finish_search),
      .finish_success_o (finish_success),
      .fix_room_i       (fix_room),
      .fix_mark_o       (fix_mark),
      .fix_push_o       (fix_push),
      .fix_o            (fix_push_data),
      .fix_rewind_o     (fix_rewind),
      .progress_line_o  (progress_line)
  );

  // Corrections waiting for the stream
  logic fix_valid;
  jh_rs_fix_t fix_head;
  logic fix_pop;

  jh_rsdec_fixlist u_fixlist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .mark_i      (fix_mark),
      .push_i      (fix_push),
      .push_data_i (fix_push_data),
      .rewind_i    (fix_rewind),
      .room_o      (fix_room),
      .pop_i       (fix_pop),
      .head_valid_o(fix_valid),
      .head_o      (fix_head)
  );

  // Build the sector record for the stream
  jh_rs_sector_t sector;
  always_comb begin
    jh_status_t status;
    status                  = '0;
    status.timing_lost      = bm_sector_q.timing_lost;
    status.tag              = bm_sector_q.tag;
    status.lba              = bm_sector_q.lba;
    status.pset             = bm_sector_q.pset;
    status.exit_reason      = bm_sector_q.exit_reason;
    status.budget_hit       = bm_sector_q.budget_hit;
    status.secondary_sync   = bm_sector_q.secondary_sync;
    status.asperity         = bm_sector_q.asperity;
    status.reads            = bm_sector_q.reads;
    status.memory_corrected = bm_sector_q.memory_corrected ||
        (bm_sector_q.stored && bm_mem_corrected_q);
    status.iterations       = bm_sector_q.iterations;
    status.unsatisfied      = bm_sector_q.unsatisfied;
    status.code             = SC_OK;
    status.cause            = CAUSE_NONE;
    if (!bm_sector_q.stored) begin
      status.code = bm_sector_q.code;
    end else if (bm_mem_error_q) begin
      status.code = SC_MEM_ERROR;
    end else if (!record_pending && record_result.fail) begin
      status.code  = SC_FAILED;
      status.cause = CAUSE_RS;
    end
    if (bm_sector_q.stored && !record_pending && !record_result.fail) begin
      status.rs_errors   = record_result.errors;
      status.rs_erasures = record_result.erasures;
    end
    sector.status   = status;
    sector.stored   = bm_sector_q.stored;
    sector.searched = record_searched;
    sector.pending  = record_pending;
    sector.bank     = bm_bank_q;
  end

  // Entries leave when their decode ends
  logic finish_mem_error;
  assign finish_mem_error = finish_search ? search_mem_error_q : bm_mem_error_q;
  assign entry_free_valid_o = finish_valid;
  assign entry_free_o = finish_search ? search_entry_q : bm_sector_q.entry;
  assign rs_success_o = finish_valid && finish_success && !finish_mem_error;

  // Codeword buffer, reader writes take priority over stream reads
  logic buffer_read;
  logic [BUF_ADDR_W-1:0] buffer_read_address;
  logic buffer_grant;
  logic [LINE_W-1:0] buffer_data;
  logic [BUF_ADDR_W-1:0] buffer_address;
  logic bank_free;
  logic [BANK_W-1:0] bank_free_id;

  // Register each line write, so no input port drives the macro directly
  logic write_q;
  logic [BUF_ADDR_W-1:0] write_address_q;
  logic [LINE_W-1:0] write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= line_write;
    end
  end

  always_ff @(posedge clk_i) begin
    write_address_q <= BUF_ADDR_W'(read_bank_q) * BUF_ADDR_W'(BANK_LINES) + BUF_ADDR_W'(line_index);
    write_data_q <= line_data;
  end

  assign buffer_grant   = buffer_read && !write_q;
  assign buffer_address = write_q ? write_address_q : buffer_read_address;

  jh_ram_sp #(
      .WORDS(BUF_LINES),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk_i       (clk_i),
      .enable_i    (write_q || buffer_read),
      .write_i     (write_q),
      .address_i   (buffer_address),
      .write_data_i(write_data_q),
      .read_data_o (buffer_data)
  );

  jh_rsdec_stream u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .sector_valid_i (record_valid),
      .sector_ready_o (record_ready),
      .sector_i       (sector),
      .result_valid_i (result_valid),
      .result_i       (result),
      .buf_read_o     (buffer_read),
      .buf_address_o  (buffer_read_address),
      .buf_grant_i    (buffer_grant),
      .buf_data_i     (buffer_data),
      .bank_free_o    (bank_free),
      .bank_free_id_o (bank_free_id),
      .fix_valid_i    (fix_valid),
      .fix_i          (fix_head),
      .fix_pop_o      (fix_pop),
      .progress_line_i(progress_line),
      .m_rd_tvalid_o  (m_rd_tvalid_o),
      .m_rd_tready_i  (m_rd_tready_i),
      .m_rd_tdata_o   (m_rd_tdata_o),
      .m_rd_tlast_o   (m_rd_tlast_o),
      .m_rd_tuser_o   (m_rd_tuser_o),
      .m_st_tvalid_o  (m_st_tvalid_o),
      .m_st_tready_i  (m_st_tready_i),
      .m_st_tdata_o   (m_st_tdata_o),
      .done_valid_o   (done_valid_o),
      .done_o         (done_o),
      .closing_o      (closing),
      .status_owed_o  (status_owed_o),
      .events_o       (events_o)
  );

  // Step registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q        <= 1'b0;
      read_sector_q      <= '0;
      read_parity_q      <= '0;
      read_bank_q        <= '0;
      bank_busy_q        <= '0;
      bm_sector_q        <= '0;
      bm_bank_q          <= '0;
      bm_mem_error_q     <= 1'b0;
      bm_mem_corrected_q <= 1'b0;
      search_entry_q     <= '0;
      search_mem_error_q <= 1'b0;
    end else if (flush_i) begin
      read_busy_q <= 1'b0;
      bank_busy_q <= '0;
    end else begin
      if (bank_free) begin
        bank_busy_q[bank_free_id] <= 1'b0;
      end
      if (release_take) begin
        read_busy_q   <= 1'b1;
        read_sector_q <= release_i;
        read_parity_q <= release_parity;
        read_bank_q   <= bank_pick;
        if (release_i.stored) begin
          bank_busy_q[bank_pick] <= 1'b1;
        end
      end else if (read_to_decode) begin
        read_busy_q <= 1'b0;
      end
      if (move) begin
        search_entry_q     <= bm_sector_q.entry;
        search_mem_error_q <= bm_mem_error_q;
      end
      if (read_to_decode) begin
        bm_sector_q        <= read_sector_q;
        bm_bank_q          <= read_bank_q;
        bm_mem_error_q     <= read_sector_q.stored && mem_error;
        bm_mem_corrected_q <= read_sector_q.stored && mem_corrected;
      end
    end
  end

  // Tags leave in start order, one record per sector
  // The FIFO holds the tag of every read that has started and has no record yet. A rearm needs no
  // rule of its own because the restarted tags queue behind the open ones. A flush empties the
  // FIFO and keeps the head's tag for the SC_FLUSHED record of the packet it closes, so that record
  // needs no entry. Reads never start in the flush clock, and records of sectors past TLAST have
  // already been counted.
  localparam int unsigned READS_IN_FLIGHT = 16;
  localparam int unsigned START_PTR_W = $clog2(READS_IN_FLIGHT);

  jh_tag_t start_tags_q[READS_IN_FLIGHT];
  logic [START_PTR_W-1:0] start_write_q;
  logic [START_PTR_W-1:0] start_read_q;
  logic [START_PTR_W:0] reads_open_q;
  jh_tag_t start_head;
  jh_tag_t start_next;
  jh_tag_t flushed_tag_q;
  logic flushed_open_q;
  logic tag_counted;
  logic tag_closed;
  logic start_pop;

  assign tag_counted = done_valid_o && !closing;
  assign tag_closed  = done_valid_o && closing;
  assign start_pop   = tag_counted && reads_open_q != '0;
  assign start_head  = start_tags_q[start_read_q];
  assign start_next  = start_tags_q[start_read_q+1'b1];

  // Store the tag of each read start
  always_ff @(posedge clk_i) begin
    if (rd_start_i) begin
      start_tags_q[start_write_q] <= rd_start_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_write_q  <= '0;
      start_read_q   <= '0;
      reads_open_q   <= '0;
      flushed_tag_q  <= '0;
      flushed_open_q <= 1'b0;
    end else if (flush_i) begin
      start_write_q <= '0;
      start_read_q  <= '0;
      reads_open_q  <= '0;
      if (!closing) begin
        flushed_tag_q  <= start_pop ? start_next : start_head;
        flushed_open_q <= reads_open_q > (START_PTR_W + 1)'(start_pop);
      end
    end else begin
      if (rd_start_i) begin
        start_write_q <= start_write_q + 1'b1;
      end
      if (start_pop) begin
        start_read_q <= start_read_q + 1'b1;
      end
      reads_open_q <= reads_open_q + (START_PTR_W + 1)'(rd_start_i) - (START_PTR_W + 1)'(start_pop);
      if (tag_closed) begin
        flushed_open_q <= 1'b0;
      end
    end
  end

  `JH_ASSERT_NEVER(rsdec_tag_order, clk_i, rst_ni,
                   tag_counted && (reads_open_q == '0 || done_o.tag != start_head))
  `JH_ASSERT_NEVER(rsdec_flushed_tag, clk_i, rst_ni,
                   tag_closed && (!flushed_open_q || done_o.tag != flushed_tag_q))
  `JH_ASSERT_NEVER(rsdec_reads_open_overflow, clk_i, rst_ni,
                   rd_start_i && !start_pop && reads_open_q == (START_PTR_W + 1)'(READS_IN_FLIGHT))
  `JH_ASSERT_NEVER(rsdec_start_in_flush, clk_i, rst_ni, rd_start_i && flush_i)
  `JH_COVER(rsdec_rearm_reads_open, clk_i, rst_ni, rearm_taken_i && reads_open_q != '0)
  `JH_ASSERT(rsdec_parity_legal, clk_i, rst_ni,
             !release_take || (!release_parity[0] && release_parity <= RS_PARITY_W'(RS_PARITY_MAX)))
  `JH_ASSERT_NEVER(rsdec_status_without_done, clk_i, rst_ni,
                   done_valid_o && !(m_rd_tvalid_o && m_rd_tready_i && m_rd_tlast_o))
  `JH_ASSERT_NEVER(rsdec_bank_double, clk_i, rst_ni, read_start && bank_busy_q[bank_pick])
  `JH_ASSERT_NEVER(rsdec_free_unstored, clk_i, rst_ni,
                   entry_free_valid_o && !finish_search && !bm_sector_q.stored)

endmodule
