// ============================================================================
// mbf_test_interval.svh : back-to-back lines at the shortest firing interval
// ============================================================================

localparam int INTERVAL_SETUP_CYCLES = 128;
localparam int INTERVAL_SWITCH_CYCLES = 16;
localparam int INTERVAL_LINES = 16;
localparam int INTERVAL_DEEP_START = 160;
localparam int INTERVAL_NEAR_START = 24;
localparam int INTERVAL_SETTLE = 4;
localparam int INTERVAL_JITTER = 3;

// ----------------------------------------------------------------------------
// Start beats at the front
// ----------------------------------------------------------------------------
// Each line start taken at F0 is logged with the ADC sample index of its
// cycle, so that its delay after the trigger is known in cycles.
bit     interval_monitor = 1'b0;
longint interval_start          [$];

always @(posedge clk) begin
  if (interval_monitor && rst_n && u_dut.advance && u_dut.front_marker.start
      && !u_dut.front_marker.token) begin
    interval_start.push_back(adc_index);
  end
end

function automatic int shortest_interval(int length);
  int after_line = length + INTERVAL_SWITCH_CYCLES;
  int after_setup = INTERVAL_SETUP_CYCLES + INTERVAL_SWITCH_CYCLES;
  return (after_line > after_setup) ? after_line : after_setup;
endfunction

// ----------------------------------------------------------------------------
// One run of lines of one length
// ----------------------------------------------------------------------------
// The lines are fired at exactly the shortest interval. Every line must be
// complete, and the delay from trigger to start beat must settle: a backlog
// that grows by even one cycle a line shows over the run. The delay may vary
// by 3 cycles, because the ring is written four samples at a time. A deep start makes
// every line wait for its samples, a near one makes it wait for its setup.
task automatic interval_run(int length, int start_sample);
  line_entry_t lines    [$];
  longint      first;
  int          interval;
  longint      delay;
  longint      low;
  longint      high;
  interval = shortest_interval(length);
  lines.push_back(focused_entry(8'd6, NUM_BEAMS, length, 2, start_sample, BEAM_SPACING));
  bring_up(lines, 1);

  interval_start.delete();
  interval_monitor = 1'b1;
  first = next_firing_sample();
  for (int n = 0; n < INTERVAL_LINES; n++) begin
    fire(first + longint'(n) * interval, 8'd6);
  end
  wait_lines(INTERVAL_LINES);
  interval_monitor = 1'b0;
  check_scoreboard();

  if (interval_start.size() != INTERVAL_LINES) begin
    test_fail(
        $sformatf(
        "length %0d: %0d start beats for %0d lines", length, interval_start.size(), INTERVAL_LINES
        ));
  end
  low  = interval_start[INTERVAL_SETTLE] - (first + longint'(INTERVAL_SETTLE) * interval);
  high = low;
  for (int n = INTERVAL_SETTLE; n < INTERVAL_LINES; n++) begin
    delay = interval_start[n] - (first + longint'(n) * interval);
    if (delay < low) low = delay;
    if (delay > high) high = delay;
  end
  $display(
      "MEASURE short_lines length=%0d start=%0d interval=%0d start_delay_first=%0d min=%0d max=%0d",
      length, start_sample, interval, interval_start[0] - first, low, high);
  if (high - low > INTERVAL_JITTER) begin
    test_fail($sformatf(
              "length %0d at interval %0d: start delay spreads from %0d to %0d cycles",
              length,
              interval,
              low,
              high
              ));
  end
endtask

// ----------------------------------------------------------------------------
// Short and medium lines
// ----------------------------------------------------------------------------
task automatic test_short_lines();
  int lengths[] = '{1, 16, 64, 125, 200};
  foreach (lengths[i]) begin
    interval_run(lengths[i], INTERVAL_DEEP_START);
    interval_run(lengths[i], INTERVAL_NEAR_START);
  end
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_interval_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "short_lines": test_short_lines();
    default:       found = 1'b0;
  endcase
endtask
