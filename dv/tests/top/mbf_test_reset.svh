// ============================================================================
// mbf_test_reset.svh : reset in mid-traffic
// ============================================================================

// ----------------------------------------------------------------------------
// Reset alone while lines are in flight
// ----------------------------------------------------------------------------
// The ADC and the transmitter keep running through the reset. After it the
// block is programmed again and must produce clean lines from slot 0.
task automatic test_reset_mid();
  localparam int LINES = 3;
  line_entry_t lines        [$];
  longint      first;
  int unsigned beats_before;
  lines.push_back(focused_entry(8'd2, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 1);

  first = next_firing_sample();
  for (int n = 0; n < LINES; n++) begin
    fire_with_echo(first + longint'(n) * FIRING_INTERVAL, 8'd2, 15.0e-3);
  end

  // Wait for the second line's data to be on the bus
  while (count_finals() < 1) @(posedge clk);
  beats_before = u_axi.beat_count;
  while (u_axi.beat_count < beats_before + 200) @(posedge clk);
  if (u_axi.outstanding == 0 && !awvalid && !wvalid) test_fail("no traffic at the reset");

  // Reset alone; the transmitter runs on
  apply_reset(16);

  u_tx.cancel();
  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);

  first = next_firing_sample();
  for (int n = 0; n < 2; n++) begin
    fire_with_echo(first + longint'(n) * FIRING_INTERVAL, 8'd2, 15.0e-3);
  end
  wait_lines(2);
  check_scoreboard();
  for (int n = 0; n < 2; n++) begin
    for (int beam = 0; beam < 2; beam++) begin
      check_echo_peak(n, 2, beam, depth_to_output(15.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Reset with a data burst in flight
// ----------------------------------------------------------------------------
// The slave stops taking beats inside a data burst whose address it has
// accepted, and reset comes while the DUT holds WVALID. The burst is abandoned
// and the beats already taken stay in memory as written.
task automatic test_reset_axi_burst();
  line_entry_t lines         [$];
  longint      first;
  int unsigned beats_before;
  int          writes_before;
  lines.push_back(focused_entry(8'd2, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 1);

  first = next_firing_sample();
  fire_with_echo(first, 8'd2, 15.0e-3);

  // Part of a data burst taken, then the slave stalls
  while (!(u_axi.bursts.size() > 0 && u_axi.bursts[0].len > 1 && u_axi.bursts[0].beats_done > 0))
    @(posedge clk);
  u_axi.stall = 1'b1;
  repeat (8) @(posedge clk);
  if (!wvalid) test_fail("WVALID low with the burst unfinished");
  beats_before  = u_axi.beat_count;
  writes_before = u_axi.image.writes.size();
  apply_reset(16);
  u_axi.stall = 1'b0;
  if (u_axi.beat_count != beats_before || u_axi.image.writes.size() != writes_before)
    test_fail("beats taken during reset");

  u_tx.cancel();
  u_adc.echoes.delete();
  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);

  first = next_firing_sample();
  for (int n = 0; n < 2; n++) fire_with_echo(first + longint'(n) * FIRING_INTERVAL, 8'd2, 15.0e-3);
  wait_lines(2);
  check_scoreboard();
  for (int n = 0; n < 2; n++) begin
    for (int beam = 0; beam < 2; beam++) begin
      check_echo_peak(n, 2, beam, depth_to_output(15.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask
