// ============================================================================
// mbf_test_switch.svh : first output sample after a setup-bound line switch
// ============================================================================

localparam real SWITCH_PITCH = 0.02e-3;
localparam int SWITCH_START = 24;
localparam int SWITCH_BURST = 4;
localparam int SWITCH_BURST_SPACING = 4;
localparam int SWITCH_DECISION_STOP = 19;

// ----------------------------------------------------------------------------
// Triggers and line ends at the front
// ----------------------------------------------------------------------------
// Triggers at the port and first and last beats at F0 are counted on one
// clock of their own, sampled at the same edge, so that their distances are
// exact.
bit     switch_monitor = 1'b0;
longint switch_clock = 0;
int     switch_invalid = 0;
longint switch_trigger         [$];
longint switch_first           [$];
longint switch_last            [$];

always @(posedge clk) begin
  switch_clock++;
  if (switch_monitor && rst_n) begin
    if (!adc_valid) switch_invalid++;
    if (tx_trigger) switch_trigger.push_back(switch_clock);
    if (u_dut.advance && !u_dut.front_marker.token) begin
      if (u_dut.front_marker.start) switch_first.push_back(switch_clock);
      if (u_dut.front_marker.last) switch_last.push_back(switch_clock);
    end
  end
end

// ----------------------------------------------------------------------------
// Newest sample of output sample 0
// ----------------------------------------------------------------------------
// Upper bound, in samples after the trigger, of the newest sample that any
// pair of the aperture reads for output sample 0 of a focused line. The
// transmit time of a focused line is r(0), and the pointer and the sample
// after it are read, so two samples are added to the largest delay.
function automatic longint switch_newest_sample(line_entry_t entry, int beams, real spacing);
  real unit = sample_distance_m(sound_speed);
  real depth = real'(entry.start_sample) * real'(entry.depth_step) / 16384.0;
  real worst = 0.0;
  for (int b = 0; b < beams; b++) begin
    real origin = (real'(b) - real'(beams - 1) / 2.0) * spacing / unit;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      real dx = element_x(aperture_start + c) / unit - origin;
      real dz = element_z(aperture_start + c) / unit - depth;
      real delay = depth + $sqrt(dx * dx + dz * dz);
      if (delay > worst) worst = delay;
    end
  end
  return longint'($ceil(worst)) + 2;
endfunction

