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
// Pair distances above the window base
// ----------------------------------------------------------------------------
function automatic real far_units(coord_t code);
  return real'(code) * real'(geometry_scale(sound_speed)) / real'(longint'(1) << SCALE_FRAC);
endfunction

// Largest distance of a weighted pair of the channel above its window base
// at the first output sample, or -1 when no pair is weighted. Pointers come
// from the exact delay rounded to 1/32 sample, and the base is the least
// pointer of the four beams. A beam above beams_minus_one follows beam 0 and
// carries no weight. A used pair is weighted when its lateral distance is
// inside r / (2F) and the focus lies inside the element's acceptance cone.
function automatic longint far_pair_distance(line_entry_t entry, int channel);
  int     element = perf_element(entry, channel);
  real    element_x_units = far_units(metres_to_coord(element_x(element)));
  real    element_z_units = far_units(metres_to_coord(element_z(element)));
  real    normal_x = real'(real_to_normal($sin(element_angle(element)))) / real'(1 << NORMAL_FRAC);
  real    normal_z = real'(real_to_normal($cos(element_angle(element)))) / real'(1 << NORMAL_FRAC);
  real    depth = real'(entry.start_sample) * real'(entry.depth_step) / real'(1 << 14);
  real    zone_depth = (depth < 16.0) ? 16.0 : depth;
  real    f_number = real'(entry.f_number) / real'(1 << FNUM_FRAC);
  real    cone = real'(entry.accept_cos) / 4096.0;
  real    offset = real'(signed'(entry.tx_offset)) / 256.0;
  longint pointer[NUM_BEAMS];
  bit     weighted[NUM_BEAMS];
  longint base;
  longint farthest = -1;

  for (int b = 0; b < NUM_BEAMS; b++) begin
    int  used = (b > int'(entry.beams_minus_one)) ? 0 : b;
    real origin_x = far_units(entry.beam[used].origin.x);
    real origin_z = far_units(entry.beam[used].origin.z);
    real dir_x = perf_dir(entry.beam[used].direction.sin_v);
    real dir_z = perf_dir(entry.beam[used].direction.cos_v);
    real to_focus_x = origin_x + depth * dir_x - element_x_units;
    real to_focus_z = origin_z + depth * dir_z - element_z_units;
    real receive = $sqrt(to_focus_x ** 2 + to_focus_z ** 2);
    real lateral = (element_x_units - origin_x) * dir_z - (element_z_units - origin_z) * dir_x;
    real transmit = depth;

    if (entry.tx_model == TX_PLANE) begin
      transmit = (origin_x + depth * dir_x) * perf_dir(entry.tx_direction.sin_v) +
          (origin_z + depth * dir_z) * perf_dir(entry.tx_direction.cos_v);
    end else if (entry.tx_model == TX_DIVERGING) begin
      transmit = $sqrt((origin_x + depth * dir_x - far_units(entry.tx_source.x)) ** 2 +
                       (origin_z + depth * dir_z - far_units(entry.tx_source.z)) ** 2);
    end
    pointer[b] = longint'($floor((transmit + receive + offset) * 32.0 + 0.5)) >>> 5;
    if (lateral < 0.0) lateral = -lateral;
    weighted[b] = b == used && 2.0 * f_number * lateral < zone_depth &&
        to_focus_x * normal_x + to_focus_z * normal_z >=
        cone * receive * $sqrt(normal_x ** 2 + normal_z ** 2);
  end

  base = pointer[0];
  for (int b = 1; b < NUM_BEAMS; b++) if (pointer[b] < base) base = pointer[b];
  for (int b = 0; b < NUM_BEAMS; b++) begin
    if (weighted[b] && pointer[b] - base > farthest) farthest = pointer[b] - base;
  end
  return farthest;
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
  longint      nearest;
  longint      farthest;
  descriptor_t desc;
  void'($value$plusargs("RANGE_MIN=%d", range_min));
  void'($value$plusargs("RANGE_MAX=%d", range_max));
  if (range_min < 16 || range_max < range_min || 2 * range_max + FAR_LENGTH > 65535)
    test_fail($sformatf("range %0d to %0d outside the pointer", range_min, range_max));
  range = $urandom_range(range_max, range_min);
  lines.push_back(far_pair_entry(8'd11, range));

  // Far pair of every channel
  nearest = 65536;
  farthest = -1;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    longint distance = far_pair_distance(lines[0], c);
    if (distance < nearest) nearest = distance;
    if (distance > farthest) farthest = distance;
  end
  $display("r = %0d, start_sample %0d, far pairs %0d to %0d samples above the base", range,
           2 * range, nearest, farthest);
  if (nearest < 2 * range_min || farthest >= 65536)
    test_fail($sformatf("far pairs %0d to %0d samples above the base, expected %0d to 65535",
                        nearest, farthest, 2 * range_min));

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
