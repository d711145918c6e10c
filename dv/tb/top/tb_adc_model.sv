// Jinghu-RDC testbench ADC model

// Leave the testbench out of line and branch coverage, which counts only the RTL and
// costs simulation time on every testbench statement
/* verilator coverage_off */

// The model samples the reset on the clock and updates its state with blocking assignments
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
module tb_adc_model
  import jh_pkg::*;
#(
    parameter int unsigned L = 8,
    parameter int unsigned OS = 64,
    parameter int unsigned PI_LATENCY = 4,
    parameter int unsigned RING_POINTS = 1 << 22,
    parameter int unsigned FILL_POINTS = 1 << 18
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic      [PI_W-1:0] pi_code_i,
    input  longint               wave_base_points_i,
    input  longint               rise_clock_i,
    input  bit                   logging_i,
    input  int                   log_fd_i,
    output jh_adc_t   [   L-1:0] adc_sample_o,
    output longint               clock_o,
    output int                   edges_o
);

  // Waveform window
  logic [15:0] ring[RING_POINTS];
  int wave_fd = 0;
  longint wave_points = 0;
  longint ring_low = 0;
  longint ring_high = 0;
  longint fills = 0;

  // Sampler state
  int adc_gain;
  int adc_shift;
  longint adc_phase;
  int adc_prev_effective;
  bit adc_restarted;
  logic [PI_W-1:0] code_history[PI_LATENCY];

  initial begin
    clock_o = 0;
    edges_o = 0;
    if (!$value$plusargs("adc_gain=%d", adc_gain)) adc_gain = 1;
    if (!$value$plusargs("adc_shift=%d", adc_shift)) adc_shift = 8;
  end

  // Open the waveform file and check its size, the points themselves are read as the clock advances
  task automatic open_wave(input string path, input longint points);
    longint bytes;
    wave_fd = $fopen(path, "rb");
    if (wave_fd == 0) $fatal(1, "cannot open %s", path);
    seek(0, 2);
    bytes = longint'($ftell(wave_fd));
    if (bytes != 2 * points) $fatal(1, "%s holds %0d bytes, the case lists %0d points", path, bytes,
                                    points);
    wave_points = points;
    ring_low = 0;
    ring_high = 0;
  endtask

  task automatic close_wave();
    if (wave_fd != 0) $fclose(wave_fd);
    wave_fd = 0;
    $display("[adc] %0d waveform points read in %0d fills of %0d", ring_high < wave_points ?
             ring_high : wave_points, fills, FILL_POINTS);
  endtask

  // Test every seek, because Verilator drops a $fseek whose result is overwritten unread
  function automatic void seek(input longint offset, input int origin);
    if ($fseek(wave_fd, offset, origin) != 0) $fatal(1, "waveform seek to byte %0d failed", offset);
  endfunction

  // Read the next block of the file into the ring behind the newest point
  function automatic void fill();
    longint wanted;
    int bytes;
    wanted = wave_points - ring_high;
    if (wanted > longint'(FILL_POINTS)) wanted = longint'(FILL_POINTS);
    seek(2 * ring_high, 0);
    bytes = $fread(ring, wave_fd, int'(ring_high % longint'(RING_POINTS)), int'(wanted));
    if (longint'(bytes) != 2 * wanted)
      $fatal(1, "waveform read %0d bytes at point %0d, %0d wanted", bytes, ring_high, 2 * wanted);
    ring_high += longint'(FILL_POINTS);
    if (ring_high - ring_low > longint'(RING_POINTS)) ring_low = ring_high - longint'(RING_POINTS);
    fills++;
  endfunction

  // Points outside the waveform are zero
  function automatic longint wave_point(longint index);
    longint local_index;
    local_index = index - wave_base_points_i;
    if (local_index < 0 || local_index >= wave_points) return 0;
    if (local_index < ring_low)
      $fatal(1, "waveform point %0d has left the window [%0d, %0d)", local_index, ring_low,
             ring_high);
    while (local_index >= ring_high) fill();
    return longint'($signed(ring[local_index%longint'(RING_POINTS)]));
  endfunction

  function automatic jh_adc_t adc_code(longint x);
    longint index;
    longint twice;
    longint value;
    index = x >>> 1;
    twice = x[0] ? wave_point(index) + wave_point(index + 1) : 2 * wave_point(index);
    value = (twice * longint'(adc_gain) + (longint'(1) <<< adc_shift)) >>> (adc_shift + 1);
    if (value > 31) value = 31;
    if (value < -32) value = -32;
    return jh_adc_t'(value);
  endfunction

  // Sample each clock at the phase the block commanded PI_LATENCY clocks earlier
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      edges_o <= 0;
      adc_sample_o <= '0;
    end else begin
      automatic int edges = edges_o + 1;
      automatic longint clock_now;
      automatic int effective;
      automatic int delta;
      automatic jh_adc_t [L-1:0] lanes_out;
      edges_o <= edges;
      if (edges >= 2) begin
        clock_now = longint'(edges) - 2;
        if (clock_now >= 1) begin
          if (logging_i) begin
            $fwrite(log_fd_i, "%0d %0d %0d", clock_now - 1, pi_code_i, adc_restarted);

            // Log the samples the block saw in that clock
            for (int k = 0; k < L; k++) begin
              automatic logic signed [ADC_W-1:0] seen = adc_sample_o[k];
              automatic int value = int'(seen);
              $fwrite(log_fd_i, " %0d", value);
            end
            $fwrite(log_fd_i, "\n");
          end
          for (int j = PI_LATENCY - 1; j > 0; j--) code_history[j] = code_history[j-1];
          code_history[0] = pi_code_i;
        end else begin
          for (int j = 0; j < PI_LATENCY; j++) code_history[j] = '0;
          adc_phase = 0;
          adc_prev_effective = 0;
        end
        effective = (clock_now >= longint'(PI_LATENCY)) ? int'(code_history[PI_LATENCY-1]) : 0;
        delta = ((effective - adc_prev_effective + 64) % 128 + 128) % 128 - 64;
        adc_phase = adc_phase + longint'(delta);
        adc_prev_effective = effective;

        // Restart the phase at a gate rise, known ahead because the gate is driven mid-clock
        adc_restarted = clock_now == rise_clock_i;
        if (adc_restarted) adc_phase = longint'(((effective + 64) % 128 + 128) % 128 - 64);
        for (int k = 0; k < L; k++) begin
          lanes_out[k] = adc_code((clock_now * L + longint'(k)) * 128 + adc_phase);
        end
        clock_o = clock_now;
        adc_sample_o <= lanes_out;
      end else begin
        adc_sample_o <= '0;
      end
    end
  end

endmodule
/* verilator coverage_on */
