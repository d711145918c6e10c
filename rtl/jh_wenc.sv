// Write encoder

module jh_wenc
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD)
) (
    input logic     clk_i,
    // The flops take this reset asynchronously and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic     flush_i,
    input jh_pset_t psets_i[PSETS],

    // Host write stream
    input  logic                 s_wr_tvalid_i,
    output logic                 s_wr_tready_o,
    input  logic [   DATA_W-1:0] s_wr_tdata_i,
    input  logic                 s_wr_tlast_i,
    input  logic [LBA_TAG_W-1:0] s_wr_tuser_i,

    // Descriptors and gate
    input  logic             wdesc_valid_i,
    input  jh_write_sector_t wdesc_i,
    input  logic             wr_start_i,
    input  logic             wr_fragment_i,
    input  logic             wr_discard_i,
    input  jh_tag_t          wr_tag_i,
    input  logic             wr_gate_i,
    output logic             wr_done_valid_o,
    output jh_fmt_status_t   wr_done_o,

    // Write driver
    output logic [L-1:0] nrz_o,
    output logic         nrz_enable_o,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  localparam int unsigned QUEUE = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned ADDR_W = 10;
  localparam int unsigned POS_W = 17;
  localparam int unsigned FEED_W = 3 * L;
  localparam int unsigned FEED_COUNT_W = $clog2(FEED_W + 1);
  localparam int unsigned LANE_W = $clog2(L + 1);
  localparam int unsigned OWED_W = 8;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_READY,
    BUF_WRITE
  } buf_state_e;

  typedef enum logic [1:0] {
    GATE_IDLE,
    GATE_WRITE,
    GATE_UNDERRUN,
    GATE_PATTERN
  } gate_mode_e;

  typedef struct packed {
    jh_tag_t  tag;
    jh_code_e code;
  } status_t;

  // Descriptors whose gate has not yet risen, in the order of the recovery unit's write queue
  jh_write_sector_t entry_desc_q[QUEUE];
  logic [QUEUE-1:0] entry_valid_q;
  logic [QUEUE-1:0] entry_packet_done_q;
  logic [QUEUE-1:0] entry_reported_q;
  logic [QUEUE-1:0] entry_has_buffer_q;
  logic [QUEUE-1:0] entry_buffer_q;
  logic [QUEUE_W-1:0] head_q;
  logic [QUEUE_W-1:0] tail_q;
  logic [QUEUE_W-1:0] packet_q;
  logic [QUEUE_W:0] queue_count_q;

  // Buffers, encoder and framer ownership
  buf_state_e buffer_state_q[BUFFERS];
  logic encoder_valid_q;
  logic encoder_buffer_q;
  logic [QUEUE_W-1:0] encoder_entry_q;

  // Stream position and packets owed to descriptors that left the queue without one
  logic [BEAT_W-1:0] beat_q;
  logic [OWED_W-1:0] owed_q;

  // Sector of the current or last gate, held across the gap of a split sector
  logic [L-1:0] frame_nrz;
  logic gate_q;
  gate_mode_e gate_mode_q;
  jh_tag_t gate_tag_q;
  logic gate_buffer_q;
  logic gate_split_q;
  logic gate_second_q;
  logic gate_reported_q;
  logic split_wait_q;

  // Stream decisions for the packet at the head of the packet order
  logic owed_mode;
  logic packet_entry_valid;
  logic packet_drop;
  logic packet_encode;
  logic packet_finish;
  logic encoder_beat_ready;
  logic beat_take;
  logic beat_bad;
  logic stream_error;
  jh_write_sector_t packet_desc;

  assign packet_desc = entry_desc_q[packet_q];
  assign owed_mode = (owed_q != '0);
  assign packet_entry_valid = entry_valid_q[packet_q] && !entry_packet_done_q[packet_q];
  assign packet_drop = !owed_mode && packet_entry_valid && entry_reported_q[packet_q];
  assign packet_encode = !owed_mode && packet_entry_valid && !packet_drop && encoder_valid_q &&
      (encoder_entry_q == packet_q);
  assign s_wr_tready_o = !flush_i && (owed_mode || packet_drop ||
                                      (packet_encode && encoder_beat_ready));
  assign beat_take = s_wr_tvalid_i && s_wr_tready_o;
  assign beat_bad = (s_wr_tuser_i != packet_desc.lba[LBA_TAG_W-1:0]) ||
      (s_wr_tlast_i != (beat_q == LAST_BEAT));
  assign packet_finish = beat_take && !owed_mode && s_wr_tlast_i;
  assign stream_error = packet_encode && beat_take && beat_bad;

  // Gate rise: the first fragment takes the queue head, the second returns to the held sector
  logic [BUFFERS-1:0] primed;
  logic gate_rise;
  logic gate_fall;
  logic gate_take;
  logic gate_second;
  jh_tag_t head_tag;
  logic head_split;
  logic head_buffer;
  logic head_ready;
  logic second_ready;
  logic write_buffer;

  assign gate_rise = wr_gate_i && !gate_q && !flush_i;
  assign gate_fall = gate_q && !wr_gate_i;
  assign head_tag = entry_desc_q[head_q].tag;
  assign head_split = entry_desc_q[head_q].split;
  assign head_buffer = entry_buffer_q[head_q];
  assign gate_take = gate_rise && wr_start_i && !wr_fragment_i && entry_valid_q[head_q] &&
      head_tag == wr_tag_i;
  assign gate_second = gate_rise && wr_start_i && wr_fragment_i && split_wait_q;
  assign head_ready = entry_has_buffer_q[head_q] && buffer_state_q[head_buffer] == BUF_READY &&
      primed[head_buffer];
  assign second_ready = buffer_state_q[gate_buffer_q] == BUF_WRITE && primed[gate_buffer_q];
  assign write_buffer = gate_second ? gate_buffer_q : head_buffer;

  logic gate_write;
  logic gate_underrun;
  logic take_underrun;
  logic owe_packet;
  logic end_write;
  logic end_first;
  logic first_cut;
  logic frame_reached;
  logic end_sector;
  logic end_underrun;

  // A head whose packet was bad has reported already and writes the pattern
  assign take_underrun = gate_take && !entry_reported_q[head_q] && !head_ready;
  assign gate_write = (gate_take && !entry_reported_q[head_q] && head_ready) ||
      (gate_second && second_ready);
  assign gate_underrun = take_underrun || (gate_second && !second_ready);
  // The rest of a packet that has not finished is dropped as an owed packet
  assign owe_packet = gate_take && !entry_packet_done_q[head_q] && !packet_finish;
  assign end_write = gate_fall && (gate_mode_q == GATE_WRITE);
  // A first fragment that falls before its last codeword bit is written ends its sector
  assign end_first = end_write && gate_split_q && !gate_second_q && frame_reached;
  assign first_cut = end_write && gate_split_q && !gate_second_q && !frame_reached;
  assign end_sector = end_write && !end_first;
  assign end_underrun = gate_fall && (gate_mode_q == GATE_UNDERRUN);

  // Arm the encoder for the next packet once a buffer is free
  logic free_buffer_found;
  logic free_buffer;
  logic arm;
  // Only the write fields of the parameter set are used here
  /* verilator lint_off UNUSEDSIGNAL */
  jh_pset_t arm_pset;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    free_buffer_found = 1'b0;
    free_buffer = 1'b0;
    for (int index = BUFFERS - 1; index >= 0; index--) begin
      if (buffer_state_q[index] == BUF_FREE) begin
        free_buffer_found = 1'b1;
        free_buffer = index[0];
      end
    end
  end

  assign arm = !flush_i && !wr_discard_i && !owed_mode && packet_entry_valid && !packet_drop &&
      !encoder_valid_q && free_buffer_found && !owe_packet;
  assign arm_pset = psets_i[packet_desc.pset];

  // Encoder
  logic encoder_done;
  logic encoder_busy;
  logic encoder_abort;
  logic encoder_drop;
  logic [CRC_W-1:0] crc_preset;
  logic enc_ram_enable;
  logic enc_ram_write;
  logic [ADDR_W-1:0] enc_ram_address;
  logic [DATA_W-1:0] enc_ram_write_data;
  logic [DATA_W-1:0] enc_ram_read_data;

  assign crc_preset = packet_desc.lba[CRC_W-1:0] ^
      {packet_desc.lba[LBA_W-1:CRC_W], {(2 * CRC_W - LBA_W) {1'b0}}};

  // Drop the encode when its sector underruns, its packet is bad or a gate error discards it
  assign encoder_drop = encoder_valid_q &&
      ((take_underrun && head_q == encoder_entry_q) || stream_error);
  assign encoder_abort = flush_i || wr_discard_i || encoder_drop;

  jh_wenc_enc u_enc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (encoder_abort),
      .start_i         (arm),
      .crc_preset_i    (crc_preset),
      .parity_count_i  (arm_pset.rs_parity),
      .beat_ready_o    (encoder_beat_ready),
      .beat_valid_i    (packet_encode && beat_take && !beat_bad),
      .beat_i          (s_wr_tdata_i),
      .beat_last_i     (s_wr_tlast_i),
      .busy_o          (encoder_busy),
      .done_o          (encoder_done),
      .ram_enable_o    (enc_ram_enable),
      .ram_write_o     (enc_ram_write),
      .ram_address_o   (enc_ram_address),
      .ram_write_data_o(enc_ram_write_data),
      .ram_read_data_i (enc_ram_read_data)
  );

  // Framing context of each buffer, taken when its encode starts
  logic [BUFFERS-1:0][11:0] ctx_preamble_q;
  logic [BUFFERS-1:0][7:0] ctx_split_preamble_q;
  logic [BUFFERS-1:0][MARK_MAX-1:0] ctx_mark_primary_q;
  logic [BUFFERS-1:0][MARK_MAX-1:0] ctx_mark_secondary_q;
  logic [BUFFERS-1:0][MARK_LEN_W-1:0] ctx_mark_len_q;
  logic [BUFFERS-1:0][INDEX_W-1:0] ctx_secondary_q;
  logic [BUFFERS-1:0] ctx_split_q;
  logic [BUFFERS-1:0][INDEX_W-1:0] ctx_split_bit_q;
  logic [BUFFERS-1:0][1:0][POS_W-1:0] layout_preamble_end;
  logic [BUFFERS-1:0][1:0][POS_W-1:0] layout_primary_end;
  logic [BUFFERS-1:0][1:0][POS_W-1:0] layout_first_end;
  logic [BUFFERS-1:0][1:0][POS_W-1:0] layout_secondary_end;
  logic [BUFFERS-1:0][1:0][POS_W-1:0] layout_second_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_preamble_q <= '0;
      ctx_split_preamble_q <= '0;
      ctx_mark_primary_q <= '0;
      ctx_mark_secondary_q <= '0;
      ctx_mark_len_q <= '0;
      ctx_secondary_q <= '0;
      ctx_split_q <= '0;
      ctx_split_bit_q <= '0;
    end else if (arm) begin
      ctx_preamble_q[free_buffer] <= arm_pset.preamble_bits;
      ctx_split_preamble_q[free_buffer] <= arm_pset.split_preamble_bits;
      ctx_mark_primary_q[free_buffer] <= arm_pset.mark_primary;
      ctx_mark_secondary_q[free_buffer] <= arm_pset.mark_secondary;
      ctx_mark_len_q[free_buffer] <= arm_pset.mark_len;
      ctx_secondary_q[free_buffer] <= arm_pset.secondary_offset;
      ctx_split_q[free_buffer] <= packet_desc.split;
      ctx_split_bit_q[free_buffer] <= packet_desc.split_bit;
    end
  end

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_layout
    logic [POS_W-1:0] first_stop;

    assign first_stop = ctx_split_q[buffer] ? POS_W'(ctx_split_bit_q[buffer]) : POS_W'(CW_BITS);

    jh_wenc_layout u_first (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .preamble_bits_i   (POS_W'(ctx_preamble_q[buffer])),
        .mark_len_i        (ctx_mark_len_q[buffer]),
        .secondary_offset_i(ctx_secondary_q[buffer]),
        .start_bit_i       ('0),
        .end_bit_i         (first_stop),
        .preamble_end_o    (layout_preamble_end[buffer][0]),
        .primary_end_o     (layout_primary_end[buffer][0]),
        .first_end_o       (layout_first_end[buffer][0]),
        .secondary_end_o   (layout_secondary_end[buffer][0]),
        .second_end_o      (layout_second_end[buffer][0])
    );

    jh_wenc_layout u_second (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .preamble_bits_i   (POS_W'(ctx_split_preamble_q[buffer])),
        .mark_len_i        (ctx_mark_len_q[buffer]),
        .secondary_offset_i(ctx_secondary_q[buffer]),
        .start_bit_i       (POS_W'(ctx_split_bit_q[buffer])),
        .end_bit_i         (POS_W'(CW_BITS)),
        .preamble_end_o    (layout_preamble_end[buffer][1]),
        .primary_end_o     (layout_primary_end[buffer][1]),
        .first_end_o       (layout_first_end[buffer][1]),
        .secondary_end_o   (layout_secondary_end[buffer][1]),
        .second_end_o      (layout_second_end[buffer][1])
    );
  end

  // Framer and the written-order feed of each buffer
  logic [BUFFERS-1:0] feed_prime;
  logic [BUFFERS-1:0] feed_release;
  logic [BUFFERS-1:0][FEED_W-1:0] feed_written;
  logic [BUFFERS-1:0][FEED_COUNT_W-1:0] feed_count;
  logic [BUFFERS-1:0][LANE_W-1:0] feed_consume;
  logic [BUFFERS-1:0] feed_ram_enable;
  logic [BUFFERS-1:0][ADDR_W-1:0] feed_ram_address;
  logic [LANE_W-1:0] frame_consume;
  logic frame_start;
  logic fragment;
  logic drop_buffer;
  logic drop_index;
  logic [POS_W-1:0] start_preamble_end;
  logic [POS_W-1:0] start_primary_end;
  logic [POS_W-1:0] start_first_end;
  logic [POS_W-1:0] start_secondary_end;
  logic [POS_W-1:0] start_second_end;

  // An underrun sector gives up its finished buffer, or the buffer of its first fragment. The
  // encoder drop frees a buffer that is still filling.
  assign drop_buffer = (take_underrun && entry_has_buffer_q[head_q] &&
                        buffer_state_q[head_buffer] == BUF_READY) ||
      (gate_second && !second_ready);
  assign drop_index = gate_second ? gate_buffer_q : head_buffer;

  always_comb begin
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      feed_prime[buffer] = (buffer_state_q[buffer] == BUF_READY);
      feed_release[buffer] = flush_i || (end_sector && gate_buffer_q == buffer[0]) ||
          (drop_buffer && drop_index == buffer[0]) ||
          (wr_discard_i && buffer_state_q[buffer] == BUF_READY);
      feed_consume[buffer] = (gate_mode_q == GATE_WRITE && gate_buffer_q == buffer[0]) ?
          frame_consume : '0;
    end
  end

  assign frame_start = gate_rise;
  assign fragment = gate_second;

  always_comb begin
    start_preamble_end = '0;
    start_primary_end = '0;
    start_first_end = '0;
    start_secondary_end = '0;
    start_second_end = '0;
    if (gate_write) begin
      start_preamble_end = layout_preamble_end[write_buffer][fragment];
      start_primary_end = layout_primary_end[write_buffer][fragment];
      start_first_end = layout_first_end[write_buffer][fragment];
      start_secondary_end = layout_secondary_end[write_buffer][fragment];
      start_second_end = layout_second_end[write_buffer][fragment];
    end
  end

  jh_wenc_frame #(
      .L(L)
  ) u_frame (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (frame_start),
      .gate_i          (wr_gate_i),
      .preamble_end_i  (start_preamble_end),
      .primary_end_i   (start_primary_end),
      .first_end_i     (start_first_end),
      .secondary_end_i (start_secondary_end),
      .second_end_i    (start_second_end),
      .mark_primary_i  (ctx_mark_primary_q[write_buffer]),
      .mark_secondary_i(ctx_mark_secondary_q[write_buffer]),
      .mark_len_i      (ctx_mark_len_q[write_buffer]),
      .written_i       (feed_written[gate_buffer_q]),
      .consume_o       (frame_consume),
      .nrz_o           (frame_nrz),
      .reached_o       (frame_reached)
  );

  // Codeword buffers, each driven by the encoder while it fills and by the framer after
  logic [BUFFERS-1:0][DATA_W-1:0] buffer_read_data;

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    logic by_encoder;
    logic by_framer;

    assign by_encoder = encoder_valid_q && (encoder_buffer_q == buffer[0]);
    assign by_framer  = !by_encoder;

    jh_wenc_feed #(
        .L(L)
    ) u_feed (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .prime_i        (feed_prime[buffer]),
        .release_i      (feed_release[buffer]),
        .primed_o       (primed[buffer]),
        .ram_enable_o   (feed_ram_enable[buffer]),
        .ram_address_o  (feed_ram_address[buffer]),
        .ram_read_data_i(buffer_read_data[buffer]),
        .consume_i      (feed_consume[buffer]),
        .written_o      (feed_written[buffer]),
        .count_o        (feed_count[buffer])
    );

    jh_wenc_buf u_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .enable_i    ((by_encoder && enc_ram_enable) || (by_framer && feed_ram_enable[buffer])),
        .write_i     (by_encoder && enc_ram_write),
        .address_i   (by_encoder ? enc_ram_address : feed_ram_address[buffer]),
        .write_data_i(enc_ram_write_data),
        .read_data_o (buffer_read_data[buffer])
    );

    `JH_ASSERT(
        encoder_owns_filling_a, clk_i, rst_ni,
        (buffer_state_q[buffer] == BUF_FILL) == (encoder_valid_q && encoder_buffer_q == buffer[0]))
    `JH_ASSERT_NEVER(feed_reads_filling_a, clk_i, rst_ni, by_encoder && feed_ram_enable[buffer])
    `JH_ASSERT_NEVER(feed_reads_free_a, clk_i, rst_ni,
                     feed_ram_enable[buffer] && buffer_state_q[buffer] == BUF_FREE)
    `JH_ASSERT_NEVER(consume_unready_a, clk_i, rst_ni,
                     feed_consume[buffer] != '0 && buffer_state_q[buffer] != BUF_WRITE)
  end

  assign enc_ram_read_data = buffer_read_data[encoder_buffer_q];

  // Status pushes, from the gate side and from the stream side
  logic push_gate;
  logic push_stream;
  status_t gate_status;
  status_t stream_status;

  // A packet found bad in the clock of its underrun has already reported
  assign push_gate = (end_sector || end_underrun) && !flush_i && !gate_reported_q;
  assign push_stream = stream_error && !flush_i && !wr_discard_i;
  assign gate_status.tag = gate_tag_q;
  assign gate_status.code = end_underrun ? SC_UNDERRUN : (first_cut ? SC_ABORTED : SC_WRITTEN);
  assign stream_status.tag = packet_desc.tag;
  assign stream_status.code = SC_WRITE_ERROR;

  // Descriptor, buffer and gate bookkeeping
  logic desc_take;
  logic [QUEUE_W:0] open_packets;
  logic [OWED_W-1:0] owed_next;
  logic [OWED_W-1:0] owed_discard;

  assign desc_take = wdesc_valid_i && !flush_i;

  // Count the packets still owed to the queue when it is emptied
  always_comb begin
    open_packets = '0;
    for (int unsigned index = 0; index < QUEUE; index++) begin
      if (entry_valid_q[index] && !entry_packet_done_q[index]) open_packets = open_packets + 1'b1;
    end
    owed_next = owed_q + OWED_W'(owe_packet) - OWED_W'(owed_mode && beat_take && s_wr_tlast_i);
    owed_discard = owed_next + OWED_W'(open_packets) - OWED_W'(packet_finish) +
        OWED_W'(wr_discard_i && desc_take);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_packet_done_q <= '0;
      entry_reported_q <= '0;
      entry_has_buffer_q <= '0;
      entry_buffer_q <= '0;
      for (int unsigned index = 0; index < QUEUE; index++) entry_desc_q[index] <= '0;
      head_q <= '0;
      tail_q <= '0;
      packet_q <= '0;
      queue_count_q <= '0;
      for (int unsigned index = 0; index < BUFFERS; index++) buffer_state_q[index] <= BUF_FREE;
      encoder_valid_q <= 1'b0;
      encoder_buffer_q <= 1'b0;
      encoder_entry_q <= '0;
      beat_q <= '0;
      owed_q <= '0;
      gate_q <= 1'b0;
      gate_mode_q <= GATE_IDLE;
      gate_tag_q <= '0;
      gate_buffer_q <= 1'b0;
      gate_split_q <= 1'b0;
      gate_second_q <= 1'b0;
      gate_reported_q <= 1'b0;
      split_wait_q <= 1'b0;
    end else begin
      gate_q <= wr_gate_i;

      // Packet position survives a flush so that the stream stays in step
      if (beat_take) beat_q <= s_wr_tlast_i ? '0 : beat_q + 1'b1;

      if (flush_i) begin
        entry_valid_q <= '0;
        head_q <= '0;
        tail_q <= '0;
        packet_q <= '0;
        queue_count_q <= '0;
        for (int unsigned index = 0; index < BUFFERS; index++) buffer_state_q[index] <= BUF_FREE;
        encoder_valid_q <= 1'b0;
        owed_q <= owed_discard;
        gate_mode_q <= GATE_IDLE;
        split_wait_q <= 1'b0;
      end else if (wr_discard_i) begin
        // Empty the queue and its buffers, and leave the sector at the gate alone
        entry_valid_q <= '0;
        head_q <= '0;
        tail_q <= '0;
        packet_q <= '0;
        queue_count_q <= '0;
        for (int unsigned index = 0; index < BUFFERS; index++) begin
          if (buffer_state_q[index] != BUF_WRITE) buffer_state_q[index] <= BUF_FREE;
        end
        encoder_valid_q <= 1'b0;
        owed_q <= owed_discard;
        if (gate_fall) begin
          gate_mode_q <= GATE_IDLE;
          if (end_first) split_wait_q <= 1'b1;
          if (end_sector) buffer_state_q[gate_buffer_q] <= BUF_FREE;
        end
      end else begin
        owed_q <= owed_next;

        // Accept descriptors and hand the head to its gate
        if (desc_take) begin
          entry_desc_q[tail_q] <= wdesc_i;
          entry_valid_q[tail_q] <= 1'b1;
          entry_packet_done_q[tail_q] <= 1'b0;
          entry_reported_q[tail_q] <= 1'b0;
          entry_has_buffer_q[tail_q] <= 1'b0;
          tail_q <= tail_q + 1'b1;
        end
        if (gate_take) begin
          entry_valid_q[head_q] <= 1'b0;
          head_q <= head_q + 1'b1;
        end
        queue_count_q <= queue_count_q + (QUEUE_W + 1)'(desc_take) - (QUEUE_W + 1)'(gate_take);

        // Start an encode
        if (arm) begin
          encoder_valid_q <= 1'b1;
          encoder_buffer_q <= free_buffer;
          encoder_entry_q <= packet_q;
          buffer_state_q[free_buffer] <= BUF_FILL;
          entry_has_buffer_q[packet_q] <= 1'b1;
          entry_buffer_q[packet_q] <= free_buffer;
        end

        // Finish, discard or give up packets
        if (packet_finish) entry_packet_done_q[packet_q] <= 1'b1;
        if (packet_finish || owe_packet) packet_q <= packet_q + 1'b1;
        if (stream_error) begin
          entry_reported_q[packet_q]   <= 1'b1;
          entry_has_buffer_q[packet_q] <= 1'b0;
        end

        // Encode finished or dropped
        if (encoder_done && encoder_valid_q) begin
          encoder_valid_q <= 1'b0;
          buffer_state_q[encoder_buffer_q] <= BUF_READY;
        end
        if (encoder_drop) begin
          encoder_valid_q <= 1'b0;
          buffer_state_q[encoder_buffer_q] <= BUF_FREE;
        end

        // Gate rise
        if (gate_rise) begin
          if (gate_take) begin
            gate_tag_q <= wr_tag_i;
            gate_split_q <= head_split;
            gate_second_q <= 1'b0;
            gate_reported_q <= stream_error && packet_q == head_q;
          end else if (gate_second) begin
            gate_second_q <= 1'b1;
            split_wait_q  <= 1'b0;
          end
          gate_buffer_q <= write_buffer;
          if (gate_write) begin
            gate_mode_q <= GATE_WRITE;
            buffer_state_q[write_buffer] <= BUF_WRITE;
          end else if (gate_underrun) begin
            gate_mode_q <= GATE_UNDERRUN;
            if (drop_buffer) buffer_state_q[drop_index] <= BUF_FREE;
          end else begin
            gate_mode_q <= GATE_PATTERN;
          end
        end

        // Gate fall
        if (gate_fall) begin
          gate_mode_q <= GATE_IDLE;
          if (end_first) split_wait_q <= 1'b1;
          if (end_sector) buffer_state_q[gate_buffer_q] <= BUF_FREE;
        end
      end
    end
  end

  // Status queue
  jh_wenc_status u_status (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .push_gate_i    (push_gate),
      .gate_tag_i     (gate_status.tag),
      .gate_code_i    (gate_status.code),
      .push_stream_i  (push_stream),
      .stream_tag_i   (stream_status.tag),
      .stream_code_i  (stream_status.code),
      .wr_done_valid_o(wr_done_valid_o),
      .wr_done_o      (wr_done_o),
      .events_o       (events_o)
  );

  // Align the write driver enable with the framer latency
  logic [1:0] enable_q;
  logic enable_hold_q;

  // A soft reset drops the enable at once and keeps it low until the gate falls, so a gate that
  // stays high writes nothing more and the next write sector starts on a fresh rise.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
      enable_hold_q <= 1'b0;
    end else if (flush_i) begin
      enable_q <= '0;
      enable_hold_q <= wr_gate_i;
    end else begin
      enable_q <= {enable_q[0], wr_gate_i && !enable_hold_q};
      enable_hold_q <= enable_hold_q && wr_gate_i;
    end
  end

  assign nrz_enable_o = enable_q[1];
  assign nrz_o        = enable_q[1] ? frame_nrz : '0;

  `JH_ASSERT(host_holds_beat_a, clk_i, rst_ni,
             s_wr_tvalid_i && !s_wr_tready_o |=> s_wr_tvalid_i && $stable(s_wr_tdata_i) && $stable
             (s_wr_tlast_i) && $stable(s_wr_tuser_i))
  `JH_ASSERT_NEVER(tready_in_flush_a, clk_i, rst_ni, flush_i && s_wr_tready_o)
  `JH_ASSERT_NEVER(desc_in_flush_a, clk_i, rst_ni, flush_i && wdesc_valid_i)
  `JH_ASSERT_NEVER(report_twice_a, clk_i, rst_ni, push_stream && entry_reported_q[packet_q])
  `JH_ASSERT_NEVER(written_after_report_a, clk_i, rst_ni, end_sector && gate_reported_q)
  `JH_ASSERT_NEVER(queue_overflow_a, clk_i, rst_ni,
                   desc_take && !gate_take && queue_count_q == (QUEUE_W + 1)'(QUEUE))
  `JH_ASSERT_NEVER(owed_overflow_a, clk_i, rst_ni, owe_packet && owed_q == '1)
  `JH_ASSERT_NEVER(owed_not_packet_head_a, clk_i, rst_ni, owe_packet && packet_q != head_q)
  `JH_ASSERT_NEVER(discard_at_take_a, clk_i, rst_ni, wr_discard_i && (gate_take || gate_second))
  `JH_ASSERT_NEVER(
      frame_starved_a, clk_i, rst_ni,
      gate_mode_q == GATE_WRITE && FEED_COUNT_W'(frame_consume) > feed_count[gate_buffer_q])
  `JH_ASSERT(encoder_owner_busy_a, clk_i, rst_ni, encoder_valid_q |-> encoder_busy || encoder_done)
  `JH_ASSERT_KNOWN(tready_known_a, clk_i, rst_ni, s_wr_tready_o)

  // Write errors, gate errors and soft resets
  `JH_COVER(underrun_c, clk_i, rst_ni, gate_underrun)
  `JH_COVER(underrun_encoding_c, clk_i, rst_ni,
            take_underrun && encoder_valid_q && head_q == encoder_entry_q)
  `JH_COVER(underrun_packet_owed_c, clk_i, rst_ni, owe_packet && !entry_reported_q[head_q])
  `JH_COVER(second_underrun_c, clk_i, rst_ni, gate_second && !second_ready)
  `JH_COVER(tag_mismatch_c, clk_i, rst_ni,
            stream_error && s_wr_tuser_i != packet_desc.lba[LBA_TAG_W-1:0])
  `JH_COVER(tlast_misplaced_c, clk_i, rst_ni,
            stream_error && s_wr_tlast_i != (beat_q == LAST_BEAT))
  `JH_COVER(pattern_gate_c, clk_i, rst_ni, gate_rise && !gate_write && !gate_underrun)
  `JH_COVER(split_first_fragment_c, clk_i, rst_ni, end_first)
  `JH_COVER(split_first_cut_c, clk_i, rst_ni, first_cut)
  `JH_COVER(flush_mid_packet_c, clk_i, rst_ni, flush_i && beat_q != '0)
  `JH_COVER(flush_gate_high_c, clk_i, rst_ni, flush_i && gate_mode_q == GATE_WRITE)
  `JH_COVER(discard_mid_packet_c, clk_i, rst_ni, wr_discard_i && beat_q != '0)
  `JH_COVER(discard_encoding_c, clk_i, rst_ni, wr_discard_i && encoder_valid_q)
  `JH_COVER(discard_ready_c, clk_i, rst_ni,
            wr_discard_i && (buffer_state_q[0] == BUF_READY || buffer_state_q[1] == BUF_READY))
  `JH_COVER(discard_split_wait_c, clk_i, rst_ni, wr_discard_i && split_wait_q)
  `JH_COVER(owed_beat_taken_c, clk_i, rst_ni, owed_mode && beat_take)

endmodule
