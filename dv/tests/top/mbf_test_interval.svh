// ============================================================================
// mbf_test_interval.svh : back-to-back lines at the shortest firing interval
// ============================================================================

localparam int INTERVAL_LEAVE_CYCLES = 1;
localparam int INTERVAL_SETUP_CYCLES = TIMING_SETUP;
localparam int INTERVAL_SWITCH_CYCLES = TIMING_SWITCH;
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

// A queued line leaves one cycle after the first beat of the line ahead, is
// set up 126 cycles later and may lose 16 cycles more, so first beats are at
// most 144 cycles apart while the lines are short.
function automatic int shortest_interval(int length);
  int after_line = length + INTERVAL_SWITCH_CYCLES;
  int after_setup = INTERVAL_LEAVE_CYCLES + INTERVAL_SETUP_CYCLES + INTERVAL_SWITCH_CYCLES + 1;
  return (after_line > after_setup) ? after_line : after_setup;
endfunction

// ----------------------------------------------------------------------------
// Last data beats at the AXI port
// ----------------------------------------------------------------------------
// Cycle of the last data beat of every complete line written since write
// index base, in descriptor order. A dropped line gives cycle 0.
function automatic void interval_last_beats(int base, output longint unsigned cycles[$]);
  longint desc_end = longint'(desc_base) + longint'(slot_count) * DESC_BYTES;
  longint ring_end = longint'(ring_base) + longint'(slot_count) * slot_stride;
  longint unsigned last_cycle[int unsigned];
  cycles.delete();
  for (int i = base; i < u_axi.image.writes.size(); i++) begin
    axi_write_t write = u_axi.image.writes[i];
    longint     addr = longint'(write.addr);
    if (write.error) continue;
    if (addr >= longint'(ring_base) && addr < ring_end) begin
      last_cycle[int'((addr-longint'(ring_base))/slot_stride)] = write.cycle;
    end else if (addr >= longint'(desc_base) && addr < desc_end) begin
      descriptor_t desc = decode_descriptor(write.data);
      int unsigned slot = int'((addr - longint'(desc_base)) / DESC_BYTES);
      if (desc.state == DESC_COMPLETE && last_cycle.exists(slot)) begin
        cycles.push_back(last_cycle[slot]);
      end else if (desc.state == DESC_COMPLETE || desc.state == DESC_DROPPED) begin
        cycles.push_back(0);
      end
    end
  end
endfunction

// ----------------------------------------------------------------------------
// One run of lines of one length
// ----------------------------------------------------------------------------
// The lines are fired at exactly the shortest interval. Every line must be
// complete, and the delay from trigger to start beat must settle: a backlog
// that grows by even one cycle a line shows over the run. The delay may vary
// by 3 cycles, because the ring is written four samples at a time. A deep start makes
// every line wait for its samples, a near one makes it wait for its setup.
// With ports set, the bus takes every beat at once and the last data beat of
// each line on the AXI port must settle in the same way.
task automatic interval_run(int length, int start_sample, bit ports = 1'b0);
  line_entry_t     lines      [$];
  longint          first;
  int              interval;
  longint          delay;
  longint          low;
  longint          high;
  int              write_base;
  int              ready_low;
  int              complete;
  longint unsigned beats      [$];
  interval = shortest_interval(length);
  lines.push_back(focused_entry(8'd6, NUM_BEAMS, length, 2, start_sample, BEAM_SPACING));
  bring_up(lines, 1);

  ready_low = u_axi.ready_low_percent;
  if (ports) u_axi.ready_low_percent = 0;
  write_base = u_axi.image.writes.size();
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
  u_axi.ready_low_percent = ready_low;
  if (!ports) return;

  // Same settling at the AXI port
  interval_last_beats(write_base, beats);
  complete = 0;
  foreach (beats[n]) if (beats[n] != 0) complete++;
  if (beats.size() != INTERVAL_LINES || complete != INTERVAL_LINES) begin
    test_fail($sformatf(
              "length %0d: %0d of %0d lines complete with data", length, complete, INTERVAL_LINES));
  end
  low  = longint'(beats[INTERVAL_SETTLE]);
  high = low;
  for (int n = INTERVAL_SETTLE; n < INTERVAL_LINES; n++) begin
    delay = longint'(beats[n]) - longint'(n - INTERVAL_SETTLE) * interval;
    if (delay < low) low = delay;
    if (delay > high) high = delay;
  end
  $display("MEASURE short_lines_ports length=%0d start=%0d interval=%0d last_beat_spread=%0d",
           length, start_sample, interval, high - low);
  if (high - low > INTERVAL_JITTER) begin
    test_fail($sformatf(
              "length %0d at interval %0d: last data beat drifts by %0d cycles over %0d lines",
              length,
              interval,
              high - low,
              INTERVAL_LINES - INTERVAL_SETTLE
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

  // First beats 144 cycles apart at the deep start, seen at the AXI port
  interval_run(16, INTERVAL_DEEP_START, 1'b1);
  interval_run(200, INTERVAL_DEEP_START, 1'b1);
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
