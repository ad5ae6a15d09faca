// ============================================================================
// mbf_test_perf.svh : throughput, latency and image-quality measurements
// ============================================================================

localparam int PERF_LATENCY_TARGET = 200;
localparam int PERF_RESPONSE_LATENCY = 32;
localparam int PERF_READY_LOW_PERCENT = 30;
localparam int PERF_LONG_LENGTH = 20000;
localparam int PERF_LONG_START = 256;
localparam int PERF_SHORT_LENGTH = 2048;
localparam int PERF_SHORT_START = 832;
localparam int PERF_SWITCH_CYCLES = 16;
localparam int PERF_ZONE_SAMPLES = 16;
localparam real PERF_BEAM_SPACING = 0.15e-3;

// Longest line of the specification: 2 mm to 300 mm at 1,400 m/s, the lowest
// sound speed, with a depth step of one half
localparam real PERF_SLOW_SOUND_SPEED = 1400.0;
localparam real PERF_MIN_DEPTH = 2.0e-3;
localparam real PERF_MAX_DEPTH = 300.0e-3;
localparam real PERF_SOURCE_DEPTH = 10.0e-3;
localparam real PERF_DIVERGING_SPACING = 0.05e-3;

// Phased and convex probes, after the image scenes at 2.5 MHz
localparam real PERF_LOW_FREQUENCY = 2.5e6;
localparam int PERF_NEAR_LENGTH = 256;
localparam real PERF_FAN_STEP_DEGREES = 0.2;
localparam real PERF_BEAM_STEP_DEGREES = 0.1;
localparam int PERF_WIDE_ACCEPT_COS = 2048;
localparam real PERF_CONVEX_PITCH = 0.5e-3;
localparam real PERF_CONVEX_RADIUS = 60.0e-3;
localparam real PERF_CONVEX_START_DEPTH = 5.0e-3;
localparam int PERF_CONVEX_LENGTH = 6400;
localparam int PERF_CONVEX_DECIM = 4;
localparam int PERF_FOCUSED_MEMBERS = 4;

// ----------------------------------------------------------------------------
// Port monitors
// ----------------------------------------------------------------------------
// Both ports are sampled on the same edge and counted by one counter, so an
// ADC sample and a W beat can be compared cycle for cycle.
bit              perf_monitor = 1'b0;
longint unsigned perf_cycle = 0;
longint unsigned perf_adc_cycle      [longint];
longint unsigned perf_beat_cycle     [$];
int              perf_write_base = 0;

always @(posedge clk) begin
  perf_cycle++;
  if (perf_monitor && rst_n) begin
    if (adc_valid) perf_adc_cycle[adc_index] = perf_cycle;
    if (wvalid && wready) perf_beat_cycle.push_back(perf_cycle);
  end
end

task automatic perf_start();
  perf_adc_cycle.delete();
  perf_beat_cycle.delete();
  perf_write_base = u_axi.image.writes.size();
  perf_monitor = 1'b1;
endtask

// ----------------------------------------------------------------------------
// Line geometry in real arithmetic
// ----------------------------------------------------------------------------
function automatic real perf_coord(coord_t code);
  return real'(code) * COORD_LSB_M / sample_distance_m(sound_speed);
endfunction

function automatic real perf_dir(dir_t code);
  return real'(code) / real'(longint'(1) << DIR_FRAC);
endfunction

function automatic int perf_element(line_entry_t entry, int channel);
  int first = int'(entry.aperture_start);
  return first + ((channel - first) % NUM_CHANNELS + NUM_CHANNELS) % NUM_CHANNELS;
endfunction

// Sample offsets after the trigger of the newest sample that a weighted pair
// reads for the last front sample of a line. The pointer is the floor of the
// exact delay rounded to 1/32 sample. A pair is weighted when its lateral
// distance is inside r / (2F) at the depth of the last zone and the focus of
// that zone lies inside the element's acceptance cone. A tap line reads
// start_sample + k on its four channels.
//
// The block weights a pair near either edge by quantized arithmetic, so a
// pair inside the quantization band of an edge may go either way. Such pairs
// are left out of sure and counted in possible, so a latency taken from sure
// is never shorter than the true one.
function automatic void perf_newest(line_entry_t entry, output longint sure,
                                    output longint possible);
  real step = real'(entry.depth_step) / real'(1 << 14);
  int last = int'(entry.length) - 1;
  int zone = last / PERF_ZONE_SAMPLES;
  real depth = (real'(entry.start_sample) + real'(last)) * step;
  real zone_focus = (real'(entry.start_sample) + real'(zone * PERF_ZONE_SAMPLES)) * step;
  real zone_depth = (zone_focus < 16.0) ? 16.0 : zone_focus;
  real previous_depth = (real'(entry.start_sample) + real'((zone - 1) * PERF_ZONE_SAMPLES)) * step;
  real reciprocal_error = 1.0 / 8192.0;
  real f_number = real'(entry.f_number) / real'(1 << FNUM_FRAC);
  real cone = $acos(real'(entry.accept_cos) / 4096.0);
  real offset = real'(signed'(entry.tx_offset)) / 256.0;
  real tx_x = perf_dir(entry.tx_direction.sin_v);
  real tx_z = perf_dir(entry.tx_direction.cos_v);
  sure = -1;
  possible = -1;

  if (entry.out_mode == OUT_TAP) begin
    sure = longint'(entry.start_sample) + longint'(last);
    possible = sure;
    return;
  end

  if (zone >= 3) begin
    if (previous_depth < 16.0) previous_depth = 16.0;
    reciprocal_error += (16.0 * step / previous_depth) ** 2;
  end

  for (int b = 0; b <= int'(entry.beams_minus_one); b++) begin
    real origin_x = perf_coord(entry.beam[b].origin.x);
    real origin_z = perf_coord(entry.beam[b].origin.z);
    real dir_x = perf_dir(entry.beam[b].direction.sin_v);
    real dir_z = perf_dir(entry.beam[b].direction.cos_v);
    real focus_x = origin_x + depth * dir_x;
    real focus_z = origin_z + depth * dir_z;
    real transmit;

    case (entry.tx_model)
      TX_FOCUSED: transmit = depth;
      TX_PLANE: transmit = focus_x * tx_x + focus_z * tx_z;
      TX_DIVERGING: begin
        real source_x = perf_coord(entry.tx_source.x);
        real source_z = perf_coord(entry.tx_source.z);
        transmit = $sqrt((focus_x - source_x) ** 2 + (focus_z - source_z) ** 2);
      end
      default: $fatal(1, "perf_newest: transmit model %s", entry.tx_model.name());
    endcase

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int     element = perf_element(entry, c);
      real    element_x_units = perf_coord(metres_to_coord(element_x(element)));
      real    element_z_units = perf_coord(metres_to_coord(element_z(element)));
      real    normal_x = real'(real_to_normal($sin(element_angle(element)))) /
          real'(1 << NORMAL_FRAC);
      real    normal_z = real'(real_to_normal($cos(element_angle(element)))) /
          real'(1 << NORMAL_FRAC);
      real    delta_x = element_x_units - origin_x;
      real    delta_z = element_z_units - origin_z;
      real    lateral = delta_x * dir_z - delta_z * dir_x;
      real    to_focus_x = origin_x + zone_focus * dir_x - element_x_units;
      real    to_focus_z = origin_z + zone_focus * dir_z - element_z_units;
      real    distance = $sqrt(to_focus_x ** 2 + to_focus_z ** 2);
      real    position;
      real    position_band;
      real    angle;
      real    angle_band;
      real    receive;
      longint delay32;
      if (lateral < 0.0) lateral = -lateral;

      // Aperture edge at 128 x = 128, and the cone edge at acos(accept_cos)
      position = 256.0 * f_number * lateral / zone_depth;
      position_band = 1.0 + 128.0 * reciprocal_error + 256.0 * f_number *
          (0.05 + (((delta_x < 0.0) ? -delta_x : delta_x) +
                   ((delta_z < 0.0) ? -delta_z : delta_z)) / 262144.0) / zone_depth;
      if (distance > 0.0) begin
        real cosine = (to_focus_x * normal_x + to_focus_z * normal_z) /
            (distance * $sqrt(normal_x ** 2 + normal_z ** 2));
        angle = $acos((cosine > 1.0) ? 1.0 : (cosine < -1.0) ? -1.0 : cosine);
      end else begin
        angle = 0.0;
      end
      angle_band = 1.0 / 1024.0 + (1.0 / 16.0 + real'(zone) / 16384.0) / distance;
      if (position >= 128.0 + position_band || angle > cone + angle_band) continue;

      receive = $sqrt((focus_x - element_x_units) ** 2 + (focus_z - element_z_units) ** 2);
      delay32 = longint'($floor((transmit + receive + offset) * 32.0 + 0.5));
      if ((delay32 >>> 5) > possible) possible = delay32 >>> 5;
      if (position >= 128.0 - position_band || angle > cone - angle_band) continue;
      if ((delay32 >>> 5) > sure) sure = delay32 >>> 5;
    end
  end
endfunction

function automatic longint perf_last_offset(line_entry_t entry);
  longint sure;
  longint possible;
  perf_newest(entry, sure, possible);
  return sure;
endfunction

// Physical firing interval: the acquisition time of the line, and never less
// than the line length plus a line switch
function automatic int perf_interval(line_entry_t entry);
  int acquisition = int'(perf_last_offset(entry)) + 1;
  int shortest = int'(entry.length) + PERF_SWITCH_CYCLES;
  return (acquisition > shortest) ? acquisition : shortest;
endfunction

// ----------------------------------------------------------------------------
// Line entries
// ----------------------------------------------------------------------------
function automatic line_entry_t perf_steered(line_entry_t entry, real degrees);
  real radians = degrees * 3.14159265358979 / 180.0;
  for (int b = 0; b < NUM_BEAMS; b++) begin
    entry.beam[b].direction.sin_v = real_to_dir($sin(radians));
    entry.beam[b].direction.cos_v = real_to_dir($cos(radians));
  end
  return entry;
endfunction

// Plane-wave line with beams straight down, so every beam is the fastest one
// and the depth step is 1 / (1 + cos alpha)
function automatic line_entry_t perf_plane_entry(tx_desc_t desc, real degrees);
  real radians = degrees * 3.14159265358979 / 180.0;
  real step = 1.0 / (1.0 + $cos(radians));
  line_entry_t entry = focused_entry(
      desc, NUM_BEAMS, PERF_SHORT_LENGTH, 2, PERF_SHORT_START, PERF_BEAM_SPACING
  );
  entry.tx_model = TX_PLANE;
  entry.tx_direction.sin_v = real_to_dir($sin(radians));
  entry.tx_direction.cos_v = real_to_dir($cos(radians));
  entry.depth_step = DEPTH_STEP_W'($rtoi(step * real'(1 << 14) + 0.5));
  entry.start_sample = depth_index_t'($rtoi(real'(PERF_SHORT_START) / 2.0 / step + 0.5));
  return entry;
