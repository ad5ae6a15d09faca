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

// Sample offset after the trigger of the newest sample that a weighted pair
// reads for the last front sample of a line. The pointer is the floor of the
// exact delay rounded to 1/32 sample, and a pair is weighted when its lateral
// distance is inside r / (2F) at the depth of the last zone.
function automatic longint perf_last_offset(line_entry_t entry);
  real step = real'(entry.depth_step) / real'(1 << 14);
  int last = int'(entry.length) - 1;
  real depth = (real'(entry.start_sample) + real'(last)) * step;
  real    zone_depth = (real'(entry.start_sample) + real'(last / PERF_ZONE_SAMPLES *
                                                           PERF_ZONE_SAMPLES)) * step;
  real f_number = real'(entry.f_number) / real'(1 << FNUM_FRAC);
  real offset = real'(signed'(entry.tx_offset)) / 256.0;
  real tx_x = perf_dir(entry.tx_direction.sin_v);
  real tx_z = perf_dir(entry.tx_direction.cos_v);
  longint newest = -1;
  if (zone_depth < 16.0) zone_depth = 16.0;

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
      default: $fatal(1, "perf_last_offset: transmit model %s", entry.tx_model.name());
    endcase

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int     element = perf_element(entry, c);
      real    element_x_units = perf_coord(metres_to_coord(element_x(element)));
      real    lateral = (element_x_units - origin_x) * dir_z + origin_z * dir_x;
      real    receive;
      longint delay32;
      if (lateral < 0.0) lateral = -lateral;
      if (2.0 * f_number * lateral >= zone_depth) continue;
      receive = $sqrt((focus_x - element_x_units) ** 2 + focus_z ** 2);
      delay32 = longint'($floor((transmit + receive + offset) * 32.0 + 0.5));
      if ((delay32 >>> 5) > newest) newest = delay32 >>> 5;
    end
  end
  return newest;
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
    longint needed = u_scoreboard.trigger_samples[n] + perf_last_offset(fired[n]);
    longint latency;
    if (beats[n] == 0) test_fail($sformatf("line %0d has no data", n));
    if (!perf_adc_cycle.exists(needed)) test_fail($sformatf("sample %0d never presented", needed));
    latency = longint'(beats[n]) - longint'(perf_adc_cycle[needed]);
    $display("line %0d (%s): trigger %0d + %0d = sample %0d, cycle %0d, last beat %0d, %0d cycles",
             n, kind, u_scoreboard.trigger_samples[n], needed - u_scoreboard.trigger_samples[n],
             needed, perf_adc_cycle[needed], beats[n], latency);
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
task automatic perf_run_latency(string kind, line_entry_t lines[$], int repeats);
  line_entry_t fired  [$];
  longint      sample;
  int          worst;
  perf_ring(perf_slot_samples(lines), 16);
  perf_bus();
  bring_up(lines, lines.size());
  perf_start();

  sample = next_firing_sample();
  for (int n = 0; n < repeats * lines.size(); n++) begin
    line_entry_t entry = lines[n%lines.size()];
    fire(sample, entry.tx_desc);
    echo_point(sample, 0.0, 20.0e-3);
    fired.push_back(entry);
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
    "throughput":        test_throughput();
    "latency":           test_latency();
    "latency_plane":     test_latency_plane();
    "latency_diverging": test_latency_diverging();
    "image_dump":        test_image_dump();
    default:             found = 1'b0;
  endcase
endtask
