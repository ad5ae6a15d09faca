// ============================================================================
// mbf_test_corners.svh : reset edges, bus errors and short rings
// ============================================================================

localparam int CORNER_LENGTH = 64;
localparam int CORNER_INTERVAL = 160;
localparam int CORNER_RESET_CYCLES = 8;
localparam int CORNER_RESPONSE_WAIT = 2000;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Reset with the ADC and the transmitter running on. Returns in the cycle
// that starts at edge B, with the index of the ADC sample presented there,
// which the block must take as sample 0.
task automatic corner_reset(output longint first_sample);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (CORNER_RESET_CYCLES) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  @(negedge clk);
  if (adc_valid !== 1'b1) test_fail("ADC valid low in the first cycle after reset");
  first_sample = adc_index;
endtask

// The first descriptor after a reset carries the block's own timestamp, so
// the origin of the sample counter is checked against the ADC stream.
task automatic corner_check_origin(longint origin);
  longint want;
  if (u_scoreboard.lines.size() == 0) test_fail("no descriptor after reset");
  want = u_scoreboard.trigger_samples[0] - origin;
  if (longint'(u_scoreboard.lines[0].desc.timestamp) != want) begin
    test_fail($sformatf("first timestamp after reset %0d, expected %0d",
                        u_scoreboard.lines[0].desc.timestamp, want));
  end
endtask

task automatic corner_short_lines(int count, tx_desc_t desc, int interval, real depth);
  longint first = next_firing_sample();
  for (int n = 0; n < count; n++) fire_with_echo(first + longint'(n) * interval, desc, depth);
endtask

// ----------------------------------------------------------------------------
// Accesses in the first cycle after reset
// ----------------------------------------------------------------------------
// Reset comes while line data is on the bus. A trigger is presented in the
// last cycle of reset and another in the first cycle after it, both while
// the block is disabled, so neither yields a descriptor nor moves the walk.
// An APB write has its setup phase in the first cycle. The ADC never stops,
// so the first line after reset must carry the timestamp counted from the
// sample taken at edge B + 1.
task automatic test_reset_first_cycle();
  line_entry_t        lines  [$];
  longint             origin;
  logic        [31:0] value;
  bit                 error;
  int unsigned        beats_before;
  lines.push_back(focused_entry(8'd2, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 1);

  corner_short_lines(3, 8'd2, FIRING_INTERVAL, 15.0e-3);
  while (count_finals() < 1) @(posedge clk);
  beats_before = u_axi.beat_count;
  while (u_axi.beat_count < beats_before + 100) @(posedge clk);

  // Triggers in the last cycle of reset and the first after it
  u_tx.cancel();
  @(negedge clk);
  u_tx.fire_at(adc_index + CORNER_RESET_CYCLES, 8'd2);
  u_tx.fire_at(adc_index + CORNER_RESET_CYCLES + 1, 8'd2);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (CORNER_RESET_CYCLES - 1) @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  u_apb.apb_post(1'b1, REG_RING_BASE, 32'h2000_0000);
  @(posedge clk);
  @(negedge clk);
  if (!(rst_n && psel && !penable)) test_fail("setup phase not in the first cycle after reset");
  if (adc_valid !== 1'b1) test_fail("ADC valid low in the first cycle after reset");
  if (!tx_trigger) test_fail("no trigger in the first cycle after reset");
  origin = adc_index;
  u_apb.apb_collect(value, error);
  if (error) test_fail("PSLVERR on the first write after reset");
  while (!u_tx.done()) @(posedge clk);

  read_reg(REG_RING_BASE, value);
  if (value != 32'h2000_0000) test_fail($sformatf("RING_BASE reads 0x%08h", value));
  read_reg(REG_WALK_POS, value);
  if (value != 0) test_fail($sformatf("WALK_POS %0d after triggers while disabled", value));
  read_reg(REG_LINE_COUNT, value);
  if (value != 0) test_fail($sformatf("LINE_COUNT %0d after reset", value));

  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);
  corner_short_lines(2, 8'd2, FIRING_INTERVAL, 15.0e-3);
  wait_lines(2);
  check_scoreboard();
  corner_check_origin(origin);
  for (int n = 0; n < 2; n++) begin
    for (int beam = 0; beam < 2; beam++) begin
      check_echo_peak(n, 2, beam, depth_to_output(15.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Reset alone with write responses still owed
// ----------------------------------------------------------------------------
// The slave does not share the block's reset here. Responses to bursts that
// the block issued before reset are still presented after it, the first in
// the first cycle after reset. The block must come out with clean lines.
task automatic test_reset_stale_response();
  line_entry_t lines [$];
  longint      origin;
  int          owed;
  lines.push_back(focused_entry(8'd2, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 1);
  u_axi.response_latency = 200;

  corner_short_lines(2, 8'd2, FIRING_INTERVAL, 15.0e-3);
  while (count_finals() < 1) @(posedge clk);
  for (int wait_cycles = 0; u_axi.pending.size() < 3; wait_cycles++) begin
    if (wait_cycles == FIRING_INTERVAL) test_fail("fewer than three responses owed");
    @(posedge clk);
  end

  u_axi.keep_responses = 1'b1;
  u_tx.cancel();
  corner_reset(origin);
  owed = u_axi.pending.size();
  if (owed == 0) test_fail("no response owed at the end of reset");
  if (bvalid !== 1'b1) test_fail("owed response not presented in the first cycle after reset");
  for (int wait_cycles = 0; u_axi.pending.size() != 0; wait_cycles++) begin
    if (wait_cycles == CORNER_RESPONSE_WAIT) begin
      test_fail($sformatf("%0d of %0d owed responses not taken in %0d cycles, BREADY %b",
                          u_axi.pending.size(), owed, CORNER_RESPONSE_WAIT, bready));
    end
    @(posedge clk);
  end
  u_axi.keep_responses = 1'b0;
  u_axi.response_latency = 32;
  $display("%0d responses owed at the end of reset were taken", owed);

  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);
  corner_short_lines(2, 8'd2, FIRING_INTERVAL, 15.0e-3);
  wait_lines(2);
  check_scoreboard();
  corner_check_origin(origin);
  for (int n = 0; n < 2; n++) begin
    for (int beam = 0; beam < 2; beam++) begin
      check_echo_peak(n, 2, beam, depth_to_output(15.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Error response on a data burst in the middle of a line
// ----------------------------------------------------------------------------
// Four beams of 1,024 output samples fill 64 bursts per slot. The error hits
// burst 20 of line 1 while later bursts of the same line are in flight and
// responses come back 48 cycles late. Line 1 is an AXI drop and the lines on
// either side are complete with their echoes.
task automatic test_axi_error_mid();
  localparam int LINES = 3;
  localparam int BAD_LINE = 1;
  localparam int BAD_BURST = 20;
  line_entry_t lines [$];
  int          late_beats = 0;
  int          bad_burst = -1;
  lines.push_back(focused_entry(
                  8'd7, NUM_BEAMS, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 1);
  u_axi.response_latency  = 48;
  u_axi.ready_low_percent = 20;
  u_axi.error_addr_low    = ring_base + AXI_ADDR_W'(BAD_LINE * slot_stride + BAD_BURST * 256);
  u_axi.error_addr_high   = u_axi.error_addr_low + AXI_ADDR_W'(256);
  u_axi.error_addr_count  = 1;

  corner_short_lines(LINES, 8'd7, FIRING_INTERVAL, 18.0e-3);
  force_drop(BAD_LINE, DROP_AXI);
  wait_lines(LINES);
  if (u_axi.error_responses != 1)
    test_fail($sformatf("%0d error responses sent", u_axi.error_responses));
  check_scoreboard();

  // Bursts of the line after the failed one are its own in-flight tail
  foreach (u_axi.image.writes[i]) begin
    if (u_axi.image.writes[i].error) bad_burst = u_axi.image.writes[i].burst;
    else if (bad_burst >= 0 && u_axi.image.writes[i].burst > bad_burst &&
             u_axi.image.writes[i].addr >= u_axi.error_addr_high &&
             u_axi.image.writes[i].addr < ring_base + AXI_ADDR_W'((BAD_LINE + 1) * slot_stride))
      late_beats++;
  end
  $display("%0d beats of the dropped line after its failed burst", late_beats);
  for (int n = 0; n < LINES; n++) begin
    if (n == BAD_LINE) continue;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      check_echo_peak(n, NUM_BEAMS, beam, depth_to_output(18.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Error response on a final descriptor
// ----------------------------------------------------------------------------
// Four-beam lines just over their length apart, so the final descriptor of
// line 1 goes out while the bursts of line 2 are on the bus. The error is
// armed once line 1's in-progress descriptor has been written, so it hits the
// final one. The line still counts as complete and only DESC_ERROR and the
// interrupt report it.
task automatic test_final_desc_error();
  localparam int LINES = 3;
  localparam int BAD_LINE = 1;
  line_entry_t                  lines        [$];
  logic        [AXI_ADDR_W-1:0] entry_addr;
  logic        [          31:0] value;
  int                           scanned = 0;
  bit                           opened = 1'b0;
  int                           beats_before;
  lines.push_back(focused_entry(
                  8'd7, NUM_BEAMS, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 1);
  u_axi.response_latency = 48;
  write_reg(REG_IRQ_ENABLE, 32'(1) << EVENT_DESC_ERROR);
  events_ignored = 32'(1) << EVENT_DESC_ERROR;
  entry_addr = desc_base + AXI_ADDR_W'(BAD_LINE * DESC_BYTES);

  corner_short_lines(LINES, 8'd7, LINE_LENGTH + 64, 18.0e-3);
  while (!opened) begin
    @(posedge clk);
    for (; scanned < u_axi.image.writes.size(); scanned++) begin
      if (u_axi.image.writes[scanned].addr == entry_addr &&
          decode_descriptor(u_axi.image.writes[scanned].data).state == DESC_IN_PROGRESS)
        opened = 1'b1;
    end
  end
  u_axi.error_addr_low   = entry_addr;
  u_axi.error_addr_high  = entry_addr + AXI_ADDR_W'(DESC_BYTES);
  u_axi.error_addr_count = 1;

  while (u_axi.error_responses == 0) @(posedge clk);
  beats_before = u_axi.beat_count;
  wait_lines(LINES - 1);
  if (u_axi.error_responses != 1)
    test_fail($sformatf("%0d error responses sent", u_axi.error_responses));
  check_scoreboard();
  $display("%0d beats after the failed final descriptor", u_axi.beat_count - beats_before);

  if (u_scoreboard.lines.size() != LINES) test_fail("a descriptor is missing");
  if (!u_scoreboard.lines[BAD_LINE].desc_error) test_fail("the error hit another write");
  if (u_scoreboard.lines[BAD_LINE].desc.state != DESC_COMPLETE)
    test_fail("line with the failed final descriptor not complete");
  read_reg(REG_EVENTS, value);
  if (!value[EVENT_DESC_ERROR]) test_fail("DESC_ERROR not set");
  if (irq !== 1'b1) test_fail("no interrupt after the descriptor error");
  for (int n = 0; n < LINES; n++) begin
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      check_echo_peak(n, NUM_BEAMS, beam, depth_to_output(18.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Short rings under backpressure
// ----------------------------------------------------------------------------
// One-burst lines at a short interval with tokens between them. The slave
// stops taking addresses and data twice for long enough that several lines
// back up in the DMA, then drains them at once with slow responses, so the
// DMA comes back to a slot while the final descriptor of its previous
// occupant is still owed. The scoreboard fails the test on any beat that
// lands in a slot whose entry shows a complete descriptor.
localparam int CORNER_STALL_CYCLES = 1200;

task automatic corner_ring(int slots, int lines_fired, int least_outstanding);
  line_entry_t lines [$];
  longint      sample;
  slot_count  = slots;
  slot_stride = 32'h100;
  lines.push_back(focused_entry(8'd3, 1, CORNER_LENGTH, 1, LINE_START_SAMPLE));
  lines.push_back(focused_entry(8'd4, 2, CORNER_LENGTH, 2, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up(lines, 2);
  u_axi.response_latency  = 100;
  u_axi.ready_low_percent = 30;

  sample = next_firing_sample();
  for (int n = 0; n < lines_fired; n++) begin
    // Every fifth trigger carries a foreign descriptor and becomes a token
    tx_desc_t desc = (n % 5 == 4) ? 8'd77 : ((n % 2 == 0) ? 8'd3 : 8'd4);
    fire(sample, desc);
    sample += CORNER_INTERVAL;
  end
  for (int stall = 1; stall <= 2; stall++) begin
    while (count_finals() < stall * lines_fired / 4) @(posedge clk);
    u_axi.stall = 1'b1;
    repeat (CORNER_STALL_CYCLES) @(posedge clk);
    u_axi.stall = 1'b0;
  end
  wait_lines(u_scoreboard.predicted_lines());
  check_scoreboard();
  $display("ring of %0d slots: %0d descriptors, at most %0d bursts outstanding", slots,
           u_scoreboard.lines.size(), u_axi.max_outstanding);
  if (u_axi.max_outstanding < least_outstanding) test_fail("the stalls built no backlog");
endtask

task automatic test_ring4_pressure();
  corner_ring(4, 40, 4);
endtask

task automatic test_ring1_pressure();
  corner_ring(1, 16, 3);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_corner_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_first_cycle":    test_reset_first_cycle();
    "reset_stale_response": test_reset_stale_response();
    "axi_error_mid":        test_axi_error_mid();
    "final_desc_error":     test_final_desc_error();
    "ring4_pressure":       test_ring4_pressure();
    "ring1_pressure":       test_ring1_pressure();
    default:                found = 1'b0;
  endcase
endtask
