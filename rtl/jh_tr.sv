// Timing recovery and sync marks

module jh_tr
  import jh_pkg::*;
#(
    parameter jh_build_e BUILD = BUILD_LARGE,
    localparam int unsigned L = lanes(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Sector
    input logic            rd_start_i,
    input logic            rd_fragment_i,
    input logic            rd_gate_i,
    input jh_read_sector_t rd_sector_i,
    input jh_pset_t        pset_i,

    // Samples and decisions
    input logic           eq_valid_i,
    input jh_eq_t [L-1:0] eq_sample_i,
    input logic           asperity_i,
    input logic           early_valid_i,
    input logic   [L-1:0] early_bits_i,

    // Timing front end
    output logic [PI_W-1:0] pi_code_o,
    output logic            hold_o,

    // Sync search and codeword origin
    output logic     window_start_o,
    output logic     window_active_o,
    output logic     sync_valid_o,
    output jh_sync_t sync_o,

    // Lock judgement of the read whose gate rose last
    output logic timing_lost_o,

    output logic [EVENTS-1:0] events_o
);

  `include "jh_assert.svh"

  // Build constants, with the early-decision latency of jh_vit
  localparam int unsigned EARLY_LATENCY = early_latency(BUILD);
  localparam int unsigned LANE_SHIFT = $clog2(L);
  localparam int unsigned FE_LATENCY = 4;
  // Measure from the first block sampled at the code of the start clock, and end 8 bits
  // before the mark of a 64-bit split preamble so that its ISI stays out of the sums
  localparam int unsigned ZPS_FIRST = PI_LATENCY * L;
  localparam int unsigned ZPS_LIMIT = 56;
  localparam int unsigned ZPS_END = (ZPS_FIRST + 32 < ZPS_LIMIT) ? ZPS_FIRST + 32 : ZPS_LIMIT;
  localparam int unsigned ZPS_STEPS = 8;
  localparam int unsigned ZPS_CLOCKS = ZPS_STEPS + 3;
  localparam int unsigned JUMP_BLOCK = ZPS_END / L + ZPS_CLOCKS - 1;
  localparam int unsigned PREAMBLE_GUARD = 4;
  localparam int unsigned PIPE_DELAY = 7;
  localparam int unsigned PLANT_DELAY_MAX = 7;
  localparam int unsigned PLANT_DEPTH = PLANT_DELAY_MAX + PIPE_DELAY + EARLY_LATENCY;
  localparam int unsigned ACQ_LEVEL = 32;
  localparam int unsigned ERROR_SCALE = 4;
  localparam int unsigned UPDATE_DELAY = 3;
  localparam int unsigned FRAGMENT_GAP = 32;
  localparam int unsigned LOCK_UNIT_SHIFT = 5;
  // The lock monitor averages errors of eight bits in either build, so that one threshold
  // holds for both. The small build pairs consecutive tracking blocks.
  localparam int unsigned LOCK_BLOCKS = MAX_LANES / L;
  localparam int unsigned LOCK_SHIFT = $clog2(MAX_LANES);

  // Widths
  localparam int unsigned BLOCK_W = 14;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned PHASE_FRAC = 8;
  localparam int unsigned PHASE_W = PI_W + PHASE_FRAC;
  localparam int unsigned FREQ_W = 16;
  localparam int unsigned FREQ_FRAC = 5;
  localparam int unsigned FREQ_FINE_W = FREQ_W + FREQ_FRAC;
  localparam int unsigned DAMP_SHIFT = 2;
  localparam int unsigned PLANT_W = 24;
  localparam int unsigned IDEAL_W = TARGET_W + 3;
  localparam int unsigned TED_W = EQ_W + IDEAL_W + 1;
  localparam int unsigned SUM_TED_W = TED_W + LANE_SHIFT;
  localparam int unsigned WIDE_W = 32;
  localparam int unsigned POS_W = 20;
  localparam int unsigned GAP_W = $clog2(FRAGMENT_GAP + 1);
  localparam int unsigned PREAMBLE_W = $bits(pset_i.preamble_bits);
  localparam int unsigned SINCE_W = $clog2(FE_LATENCY + 1);
  localparam int unsigned MAGNITUDE_W = 16;
  localparam int unsigned LOCK_W = 32;

  typedef logic signed [CORDIC_W-1:0] cordic_t;
  typedef logic signed [IDEAL_W-1:0] ideal_t;
  typedef logic signed [TED_W-1:0] ted_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [POS_W-1:0] pos_t;

  // CORDIC angles in 1/16 PI step
  localparam int ANGLE[ZPS_STEPS] = '{1024, 605, 319, 162, 81, 41, 20, 10};

  logic clear;
  logic fragment;
  logic restart;
  assign clear = rd_start_i | flush_i;
  assign fragment = rd_fragment_i & ~clear;
  assign restart = clear | fragment;

  // Framing of the fragment in progress
  logic second_q;
  logic first_of_split;
  logic has_secondary;
  logic [PREAMBLE_W-1:0] preamble;
  pos_t secondary_offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (clear) begin
      second_q <= 1'b0;
    end else if (fragment) begin
      second_q <= 1'b1;
    end
  end

  // Place the secondary mark in whichever fragment holds it
  assign first_of_split = rd_sector_i.split & ~second_q;
  assign preamble = second_q ? PREAMBLE_W'(pset_i.split_preamble_bits) : pset_i.preamble_bits;
  assign has_secondary = second_q ? (pset_i.secondary_offset >= rd_sector_i.split_bit)
      : !(first_of_split && pset_i.secondary_offset >= rd_sector_i.split_bit);
  assign secondary_offset = second_q ?
      pos_t'(pset_i.secondary_offset) - pos_t'(rd_sector_i.split_bit) :
      pos_t'(pset_i.secondary_offset);

  // Count the clocks since the read start
  // Blocks that reach jh_tr less than FE_LATENCY clocks after rd_start_i were gated before it,
  // so they belong to the previous read and are dropped here.
  logic [SINCE_W-1:0] since_start_q;
  logic own_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= SINCE_W'(FE_LATENCY);
    end else if (rd_start_i) begin
      since_start_q <= SINCE_W'(1);
    end else if (since_start_q != SINCE_W'(FE_LATENCY)) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  assign own_block = eq_valid_i & (since_start_q == SINCE_W'(FE_LATENCY));

  // Sector clock and window
  logic sector_q;
  logic [BLOCK_W-1:0] block_q;
  logic window_open_q;
  logic ended_q;
  logic [BLOCK_W-1:0] window_block;
  logic [BLOCK_W-1:0] half_window;
  logic in_sector;
  logic stopping;

  assign half_window = BLOCK_W'(pset_i.search_window >> 1);
  assign window_block = (BLOCK_W'(preamble) >= half_window) ?
      BLOCK_W'((BLOCK_W'(preamble) - half_window) >> LANE_SHIFT) : '0;
  assign in_sector = sector_q & own_block & ~ended_q;
  assign window_start_o = in_sector & ~window_open_q & (block_q == window_block);
  assign window_active_o = in_sector & (window_open_q | (block_q == window_block));
  // Stop at the gate fall also when the window never opened
  assign stopping = ended_q | ((block_q != '0) & ~eq_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sector_q      <= 1'b0;
      block_q       <= '0;
      window_open_q <= 1'b0;
      ended_q       <= 1'b0;
    end else if (restart) begin
      sector_q      <= ~flush_i & (rd_start_i | sector_q);
      block_q       <= '0;
      window_open_q <= 1'b0;
      ended_q       <= 1'b0;
    end else begin
      if (in_sector && block_q != '1) begin
        block_q <= block_q + 1'b1;
      end
      if (window_start_o) begin
        window_open_q <= 1'b1;
      end
      if (block_q != '0 && !eq_valid_i) begin
        ended_q <= 1'b1;
      end
    end
  end

  // Zero-phase start measurement
  logic zps_block;
  cordic_t i_sum_q;
  cordic_t q_sum_q;
  logic [3:0] zps_step_q;
  cordic_t x_q;
  cordic_t y_q;
  cordic_t z_q;
  logic jump;
  cordic_t jump_signed;
  logic [PI_W-1:0] jump_steps;

  assign zps_block = in_sector && (block_q >= BLOCK_W'(ZPS_FIRST / L))
      && (block_q < BLOCK_W'(ZPS_END / L));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_sum_q <= '0;
      q_sum_q <= '0;
    end else if (restart) begin
      i_sum_q <= '0;
      q_sum_q <= '0;
    end else if (zps_block) begin
      cordic_t i_sum;
      cordic_t q_sum;
      i_sum = i_sum_q;
      q_sum = q_sum_q;
      for (int k = 0; k < L; k++) begin
        case (k % 4)
          0: i_sum += cordic_t'(eq_sample_i[k]);
          1: q_sum += cordic_t'(eq_sample_i[k]);
          2: i_sum -= cordic_t'(eq_sample_i[k]);
          default: q_sum -= cordic_t'(eq_sample_i[k]);
        endcase
      end
      i_sum_q <= i_sum;
      q_sum_q <= q_sum;
    end
  end

  // Fold, rotate and jump, one step a clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zps_step_q <= '0;
      x_q        <= '0;
      y_q        <= '0;
      z_q        <= '0;
    end else if (restart) begin
      zps_step_q <= '0;
      x_q        <= '0;
      y_q        <= '0;
      z_q        <= '0;
    end else begin
      if (zps_block && block_q == BLOCK_W'(ZPS_END / L - 1)) begin
        zps_step_q <= 4'd1;
      end else if (zps_step_q != 4'd0) begin
        zps_step_q <= (zps_step_q == 4'(ZPS_STEPS + 2)) ? 4'd0 : zps_step_q + 4'd1;
      end

      if (zps_step_q == 4'd1) begin
        z_q <= '0;
        if ((q_sum_q > 0 && i_sum_q >= 0) || (q_sum_q == 0 && i_sum_q == 0)) begin
          x_q <= q_sum_q;
          y_q <= i_sum_q;
        end else if (q_sum_q <= 0 && i_sum_q > 0) begin
          x_q <= i_sum_q;
          y_q <= -q_sum_q;
        end else if (q_sum_q < 0 && i_sum_q <= 0) begin
          x_q <= -q_sum_q;
          y_q <= -i_sum_q;
        end else begin
          x_q <= -i_sum_q;
          y_q <= q_sum_q;
        end
      end else if (zps_step_q >= 4'd2 && zps_step_q <= 4'(ZPS_STEPS + 1)) begin
        int step;
        step = int'(zps_step_q) - 2;
        if (y_q >= 0) begin
          x_q <= x_q + (y_q >>> step);
          y_q <= y_q - (x_q >>> step);
          z_q <= z_q + cordic_t'(ANGLE[step]);
        end else begin
          x_q <= x_q - (y_q >>> step);
          y_q <= y_q + (x_q >>> step);
          z_q <= z_q - cordic_t'(ANGLE[step]);
        end
      end
    end
  end

  assign jump = (zps_step_q == 4'(ZPS_STEPS + 2));
  assign jump_signed = (cordic_t'(1024) - z_q + cordic_t'(8)) >>> 4;
  assign jump_steps = PI_W'(jump_signed);

  // Blocks held for their early decisions
  typedef struct packed {
    logic valid;
    logic asperity;
    logic before_jump;
    jh_eq_t [L-1:0] y;
  } line_t;

  line_t [EARLY_LATENCY-1:0] line_q;
  line_t tail;
  wide_t acq_first;
  logic before_jump;

  // A second fragment's blocks sampled before its jump give no tracking error
  assign acq_first = wide_t'(JUMP_BLOCK + FE_LATENCY) + wide_t'(pset_i.plant_delay);
  assign before_jump = second_q & (wide_t'(block_q) < acq_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else if (clear) begin
      line_q <= '0;
    end else begin
      line_q[0] <= '{
          valid: in_sector,
          asperity: asperity_i & own_block,
          before_jump: before_jump,
          y: eq_sample_i
      };
      for (int stage = 1; stage < EARLY_LATENCY; stage++) begin
        line_q[stage] <= line_q[stage-1];
      end
    end
  end

  assign tail = line_q[EARLY_LATENCY-1];

  // Hold the front-end loops in the update clock of each flagged block
  // A second fragment's window blocks sampled before its jump hold them too, so that the
  // equalizer does not learn a delay for the phase the jump is about to remove.
  logic [UPDATE_DELAY-1:0] hold_line_q;
  logic hold_block;

  assign hold_block = tail.asperity | (early_valid_i & tail.valid & sector_q & tail.before_jump);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_line_q <= '0;
    end else if (clear) begin
      hold_line_q <= '0;
    end else begin
      hold_line_q <= {hold_line_q[UPDATE_DELAY-2:0], hold_block};
    end
  end

  assign hold_o = hold_line_q[UPDATE_DELAY-1];

  // Ideal samples from the early decisions
  logic [TARGET_TAPS-2:0] decision_q;
  logic [TARGET_TAPS+L-2:0] decisions;
  ideal_t [L-1:0] ideal;

  assign decisions = {early_bits_i, decision_q};

  always_comb begin
    for (int k = 0; k < L; k++) begin
      ideal[k] = '0;
      for (int i = 0; i < TARGET_TAPS; i++) begin
        if (decisions[TARGET_TAPS-1+k-i]) begin
          ideal[k] += ideal_t'($signed(pset_i.target[i]));
        end else begin
          ideal[k] -= ideal_t'($signed(pset_i.target[i]));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else if (restart) begin
      decision_q <= '0;
    end else if (early_valid_i) begin
      decision_q <= decisions[TARGET_TAPS+L-2-:TARGET_TAPS-1];
    end
  end

  // Pick the detector input of this clock
  logic acq_block;
  logic track_block;
  logic flagged;
  logic tracking_q;

  assign acq_block = in_sector && !tracking_q && (wide_t'(block_q) >= acq_first)
      && ((wide_t'(block_q) << LANE_SHIFT) + wide_t'(L + PREAMBLE_GUARD) <= wide_t'(preamble));
  assign track_block = early_valid_i & tail.valid & sector_q;
  assign flagged = track_block ? (tail.asperity | tail.before_jump) : asperity_i;

  logic t1_valid_q;
  logic t1_track_q;
  jh_eq_t [L-1:0] t1_y_q;
  ideal_t [L-1:0] t1_ideal_q;
  jh_eq_t t1_prev_y_q;
  ideal_t t1_prev_ideal_q;
  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q      <= 1'b0;
      t1_track_q      <= 1'b0;
      t1_y_q          <= '0;
      t1_ideal_q      <= '0;
      t1_prev_y_q     <= '0;
      t1_prev_ideal_q <= '0;
      loaded_q        <= 1'b0;
      tracking_q      <= 1'b0;
    end else if (restart) begin
      t1_valid_q      <= 1'b0;
      t1_track_q      <= 1'b0;
      t1_y_q          <= '0;
      t1_ideal_q      <= '0;
      t1_prev_y_q     <= '0;
      t1_prev_ideal_q <= '0;
      loaded_q        <= 1'b0;
      tracking_q      <= 1'b0;
    end else begin
      t1_valid_q <= (track_block | acq_block) & ~flagged;
      if (track_block || acq_block) begin
        // A new mode, or the block after a flagged one, starts from a zero previous sample
        if (loaded_q && (t1_track_q == track_block)) begin
          t1_prev_y_q     <= t1_y_q[L-1];
          t1_prev_ideal_q <= t1_ideal_q[L-1];
        end else begin
          t1_prev_y_q     <= '0;
          t1_prev_ideal_q <= '0;
        end
        loaded_q   <= ~flagged;
        t1_track_q <= track_block;
        if (track_block) begin
          tracking_q <= 1'b1;
          t1_y_q     <= tail.y;
          t1_ideal_q <= ideal;
        end else begin
          t1_y_q <= eq_sample_i;
          for (int k = 0; k < L; k++) begin
            t1_ideal_q[k] <= eq_sample_i[k][EQ_W-1] ? -ideal_t'(ACQ_LEVEL) : ideal_t'(ACQ_LEVEL);
          end
        end
      end
    end
  end

  // Mueller-Muller terms
  logic t2_valid_q;
  logic t2_track_q;
  ted_t [L-1:0] t2_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
      t2_track_q <= 1'b0;
      t2_term_q  <= '0;
    end else begin
      t2_valid_q <= t1_valid_q & ~clear;
      t2_track_q <= t1_track_q;
      for (int k = 0; k < L; k++) begin
        jh_eq_t before_y;
        ideal_t before_ideal;
        before_y     = (k == 0) ? t1_prev_y_q : t1_y_q[(k+L-1)%L];
        before_ideal = (k == 0) ? t1_prev_ideal_q : t1_ideal_q[(k+L-1)%L];
        t2_term_q[k] <= ted_t'(before_y * t1_ideal_q[k]) - ted_t'(t1_y_q[k] * before_ideal);
      end
    end
  end

  // Sum the block, and with the tracking block before it for the lock monitor
  logic t3_valid_q;
  logic t3_track_q;
  logic signed [SUM_TED_W-1:0] t3_sum_q;
  logic signed [SUM_TED_W-1:0] t3_last_q;
  logic signed [SUM_TED_W:0] t3_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
      t3_track_q <= 1'b0;
      t3_sum_q   <= '0;
      t3_last_q  <= '0;
      t3_pair_q  <= '0;
    end else begin
      logic signed [SUM_TED_W-1:0] sum;
      sum = '0;
      for (int k = 0; k < L; k++) begin
        sum += SUM_TED_W'(t2_term_q[k]);
      end
      t3_valid_q <= t2_valid_q & ~clear;
      t3_track_q <= t2_track_q;
      t3_sum_q   <= sum;
      t3_pair_q  <= (SUM_TED_W + 1)'(sum) + (SUM_TED_W + 1)'(t3_last_q);
      if (t2_valid_q && t2_track_q) begin
        t3_last_q <= sum;
      end
    end
  end

  // Loop filter with the plant model
  // The integral path also takes the compensated error, because a 30-clock
  // tracking delay in that path makes the loop ring at any useful gain.
  logic [PHASE_W-1:0] phase_q;
  logic signed [FREQ_FINE_W-1:0] freq_q;
  logic [PLANT_W-1:0] plant_q;
  logic [PLANT_DEPTH-1:0][PLANT_W-1:0] plant_line_q;
  logic running_q;
  logic error_valid;
  logic run;
  wide_t error;
  wide_t next_delay;
  logic [PLANT_W-1:0] plant_base;
  logic [PLANT_W-1:0] recent_q;
  wide_t recent;
  wide_t compensated;
  logic signed [PLANT_W-1:0] correction;
  logic signed [PLANT_W-1:0] jump_plant;
  wide_t kp;
  wide_t ki;
  wide_t freq_limit;
  wide_t freq_step;
  wide_t freq_next;
  wide_t magnitude;
  logic [LOCK_W-1:0] lock_sum_q;
  logic [LOCK_W-1:0] lock_sum;
  logic lock_second_q;
  logic lock_update;
  wide_t lock_error;
  logic [LOCK_W-1:0] lock_mean;
  logic track_error;
  logic at_limit;
  logic over_threshold;
  logic lost_q;

  assign error_valid = t3_valid_q & ~stopping & sector_q;
  assign run = (running_q | error_valid) & ~stopping & sector_q;
  assign error = (wide_t'(t3_sum_q) <<< ERROR_SCALE) >>> LANE_SHIFT;
  // Form next clock's sum of recent corrections ahead, so that the loop recurrence
  // holds the error add, the gain shifts and the adds of the correction.
  assign next_delay = wide_t'(pset_i.plant_delay) + wide_t'(PIPE_DELAY)
      + (t2_track_q ? wide_t'(EARLY_LATENCY) : wide_t'(0));
  assign plant_base = plant_q - plant_line_q[next_delay-2];
  assign recent = wide_t'($signed(recent_q));
  assign compensated = error + recent;
  assign kp = t3_track_q ? wide_t'(pset_i.timing_kp_track) : wide_t'(pset_i.timing_kp_acq);
  assign ki = t3_track_q ? wide_t'(pset_i.timing_ki_track) : wide_t'(pset_i.timing_ki_acq);
  assign freq_step = (compensated <<< FREQ_FRAC) >>> ki;
  // A tracking update also steps the phase by 8 times its frequency step, part of what that
  // step gathers over the tracking delay. The full 32 would let a read whose decisions slip a
  // bit settle on the wrong bit cells with F short of its limit, where the lock monitor
  // misses it.
  assign correction = !error_valid ? '0 : t3_track_q ?
      PLANT_W'(-(compensated >>> kp) - (freq_step >>> DAMP_SHIFT)) :
      PLANT_W'(-(compensated >>> kp));
  // Count the jump of a read as a correction, so that errors of blocks sampled
  // before it do not correct it again when tracking has started ahead of the jump.
  assign jump_plant = (jump && !second_q) ? PLANT_W'(jump_signed) <<< PHASE_FRAC : '0;

  // Clamp the frequency step
  always_comb begin
    freq_limit = wide_t'(pset_i.timing_freq_limit) <<< FREQ_FRAC;
    freq_next  = wide_t'(freq_q) - freq_step;
    if (freq_next > freq_limit) freq_next = freq_limit;
    if (freq_next < -freq_limit) freq_next = -freq_limit;
  end

  // Judge the lock on every tracking error
  assign track_error = error_valid & t3_track_q;
  assign lock_update = track_error & ((LOCK_BLOCKS == 1) | lock_second_q);
  assign lock_error = (LOCK_BLOCKS == 1) ?
      error : (wide_t'(t3_pair_q) <<< ERROR_SCALE) >>> LOCK_SHIFT;
  assign magnitude = (lock_error < 0) ? -lock_error : lock_error;
  assign lock_sum = lock_sum_q - (lock_sum_q >> pset_i.timing_lock_window)
      + LOCK_W'((magnitude > wide_t'({MAGNITUDE_W{1'b1}})) ? {MAGNITUDE_W{1'b1}} : magnitude);
  assign at_limit = (freq_next == freq_limit) || (freq_next == -freq_limit);
  assign lock_mean = lock_sum >> (LOCK_W'(pset_i.timing_lock_window) + LOCK_UNIT_SHIFT);
  assign over_threshold = lock_mean >= LOCK_W'(pset_i.timing_lock_threshold);

  // Park the phase at 0 when the loop stops, and hold it through a read start
  // The zero-phase start measures blocks sampled at the code of the start clock, so the code
  // must not move before the jump. The hold wins over a stop in the same clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (flush_i || fragment || (stopping && !rd_start_i)) begin
      phase_q <= '0;
    end else if (rd_start_i) begin
      phase_q <= phase_q;
    end else begin
      logic [PHASE_W-1:0] phase;
      phase = phase_q;
      if (run) begin
        phase = phase + PHASE_W'(freq_q >>> FREQ_FRAC) + PHASE_W'(correction);
      end
      if (jump) begin
        phase = phase + PHASE_W'({jump_steps, PHASE_FRAC'(0)});
      end
      phase_q <= phase;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q       <= '0;
      plant_q      <= '0;
      plant_line_q <= '0;
      recent_q     <= '0;
      running_q    <= 1'b0;
    end else if (restart) begin
      // A second fragment keeps F unless its read has lost lock, and runs on it at once
      freq_q       <= (fragment && !lost_q) ? freq_q : '0;
      plant_q      <= '0;
      plant_line_q <= '0;
      recent_q     <= '0;
      running_q    <= fragment;
    end else begin
      plant_line_q <= {plant_line_q[PLANT_DEPTH-2:0], plant_q};
      recent_q     <= plant_base + PLANT_W'(correction) + jump_plant;
      plant_q      <= plant_q + PLANT_W'(correction) + jump_plant;
      if (error_valid) begin
        freq_q    <= FREQ_FINE_W'(freq_next);
        running_q <= 1'b1;
      end
      if (stopping) begin
        running_q <= 1'b0;
      end
    end
  end

  assign pi_code_o = phase_q[PHASE_W-1-:PI_W];

  // Average the error magnitude of each fragment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_sum_q    <= '0;
      lock_second_q <= 1'b0;
    end else if (restart) begin
      lock_sum_q    <= '0;
      lock_second_q <= 1'b0;
    end else begin
      if (lock_update) begin
        lock_sum_q <= lock_sum;
      end
      if (track_error && LOCK_BLOCKS > 1) begin
        lock_second_q <= ~lock_second_q;
      end
    end
  end

  // Hold the judgement until the next read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if (clear) begin
      lost_q <= 1'b0;
    end else if (track_error && (at_limit || (lock_update && over_threshold))) begin
      lost_q <= 1'b1;
    end
  end

  // Sync mark search
  pos_t nominal;

  assign nominal = pos_t'(preamble) - pos_t'({window_block, LANE_SHIFT'(0)});

  jh_tr_sync #(
      .L      (L),
      .POS_W  (POS_W),
      .BLOCK_W(BLOCK_W)
  ) u_sync (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .restart_i         (restart),
      .pset_i            (pset_i),
      .has_secondary_i   (has_secondary),
      .secondary_offset_i(secondary_offset),
      .nominal_i         (nominal),
      .window_active_i   (window_active_o),
      .ended_i           (ended_q | (sector_q & ~window_open_q & (block_q != '0) & ~eq_valid_i)),
      .early_valid_i     (early_valid_i),
      .early_bits_i      (early_bits_i),
      .sync_valid_o      (sync_valid_o),
      .sync_o            (sync_o)
  );

  assign events_o = '0;
  assign timing_lost_o = lost_q;

  // Count gate-low clocks for the fragment gap check
  logic [GAP_W-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (rd_gate_i) begin
      gap_q <= '0;
    end else if (gap_q != GAP_W'(FRAGMENT_GAP)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Invariants
  `JH_ASSERT(tr_window_start_once_a, clk_i, rst_ni, window_start_o |-> !window_open_q)
  `JH_ASSERT(tr_decisions_meet_block_a, clk_i, rst_ni, (early_valid_i && sector_q) |-> tail.valid)
  `JH_ASSERT_KNOWN(tr_code_known_a, clk_i, rst_ni, pi_code_o)
  `JH_ASSERT_KNOWN(tr_hold_known_a, clk_i, rst_ni, hold_o)
  `JH_ASSERT(tr_flagged_error_dropped_a, clk_i, rst_ni,
             (flagged && (track_block || acq_block) && !clear) |=> !t1_valid_q)
  `JH_ASSERT(tr_fragment_of_split_a, clk_i, rst_ni,
             fragment |-> (sector_q && rd_sector_i.split && !second_q))
  `JH_ASSERT(tr_fragment_after_gap_a, clk_i, rst_ni, fragment |-> gap_q == GAP_W'(FRAGMENT_GAP))
  `JH_ASSERT(tr_lost_sticky_a, clk_i, rst_ni, (lost_q && !clear) |=> lost_q)
  `JH_ASSERT(tr_lock_pairs_a, clk_i, rst_ni,
             (track_error && !lock_update && !restart) |=> $stable(lock_sum_q))
  `JH_ASSERT(tr_start_holds_code_a, clk_i, rst_ni,
             (rd_start_i && !flush_i) |=> $stable(pi_code_o))
  `JH_ASSERT(tr_fragment_phase_parked_a, clk_i, rst_ni, fragment |-> phase_q == '0)
  `JH_ASSERT(tr_fragment_idle_a, clk_i, rst_ni,
             fragment |-> !(t1_valid_q || t2_valid_q || t3_valid_q || (|hold_line_q)))

  // Read start cases
  `JH_COVER(tr_lost_by_mean_c, clk_i, rst_ni,
            track_error && lock_update && over_threshold && !at_limit)
  `JH_COVER(tr_start_in_stop_clock_c, clk_i, rst_ni, rd_start_i && stopping && !flush_i)
  `JH_COVER(tr_start_before_stop_c, clk_i, rst_ni, rd_start_i && running_q && !stopping)

endmodule
