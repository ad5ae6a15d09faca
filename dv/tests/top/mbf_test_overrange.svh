// ============================================================================
// mbf_test_overrange.svh : overrange bursts at the aperture edge
// ============================================================================

localparam int  EDGE_LENGTH = 2048;
localparam int  EDGE_INTERVAL = 4000;
localparam real EDGE_DEPTH = 24.0e-3;
localparam int  EDGE_BURST = 48;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Channel 0 is dead by its mask and the element on channel 63 by its
// geometry flag, so both edges of the 64-element aperture are dead
task automatic edge_bring_up(line_entry_t lines[$]);
  apply_reset();
  restart_log();
  program_static();
  write_reg(REG_DEAD_MASK_LO, 32'h1);
  u_apb.quiet = 1'b1;
  program_geometry(shadow_bank);
  program_apodization(shadow_bank);
  program_filter(shadow_bank);
  write_reg(geom_element_addr(shadow_bank, aperture_start + NUM_CHANNELS - 1) + 12, 32'h1);
  foreach (lines[index]) begin
    program_line(shadow_bank, index, lines[index]);
    walk.set_entry(index, lines[index].valid, lines[index].tx_desc, config_error(lines[index]));
  end
  request_swap();
  write_reg(REG_FRAME_LENGTH, lines.size());
  write_reg(REG_WALK_POS, 0);
  walk.frame_length = lines.size();
  walk.position = 0;
  u_apb.quiet = 1'b0;
  set_enable(1'b1);
endtask

// Lane of an element behind the mux, with the identity lane map
function automatic int edge_lane(int element);
  return element % NUM_CHANNELS;
endfunction

// ADC sample, after the trigger, that the pair of an element selects at
// the on-axis focal depth r of a focused line
function automatic longint edge_selected(int element, real depth);
  real x = element_x(element);
  return longint'((depth + $sqrt(depth * depth + x * x)) / sample_distance_m(sound_speed));
endfunction

task automatic edge_check_line(int n, int least, int most, logic [31:0] reference[$]);
  int count = int'(u_scoreboard.lines[n].desc.overrange_count);
  bit flag = u_scoreboard.lines[n].desc.flags[1];
  $display("line %0d: overrange count %0d, flag %0b", n, count, flag);
  if (count < least || count > most || flag != (count != 0)) begin
    test_fail($sformatf("line %0d: overrange count %0d flag %0b, expected %0d to %0d", n, count,
                        flag, least, most));
  end
  if (u_scoreboard.lines[n].words.size() != reference.size()) begin
    test_fail($sformatf("line %0d: %0d words, line 0 has %0d", n,
                        u_scoreboard.lines[n].words.size(), reference.size()));
  end
  foreach (reference[w]) begin
    if (u_scoreboard.lines[n].words[w] !== reference[w]) begin
      test_fail($sformatf("line %0d word %0d: 0x%08h, line 0 has 0x%08h", n, w,
                          u_scoreboard.lines[n].words[w], reference[w]));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Overrange bursts on dead and live edge elements
// ----------------------------------------------------------------------------
// Four lines with the same point echo. Line 0 has no burst and is the
// reference. Line 1 flags both dead edge lanes throughout the line, line 2
// flags the live element next to the dead edge where its pair is not yet
// inside the dynamic aperture, and line 3 flags it for EDGE_BURST samples
// where it is. Only line 3 may count overrange, and the flags never change
// a sample.
task automatic test_overrange_edge();
  line_entry_t                   lines     [$];
  logic        [NUM_CHANNELS-1:0] dead_lanes = '0;
  logic        [NUM_CHANNELS-1:0] live_lane = '0;
  logic        [            31:0] reference [$];
  logic        [            31:0] value;
  int                            live = aperture_start + 1;
  real                           lateral = element_x(live) < 0.0 ? -element_x(live) : element_x(live);
  longint                        sample;
  longint                        outside_aperture;
  longint                        within_aperture;
  lines.push_back(focused_entry(8'd11, 1, EDGE_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  edge_bring_up(lines);
  events_ignored = 32'(1) << EVENT_OVERRANGE;

  dead_lanes[edge_lane(aperture_start)] = 1'b1;
  dead_lanes[edge_lane(aperture_start + NUM_CHANNELS - 1)] = 1'b1;
  live_lane[edge_lane(live)] = 1'b1;

  // Half the aperture is r / 2F with F = 1, so the live edge pair is
  // outside below twice its lateral distance and inside well beyond it
  outside_aperture = edge_selected(live, 1.5 * lateral);
  within_aperture = edge_selected(live, 2.6 * lateral);
  if (within_aperture > LINE_START_SAMPLE + EDGE_LENGTH) test_fail("burst beyond the line");

  sample = next_firing_sample();
  for (int n = 0; n < 4; n++) begin
    fire_with_echo(sample, 8'd11, EDGE_DEPTH);
    case (n)
      1: u_adc.add_overrange_burst(sample, EDGE_INTERVAL, dead_lanes);
      2: u_adc.add_overrange_burst(sample + outside_aperture - EDGE_BURST / 2, EDGE_BURST, live_lane);
      3: begin
        u_adc.add_overrange_burst(sample, EDGE_INTERVAL, dead_lanes);
        u_adc.add_overrange_burst(sample + within_aperture - EDGE_BURST / 2, EDGE_BURST, live_lane);
      end
      default: ;
    endcase
    sample += EDGE_INTERVAL;
  end

  wait_lines(3);
  read_reg(REG_EVENTS, value);
  if (value[EVENT_OVERRANGE]) test_fail("OVERRANGE event before line 3");
  wait_lines(4);
  check_scoreboard();
  read_reg(REG_EVENTS, value);
  if (!value[EVENT_OVERRANGE]) test_fail("no OVERRANGE event after line 3");

  reference = u_scoreboard.lines[0].words;
  edge_check_line(0, 0, 0, reference);
  edge_check_line(1, 0, 0, reference);
  edge_check_line(2, 0, 0, reference);
  edge_check_line(3, EDGE_BURST - 4, EDGE_BURST + EDGE_BURST / 4, reference);
  check_echo_peak(0, 1, 0, depth_to_output(EDGE_DEPTH, LINE_START_SAMPLE, LINE_DECIM));
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_overrange_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "overrange_edge": test_overrange_edge();
    default:          found = 1'b0;
  endcase
endtask
