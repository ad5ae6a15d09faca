// ============================================================================
// mbf_test_lines.svh : end-to-end line tests
// ============================================================================

localparam int LINE_START_SAMPLE = 832;
localparam int LINE_LENGTH = 2048;
localparam int LINE_DECIM = 2;
localparam int SHORT_LENGTH = 512;
localparam int FIRING_INTERVAL = 3200;
localparam int SHORT_INTERVAL = 1600;
localparam real BEAM_SPACING = 0.15e-3;

// ----------------------------------------------------------------------------
// Common bring-up
// ----------------------------------------------------------------------------
task automatic bring_up(line_entry_t lines[$], int frame_length);
  apply_reset();
  restart_log();
  program_static();
  program_tables(lines, frame_length);
  set_enable(1'b1);
endtask

function automatic longint next_firing_sample(longint lead = 200);
  return adc_index + lead;
endfunction

// One firing with a point echo at depth on the axis
task automatic fire_with_echo(longint sample, tx_desc_t desc, real depth);
  fire(sample, desc);
  echo_point(sample, 0.0, depth);
endtask

// ----------------------------------------------------------------------------
// One focused beam
// ----------------------------------------------------------------------------
task automatic test_one_beam();
  line_entry_t lines [$];
  longint      first;
  lines.push_back(focused_entry(8'd5, 1, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bring_up(lines, 1);

  first = next_firing_sample();
  fire_with_echo(first, 8'd5, 20.0e-3);
  wait_lines(1);
  check_scoreboard();
  check_echo_peak(0, 1, 0, depth_to_output(20.0e-3, LINE_START_SAMPLE, LINE_DECIM));
endtask

// ----------------------------------------------------------------------------
// Four parallel beams
// ----------------------------------------------------------------------------
task automatic test_four_beams();
  line_entry_t lines [$];
  longint      first;
  lines.push_back(focused_entry(
                  8'd7, NUM_BEAMS, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 1);

  first = next_firing_sample();
  fire_with_echo(first, 8'd7, 18.0e-3);
  wait_lines(1);
  check_scoreboard();
  for (int beam = 0; beam < NUM_BEAMS; beam++) begin
    check_echo_peak(0, NUM_BEAMS, beam, depth_to_output(18.0e-3, LINE_START_SAMPLE, LINE_DECIM));
  end
endtask

// ----------------------------------------------------------------------------
// Back-to-back lines
// ----------------------------------------------------------------------------
// Firings at the acquisition time of the line, echoes at a new depth each time
task automatic test_back_to_back();
  localparam int LINES = 6;
  line_entry_t lines [    $];
  longint      first;
  real         depth [LINES];
  lines.push_back(focused_entry(8'd1, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  lines.push_back(focused_entry(8'd2, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 2);

  first = next_firing_sample();
  for (int n = 0; n < LINES; n++) begin
    depth[n] = 12.0e-3 + 3.0e-3 * real'(n);
    fire_with_echo(first + longint'(n) * FIRING_INTERVAL, tx_desc_t'(1 + n % 2), depth[n]);
  end
  wait_lines(LINES);
  check_scoreboard();
  for (int n = 0; n < LINES; n++) begin
    for (int beam = 0; beam < 2; beam++) begin
      check_echo_peak(n, 2, beam, depth_to_output(depth[n], LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Four-slot ring over many lines
// ----------------------------------------------------------------------------
task automatic test_ring4();
  localparam int LINES = 14;
  line_entry_t lines [$];
  longint      first;
  slot_count  = 4;
  slot_stride = 32'h1000;
  lines.push_back(focused_entry(8'd3, 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bring_up(lines, 1);

  first = next_firing_sample();
  for (int n = 0; n < LINES; n++) begin
    fire_with_echo(first + longint'(n) * SHORT_INTERVAL, 8'd3, 12.0e-3);
  end
  wait_lines(LINES);
  check_scoreboard();
  for (int n = 0; n < LINES; n++) begin
    check_echo_peak(n, 1, 0, depth_to_output(12.0e-3, LINE_START_SAMPLE, LINE_DECIM));
  end
endtask

// ----------------------------------------------------------------------------
// Tap line right behind a beam line
// ----------------------------------------------------------------------------
// The ADC plays a ramp, so every tap sample is known from its sample index.
// The beam line is checked for whole-line delivery only.
task automatic test_tap_after_beam();
  localparam int TAP_LENGTH = 512;
  localparam int PAIRS = 4;
  line_entry_t                                       lines    [$];
  line_entry_t                                       tap;
  longint                                            first;
  logic        [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] channels;
  channels = {6'd63, 6'd40, 6'd17, 6'd3};
  tap = focused_entry(8'd2, 1, TAP_LENGTH, 1, LINE_START_SAMPLE);
  tap.out_mode = OUT_TAP;
  tap.tap_channels = channels;
  lines.push_back(focused_entry(8'd1, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  lines.push_back(tap);
  u_adc.base = u_adc.BASE_RAMP;
  bring_up(lines, 2);

  first = next_firing_sample();
  for (int n = 0; n < 2 * PAIRS; n++) begin
    fire(first + longint'(n) * (LINE_LENGTH + 16 + 64), tx_desc_t'(1 + n % 2));
  end
  wait_lines(2 * PAIRS);
  check_scoreboard();
  if (!HAS_TAP) return;

  for (int n = 1; n < 2 * PAIRS; n += 2) begin
    longint trigger = u_scoreboard.trigger_samples[n];
    for (int k = 0; k < TAP_LENGTH; k++) begin
      logic [NUM_TAP_CHANNELS-1:0][15:0] want;
      logic [                63:0]       got;
      for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
        int value = u_adc.base_value(int'(channels[t]), trigger + LINE_START_SAMPLE + k);
        want[t] = {1'b0, 15'(value)};
      end
      got = {u_scoreboard.lines[n].words[2*k+1], u_scoreboard.lines[n].words[2*k]};
      if (got != want) begin
        test_fail($sformatf("tap line %0d sample %0d: 0x%016h, expected 0x%016h", n, k, got, want));
      end
    end
  end
endtask

// ----------------------------------------------------------------------------
// Two beams at full rate, four beams at full rate refused
// ----------------------------------------------------------------------------
task automatic test_full_rate();
  line_entry_t lines [$];
  longint      first;
  lines.push_back(focused_entry(8'd1, 2, LINE_LENGTH / 2, 1, LINE_START_SAMPLE, BEAM_SPACING));
  lines.push_back(focused_entry(8'd2, NUM_BEAMS, LINE_LENGTH / 2, 1, LINE_START_SAMPLE, BEAM_SPACING
                  ));
  bring_up(lines, 2);

  first = next_firing_sample();
  for (int n = 0; n < 4; n++) begin
    fire_with_echo(first + longint'(n) * FIRING_INTERVAL, tx_desc_t'(1 + n % 2), 14.0e-3);
  end
  wait_lines(4);
  check_scoreboard();
  for (int n = 0; n < 4; n += 2) begin
    for (int beam = 0; beam < 2; beam++) begin
      check_echo_peak(n, 2, beam, depth_to_output(14.0e-3, LINE_START_SAMPLE, 1));
    end
  end
endtask