endfunction

// Diverging-wave line over the whole depth range, from a virtual source on
// the array axis behind the face. Time zero is the wave crossing the face
// centre, and the depth step is one half because the wave runs along the
// beams at depth. The beams are closer than on focused lines because the
// transmit time differs between them near the face, and at 0.15 mm a line
// steered by 20 degrees leaves the window (WINDOW drop in the bit-true model).
function automatic line_entry_t perf_diverging_entry(tx_desc_t desc, real degrees);
  real unit = sample_distance_m(sound_speed);
  int start = $rtoi(2.0 * PERF_MIN_DEPTH / unit + 0.5);
  int last = $rtoi($floor(2.0 * PERF_MAX_DEPTH / unit));
  line_entry_t entry = perf_steered(
      focused_entry(desc, NUM_BEAMS, last - start + 1, 2, start, PERF_DIVERGING_SPACING), degrees
  );
  entry.tx_model = TX_DIVERGING;
  entry.tx_source.x = metres_to_coord(0.0);
  entry.tx_source.z = metres_to_coord(-PERF_SOURCE_DEPTH);
  entry.tx_offset = tx_offset_t'($rtoi(-PERF_SOURCE_DEPTH / unit * 256.0 - 0.5));
  return entry;
endfunction

// Phased-probe line: four beams from the array centre, the outermost steered
// by last_degrees and the others 0.2 degrees apart towards the axis, with an
// f-number of 1.5 and a 60-degree acceptance cone
function automatic line_entry_t perf_fan_entry(tx_desc_t desc, int length, int start,
                                               real last_degrees);
  line_entry_t entry = focused_entry(desc, NUM_BEAMS, length, 2, start);
  real         toward_axis = (last_degrees > 0.0) ? -PERF_FAN_STEP_DEGREES : PERF_FAN_STEP_DEGREES;
  for (int b = 0; b < NUM_BEAMS; b++) begin
    real radians = (last_degrees + real'(NUM_BEAMS - 1 - b) * toward_axis) * 3.14159265358979 /
        180.0;
    entry.beam[b].direction.sin_v = real_to_dir($sin(radians));
    entry.beam[b].direction.cos_v = real_to_dir($cos(radians));
  end
  entry.f_number = FNUM_W'(24);
  entry.accept_cos = CUTOFF_W'(PERF_WIDE_ACCEPT_COS);
  return entry;
endfunction

// Convex-probe line: four beams 0.1 degrees apart on the arc, the outermost
// from the centre of element edge_element, each along the local normal, at an
// f-number of 2 and a 60-degree acceptance cone
function automatic line_entry_t perf_convex_entry(tx_desc_t desc, int aperture, int edge_element);
  int          start = $rtoi(2.0 * PERF_CONVEX_START_DEPTH / sample_distance_m(sound_speed) + 0.5);
  real         outermost = element_angle(edge_element);
  real         toward_centre = ((outermost > 0.0) ? -PERF_BEAM_STEP_DEGREES :
                                PERF_BEAM_STEP_DEGREES) * 3.14159265358979 / 180.0;
  line_entry_t entry = focused_entry(
      desc, NUM_BEAMS, PERF_CONVEX_LENGTH, PERF_CONVEX_DECIM, start
  );
  entry.aperture_start = ELEMENT_W'(aperture);
  for (int b = 0; b < NUM_BEAMS; b++) begin
    real angle = outermost + real'(NUM_BEAMS - 1 - b) * toward_centre;
    entry.beam[b].origin.x = metres_to_coord(probe_radius * $sin(angle));
    entry.beam[b].origin.z = metres_to_coord(probe_radius * ($cos(angle) - 1.0));
    entry.beam[b].direction.sin_v = real_to_dir($sin(angle));
    entry.beam[b].direction.cos_v = real_to_dir($cos(angle));
  end
  entry.f_number = FNUM_W'(32);
  entry.accept_cos = CUTOFF_W'(PERF_WIDE_ACCEPT_COS);
  return entry;
endfunction

function automatic line_entry_t perf_member(line_entry_t entry, int members, int member);
  entry.comp_members_minus_one = COMP_COUNT_W'(members - 1);
  entry.comp_member = COMP_COUNT_W'(member);
  entry.comp_weight = COMP_WEIGHT_W'(128 / members);
  return entry;
endfunction

// ----------------------------------------------------------------------------
// Ring and bus set-up
// ----------------------------------------------------------------------------
task automatic perf_ring(int samples, int count);
  int bytes = samples * NUM_BEAMS * 4;
  slot_stride = (bytes + 32'hFF) & ~32'hFF;
  slot_count  = count;
endtask

// Slot size in samples for the longest of a set of lines
function automatic int perf_slot_samples(line_entry_t lines[$]);
  int samples = PERF_SHORT_LENGTH;
  foreach (lines[n]) begin
    if (entry_samples(lines[n]) > samples) samples = entry_samples(lines[n]);
  end
  return samples;
endfunction

task automatic perf_bus();
  u_axi.response_latency  = PERF_RESPONSE_LATENCY;
  u_axi.ready_low_percent = PERF_READY_LOW_PERCENT;
endtask

// ----------------------------------------------------------------------------
// Line results
// ----------------------------------------------------------------------------
// Cycle of the last data beat of every final descriptor, in descriptor order
function automatic void perf_last_beats(output longint unsigned cycles[$]);
  longint desc_end = longint'(desc_base) + longint'(slot_count) * DESC_BYTES;
  longint ring_end = longint'(ring_base) + longint'(slot_count) * slot_stride;
  int     last_write                                                          [int unsigned];
  cycles.delete();
  for (int i = perf_write_base; i < u_axi.image.writes.size(); i++) begin
    axi_write_t write = u_axi.image.writes[i];
    longint     addr = longint'(write.addr);
    if (write.error) continue;
    if (addr >= longint'(ring_base) && addr < ring_end) begin
      last_write[int'((addr-longint'(ring_base))/slot_stride)] = i;
    end else if (addr >= longint'(desc_base) && addr < desc_end) begin
      descriptor_t desc = decode_descriptor(write.data);
      int unsigned slot = int'((addr - longint'(desc_base)) / DESC_BYTES);
      if (desc.state == DESC_COMPLETE && last_write.exists(slot)) begin
        cycles.push_back(perf_beat_cycle[last_write[slot]-perf_write_base]);
      end else if (desc.state == DESC_COMPLETE || desc.state == DESC_DROPPED) begin
        cycles.push_back(0);
      end
    end
  end
endfunction

// Latency of every line from its last needed ADC sample to its last W beat
task automatic perf_latency(string kind, line_entry_t fired[$], output int worst);
  longint unsigned beats[$];
  if (perf_beat_cycle.size() != u_axi.image.writes.size() - perf_write_base) begin
    test_fail($sformatf(
              "%0d W beats seen at the port, %0d in the slave log",
              perf_beat_cycle.size(),
              u_axi.image.writes.size() - perf_write_base
              ));
  end
  perf_last_beats(beats);
  if (beats.size() != fired.size()) begin
    test_fail($sformatf("%0d final descriptors for %0d firings", beats.size(), fired.size()));
  end

  worst = -1;
  foreach (fired[n]) begin
    longint sure;
    longint possible;
    longint needed;
    longint latency;
    perf_newest(fired[n], sure, possible);
    if (sure < 0) test_fail($sformatf("line %0d has no weighted pair at its last sample", n));
    needed = u_scoreboard.trigger_samples[n] + sure;
    if (beats[n] == 0) test_fail($sformatf("line %0d has no data", n));
    if (!perf_adc_cycle.exists(needed)) test_fail($sformatf("sample %0d never presented", needed));
    latency = longint'(beats[n]) - longint'(perf_adc_cycle[needed]);
    $display("line %0d (%s): trigger %0d + %0d = sample %0d, cycle %0d, last beat %0d, %0d cycles",
             n, kind, u_scoreboard.trigger_samples[n], sure, needed, perf_adc_cycle[needed],
             beats[n], latency);
    if (possible != sure) begin
      $display("line %0d (%s): pairs at the edge of the aperture or cone may read up to sample %0d",
               n, kind, u_scoreboard.trigger_samples[n] + possible);
    end
    if (latency > worst) worst = int'(latency);
  end
