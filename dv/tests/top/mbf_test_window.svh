// ============================================================================
// mbf_test_window.svh : weighted pairs far above the window base
// ============================================================================

localparam int FAR_APERTURE = 64;
localparam int FAR_ORIGIN_ELEMENT = 96;
localparam int FAR_LENGTH = 64;
localparam int FAR_DECIM = 2;
localparam int FAR_RANGE_MIN = 17000;
localparam int FAR_RANGE_MAX = 19000;

// ----------------------------------------------------------------------------
// Line entry
// ----------------------------------------------------------------------------
// Plane wave at 0 degrees, beam 0 pointing up from the array and beam 1 into
// it, both from element 96. Every element is inside the aperture (f-number 0)
// and the cone (accept_cos 0) admits beam 1 alone.
function automatic line_entry_t far_pair_entry(tx_desc_t desc, int range);
  line_entry_t entry = focused_entry(desc, 2, FAR_LENGTH, FAR_DECIM, 2 * range);
  entry.tx_model = TX_PLANE;
  entry.tx_direction.sin_v = real_to_dir(0.0);
  entry.tx_direction.cos_v = real_to_dir(1.0);
  entry.tx_offset = '0;
  entry.aperture_start = ELEMENT_W'(FAR_APERTURE);
  entry.f_number = '0;
  entry.accept_cos = '0;
  for (int b = 0; b < NUM_BEAMS; b++) begin
    entry.beam[b].origin.x = metres_to_coord(element_x(FAR_ORIGIN_ELEMENT));
    entry.beam[b].origin.z = '0;
    entry.beam[b].direction.sin_v = real_to_dir(0.0);
    entry.beam[b].direction.cos_v = real_to_dir((b == 1) ? 1.0 : -1.0);
  end
  return entry;
endfunction

// ----------------------------------------------------------------------------
// Weighted pair 2r above its window base
// ----------------------------------------------------------------------------
// Beam 0's focus mirrors beam 1's in the array face and its plane-wave transmit time is -r
// against +r, so every beam 1 pair lies 2r above the window base that beam 0 sets.
task automatic test_window_far_pair();
  line_entry_t lines     [$];
  longint      first;
  int          range_min = FAR_RANGE_MIN;
  int          range_max = FAR_RANGE_MAX;
  int          range;
  descriptor_t desc;
  void'($value$plusargs("RANGE_MIN=%d", range_min));
  void'($value$plusargs("RANGE_MAX=%d", range_max));
  if (range_min < 16 || range_max < range_min || 2 * range_max + FAR_LENGTH > 65535)
    test_fail($sformatf("range %0d to %0d outside the pointer", range_min, range_max));
  range = $urandom_range(range_max, range_min);
  $display("r = %0d, start_sample %0d, beam 1 pairs about %0d to %0d samples above the base",
           range, 2 * range, 2 * range, 2 * range + FAR_LENGTH - 1);

  lines.push_back(far_pair_entry(8'd11, range));
  bring_up(lines, 1);

  first = next_firing_sample();
  fire(first, 8'd11);
  force_drop(0, DROP_WINDOW);
  wait_lines(1);
  check_scoreboard();

  // Descriptor of the dropped line
  desc = u_scoreboard.lines[0].desc;
  $display("line 0: %s", descriptor_text(desc));
  if (desc.state != DESC_DROPPED || desc.cause != DROP_WINDOW)
    test_fail($sformatf("expected a WINDOW drop, got %s", descriptor_text(desc)));
  if (desc.overrange_count != 0 || desc.flags != '0)
    test_fail($sformatf("overrange count %0d, flags 0x%0h", desc.overrange_count, desc.flags));
  if (desc.beams != 2 || desc.members != 1 || desc.out_mode != OUT_BEAM)
    test_fail($sformatf("%0d beams, %0d members, mode %0d", desc.beams, desc.members,
                        desc.out_mode));
  if (desc.sample_count > entry_samples(lines[0]))
    test_fail($sformatf("%0d samples of %0d", desc.sample_count, entry_samples(lines[0])));
endtask

task automatic run_window_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "window_far_pair": test_window_far_pair();
    default:           found = 1'b0;
  endcase
endtask
