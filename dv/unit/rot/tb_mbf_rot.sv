// ============================================================================
// tb_mbf_rot.sv : phase-rotation weighting unit test
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_mbf_rot;
  import mbf_pkg::*;

  localparam int LATENCY = ROT_LATENCY;
  localparam real PI = 3.14159265358979323846;
  localparam real CORDIC_GAIN = 1.6467602581210656;
  localparam real SAMPLE_RATE = 64.0e6;
  localparam int LINES = 9;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  filter_bank_t [1:0] filter_bank;
  logic setup_entry_valid;
  line_tag_t setup_tag;
  bank_set_t setup_banks;
  line_entry_t setup_entry;
  logic front_valid;
  marker_t front_marker;
  depth_index_t front_depth;
  frac_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] frac;
  apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] weight;
  logic advance;
  logic f1_valid;
  marker_t f1_marker;
  ring_sample_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] f1_sample;
  logic out_valid;
  marker_t out_marker;
  product_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] prod_i;
  product_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] prod_q;

  mbf_rot dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_filter_bank      (filter_bank),
      .i_setup_entry_valid(setup_entry_valid),
      .i_setup_tag        (setup_tag),
      .i_setup_banks      (setup_banks),
      .i_setup_entry      (setup_entry),
      .i_front_valid      (front_valid),
      .i_front_marker     (front_marker),
      .i_front_depth      (front_depth),
      .i_frac             (frac),
      .i_weight           (weight),
      .i_advance          (advance),
      .i_valid            (f1_valid),
      .i_marker           (f1_marker),
      .i_sample           (f1_sample),
      .o_valid            (out_valid),
      .o_marker           (out_marker),
      .o_prod_i           (prod_i),
      .o_prod_q           (prod_q)
  );

  // --------------------------------------------------------------------------
  // Delay buffer stand-in: F1 samples registered on advance
  // --------------------------------------------------------------------------
  ring_sample_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] next_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid  <= 1'b0;
      f1_marker <= '0;
    end else begin
      f1_valid <= advance;
      if (advance) begin
        f1_marker <= front_marker;
        f1_sample <= next_sample;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  typedef struct {
    marker_t marker;
    real     i[NUM_CHANNELS][NUM_BEAMS];
    real     q[NUM_CHANNELS][NUM_BEAMS];
    real     magnitude[NUM_CHANNELS][NUM_BEAMS];
  } expect_t;

  expect_t expected[$];

  // Frequency accumulator of a profile at a depth, from the segment definition
  function automatic longint unsigned profile_freq(int bank, int profile, int depth);
    nco_segment_t [NCO_SEGMENTS-1:0] segs;
    int j;
    longint signed acc;
    segs = filter_bank[bank].nco[profile];
    j = 0;
    for (int n = 1; n < NCO_SEGMENTS; n++) begin
      if (segs[n].start_sample <= segs[n-1].start_sample) break;
      if (int'(segs[n].start_sample) <= depth) j = n;
    end
    acc = (longint'(segs[j].freq) <<< 16)
        + longint'(segs[j].slope) * longint'(depth - int'(segs[j].start_sample));
    return longint'(acc) & ((64'd1 << 40) - 1);
  endfunction

  int unsigned errors = 0;
  real worst_error = 0.0;
  real worst_phase = 0.0;
  longint checked = 0;
  real bias_i = 0.0;
  real bias_q = 0.0;

  task automatic fail(string reason);
    errors++;
    if (errors < 10) $display("ERROR %0t %s", $time, reason);
  endtask

  // --------------------------------------------------------------------------
  // Output checker
  // --------------------------------------------------------------------------
  int out_count = 0;
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t e;
      if (expected.size() == 0) begin
        fail("output without input");
      end else begin
        e = expected.pop_front();
        if (out_marker != e.marker) fail("marker mismatch");
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          for (int b = 0; b < NUM_BEAMS; b++) begin
            real di, dq, tol, phase_hw, phase_ref, dphi;
            di = real'(prod_i[c][b]) - e.i[c][b];
            dq = real'(prod_q[c][b]) - e.q[c][b];
            bias_i += di;
            bias_q += dq;
            tol = 1.6 + 1.25e-4 * e.magnitude[c][b];
            if (di > tol || di < -tol || dq > tol || dq < -tol) begin
              fail($sformatf(
                   "c%0d b%0d got %0d %0d want %f %f",
                   c,
                   b,
                   prod_i[c][b],
                   prod_q[c][b],
                   e.i[c][b],
                   e.q[c][b]
                   ));
            end
            if (di < 0) di = -di;
            if (dq < 0) dq = -dq;
            if (di > worst_error) worst_error = di;
            if (dq > worst_error) worst_error = dq;
            // Phase error on large products, where rounding does not hide it
            if (e.magnitude[c][b] > 131072.0) begin
              phase_hw = $atan2(real'(prod_q[c][b]), real'(prod_i[c][b]));
              phase_ref = $atan2(e.q[c][b], e.i[c][b]);
              dphi = phase_hw - phase_ref;
              while (dphi > PI) dphi -= 2.0 * PI;
              while (dphi < -PI) dphi += 2.0 * PI;
              if (dphi < 0) dphi = -dphi;
              if (dphi > worst_phase) worst_phase = dphi;
            end
            checked++;
          end
        end
      end
      out_count++;
    end
  end

  // Fixed latency from F1
  logic [LATENCY-1:0] valid_pipe;
  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], f1_valid};
  end
  always @(posedge clk) begin
    if (rst_n && out_valid != valid_pipe[LATENCY-1]) fail("latency");
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic logic [NCO_FREQ_W-1:0] freq_word(real hz);
    return NCO_FREQ_W'(longint'(hz / SAMPLE_RATE * 16777216.0 + 0.5));
  endfunction

  // Slope in 2^-16 frequency LSBs per sample for a change of hz over samples
  function automatic logic signed [NCO_SLOPE_W-1:0] slope_word(real hz, int samples);
    return NCO_SLOPE_W'(longint'(hz / SAMPLE_RATE * 16777216.0 * 65536.0 / samples));
  endfunction

  task automatic build_profiles(int bank);
    for (int p = 0; p < NCO_PROFILES; p++) begin
      for (int j = 0; j < NCO_SEGMENTS; j++) begin
        // Descending start samples end the chain
        filter_bank[bank].nco[p][j].start_sample = 16'(60000 - j);
        filter_bank[bank].nco[p][j].freq = $urandom;
        filter_bank[bank].nco[p][j].slope = $urandom;
      end
    end
    // Profile 0: 1 MHz, flat
    filter_bank[bank].nco[0][0] = '{16'd0, freq_word(1.0e6), '0};
    // Profile 1: 2.5 MHz falling to 2 MHz, then flat at 2.2 MHz, then rising
    filter_bank[bank].nco[1][0] = '{16'd100, freq_word(2.5e6), slope_word(-0.5e6, 200)};
    filter_bank[bank].nco[1][1] = '{16'd300, freq_word(2.2e6), '0};
    filter_bank[bank].nco[1][2] = '{16'd420, freq_word(2.2e6), slope_word(0.3e6, 100)};
    // Profile 2: 15 MHz with a steep fall over five segments
    for (int j = 0; j < 5; j++) begin
      filter_bank[bank].nco[2][j] = '{
          16'(200 + 70 * j),
          freq_word(15.0e6 - 1.0e6 * j),
          slope_word(-2.0e6, 70)
      };
    end
    // Profile 3: random chain of all eight segments
    for (int j = 0; j < NCO_SEGMENTS; j++) begin
      filter_bank[bank].nco[3][j] = '{
          16'(50 + 60 * j + $urandom_range(0, 50)),
          NCO_FREQ_W'($urandom_range(0, 4194304)),
          NCO_SLOPE_W'($urandom_range(0, 2000) - 1000)
      };
    end
  endtask

  int unsigned line_tag = 0;

  task automatic setup_line(int bank, int start, int profiles[NUM_BEAMS]);
    @(negedge clk);
    setup_entry = '0;
    setup_entry.start_sample = 16'(start);
    for (int b = 0; b < NUM_BEAMS; b++) setup_entry.beam[b].nco_profile = 2'(profiles[b]);
    setup_banks = '0;
    setup_banks[TABLE_FILT] = 1'(bank);
    setup_tag = line_tag_t'(line_tag);
    setup_entry_valid = 1'b1;
    @(negedge clk);
    setup_entry_valid = 1'b0;
    repeat (66) @(negedge clk);
  endtask

  // Present one F0 beat and hold it until advanced
  task automatic beat(marker_t marker, int depth, int bank, int profiles[NUM_BEAMS],
                      ref real theta[NUM_BEAMS]);
    expect_t e;
    real omega[NUM_BEAMS];
    front_valid  = 1'b1;
    front_marker = marker;
    front_depth  = 16'(depth);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        int pick;
        pick = $urandom_range(0, 9);
        weight[c][b] = (pick == 0) ? 12'd4095 : 12'($urandom);
        frac[c][b] = frac_t'($urandom_range(0, 127));
        next_sample[c][b].overrange = 1'b0;
        next_sample[c][b].value = (pick == 1) ? -15'sd16384 :
                                  (pick == 2) ? 15'sd16383 : sample_t'($urandom);
      end
    end
    e.marker = marker;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      omega[b] = real'(profile_freq(bank, profiles[b], depth) >> 16);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        real s, phi;
        s = marker.token ? 0.0 : real'(weight[c][b]) * real'(next_sample[c][b].value);
        phi = 2.0 * PI * (omega[b] * real'(frac[c][b]) / 32.0 - theta[b]) / 16777216.0;
        e.i[c][b] = CORDIC_GAIN * s * $cos(phi) / 256.0;
        e.q[c][b] = CORDIC_GAIN * s * $sin(phi) / 256.0;
        e.magnitude[c][b] = (s < 0 ? -s : s) * CORDIC_GAIN / 256.0;
      end
    end
    // Stall at random
    do begin
      advance = ($urandom_range(0, 99) < 70);
      @(negedge clk);
    end while (!advance);
    advance = 1'b0;
    front_valid = 1'b0;
    expected.push_back(e);
    if (!marker.token) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        theta[b] = theta[b] + omega[b];
        if (theta[b] >= 16777216.0) theta[b] -= 16777216.0;
      end
    end
  endtask

  task automatic run_line(int bank, int start, int length, int profiles[NUM_BEAMS], int stop = -1);
    real theta[NUM_BEAMS];
    marker_t marker;
    setup_line(bank, start, profiles);
    for (int b = 0; b < NUM_BEAMS; b++) theta[b] = 0.0;
    for (int k = 0; k < length; k++) begin
      if (k == stop) break;
      marker = '0;
      marker.start = (k == 0);
      marker.last = (k == length - 1);
      marker.tag = line_tag_t'(line_tag);
      beat(marker, start + k, bank, profiles, theta);
    end
    line_tag++;
  endtask

  task automatic run_token();
    real theta[NUM_BEAMS];
    int profiles[NUM_BEAMS];
    marker_t marker;
    marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: line_tag_t'(line_tag)};
    for (int b = 0; b < NUM_BEAMS; b++) begin
      theta[b] = 0.0;
      profiles[b] = 0;
    end
    beat(marker, 0, 0, profiles, theta);
    line_tag++;
  endtask

  initial begin
    int profiles[NUM_BEAMS];
    int seed;
    // Without the plusarg the simulator's own seed holds
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    setup_entry_valid = 1'b0;
    setup_entry = '0;
    setup_banks = '0;
    setup_tag = '0;
    front_valid = 1'b0;
    front_marker = '0;
    front_depth = '0;
    frac = '0;
    weight = '0;
    advance = 1'b0;
    next_sample = '0;
    build_profiles(0);
    build_profiles(1);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Fixed frequencies 1, 2.5 and 15 MHz on every beam, then mixed profiles
    profiles = '{0, 0, 0, 0};
    run_line(0, 150, 120, profiles);
    profiles = '{1, 1, 1, 1};
    run_line(1, 90, 420, profiles);
    run_token();
    profiles = '{2, 2, 2, 2};
    run_line(0, 180, 400, profiles);
    profiles = '{3, 2, 1, 0};
    run_line(1, 30, 600, profiles);
    run_token();
    for (int n = 0; n < LINES - 4; n++) begin
      for (int b = 0; b < NUM_BEAMS; b++) profiles[b] = $urandom_range(0, 3);
      run_line($urandom_range(0, 1), $urandom_range(0, 500), $urandom_range(1, 150), profiles);
    end

    // Reset in mid-line; every product in flight is dropped
    profiles = '{1, 2, 3, 0};
    run_line(0, 200, 300, profiles, 120);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    rst_n = 1'b1;
    @(negedge clk);
    run_line(1, 240, 200, profiles);

    repeat (LATENCY + 4) @(negedge clk);
    if (expected.size() != 0) fail("outputs missing");
    $display("WORST rot amplitude %f LSB, phase %e rad (%f sample at 1 MHz)", worst_error,
             worst_phase, worst_phase / (2.0 * PI) * 64.0);
    if (worst_phase / (2.0 * PI) * 64.0 > 1.0 / 256.0) fail("phase error over 1/256 sample");
    // Rounding half up leaves no bias, where truncation would give half an LSB
    bias_i /= real'(checked);
    bias_q /= real'(checked);
    $display("BIAS rot I %f Q %f LSB", bias_i, bias_q);
    if (bias_i > 0.1 || bias_i < -0.1 || bias_q > 0.1 || bias_q < -0.1) fail("rounding bias");
    if (checked == 0) fail("nothing checked");
    if (errors == 0) begin
      $display("PASS tb_mbf_rot (%0d products)", checked);
      $finish;
    end else begin
      $display("FAIL tb_mbf_rot %0d errors", errors);
      $fatal(1, "tb_mbf_rot failed");
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbf_rot watchdog");
    $fatal(1, "watchdog");
  end

endmodule
/*verilator coverage_on*/