// ----------------------------------------------------------------------------
// One run of one line length
// ----------------------------------------------------------------------------
// A burst of lines a few cycles apart on an idle front queues every line but
// the first, so each of them leaves the queue in the cycle after the first
// beat of the line ahead. The later lines are each fired a set number of
// cycles after the first beat of the line ahead, so their own trigger decides
// the switch. The first beat of every line is checked against the latest
// cycle that the interface specification allows.
task automatic switch_run(int length, output longint worst_setup, output longint worst_line);
  int          offsets     [] = '{2, 9, 40, 90, 130};
  int          count = SWITCH_BURST + offsets.size();
  line_entry_t lines       [$];
  longint      first;
  longint      newest;
  longint      decision;
  longint      leave;
  longint      ready;
  longint      setup_done;
  longint      bound;
  longint      margin;
  string       kind;

  lines.push_back(focused_entry(8'd6, NUM_BEAMS, length, 2, SWITCH_START, BEAM_SPACING));
  bring_up(lines, 1);
  newest = switch_newest_sample(lines[0], NUM_BEAMS, BEAM_SPACING);

  switch_trigger.delete();
  switch_first.delete();
  switch_last.delete();
  switch_invalid = 0;
  switch_monitor = 1'b1;

  first = next_firing_sample();
  for (int n = 0; n < SWITCH_BURST; n++) begin
    fire(first + longint'(n * SWITCH_BURST_SPACING), 8'd6);
  end
  foreach (offsets[i]) begin
    while (switch_first.size() < SWITCH_BURST + i) @(posedge clk);
    fire(adc_index + longint'(offsets[i]), 8'd6);
  end
  wait_lines(count);
  switch_monitor = 1'b0;
  check_scoreboard();

  if (switch_invalid != 0) test_fail($sformatf("length %0d: ADC valid low in %0d cycles",
                                               length, switch_invalid));
  if (switch_trigger.size() != count || switch_first.size() != count ||
      switch_last.size() != count) begin
    test_fail($sformatf("length %0d: %0d triggers, %0d first and %0d last beats for %0d lines",
                        length, switch_trigger.size(), switch_first.size(),
                        switch_last.size(), count));
  end

  // Latest first beat of each line
  worst_setup = longint'(1) << 40;
  worst_line  = longint'(1) << 40;
  for (int n = 0; n < count; n++) begin
    decision = switch_trigger[n] + 1;
    if (n > 0 && n < SWITCH_BURST) begin
      decision += SWITCH_DECISION_STOP + SWITCH_BURST;
      if (decision >= switch_first[n-1]) begin
        test_fail($sformatf("length %0d line %0d: decided as late as %0d, first beat ahead at %0d",
                            length, n, decision, switch_first[n-1]));
      end
    end
    if (n >= SWITCH_BURST && switch_trigger[n] <= switch_first[n-1]) begin
      test_fail($sformatf("length %0d line %0d: trigger at %0d, first beat ahead at %0d",
                          length, n, switch_trigger[n], switch_first[n-1]));
    end

    leave = decision + 1;
    if (n > 0 && switch_first[n-1] + 1 > leave) leave = switch_first[n-1] + 1;
    setup_done = leave + TIMING_SETUP;
    ready = setup_done;
    if (n > 0 && switch_last[n-1] > ready) ready = switch_last[n-1];
    bound = ready + TIMING_SWITCH + 1;
    if (switch_trigger[n] + newest + TIMING_LOAD >= bound) begin
      test_fail($sformatf("length %0d line %0d: data bound at %0d reaches the switch bound %0d",
                          length, n, switch_trigger[n] + newest + TIMING_LOAD, bound));
    end
    margin = bound - switch_first[n];

    if (n == 0) kind = "idle";
    else if (ready > setup_done) kind = "line_end";
    else if (n < SWITCH_BURST) kind = "queued";
    else kind = "late";
    $display("%s %s", $sformatf("MEASURE setup_switch length=%0d line=%0d kind=%s", length, n, kind),
             $sformatf("first=%0d setup_done=%0d ready=%0d bound=%0d margin=%0d",
                       switch_first[n] - switch_trigger[n], setup_done - switch_trigger[n],
                       ready - switch_trigger[n], bound - switch_trigger[n], margin));
    if (kind == "line_end") begin
      if (margin < worst_line) worst_line = margin;
    end else if (margin < worst_setup) begin
      worst_setup = margin;
    end
    if (switch_first[n] > bound) begin
      test_fail($sformatf(
                "length %0d line %0d (%s): first beat %0d cycles after the trigger, latest %0d",
                length, n, kind, switch_first[n] - switch_trigger[n],
                bound - switch_trigger[n]));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Short lines and a line longer than the setup
// ----------------------------------------------------------------------------
// Lines of 200 samples end after the setup of a line fired soon after their
// start, so their switch is bound by the line end.
task automatic test_setup_switch();
  int     lengths[] = '{1, 16, 64, 125, 200};
  real    saved_pitch = pitch;
  longint setup_margin;
  longint line_margin;
  longint worst_setup = longint'(1) << 40;
  longint worst_line = longint'(1) << 40;

  // A fine pitch keeps every delay of the aperture short, so the setup and
  // never the data decides the first beat
  pitch = SWITCH_PITCH;
  foreach (lengths[i]) begin
    switch_run(lengths[i], setup_margin, line_margin);
    if (setup_margin < worst_setup) worst_setup = setup_margin;
    if (line_margin < worst_line) worst_line = line_margin;
  end
  pitch = saved_pitch;
  $display("MEASURE setup_switch margin_setup_bound=%0d margin_line_bound=%0d", worst_setup,
           worst_line);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_switch_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "setup_switch": test_setup_switch();
    default:        found = 1'b0;
  endcase
endtask
