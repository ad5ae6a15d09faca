// ============================================================================
// mbf_test_errors.svh : drop tokens, walk recovery and AXI errors
// ============================================================================

// ----------------------------------------------------------------------------
// Drop token for a mismatched descriptor
// ----------------------------------------------------------------------------
task automatic test_drop_mismatch();
  line_entry_t lines [$];
  longint      first;
  tx_desc_t    descs [$] = '{8'd5, 8'd9, 8'd5, 8'd6, 8'd5};
  lines.push_back(focused_entry(8'd5, 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  lines.push_back(focused_entry(8'd6, 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bring_up(lines, 2);

  first = next_firing_sample();
  foreach (descs[n]) fire(first + longint'(n) * SHORT_INTERVAL, descs[n]);
  wait_lines(descs.size());
  check_scoreboard();
  if (u_scoreboard.lines[1].desc.cause != DROP_SEQUENCE) test_fail("second firing not a token");
endtask

// ----------------------------------------------------------------------------
// Walk restart after a missing and an extra trigger
// ----------------------------------------------------------------------------
task automatic test_walk_restart();
  localparam int FRAME = 4;
  line_entry_t lines              [$];
  longint      sample;
  tx_desc_t    frame              [$] = '{8'd10, 8'd11, 8'd12, 8'd13};
  tx_desc_t    extra              [$] = '{8'd10, 8'd11, 8'd11, 8'd12, 8'd13};
  int          accepted_after = 0;

  foreach (frame[n]) begin
    lines.push_back(focused_entry(frame[n], 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  end
  bring_up(lines, FRAME);

  sample = next_firing_sample();

  // Clean frame, frame with entry 1 missing, frame with an extra trigger, clean frame
  foreach (frame[n]) begin
    fire(sample, frame[n]);
    sample += SHORT_INTERVAL;
  end
  foreach (frame[n]) begin
    if (n == 1) continue;
    fire(sample, frame[n]);
    sample += SHORT_INTERVAL;
  end
  foreach (extra[n]) begin
    fire(sample, extra[n]);
    sample += SHORT_INTERVAL;
  end
  foreach (frame[n]) begin
    fire(sample, frame[n]);
    sample += SHORT_INTERVAL;
  end

  wait_lines(u_scoreboard.predicted_lines());
  check_scoreboard();

  // The last frame must be back in step
  for (int n = u_scoreboard.lines.size() - FRAME; n < u_scoreboard.lines.size(); n++) begin
    if (u_scoreboard.lines[n].desc.state == DESC_COMPLETE) accepted_after++;
  end
  if (accepted_after != FRAME)
    test_fail($sformatf("%0d of %0d lines complete after recovery", accepted_after, FRAME));
endtask

// ----------------------------------------------------------------------------
// AXI error response on line data
// ----------------------------------------------------------------------------
task automatic test_axi_error();
  localparam int LINES = 4;
  localparam int BAD_LINE = 1;
  line_entry_t        lines  [$];
  longint             first;
  logic        [31:0] status;
  lines.push_back(focused_entry(8'd4, 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bring_up(lines, 1);

  u_axi.error_addr_low   = ring_base + AXI_ADDR_W'(BAD_LINE * slot_stride);
  u_axi.error_addr_high  = u_axi.error_addr_low + AXI_ADDR_W'(slot_stride);
  u_axi.error_addr_count = 1;
  write_reg(REG_IRQ_ENABLE, 32'(1) << event_bit(DROP_AXI));

  first = next_firing_sample();
  for (int n = 0; n < LINES; n++) begin
    fire_with_echo(first + longint'(n) * SHORT_INTERVAL, 8'd4, 12.0e-3);
  end
  force_drop(BAD_LINE, DROP_AXI);

  wait_lines(LINES);
  if (u_axi.error_responses != 1)
    test_fail($sformatf("%0d error responses sent", u_axi.error_responses));
  check_scoreboard();

  // Interrupt follows the enabled event and drops when it is cleared
  if (irq !== 1'b1) test_fail("no interrupt after the AXI drop");
  read_reg(REG_IRQ_PENDING, status);
  if (status != (32'(1) << event_bit(DROP_AXI))) begin
    test_fail($sformatf("IRQ_PENDING 0x%08h after the AXI drop", status));
  end
  write_reg(REG_EVENTS, 32'(1) << event_bit(DROP_AXI));
  repeat (3) @(posedge clk);
  if (irq !== 1'b0) test_fail("interrupt still high after clearing its event");
  for (int n = 0; n < LINES; n++) begin
    if (n != BAD_LINE) begin
      check_echo_peak(n, 1, 0, depth_to_output(12.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask

// ----------------------------------------------------------------------------
// ADC valid gap inside a line's acquisition
// ----------------------------------------------------------------------------
task automatic test_adc_gap();
  localparam int LINES = 3;
  localparam int BAD_LINE = 1;
  line_entry_t lines [$];
  longint      first;
  lines.push_back(focused_entry(8'd4, 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bring_up(lines, 1);

  first = next_firing_sample();
  for (int n = 0; n < LINES; n++) begin
    fire_with_echo(first + longint'(n) * SHORT_INTERVAL, 8'd4, 12.0e-3);
  end
  force_drop(BAD_LINE, DROP_ADC);
  u_adc.gap_index  = first + longint'(BAD_LINE * SHORT_INTERVAL + LINE_START_SAMPLE);
  u_adc.gap_cycles = 5;

  wait_lines(LINES);
  check_scoreboard();
  for (int n = 0; n < LINES; n++) begin
    if (n != BAD_LINE) begin
      check_echo_peak(n, 1, 0, depth_to_output(12.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask
