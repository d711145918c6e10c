// RS corrections, mask decoder, CRC check and read stream

module jh_rsdec_stream
  import jh_pkg::*;
  import jh_rsdec_gf_pkg::*;
  import jh_rsdec_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Sectors in order, an RS result may follow while the sector streams
    input  logic          sector_valid_i,
    output logic          sector_ready_o,
    input  jh_rs_sector_t sector_i,
    input  logic          result_valid_i,
    input  jh_rs_result_t result_i,

    // Codeword buffer reads
    output logic                  buf_read_o,
    output logic [BUF_ADDR_W-1:0] buf_address_o,
    input  logic                  buf_grant_i,
    input  logic [    LINE_W-1:0] buf_data_i,
    output logic                  bank_free_o,
    output logic [    BANK_W-1:0] bank_free_id_o,

    // Corrections in stream order, ended by a marker per searched sector
    input  logic                          fix_valid_i,
    input  jh_rs_fix_t                    fix_i,
    output logic                          fix_pop_o,
    input  logic       [LINE_COUNT_W-1:0] progress_line_i,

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

    output logic                        done_valid_o,
    output jh_fmt_status_t              done_o,
    output logic                        closing_o,
    output logic    [STATUS_OWED_W-1:0] status_owed_o,
    output logic           [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned RECORDS = 2;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned RAW_DEPTH = 4;
  localparam int unsigned RAW_PTR_W = 3;
  localparam int unsigned FIXED_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_PTR_W = 3;
  localparam int unsigned STATUS_DEPTH = 2;
  localparam int unsigned UNIT_PTR_W = 5;
  localparam int unsigned UNIT_W = $clog2(UNITS_PER_LINE);
  localparam int unsigned LAST_LINE = LINES_USED - 1;
  localparam int unsigned CRC_UNITS = CRC_W / MOD_WORD_W;

  typedef logic [MOD_WORD_W-1:0] unit_t;
  typedef logic [UNIT_PTR_W-1:0] unit_ptr_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    jh_tag_t           tag;
  } beat_t;

  // Sector records in order, shared by every step
  jh_rs_sector_t [RECORDS-1:0] records_q;
  logic [RECORDS-1:0] result_valid_q;
  logic [RECORDS-1:0] crc_ok_q;
  logic [RECORDS-1:0] lba_case_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic pending_index_q;
  logic [PTR_W-1:0] fetch_ptr_q;
  logic [PTR_W-1:0] correct_ptr_q;
  logic [PTR_W-1:0] extract_ptr_q;
  logic [PTR_W-1:0] out_ptr_q;
  logic closing_q;
  logic sector_take;

  assign sector_ready_o = (write_ptr_q - out_ptr_q) < PTR_W'(RECORDS) && !closing_q;
  assign sector_take = sector_valid_i && sector_ready_o && !flush_i;

  // ------------------------------------------------------------------
  // Fetch buffer lines
  // Each step reads only some fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  jh_rs_sector_t fetch_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fetch_active;
  logic [LINE_COUNT_W-1:0] fetch_line_q;
  logic read_inflight_q;
  logic [LINE_W-1:0] raw_q[RAW_DEPTH];
  logic [RAW_PTR_W-1:0] raw_write_q;
  logic [RAW_PTR_W-1:0] raw_read_q;
  logic raw_room;
  logic raw_push;
  logic raw_pop;
  logic zero_push;
  logic fetch_step;
  logic fetch_last;

  assign fetch_record = records_q[fetch_ptr_q[0]];
  assign fetch_active = (fetch_ptr_q != write_ptr_q);
  assign raw_room = (raw_write_q - raw_read_q) + RAW_PTR_W'(read_inflight_q) <
      RAW_PTR_W'(RAW_DEPTH - 1);
  assign fetch_last = (fetch_line_q == LINE_COUNT_W'(LAST_LINE));

  assign buf_read_o = fetch_active && raw_room && fetch_record.stored;
  assign buf_address_o = BUF_ADDR_W'(fetch_record.bank) * BUF_ADDR_W'(BANK_LINES) +
      BUF_ADDR_W'(fetch_line_q);

  // Unstored sectors stream zero lines without reads
  assign zero_push = fetch_active && raw_room && !fetch_record.stored && !read_inflight_q;
  assign fetch_step = (buf_read_o && buf_grant_i) || zero_push;
  assign raw_push = read_inflight_q || zero_push;

  assign bank_free_o = buf_read_o && buf_grant_i && fetch_last;
  assign bank_free_id_o = fetch_record.bank;

  // ------------------------------------------------------------------
  // Apply corrections to each line as the search clears it
  logic line_valid_q;
  logic [LINE_W-1:0] line_q;
  logic [LINE_COUNT_W-1:0] line_index_q;
  logic line_searched_q;
  logic [LINE_COUNT_W-1:0] correct_line_q;
  logic [GF_W-1:0] spill_q;
  logic [LINE_W-1:0] fixed_q[FIXED_DEPTH];
  logic [1:0] fixed_write_q;
  logic [1:0] fixed_read_q;
  logic fixed_room;
  logic fix_apply;
  logic line_last;
  logic line_clear;
  logic line_done;
  logic line_load;
  logic [LINE_W+GF_W-1:0] fix_pattern;

  assign line_last = (line_index_q == LINE_COUNT_W'(LAST_LINE));
  assign fix_apply = line_valid_q && line_searched_q && fix_valid_i && !fix_i.marker &&
      fix_i.line == line_index_q;

  // The last line waits for the marker, so the RS result is known before the
  // sector's last beat
  always_comb begin
    if (!line_searched_q) begin
      line_clear = 1'b1;
    end else if (fix_valid_i) begin
      line_clear = fix_i.marker || (fix_i.line > line_index_q && !line_last);
    end else begin
      line_clear = progress_line_i > line_index_q && !line_last;
    end
  end

  assign fixed_room = (fixed_write_q - fixed_read_q) != 2'(FIXED_DEPTH);
  assign line_done  = line_valid_q && !fix_apply && line_clear && fixed_room;
  assign fix_pop_o  = fix_apply || (line_done && line_searched_q && line_last);

  // Place the symbol MSB first at its stream position
  always_comb begin
    logic [LINE_W+GF_W-1:0] symbol_bits;
    symbol_bits = '0;
    for (int unsigned b = 0; b < GF_W; b++) begin
      symbol_bits[b] = fix_i.value[GF_W-1-b];
    end
    fix_pattern = symbol_bits << fix_i.offset;
  end

  assign raw_pop = (raw_write_q != raw_read_q) && (!line_valid_q || line_done) &&
      (correct_ptr_q != write_ptr_q);
  assign line_load = raw_pop;

  // ------------------------------------------------------------------
  // Extract beats from two line halves
  // Each step reads only some fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  jh_rs_sector_t extract_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic extract_active;
  logic [1:0] half_valid_q;
  logic [LINE_W-1:0] half_q[2];
  logic fill_half_q;
  unit_ptr_t unit_ptr_q;
  logic [5:0] block_beat_q;
  logic [BEAT_W-1:0] beat_q;
  unit_t mask_q;
  logic [CRC_W-1:0] crc_q;
  logic half_fill;

  assign extract_record = records_q[extract_ptr_q[0]];
  assign extract_active = (extract_ptr_q != write_ptr_q);
  assign half_fill = (fixed_write_q != fixed_read_q) && !half_valid_q[fill_half_q];

  function automatic unit_t unit_at(unit_ptr_t pointer, logic [LINE_W-1:0] low_half,
                                    logic [LINE_W-1:0] high_half);
    logic [LINE_W-1:0] half;
    half = pointer[UNIT_PTR_W-1] ? high_half : low_half;
    return half[pointer[UNIT_W-1:0]*MOD_WORD_W+:MOD_WORD_W];
  endfunction

  // A superblock's first beat also takes its mask word, and the last beat
  // needs the stored CRC behind it
  logic mask_step;
  logic last_beat;
  unit_ptr_t data_ptr;
  unit_ptr_t span_end;
  unit_t mask_unit;
  logic [DATA_W-1:0] beat_bits;
  logic units_ready;
  assign mask_step = (block_beat_q == '0);
  assign last_beat = (beat_q == BEAT_W'(BEATS - 1));
  assign data_ptr = unit_ptr_q + unit_ptr_t'(mask_step);
  assign span_end = data_ptr + unit_ptr_t'(UNITS_PER_BEAT - 1) +
      (last_beat ? unit_ptr_t'(CRC_UNITS) : '0);
  assign mask_unit = mask_step ? unit_at(unit_ptr_q, half_q[0], half_q[1]) : mask_q;
  assign units_ready = half_valid_q[unit_ptr_q[UNIT_PTR_W-1]] &&
      half_valid_q[span_end[UNIT_PTR_W-1]];

  always_comb begin
    unit_ptr_t pointer;
    for (int unsigned u = 0; u < UNITS_PER_BEAT; u++) begin
      pointer = data_ptr + unit_ptr_t'(u);
      beat_bits[u*MOD_WORD_W+:MOD_WORD_W] = unit_at(pointer, half_q[0], half_q[1]) ^ mask_unit;
    end
  end

  // Stored CRC, register bit 31 first
  logic [CRC_W-1:0] crc_stored;
  always_comb begin
    unit_ptr_t pointer;
    logic [CRC_UNITS*MOD_WORD_W-1:0] stored_bits;
    for (int unsigned u = 0; u < CRC_UNITS; u++) begin
      pointer = data_ptr + unit_ptr_t'(UNITS_PER_BEAT + u);
      stored_bits[u*MOD_WORD_W+:MOD_WORD_W] = unit_at(pointer, half_q[0], half_q[1]) ^ mask_unit;
    end
    for (int unsigned i = 0; i < CRC_W; i++) begin
      crc_stored[CRC_W-1-i] = stored_bits[i];
    end
  end

  // Output FIFO
  beat_t out_fifo_q[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_write_q;
  logic [OUT_PTR_W-1:0] out_read_q;
  logic out_room;
  logic take_beat;
  assign out_room  = (out_write_q - out_read_q) != OUT_PTR_W'(OUT_DEPTH);
  assign take_beat = extract_active && units_ready && out_room;

  // CRC preset carries the LBA
  logic [CRC_W-1:0] crc_in;
  logic [CRC_W-1:0] crc_next;
  logic [LBA_W-1:0] extract_lba;
  assign extract_lba = extract_record.status.lba;
  assign crc_in = (beat_q == '0) ?
      (extract_lba[CRC_W-1:0] ^ {extract_lba[LBA_W-1:CRC_W], 16'h0000}) : crc_q;
  assign crc_next = crc_update(crc_in, beat_bits);

  // Advance the unit pointer, and jump to the next sector's first line
  unit_ptr_t unit_next;
  logic half_release;
  assign unit_next = last_beat ? {~unit_ptr_q[UNIT_PTR_W-1], UNIT_W'(0)} :
      data_ptr + unit_ptr_t'(UNITS_PER_BEAT);
  assign half_release = take_beat && (last_beat || unit_next[UNIT_PTR_W-1] != unit_ptr_q[UNIT_PTR_W-1]);

  // Compare the stored CRC with the last beat
  logic [CRC_W-1:0] crc_difference;
  logic [CRC_W-1:0] preset_difference;
  always_comb begin
    crc_difference = crc_stored ^ crc_next;
    preset_difference = '0;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      preset_difference ^= crc_difference[i] ? CRC_UNWIND[i] : '0;
    end
  end

  // ------------------------------------------------------------------
  // Output register and status
  logic tvalid_q;
  logic [DATA_W-1:0] tdata_q;
  logic tlast_q;
  jh_tag_t tuser_q;
  logic [BEAT_W:0] beats_loaded_q;
  logic [BEAT_W:0] beats_accepted_q;
  jh_status_t closing_status_q;
  jh_status_t status_fifo_q[STATUS_DEPTH];
  logic [1:0] status_write_q;
  logic [1:0] status_read_q;
  logic status_room;
  logic out_handshake;
  logic out_load;
  logic out_load_zero;
  beat_t out_head;
  // Each step reads only some fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  jh_rs_sector_t out_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic status_push;
  jh_status_t status_value;

  assign out_head = out_fifo_q[out_read_q[OUT_PTR_W-2:0]];
  assign out_record = records_q[out_ptr_q[0]];
  assign status_room = (status_write_q - status_read_q) != 2'(STATUS_DEPTH);
  assign out_handshake = tvalid_q && m_rd_tready_i;

  // The CRC result is written with the last beat, before that beat can load
  assign out_load = !closing_q && (!tvalid_q || m_rd_tready_i) && out_write_q != out_read_q &&
      (!out_head.last || status_room) && !flush_i;
  assign out_load_zero = closing_q && (!tvalid_q || m_rd_tready_i) &&
      beats_loaded_q != (BEAT_W + 1)'(BEATS) &&
      (beats_loaded_q != (BEAT_W + 1)'(BEATS - 1) || status_room) && !flush_i;

  // Byte b of a beat is stream bits 8b..8b+7, MSB first
  function automatic logic [DATA_W-1:0] host_order(logic [DATA_W-1:0] bits);
    logic [DATA_W-1:0] value;
    for (int unsigned p = 0; p < DATA_W; p++) begin
      value[8*(p/8)+7-(p%8)] = bits[p];
    end
    return value;
  endfunction

  // Final status of a sector
  always_comb begin
    status_value = closing_q ? closing_status_q : out_record.status;
    if (closing_q) begin
      status_value.code  = SC_FLUSHED;
      status_value.cause = CAUSE_NONE;
    end else if (out_record.status.code == SC_OK && !crc_ok_q[out_ptr_q[0]]) begin
      status_value.code  = SC_FAILED;
      status_value.cause = lba_case_q[out_ptr_q[0]] ? CAUSE_LBA : CAUSE_CRC;
    end
  end
  assign status_push = out_handshake && tlast_q;

  // RS result of the sector that streams while its search runs
  function automatic jh_rs_sector_t with_result(jh_rs_sector_t record, jh_rs_result_t result);
    jh_rs_sector_t value;
    value = record;
    value.pending = 1'b0;
    if (result.fail) begin
      if (value.status.code == SC_OK) begin
        value.status.code  = SC_FAILED;
        value.status.cause = CAUSE_RS;
      end
    end else begin
      value.status.rs_errors   = result.errors;
      value.status.rs_erasures = result.erasures;
    end
    return value;
  endfunction

  // ------------------------------------------------------------------
  // State
  logic [BEAT_W:0] beats_accepted_d;
  logic tvalid_d;
  assign beats_accepted_d = (out_handshake && tlast_q) ? '0 :
      beats_accepted_q + (BEAT_W + 1)'(out_handshake);
  assign tvalid_d = (out_load || out_load_zero) ? 1'b1 : (out_handshake ? 1'b0 : tvalid_q);

  // Records that a flush in this clock leaves to deliver. A record that transfers in this clock
  // is no longer owed, and one queued in it is, as is the record of the packet that the flush
  // closes or is already closing.
  logic status_handshake;
  logic open_at_flush;
  logic [1:0] status_queued;
  logic [STATUS_OWED_W:0] owed_sum;
  assign status_handshake = m_st_tvalid_o && m_st_tready_i;
  assign open_at_flush = closing_q ? !status_push :
      ((tvalid_q && !out_handshake) || beats_accepted_d != '0);
  assign status_queued = status_write_q - status_read_q;
  assign owed_sum = (STATUS_OWED_W + 1)'(status_queued) + (STATUS_OWED_W + 1)'(status_push) -
      (STATUS_OWED_W + 1)'(status_handshake) + (STATUS_OWED_W + 1)'(open_at_flush);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q        <= '0;
      result_valid_q   <= '0;
      crc_ok_q         <= '0;
      lba_case_q       <= '0;
      write_ptr_q      <= '0;
      pending_index_q  <= 1'b0;
      fetch_ptr_q      <= '0;
      correct_ptr_q    <= '0;
      extract_ptr_q    <= '0;
      out_ptr_q        <= '0;
      closing_q        <= 1'b0;
      fetch_line_q     <= '0;
      read_inflight_q  <= 1'b0;
      raw_write_q      <= '0;
      raw_read_q       <= '0;
      line_valid_q     <= 1'b0;
      line_q           <= '0;
      line_index_q     <= '0;
      line_searched_q  <= 1'b0;
      correct_line_q   <= '0;
      spill_q          <= '0;
      fixed_write_q    <= '0;
      fixed_read_q     <= '0;
      half_valid_q     <= '0;
      fill_half_q      <= 1'b0;
      unit_ptr_q       <= '0;
      block_beat_q     <= '0;
      beat_q           <= '0;
      mask_q           <= '0;
      crc_q            <= '0;
      out_write_q      <= '0;
      out_read_q       <= '0;
      tvalid_q         <= 1'b0;
      tdata_q          <= '0;
      tlast_q          <= 1'b0;
      tuser_q          <= '0;
      beats_loaded_q   <= '0;
      beats_accepted_q <= '0;
      closing_status_q <= '0;
      status_write_q   <= '0;
      status_read_q    <= '0;
    end else begin
      // Records and late RS results
      if (result_valid_i) begin
        records_q[pending_index_q] <= with_result(records_q[pending_index_q], result_i);
      end
      if (sector_take) begin
        records_q[write_ptr_q[0]]      <= sector_i;
        result_valid_q[write_ptr_q[0]] <= 1'b0;
        write_ptr_q                    <= write_ptr_q + 1'b1;
        if (sector_i.pending) begin
          pending_index_q <= write_ptr_q[0];
        end
      end

      // Fetch
      read_inflight_q <= buf_read_o && buf_grant_i;
      if (raw_push) begin
        raw_q[raw_write_q[RAW_PTR_W-2:0]] <= read_inflight_q ? buf_data_i : '0;
        raw_write_q <= raw_write_q + 1'b1;
      end
      if (fetch_step) begin
        if (fetch_last) begin
          fetch_line_q <= '0;
          fetch_ptr_q  <= fetch_ptr_q + 1'b1;
        end else begin
          fetch_line_q <= fetch_line_q + 1'b1;
        end
      end

      // Correct
      if (raw_pop) begin
        raw_read_q <= raw_read_q + 1'b1;
      end
      if (fix_apply) begin
        line_q  <= line_q ^ fix_pattern[LINE_W-1:0];
        spill_q <= spill_q ^ fix_pattern[LINE_W+:GF_W];
      end
      if (line_done) begin
        fixed_q[fixed_write_q[0]] <= line_q;
        fixed_write_q <= fixed_write_q + 1'b1;
      end
      if (line_load) begin
        line_q          <= raw_q[raw_read_q[RAW_PTR_W-2:0]] ^ LINE_W'(spill_q);
        spill_q         <= '0;
        line_index_q    <= correct_line_q;
        line_searched_q <= records_q[correct_ptr_q[0]].searched;
        if (correct_line_q == LINE_COUNT_W'(LINES_USED - 1)) begin
          correct_line_q <= '0;
          correct_ptr_q  <= correct_ptr_q + 1'b1;
        end else begin
          correct_line_q <= correct_line_q + 1'b1;
        end
      end
      line_valid_q <= line_load || (line_valid_q && !line_done);

      // Extract
      if (half_fill) begin
        half_q[fill_half_q]       <= fixed_q[fixed_read_q[0]];
        half_valid_q[fill_half_q] <= 1'b1;
        fill_half_q               <= ~fill_half_q;
        fixed_read_q              <= fixed_read_q + 1'b1;
      end
      if (half_release) begin
        half_valid_q[unit_ptr_q[UNIT_PTR_W-1]] <= 1'b0;
      end
      if (take_beat) begin
        out_fifo_q[out_write_q[OUT_PTR_W-2:0]] <= '{
            data: beat_bits,
            last: last_beat,
            tag: extract_record.status.tag
        };
        out_write_q <= out_write_q + 1'b1;
        unit_ptr_q <= unit_next;
        crc_q <= crc_next;
        mask_q <= mask_unit;
        if (last_beat) begin
          result_valid_q[extract_ptr_q[0]] <= 1'b1;
          crc_ok_q[extract_ptr_q[0]] <= (crc_difference == '0);
          lba_case_q[extract_ptr_q[0]] <= preset_difference != '0 &&
              preset_difference[CRC_W-1:LBA_TAG_W] == '0;
          extract_ptr_q <= extract_ptr_q + 1'b1;
          beat_q <= '0;
          block_beat_q <= '0;
        end else begin
          beat_q <= beat_q + 1'b1;
          if (block_beat_q == 6'(BEATS_PER_SUPERBLOCK - 1)) begin
            block_beat_q <= '0;
          end else begin
            block_beat_q <= block_beat_q + 1'b1;
          end
        end
      end

      // Output register
      if (out_load) begin
        tdata_q    <= host_order(out_head.data);
        tlast_q    <= out_head.last;
        tuser_q    <= out_head.tag;
        out_read_q <= out_read_q + 1'b1;
      end else if (out_load_zero) begin
        tdata_q <= '0;
        tlast_q <= (beats_loaded_q == (BEAT_W + 1)'(BEATS - 1));
        tuser_q <= closing_status_q.tag;
      end
      tvalid_q <= tvalid_d;
      if (out_load_zero) begin
        beats_loaded_q <= beats_loaded_q + 1'b1;
      end
      beats_accepted_q <= beats_accepted_d;

      // Status and retirement
      if (status_push) begin
        status_fifo_q[status_write_q[0]] <= status_value;
        status_write_q <= status_write_q + 1'b1;
        if (closing_q) begin
          closing_q <= 1'b0;
        end else begin
          out_ptr_q <= out_ptr_q + 1'b1;
        end
      end
      if (m_st_tvalid_o && m_st_tready_i) begin
        status_read_q <= status_read_q + 1'b1;
      end

      // Flush drops everything but the open packet and queued status
      if (flush_i) begin
        write_ptr_q     <= '0;
        fetch_ptr_q     <= '0;
        correct_ptr_q   <= '0;
        extract_ptr_q   <= '0;
        out_ptr_q       <= '0;
        result_valid_q  <= '0;
        fetch_line_q    <= '0;
        read_inflight_q <= 1'b0;
        raw_write_q     <= '0;
        raw_read_q      <= '0;
        line_valid_q    <= 1'b0;
        correct_line_q  <= '0;
        spill_q         <= '0;
        fixed_write_q   <= '0;
        fixed_read_q    <= '0;
        half_valid_q    <= '0;
        fill_half_q     <= 1'b0;
        unit_ptr_q      <= '0;
        block_beat_q    <= '0;
        beat_q          <= '0;
        mask_q          <= '0;
        out_write_q     <= '0;
        out_read_q      <= '0;
        if (!closing_q) begin
          closing_q        <= tvalid_d || beats_accepted_d != '0;
          closing_status_q <= out_record.status;
          beats_loaded_q   <= beats_accepted_d + (BEAT_W + 1)'(tvalid_d);
        end
      end
    end
  end

  // Ports
  assign m_rd_tvalid_o = tvalid_q;
  assign m_rd_tdata_o = tdata_q;
  assign m_rd_tlast_o = tlast_q;
  assign m_rd_tuser_o = tuser_q;

  assign m_st_tvalid_o = (status_write_q != status_read_q);
  // Gate the unreset FIFO storage, so that the record reads 0 in reset and while none is valid
  assign m_st_tdata_o = m_st_tvalid_o ? STATUS_W'(status_fifo_q[status_read_q[0]]) : '0;

  assign done_valid_o = status_push;

  // Give the completion only with its push
  always_comb begin
    done_o = '0;
    if (status_push) begin
      done_o.timing_lost = status_value.timing_lost;
      done_o.tag         = status_value.tag;
      done_o.op          = OP_READ;
      done_o.code        = status_value.code;
    end
  end

  assign closing_o = closing_q;
  assign status_owed_o = owed_sum[STATUS_OWED_W-1:0];

  // Events for statistics
  always_comb begin
    events_o = '0;
    if (status_push) begin
      events_o[EV_READ_DONE] = (status_value.code == SC_OK);
      events_o[EV_READ_FAILED] = (status_value.code == SC_FAILED ||
                                  status_value.code == SC_MEM_ERROR);
      events_o[EV_CORRECTED]   = (status_value.code == SC_OK) &&
          (status_value.rs_errors != '0 || status_value.rs_erasures != '0);
      events_o[EV_FLUSHED] = (status_value.code == SC_FLUSHED);
    end
  end

  // AXI-Stream rules
  `JH_ASSERT(rd_stable_data, clk_i, rst_ni, tvalid_q && !m_rd_tready_i |=> tvalid_q && $stable
                                            (tdata_q) && $stable(tlast_q) && $stable(tuser_q))
  `JH_ASSERT(st_stable_data, clk_i, rst_ni,
             m_st_tvalid_o && !m_st_tready_i |=> m_st_tvalid_o && $stable(m_st_tdata_o))
  `JH_ASSERT_NEVER(rd_packet_length, clk_i, rst_ni,
                   out_handshake && (tlast_q != (beats_accepted_q == (BEAT_W + 1)'(BEATS - 1))))
  `JH_ASSERT_NEVER(rd_status_overflow, clk_i, rst_ni, status_push && !status_room)
  `JH_ASSERT_NEVER(rd_out_overflow, clk_i, rst_ni, take_beat && !out_room)

  // Results are known before they are used
  `JH_ASSERT_NEVER(rd_status_unchecked, clk_i, rst_ni,
                   status_push && !closing_q && !result_valid_q[out_ptr_q[0]])
  `JH_ASSERT_NEVER(rd_status_pending, clk_i, rst_ni,
                   status_push && !closing_q && out_record.pending)
  `JH_ASSERT_NEVER(rd_last_line_pending, clk_i, rst_ni,
                   line_done && line_last && line_searched_q && result_valid_i)
  `JH_ASSERT_NEVER(
      rd_fix_behind, clk_i, rst_ni,
      line_valid_q && line_searched_q && fix_valid_i && !fix_i.marker && fix_i.line < line_index_q)
  `JH_ASSERT_NEVER(rd_result_without_pending, clk_i, rst_ni,
                   result_valid_i && !records_q[pending_index_q].pending)

  // Status outcomes
  `JH_COVER(rd_crc_mismatch, clk_i, rst_ni,
            status_push && !closing_q && status_value.cause == CAUSE_CRC)
  `JH_COVER(rd_wrong_lba, clk_i, rst_ni,
            status_push && !closing_q && status_value.cause == CAUSE_LBA)
  `JH_COVER(rd_rs_failed, clk_i, rst_ni, status_push && status_value.cause == CAUSE_RS)
  `JH_COVER(rd_erasures_ok, clk_i, rst_ni,
            status_push && status_value.code == SC_OK && status_value.rs_erasures != '0)
  `JH_COVER(rd_memory_corrected, clk_i, rst_ni, status_push && status_value.memory_corrected)
  `JH_COVER(rd_memory_error, clk_i, rst_ni, status_push && status_value.code == SC_MEM_ERROR)
  `JH_COVER(rd_sync_missed, clk_i, rst_ni, status_push && status_value.code == SC_SYNC_MISSED)
  `JH_COVER(rd_aborted, clk_i, rst_ni, status_push && status_value.code == SC_ABORTED)
  `JH_COVER(rd_overrun, clk_i, rst_ni, status_push && status_value.code == SC_OVERRUN)
  `JH_COVER(rd_secondary_sync, clk_i, rst_ni, status_push && status_value.secondary_sync)
  `JH_COVER(rd_asperity, clk_i, rst_ni, status_push && status_value.asperity)
  `JH_COVER(rd_packet_closed, clk_i, rst_ni, status_push && closing_q)
  `JH_COVER(rd_flush_mid_packet, clk_i, rst_ni, flush_i && !closing_q && tvalid_d)
  `JH_COVER(rd_data_held, clk_i, rst_ni, tvalid_q && !m_rd_tready_i)
  `JH_COVER(rd_status_held, clk_i, rst_ni, m_st_tvalid_o && !m_st_tready_i && !status_room)

  // Records owed across a flush
  `JH_ASSERT(rd_owed_closing, clk_i, rst_ni,
             flush_i && !closing_q |-> open_at_flush == (tvalid_d || beats_accepted_d != '0))
  `JH_ASSERT(rd_owed_bounded, clk_i, rst_ni, owed_sum <= (STATUS_OWED_W + 1)'(3))
  `JH_COVER(rd_flush_three_owed, clk_i, rst_ni, flush_i && status_owed_o == STATUS_OWED_W'(3))
  `JH_COVER(rd_flush_record_queued, clk_i, rst_ni, flush_i && status_push)

endmodule