endtask

function automatic string perf_verdict(bit pass);
  return pass ? "PASS" : "FAIL";
endfunction

// ----------------------------------------------------------------------------
// Throughput
// ----------------------------------------------------------------------------
// Four beams of 20,000-sample lines at decimation 2, fired at their
// acquisition time into a slave with response latency and random backpressure
task automatic test_throughput();
  int          lines_fired = 12;
  line_entry_t lines            [$];
  line_entry_t fired            [$];
  line_entry_t entry;
  int          worst;
  longint      first;
  int          interval;
  int          dropped = 0;
  int          complete = 0;
  void'($value$plusargs("LINES=%d", lines_fired));

  entry = focused_entry(8'd1, NUM_BEAMS, PERF_LONG_LENGTH, 2, PERF_LONG_START, PERF_BEAM_SPACING);
  interval = perf_interval(entry);
  lines.push_back(entry);
  perf_ring(entry_samples(entry), 16);
  perf_bus();
  bring_up(lines, 1);
  perf_start();
  $display("throughput: %0d lines of %0d samples, %0d beams, R = 2, interval %0d cycles",
           lines_fired, PERF_LONG_LENGTH, NUM_BEAMS, interval);

  first = next_firing_sample();
  for (int n = 0; n < lines_fired; n++) begin
    real depth = 30.0e-3 + 20.0e-3 * real'(n % 8);
    fire(first + longint'(n) * interval, 8'd1);
    echo_point(first + longint'(n) * interval, 0.0, depth);
    fired.push_back(entry);
  end
  wait_lines(lines_fired, longint'(lines_fired + 2) * interval);
  void'(u_scoreboard.check_all(log_start));

  foreach (u_scoreboard.lines[n]) begin
    if (u_scoreboard.lines[n].desc.state == DESC_COMPLETE) complete++;
    else dropped++;
  end
  dropped += lines_fired - u_scoreboard.lines.size();
  $display("MEASURE throughput lines=%0d dropped=%0d target=0 %s", lines_fired, dropped,
           perf_verdict(dropped == 0 && complete == lines_fired));
  $display("MEASURE throughput_bandwidth bytes_per_cycle=%0.2f interval=%0d", real'(entry_samples(
           entry) * NUM_BEAMS * 4) / real'(interval), interval);
  if (dropped != 0) test_fail($sformatf("%0d of %0d lines dropped", dropped, lines_fired));

  // Steady state: the lag of every line behind its last sample stays flat
  perf_latency("long", fired, worst);
  $display("MEASURE latency kind=focused_long lines=%0d cycles=%0d target=%0d %s", lines_fired,
           worst, PERF_LATENCY_TARGET, perf_verdict(worst <= PERF_LATENCY_TARGET));
  if (worst > PERF_LATENCY_TARGET) begin
    test_fail($sformatf("long-line latency %0d cycles, target %0d", worst, PERF_LATENCY_TARGET));
  end

  check_scoreboard();
  for (int n = 0; n < lines_fired; n++) begin
    real depth = 30.0e-3 + 20.0e-3 * real'(n % 8);
    check_echo_peak(n, NUM_BEAMS, 0, depth_to_output(depth, PERF_LONG_START, 2));
  end
endtask

// ----------------------------------------------------------------------------
// Latency
// ----------------------------------------------------------------------------
// The build without options prints its kinds with the prefix min_
task automatic perf_run_latency(string kind, line_entry_t lines[$], int repeats);
  line_entry_t fired  [$];
  longint      sample;
  int          worst;
  if (!HAS_COMPOUND && !HAS_TAP && !HAS_WAVE_TX) kind = {"min_", kind};
  perf_ring(perf_slot_samples(lines), 16);
  perf_bus();
  bring_up(lines, lines.size());
  perf_start();

  // A compounding group gives one line, at the member that closes it
  sample = next_firing_sample();
  for (int n = 0; n < repeats * lines.size(); n++) begin
    line_entry_t entry = lines[n%lines.size()];
    fire(sample, entry.tx_desc);
    echo_point(sample, 0.0, 20.0e-3);
    if (entry.comp_member == entry.comp_members_minus_one) fired.push_back(entry);
    sample += perf_interval(entry);
  end
  wait_lines(fired.size());
  check_scoreboard();

  perf_latency(kind, fired, worst);
  $display("MEASURE latency kind=%s lines=%0d cycles=%0d target=%0d %s", kind, fired.size(), worst,
           PERF_LATENCY_TARGET, perf_verdict(worst <= PERF_LATENCY_TARGET));
  if (worst > PERF_LATENCY_TARGET) begin
    test_fail($sformatf("%s latency %0d cycles, target %0d", kind, worst, PERF_LATENCY_TARGET));
  end
endtask

// Focused lines: four beams at R = 2, the same steered by 20 degrees, two
// beams at R = 1 and one beam at R = 4
task automatic test_latency();
  line_entry_t lines[$];
  lines.push_back(focused_entry(
                  8'd1, NUM_BEAMS, PERF_SHORT_LENGTH, 2, PERF_SHORT_START, PERF_BEAM_SPACING));
  lines.push_back(perf_steered(
                  focused_entry(
                      8'd2, NUM_BEAMS, PERF_SHORT_LENGTH, 2, PERF_SHORT_START, PERF_BEAM_SPACING
                  ),
                  20.0
                  ));
  lines.push_back(focused_entry(8'd3, 2, PERF_SHORT_LENGTH, 1, PERF_SHORT_START, PERF_BEAM_SPACING
                  ));
  lines.push_back(focused_entry(8'd4, 1, PERF_SHORT_LENGTH, 4, PERF_SHORT_START));
  perf_run_latency("focused", lines, 2);
endtask

// Plane-wave lines, one test per angle so each prints its own figure
task automatic test_latency_plane();
  real angles[3] = '{0.0, 10.0, 15.0};
  foreach (angles[a]) begin
    line_entry_t lines[$];
    lines.push_back(perf_plane_entry(tx_desc_t'(1 + a), angles[a]));
    perf_run_latency($sformatf("plane_%0d", $rtoi(angles[a])), lines, 3);
  end
endtask

// Diverging-wave lines of the longest length, straight down and steered by
// 20 degrees, one test each so each prints its own figure
task automatic test_latency_diverging();
  real angles[2] = '{0.0, 20.0};
  real saved_speed = sound_speed;
  sound_speed = PERF_SLOW_SOUND_SPEED;
  foreach (angles[a]) begin
    line_entry_t lines[$];
    lines.push_back(perf_diverging_entry(tx_desc_t'(1 + a), angles[a]));
    $display("latency: diverging line of %0d samples from sample %0d, %0.0f degrees",
             lines[0].length, lines[0].start_sample, angles[a]);
    perf_run_latency($sformatf("diverging_%0d", $rtoi(angles[a])), lines, 2);
  end
  sound_speed = saved_speed;
endtask

// Phased probe at 2.5 MHz: four beams from the array centre fanned out to
// 45 degrees either side, over 2 to 26 mm and over the near field alone
// (2 to 5 mm)
task automatic test_latency_phased();
  int  start = $rtoi(2.0 * PERF_MIN_DEPTH / sample_distance_m(sound_speed) + 0.5);
  int  lengths[2] = '{PERF_SHORT_LENGTH, PERF_NEAR_LENGTH};
  real saved_frequency = frequency;
  frequency = PERF_LOW_FREQUENCY;
  foreach (lengths[l]) begin
    line_entry_t lines[$];
    lines.push_back(perf_fan_entry(8'd1, lengths[l], start, 45.0));
    lines.push_back(perf_fan_entry(8'd2, lengths[l], start, -45.0));
    $display("latency: phased lines of %0d samples from sample %0d, beams to 45 degrees",
             lengths[l], start);
    perf_run_latency((l == 0) ? "phased_45" : "phased_45_near", lines, 2);
  end
  frequency = saved_frequency;
endtask

// Convex probe of 192 elements at 0.5 mm pitch on a 60 mm radius, at the
// lowest sound speed. The beams start at the outermost element of either end
// and run along the local normal, so the aperture is one-sided.
task automatic test_latency_convex();
  real         saved_speed = sound_speed;
  real         saved_pitch = pitch;
  real         saved_frequency = frequency;
  line_entry_t lines                           [$];
  sound_speed  = PERF_SLOW_SOUND_SPEED;
  pitch        = PERF_CONVEX_PITCH;
  probe_radius = PERF_CONVEX_RADIUS;
  frequency    = PERF_LOW_FREQUENCY;
  lines.push_back(perf_convex_entry(8'd1, NUM_ELEMENTS - NUM_CHANNELS, NUM_ELEMENTS - 1));
  lines.push_back(perf_convex_entry(8'd2, 0, 0));
  $display("latency: convex lines of %0d samples from sample %0d", lines[0].length,
           lines[0].start_sample);
  perf_run_latency("convex_edge", lines, 2);
  sound_speed  = saved_speed;
  pitch        = saved_pitch;
  probe_radius = 0.0;
  frequency    = saved_frequency;
endtask

// Decimation 8 and 16: four beams of 2,048 samples and one beam of 2,047,
// whose first output covers a partial group
task automatic test_latency_decimation();
  int decimations[2] = '{8, 16};
  foreach (decimations[d]) begin
    line_entry_t lines[$];
    lines.push_back(focused_entry(
                    8'd1, NUM_BEAMS, PERF_SHORT_LENGTH, decimations[d], PERF_SHORT_START,
                    PERF_BEAM_SPACING));
    lines.push_back(focused_entry(
                    8'd2, 1, PERF_SHORT_LENGTH - 1, decimations[d], PERF_SHORT_START));
    perf_run_latency($sformatf("decim_%0d", decimations[d]), lines, 2);
  end
endtask

// Compounding groups: four focused firings, and plane waves at -10 to 10
// degrees sharing a depth step of one half. Each group is measured from the
// last needed sample of its closing firing.
task automatic test_latency_compound();
  real angles[5] = '{-10.0, -5.0, 0.0, 5.0, 10.0};
  line_entry_t focused[$];
  line_entry_t plane[$];
  for (int m = 0; m < PERF_FOCUSED_MEMBERS; m++) begin
    focused.push_back(perf_member(
                      focused_entry(
                          tx_desc_t'(1 + m), NUM_BEAMS, PERF_SHORT_LENGTH, 2, PERF_SHORT_START,
                          PERF_BEAM_SPACING
                      ),
                      PERF_FOCUSED_MEMBERS,
                      m
                      ));
  end
  perf_run_latency("compound_focused_4", focused, 2);

  foreach (angles[a]) begin
    line_entry_t entry = perf_plane_entry(tx_desc_t'(1 + a), angles[a]);
    entry.depth_step   = DEPTH_STEP_HALF;
    entry.start_sample = depth_index_t'(PERF_SHORT_START);
    plane.push_back(perf_member(entry, $size(angles), a));
  end
  perf_run_latency("compound_plane_5", plane, 2);
endtask

// Raw-channel tap lines of 2,048 and 512 samples on four spread channels
task automatic test_latency_tap();
  int          lengths[2] = '{PERF_SHORT_LENGTH, 512};
  line_entry_t lines      [$];
  foreach (lengths[l]) begin
    line_entry_t entry = focused_entry(tx_desc_t'(1 + l), 1, lengths[l], 1, PERF_SHORT_START);
    entry.out_mode = OUT_TAP;
    entry.tap_channels = {6'd63, 6'd40, 6'd17, 6'd3};
    lines.push_back(entry);
  end
  perf_run_latency("tap", lines, 3);
endtask

// ----------------------------------------------------------------------------
// Scene playback for the image check
// ----------------------------------------------------------------------------
// Programs the block from a generated scene folder, plays its triggers and
// echo files, and writes the lines found in memory in the expected-line
// format. Image figures are measured from that file outside the simulator.
function automatic int perf_expected_lines(string name);
  int    handle = $fopen(name, "r");
  int    count = 0;
  string text;
  if (handle == 0) return -1;
  while ($fgets(text, handle) != 0) if (text.len() > 1 && text[0] == "L") count++;
  $fclose(handle);
  return count;
endfunction

task automatic perf_program_scene(string name);
  int          handle = $fopen(name, "r");
  logic [31:0] addr;
  logic [31:0] data;
  if (handle == 0) test_fail($sformatf("cannot read %s", name));
  u_apb.quiet = 1'b1;
  while ($fscanf(
      handle, " W %h %h", addr, data
  ) == 2) begin
    write_reg(APB_ADDR_W'(addr), data);
    case (APB_ADDR_W'(addr))
      REG_RING_BASE:   ring_base = data;
      REG_SLOT_STRIDE: slot_stride = data;
      REG_SLOT_COUNT:  slot_count = data;
      REG_DESC_BASE:   desc_base = data;
      default:         ;
    endcase
  end
  $fclose(handle);
  u_apb.quiet = 1'b0;
  u_scoreboard.configure(ring_base, slot_stride, slot_count, desc_base);
endtask

task automatic perf_write_lines(string name);
  int handle = $fopen(name, "w");
  if (handle == 0) test_fail($sformatf("cannot write %s", name));
  foreach (u_scoreboard.lines[n]) begin
    bit complete = (u_scoreboard.lines[n].desc.state == DESC_COMPLETE);
    int words = int'(u_scoreboard.lines[n].desc.beams);
    int samples = complete ? int'(u_scoreboard.lines[n].desc.sample_count) : 0;
    $fwrite(handle, "L %0d %0d %0d %0d %0d\n", n, u_scoreboard.lines[n].desc.state,
            u_scoreboard.lines[n].desc.cause, samples, words);
    for (int s = 0; s < samples; s++) begin
      for (int w = 0; w < words; w++) begin
        int position = s * words + w;
        logic [31:0] value = (position < u_scoreboard.lines[n].words.size()) ?
            u_scoreboard.lines[n].words[position] : 'x;
        $fwrite(handle, "%08x%s", value, (w == words - 1) ? "\n" : " ");
      end
    end
  end
  $fclose(handle);
endtask

task automatic test_image_dump();
  string  folder;
  string  dump_name;
  string  file_name;
  int     handle;
  int     expected;
  int     triggers = 0;
  int     desc;
  longint offset;
  longint base;
  if (!$value$plusargs("SCENE=%s", folder)) test_fail("image_dump needs +SCENE=<folder>");
  if (!$value$plusargs("DUMP=%s", dump_name)) dump_name = {folder, "/dump.txt"};
  expected = perf_expected_lines({folder, "/expect.txt"});
  if (expected <= 0) test_fail($sformatf("no lines in %s/expect.txt", folder));

  apply_reset();
  restart_log();
  perf_program_scene({folder, "/program.txt"});

  handle = $fopen({folder, "/triggers.txt"}, "r");
  if (handle == 0) test_fail($sformatf("cannot read %s/triggers.txt", folder));
  base = next_firing_sample(1000);
  while ($fscanf(
      handle, " T %d %d %s", offset, desc, file_name
  ) == 3) begin
    u_adc.play_file({folder, "/", file_name}, base + offset);
    u_tx.fire_at(base + offset, tx_desc_t'(desc));
    triggers++;
  end
  $fclose(handle);

  wait_lines(expected, 4000000);
  u_scoreboard.replay(log_start);
  if (u_scoreboard.lines.size() != expected) begin
    test_fail($sformatf("%0d lines in memory, %0d expected", u_scoreboard.lines.size(), expected));
  end
  if (u_apb.mismatch_count != 0) test_fail("unexpected PSLVERR outcome");
  if (u_axi.protocol_errors != 0) test_fail("AXI protocol error");
  perf_write_lines(dump_name);
  $display("image_dump: %0d triggers, %0d lines written to %s", triggers, expected, dump_name);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_perf_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "throughput":         test_throughput();
    "latency":            test_latency();
    "latency_plane":      test_latency_plane();
    "latency_diverging":  test_latency_diverging();
    "latency_phased":     test_latency_phased();
    "latency_convex":     test_latency_convex();
    "latency_decimation": test_latency_decimation();
    "latency_compound":   test_latency_compound();
    "latency_tap":        test_latency_tap();
    "image_dump":         test_image_dump();
    default:              found = 1'b0;
  endcase
endtask
