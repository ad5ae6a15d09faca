// ============================================================================
// mbf_test_review.svh : directed cases of the design review
// ============================================================================

localparam int REVIEW_LENGTH = 512;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Loads a set of entries into the walk model, as when a swap brings them in
function automatic void use_entries(line_entry_t lines[$]);
  foreach (lines[index]) begin
    entries[index] = lines[index];
    walk.set_entry(index, lines[index].valid, lines[index].tx_desc, config_error(lines[index]));
  end
endfunction

// Bring-up with a second table set in the other bank, for swaps while enabled
task automatic bring_up_two_banks(line_entry_t first[$], line_entry_t second[$], int frame_length);
  apply_reset();
  restart_log();
  program_static();
  program_tables(first, frame_length);
  u_apb.quiet = 1'b1;
  program_geometry(1 - shadow_bank);
  program_apodization(1 - shadow_bank);
  program_filter(1 - shadow_bank);
  foreach (second[index]) program_line(1 - shadow_bank, index, second[index]);
  u_apb.quiet = 1'b0;
  use_entries(first);
  set_enable(1'b1);
endtask

task automatic wait_sample(longint sample);
  while (adc_index < sample) @(posedge clk);
endtask

function automatic line_entry_t member_entry(tx_desc_t desc, int members, int member,
                                             int length = REVIEW_LENGTH);
  line_entry_t entry = focused_entry(desc, 1, length, LINE_DECIM, LINE_START_SAMPLE);
  entry.comp_members_minus_one = COMP_COUNT_W'(members - 1);
  entry.comp_member = COMP_COUNT_W'(member);
  entry.comp_weight = COMP_WEIGHT_W'(128 / members);
  return entry;
endfunction

function automatic int count_cause(drop_cause_e cause);
  int count = 0;
  foreach (u_scoreboard.lines[n]) begin
    if (u_scoreboard.lines[n].desc.state == DESC_DROPPED && u_scoreboard.lines[n].desc.cause == cause)
      count++;
  end
  return count;
endfunction

// ----------------------------------------------------------------------------
// Frame swap with lines running, in setup and queued (R1-5)
// ----------------------------------------------------------------------------
// Bank A lines have one beam, bank B lines two beams and a shorter length, so
// every descriptor shows the bank its trigger was decided under.
task automatic test_swap_queued();
  line_entry_t        bank_a[$];
  line_entry_t        bank_b[$];
  longint             first;
  logic        [31:0] value;
  bank_a.push_back(focused_entry(8'd6, 1, REVIEW_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bank_b.push_back(focused_entry(8'd6, 2, 384, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  bring_up_two_banks(bank_a, bank_b, 1);

  first = next_firing_sample();
  for (int n = 0; n < 3; n++) fire(first + 64 * n, 8'd6);

  // Line 0 at the front, line 1 in setup, line 2 queued
  wait_sample(first + LINE_START_SAMPLE + 160);
  request_swap(1'b1);
  read_reg(REG_SWAP, value);
  if (value[TABLE_LINE] !== 1'b1)
    test_fail($sformatf("SWAP reads 0x%08h before the next trigger", value));

  use_entries(bank_b);
  fire(first + LINE_START_SAMPLE + 300, 8'd6);
  fire(first + LINE_START_SAMPLE + 300 + 3 * REVIEW_LENGTH, 8'd6);
  wait_lines(5);
  check_scoreboard();
  read_reg(REG_BANKS, value);
  if (value[TABLE_LINE] !== 1'(RESET_ACTIVE_BANK))
    test_fail($sformatf("BANKS 0x%08h after the swap", value));
endtask

// ----------------------------------------------------------------------------
// Line swap inside a compounding group (R2-1)
// ----------------------------------------------------------------------------
// Bank B has the same descriptors with another length. A swap applied inside
// the group would break it and give COMPOUND drops.
task automatic test_swap_in_group();
  localparam int MEMBERS = 3;
  localparam int STEP = REVIEW_LENGTH + 64;
  line_entry_t        bank_a [$];
  line_entry_t        bank_b [$];
  longint             sample;
  logic        [31:0] value;
  for (int m = 0; m < MEMBERS; m++) begin
    bank_a.push_back(member_entry(tx_desc_t'(20 + m), MEMBERS, m));
    bank_b.push_back(member_entry(tx_desc_t'(20 + m), MEMBERS, m, 384));
  end
  bring_up_two_banks(bank_a, bank_b, MEMBERS);

  sample = next_firing_sample();
  fire(sample, 8'd20);
  wait_sample(sample + 8);
  request_swap(1'b0);

  for (int m = 1; m < MEMBERS; m++) begin
    sample += STEP;
    fire(sample, tx_desc_t'(20 + m));
  end
  wait_sample(sample + 8);
  read_reg(REG_SWAP, value);
  if (value[TABLE_LINE] !== 1'b1) test_fail("swap applied inside the group");

  use_entries(bank_b);
  for (int m = 0; m < MEMBERS; m++) begin
    sample += STEP;
    fire(sample, tx_desc_t'(20 + m));
  end
  wait_lines(2);
  check_scoreboard();
  if (count_cause(DROP_COMPOUND) != 0) test_fail("COMPOUND drop around the swap");
endtask

// ----------------------------------------------------------------------------
// Entry 0's descriptor recurring in the frame (R2-3)
// ----------------------------------------------------------------------------
task automatic test_recurring_entry0();
  line_entry_t        lines  [$];
  tx_desc_t           frame  [$] = '{8'd0, 8'd1, 8'd0, 8'd2};
  longint             sample;
  logic        [31:0] value;
  foreach (frame[n])
    lines.push_back(focused_entry(frame[n], 1, REVIEW_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bring_up(lines, frame.size());

  // Two clean frames, one with entry 1 missing, two more
  sample = next_firing_sample();
  for (int f = 0; f < 5; f++) begin
    foreach (frame[n]) begin
      if (f == 2 && n == 1) continue;
      fire(sample, frame[n]);
      sample += REVIEW_LENGTH + 64;
    end
  end
  wait_lines(u_scoreboard.predicted_lines());
  check_scoreboard();
  for (int n = 0; n < 8; n++) begin
    bit config_drop = (n % 4 == 2);
    if (config_drop != (u_scoreboard.lines[n].desc.cause == DROP_CONFIG))
      test_fail($sformatf("line %0d: %s", n, descriptor_text(u_scoreboard.lines[n].desc)));
  end
  read_reg(REG_WALK_POS, value);
  if (value != walk.position) test_fail($sformatf("WALK_POS %0d, model %0d", value, walk.position));
endtask

// ----------------------------------------------------------------------------
// Trigger storm on a full firing queue (R2-4)
// ----------------------------------------------------------------------------
// Short lines keep the queued ones inside the ring. Which triggers are
// rejected depends on timing, so the scoreboard takes each BUSY run from its
// descriptor and checks count, timestamp and index against the triggers.
task automatic test_busy_storm();
  localparam int STORM = 14;
  localparam int LENGTH = 160;
  line_entry_t lines    [$];
  longint      sample;
  int          busy = 0;
  lines.push_back(focused_entry(8'd9, 1, LENGTH, 1, LINE_START_SAMPLE));
  bring_up(lines, 1);

  sample = next_firing_sample();
  for (int n = 0; n < STORM; n++) begin
    fire(sample, 8'd9);
    sample += 12;
  end
  sample += LINE_START_SAMPLE + 16 * LENGTH;
  for (int n = 0; n < 2; n++) begin
    fire(sample, 8'd9);
    sample += 2 * LENGTH;
  end
  wait_sample(sample);
  wait_lines(1);
  repeat (4000) @(posedge clk);
  while (!u_axi.quiescent()) @(posedge clk);
  check_scoreboard();
  foreach (u_scoreboard.lines[n]) if (is_busy(u_scoreboard.lines[n].desc)) busy++;
  if (busy == 0) test_fail("no BUSY descriptor from the storm");
  $display("%0d BUSY runs in %0d descriptors", busy, u_scoreboard.lines.size());
endtask

// ----------------------------------------------------------------------------
// Error response on the in-progress descriptor (R2-5)
// ----------------------------------------------------------------------------
task automatic test_inprogress_error();
  localparam int LINES = 4;
  localparam int BAD_LINE = 2;
  line_entry_t                  lines     [$];
  longint                       first;
  logic        [AXI_ADDR_W-1:0] slot_low;
  logic        [AXI_ADDR_W-1:0] slot_high;
  lines.push_back(focused_entry(8'd4, 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bring_up(lines, 1);

  u_axi.error_addr_low = desc_base + AXI_ADDR_W'(BAD_LINE * DESC_BYTES);
  u_axi.error_addr_high = u_axi.error_addr_low + AXI_ADDR_W'(DESC_BYTES);
  u_axi.error_addr_count = 1;

  first = next_firing_sample();
  for (int n = 0; n < LINES; n++)
    fire_with_echo(first + longint'(n) * SHORT_INTERVAL, 8'd4, 12.0e-3);
  force_drop(BAD_LINE, DROP_AXI);
  wait_lines(LINES);
  if (u_axi.error_responses != 1)
    test_fail($sformatf("%0d error responses sent", u_axi.error_responses));
  check_scoreboard();

  // Nothing of the line reaches its slot
  slot_low  = ring_base + AXI_ADDR_W'(BAD_LINE * slot_stride);
  slot_high = slot_low + AXI_ADDR_W'(slot_stride);
  foreach (u_axi.image.writes[i]) begin
    if (u_axi.image.writes[i].addr >= slot_low && u_axi.image.writes[i].addr < slot_high)
      test_fail($sformatf("data beat at 0x%08h for the stopped line", u_axi.image.writes[i].addr));
  end
  for (int n = 0; n < LINES; n++) begin
    if (n != BAD_LINE)
      check_echo_peak(n, 1, 0, depth_to_output(12.0e-3, LINE_START_SAMPLE, LINE_DECIM));
  end
endtask

// ----------------------------------------------------------------------------
// Eight-member group, and a group with one member dropped (R1-3)
// ----------------------------------------------------------------------------
task automatic test_compound8();
  localparam int MEMBERS = 8;
  localparam int STEP = REVIEW_LENGTH + 64;
  line_entry_t lines  [$];
  longint      sample;
  for (int m = 0; m < MEMBERS; m++) lines.push_back(member_entry(tx_desc_t'(30 + m), MEMBERS, m));
  bring_up(lines, MEMBERS);

  // A descriptor outside the table in member 3's place
  sample = next_firing_sample();
  for (int group = 0; group < 2; group++) begin
    for (int m = 0; m < MEMBERS; m++) begin
      fire_with_echo(sample, (group == 1 && m == 3) ? 8'd99 : tx_desc_t'(30 + m), 14.0e-3);
      sample += STEP;
    end
  end
  wait_lines(2);
  check_scoreboard();
  check_echo_peak(0, 1, 0, depth_to_output(14.0e-3, LINE_START_SAMPLE, LINE_DECIM));
  if (u_scoreboard.lines.size() != 2)
    test_fail($sformatf("%0d descriptors", u_scoreboard.lines.size()));
  if (count_cause(DROP_COMPOUND) != 1) test_fail("not exactly one COMPOUND drop");
endtask

// ----------------------------------------------------------------------------
// Tap line right behind a compounded line (R1-1)
// ----------------------------------------------------------------------------
// The tap line follows the last member by its length plus 16 samples. The ADC
// plays a ramp, so every tap word is known and is checked beat for beat.
task automatic test_compound_then_tap();
  localparam int MEMBERS = 2;
  line_entry_t                                       lines    [$];
  line_entry_t                                       tap;
  longint                                            sample;
  logic        [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] channels;
  int                                                tap_line;
  channels = {6'd50, 6'd33, 6'd9, 6'd0};
  for (int m = 0; m < MEMBERS; m++) lines.push_back(member_entry(tx_desc_t'(40 + m), MEMBERS, m));
  tap = focused_entry(8'd42, 1, REVIEW_LENGTH, 1, LINE_START_SAMPLE);
  tap.out_mode = OUT_TAP;
  tap.tap_channels = channels;
  lines.push_back(tap);
  u_adc.base = u_adc.BASE_RAMP;
  bring_up(lines, 3);

  sample = next_firing_sample();
  for (int round = 0; round < 2; round++) begin
    for (int n = 0; n < 3; n++) begin
      fire(sample, tx_desc_t'(40 + n));
      sample += REVIEW_LENGTH + 16;
    end
    sample += 2 * REVIEW_LENGTH;
  end
  wait_lines(u_scoreboard.predicted_lines());
  check_scoreboard();
  if (!HAS_TAP) return;

  for (tap_line = 1; tap_line < u_scoreboard.lines.size(); tap_line += 2) begin
    longint trigger = u_scoreboard.trigger_samples[tap_line];
    for (int k = 0; k < REVIEW_LENGTH; k++) begin
      logic [NUM_TAP_CHANNELS-1:0][15:0] want;
      logic [                63:0]       got;
      for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
        want[t] = {1'b0, 15'(u_adc.base_value(int'(channels[t]), trigger + LINE_START_SAMPLE + k))};
      end
      got = {u_scoreboard.lines[tap_line].words[2*k+1], u_scoreboard.lines[tap_line].words[2*k]};
      if (got != want)
        test_fail($sformatf(
                  "tap line %0d sample %0d: 0x%016h, expected 0x%016h", tap_line, k, got, want));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Near-field multi-line beams (R1-7)
// ----------------------------------------------------------------------------
// Four beams half a pitch apart from 2 mm on the 0.3 mm probe. Pairs outside
// the aperture have zero weight and must not drop the line.
task automatic test_near_field();
  localparam real START_DEPTH = 2.0e-3;
  line_entry_t lines                                                                  [$];
  longint      first;
  int          start = int'(2.0 * START_DEPTH / sample_distance_m(sound_speed) + 0.5);
  lines.push_back(focused_entry(8'd3, NUM_BEAMS, 1024, LINE_DECIM, start, pitch / 2.0));
  bring_up(lines, 1);

  first = next_firing_sample();
  fire_with_echo(first, 8'd3, 6.0e-3);
  fire_with_echo(first + 1200, 8'd3, 8.0e-3);
  wait_lines(2);
  check_scoreboard();
  for (int beam = 0; beam < NUM_BEAMS; beam++) begin
    check_echo_peak(0, NUM_BEAMS, beam, depth_to_output(6.0e-3, start, LINE_DECIM));
  end
endtask

// ----------------------------------------------------------------------------
// Weighted pair outside the window (R1-7)
// ----------------------------------------------------------------------------
// Two beams 12 mm apart with a wide aperture from 5 mm. A channel 2 mm right
// of the centre is weighted for both beams, and its beam 0 pointer lies about
// 126 samples above the channel's base, so the line is a WINDOW drop. The
// narrow line after it must be complete.
task automatic test_window_drop();
  localparam real START_DEPTH = 5.0e-3;
  line_entry_t lines                                                                  [$];
  line_entry_t wide;
  longint      first;
  int          start = int'(2.0 * START_DEPTH / sample_distance_m(sound_speed) + 0.5);
  wide = focused_entry(8'd1, 2, REVIEW_LENGTH, LINE_DECIM, start, 12.0e-3);
  wide.f_number = FNUM_W'(1 << (FNUM_FRAC - 2));
  lines.push_back(wide);
  lines.push_back(focused_entry(8'd2, 2, REVIEW_LENGTH, LINE_DECIM, start, BEAM_SPACING));
  bring_up(lines, 2);

  first = next_firing_sample();
  fire(first, 8'd1);
  fire_with_echo(first + 2 * REVIEW_LENGTH, 8'd2, 8.0e-3);
  force_drop(0, DROP_WINDOW);
  wait_lines(2);
  check_scoreboard();
  for (int beam = 0; beam < 2; beam++) begin
    check_echo_peak(1, 2, beam, depth_to_output(8.0e-3, start, LINE_DECIM));
  end
endtask
