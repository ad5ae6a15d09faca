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

// ----------------------------------------------------------------------------
// Triggers inside ADC valid gaps
// ----------------------------------------------------------------------------
// A trigger in a cycle with ADC valid low is stamped with the index of the
// next sample, and its own cycle counts as a gap, so its line is an ADC drop
// in every cycle of a gap, the last one and the low cycles before the first
// sample after reset included. Two triggers in one gap share a timestamp, so
// the second is early. The pair with valid high shows that two lines two
// cycles apart alone give no drop.
localparam int GAP_TRIGGER_INTERVAL = 3200;
localparam int GAP_TRIGGER_CYCLES = 5;
localparam int GAP_TRIGGER_RESUME = 40;     // low cycles after the trigger before reset's first sample

typedef struct {
  string  name;
  longint sample;
  int     offset;
  bit     early;
  bit     echo;
} gap_trigger_case_t;

// Control and gap triggers after the first one, in firing order. An offset
// of -1 is a trigger with valid high.
function automatic void gap_trigger_cases(longint first, output gap_trigger_case_t cases[$]);
  int     last = GAP_TRIGGER_CYCLES - 1;
  longint step = GAP_TRIGGER_INTERVAL;
  cases.delete();
  cases.push_back('{"control before", first, -1, 1'b0, 1'b1});
  cases.push_back('{"first gap cycle", first + step, 0, 1'b0, 1'b0});
  cases.push_back('{"middle gap cycle", first + 2 * step, 2, 1'b0, 1'b0});
  cases.push_back('{"last gap cycle", first + 3 * step, last, 1'b0, 1'b0});
  cases.push_back('{"two in one gap, first", first + 4 * step, 1, 1'b0, 1'b0});
  cases.push_back('{"two in one gap, second", first + 4 * step, 3, 1'b1, 1'b0});
  cases.push_back('{"control pair, first", first + 5 * step, -1, 1'b0, 1'b0});
  cases.push_back('{"control pair, second", first + 5 * step + 2, -1, 1'b1, 1'b0});
  cases.push_back('{"control after", first + 6 * step, -1, 1'b0, 1'b1});
endfunction

// One descriptor against its case, every mismatch reported
function automatic void check_gap_trigger(int n, gap_trigger_case_t want, longint origin);
  descriptor_t desc = u_scoreboard.lines[n].desc;
  longint stamp = longint'(desc.timestamp);
  longint expected_stamp = want.sample - origin;
  bit in_gap = (want.offset >= 0);
  string where = in_gap ? $sformatf("low cycle %0d", want.offset + 1) : "valid high";
  $display("GAP TRIGGER %0d %s (%s): state %s cause %s timestamp %0d early %0b", n, want.name,
           where, desc.state.name(), desc.cause.name(), stamp, desc.flags.early_trigger);

  if (in_gap && (desc.state != DESC_DROPPED || desc.cause != DROP_ADC)) begin
    tb_error($sformatf(
             "%s: expected an ADC drop, got %s %s", want.name, desc.state.name(), desc.cause.name()
             ));
  end
  if (!in_gap && desc.state != DESC_COMPLETE) begin
    tb_error($sformatf(
             "%s: expected a complete line, got %s %s",
             want.name,
             desc.state.name(),
             desc.cause.name()
             ));
  end
  if (stamp != expected_stamp) begin
    tb_error($sformatf("%s: timestamp %0d, expected %0d", want.name, stamp, expected_stamp));
  end
  if (desc.flags.early_trigger != want.early) begin
    tb_error($sformatf(
             "%s: early flag %0b, expected %0b", want.name, desc.flags.early_trigger, want.early));
  end
endfunction

task automatic test_adc_gap_trigger();
  line_entry_t       lines  [$];
  gap_trigger_case_t cases  [$];
  gap_trigger_case_t opening;
  longint            origin;

  // The ADC stops before reset, so the first trigger comes before the first
  // sample after reset, which gets index 0
  lines.push_back(focused_entry(8'd4, 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  u_adc.running = 1'b0;
  repeat (4) @(posedge clk);
  apply_reset();
  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);
  @(negedge clk);
  if (adc_valid !== 1'b0) test_fail("ADC valid high while the ADC is stopped");
  origin = u_adc.next_index;
  opening = '{"before the first sample", origin, u_tx.gap_run_r + 2, 1'b0, 1'b0};
  fire_in_gap(opening.sample, opening.offset, 8'd4);
  repeat (GAP_TRIGGER_RESUME) @(posedge clk);
  u_adc.running = 1'b1;

  // Triggers and gaps
  gap_trigger_cases(origin + GAP_TRIGGER_INTERVAL, cases);
  foreach (cases[n]) begin
    if (cases[n].offset < 0) begin
      fire(cases[n].sample, 8'd4);
    end else begin
      if (cases[n-1].sample != cases[n].sample) begin
        u_adc.add_gap(cases[n].sample, GAP_TRIGGER_CYCLES);
      end
      fire_in_gap(cases[n].sample, cases[n].offset, 8'd4);
    end
    if (cases[n].echo) echo_point(cases[n].sample, 0.0, 12.0e-3);
  end
  cases.push_front(opening);

  // Each descriptor against its case, then the scoreboard
  wait_lines(cases.size());
  u_scoreboard.replay(log_start);
  if (u_scoreboard.lines.size() != cases.size()) begin
    test_fail($sformatf("%0d descriptors for %0d triggers", u_scoreboard.lines.size(), cases.size()
              ));
  end
  foreach (cases[n]) check_gap_trigger(n, cases[n], origin);
  check_scoreboard();
  foreach (cases[n]) begin
    if (cases[n].echo) begin
      check_echo_peak(n, 1, 0, depth_to_output(12.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Aperture at and past the last element
// ----------------------------------------------------------------------------
// An aperture from element 128 ends at element 191. A later start reaches
// elements without geometry records, so its line is dropped with CONFIG at
// setup and written as a drop token. One such line follows another two
// samples later and carries the early flag, one is a tap line, and one takes
// the middle place of a three-member group, which becomes a COMPOUND drop.
// The lines at the edge are complete with their echo under the aperture.
localparam int APERTURE_EDGE_START = 128;
localparam int APERTURE_EDGE_CENTRE = APERTURE_EDGE_START + 32;
localparam real APERTURE_EDGE_DEPTH = 12.0e-3;

function automatic line_entry_t aperture_entry(tx_desc_t desc, int start, real centre);
  line_entry_t entry = focused_entry(desc, 1, SHORT_LENGTH, LINE_DECIM, LINE_START_SAMPLE);
  entry.aperture_start = ELEMENT_W'(start);
  entry.beam[0].origin.x = metres_to_coord(centre);
  return entry;
endfunction

// Point echo under the aperture, with the transmit from the beam origin
task automatic aperture_echo(longint sample, real centre);
  real lane_x[NUM_CHANNELS];
  real lane_z[NUM_CHANNELS];
  for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
    lane_x[lane] = element_x(lane_element(lane));
    lane_z[lane] = element_z(lane_element(lane));
  end
  u_adc.play_point(sample, lane_x, lane_z, centre, APERTURE_EDGE_DEPTH, centre, 0.0, sound_speed,
                   frequency, 2000.0);
endtask

task automatic test_aperture_edge();
  line_entry_t lines   [$];
  int          echoes  [$];
  longint      sample;
  real         centre;
  aperture_start = APERTURE_EDGE_START;
  centre = element_x(APERTURE_EDGE_CENTRE);

  // Edge line, three lines past the edge (the last a tap line), edge line,
  // then a group with its middle member past the edge and a last edge line
  lines.push_back(aperture_entry(8'd20, APERTURE_EDGE_START, centre));
  lines.push_back(aperture_entry(8'd21, APERTURE_EDGE_START + 1, centre));
  lines.push_back(aperture_entry(8'd22, 200, centre));
  lines.push_back(aperture_entry(8'd23, 255, centre));
  lines[3].out_mode = OUT_TAP;
  lines[3].decim_minus_one = '0;
  lines.push_back(aperture_entry(8'd24, APERTURE_EDGE_START, centre));
  for (int m = 0; m < 3; m++) begin
    line_entry_t entry = aperture_entry(tx_desc_t'(25 + m), (m == 1) ? 150 : APERTURE_EDGE_START,
                                        centre);
    entry.comp_members_minus_one = COMP_COUNT_W'(2);
    entry.comp_member = COMP_COUNT_W'(m);
    entry.comp_weight = COMP_WEIGHT_W'(43);
    lines.push_back(entry);
  end
  lines.push_back(aperture_entry(8'd28, APERTURE_EDGE_START, centre));
  bring_up(lines, lines.size());

  sample = next_firing_sample();
  foreach (lines[n]) begin
    fire(sample, lines[n].tx_desc);
    if (n == 0 || n == 4 || n == 8) begin
      aperture_echo(sample, centre);
      echoes.push_back(n);
    end
    sample += (n == 1) ? 2 : SHORT_INTERVAL;
  end

  // Echoes of the edge lines first, then every descriptor
  wait_lines(u_scoreboard.predicted_lines());
  u_scoreboard.replay(log_start);
  foreach (u_scoreboard.lines[n]) begin
    $display("APERTURE %0d %s early %0b", n, descriptor_text(u_scoreboard.lines[n].desc),
             u_scoreboard.lines[n].desc.flags.early_trigger);
  end
  if (u_scoreboard.lines.size() < 3) test_fail("descriptors missing");
  if (!u_scoreboard.lines[2].desc.flags.early_trigger) begin
    tb_error("the line two samples after a line has no early flag");
  end
  foreach (echoes[k]) begin
    int n = (echoes[k] < 5) ? echoes[k] : u_scoreboard.lines.size() - 1;
    if (u_scoreboard.lines[n].desc.state != DESC_COMPLETE) continue;
    check_echo_peak(n, 1, 0, depth_to_output(APERTURE_EDGE_DEPTH, LINE_START_SAMPLE, LINE_DECIM));
  end
  check_scoreboard();
endtask
