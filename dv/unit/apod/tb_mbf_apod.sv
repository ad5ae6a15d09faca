// ============================================================================
// tb_mbf_apod.sv : aperture and apodization engine unit test
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_mbf_apod;
  import mbf_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_UNIT_MM = 1540.0 / 64.0e6 * 1.0e3;
  localparam int ZONE = 16;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SWITCH_LIMIT = 16;
  localparam int SHUFFLED_SWITCH_LIMIT = 23;
  localparam int ENTRY_GAP = 8;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  apod_weight_t [1:0][APOD_ENTRIES-1:0] apod_table;
  logic setup_entry_valid;
  line_tag_t setup_tag;
  bank_set_t setup_banks;
  line_entry_t setup_entry;
  spoint_t [NUM_BEAMS-1:0] setup_origin;
  logic setup_elem_valid;
  logic [CHANNEL_W-1:0] setup_channel;
  element_t setup_elem;
  spoint_t setup_pos;
  logic setup_done;
  logic front_valid;
  marker_t front_marker;
  depth_index_t front_depth;
  logic advance;
  logic ready;
  apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] weight;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] active;
  logic ahead_valid;
  marker_t ahead_marker;
  logic [1:0][NUM_CHANNELS-1:0][NUM_BEAMS-1:0] active_ahead;

  mbf_apod dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_apod_table       (apod_table),
      .i_setup_entry_valid(setup_entry_valid),
      .i_setup_tag        (setup_tag),
      .i_setup_banks      (setup_banks),
      .i_setup_entry      (setup_entry),
      .i_setup_origin     (setup_origin),
      .i_setup_elem_valid (setup_elem_valid),
      .i_setup_channel    (setup_channel),
      .i_setup_elem       (setup_elem),
      .i_setup_pos        (setup_pos),
      .i_setup_done       (setup_done),
      .i_front_valid      (front_valid),
      .i_front_marker     (front_marker),
      .i_front_depth      (front_depth),
      .i_advance          (advance),
      .o_ready            (ready),
      .o_weight           (weight),
      .o_active           (active),
      .i_ahead_valid      (ahead_valid),
      .i_ahead_marker     (ahead_marker),
      .o_active_ahead     (active_ahead)
  );

  // --------------------------------------------------------------------------
  // Line description
  // --------------------------------------------------------------------------
  typedef struct {
    int  start;
    int  length;
    int  step;
    int  fnum;
    int  beams;
    bit  tap;
    int  bank;
    int  accept;
    real pos_x[NUM_CHANNELS];
    real pos_z[NUM_CHANNELS];
    bit  dead[NUM_CHANNELS];
    real org_x[NUM_BEAMS];
    real org_z[NUM_BEAMS];
    real dir_x[NUM_BEAMS];
    real dir_z[NUM_BEAMS];
    real lateral[NUM_CHANNELS][NUM_BEAMS];
    real slack[NUM_CHANNELS][NUM_BEAMS];
    spoint_t pos_q[NUM_CHANNELS];
    normal_t normal_sin_q[NUM_CHANNELS];
    normal_t normal_cos_q[NUM_CHANNELS];
    spoint_t org_q[NUM_BEAMS];
    dir_t    sin_q[NUM_BEAMS];
    dir_t    cos_q[NUM_BEAMS];
  } line_t;

  int unsigned errors = 0;
  longint checked = 0;
  longint weighted = 0;
  int worst_switch = 0;
  int worst_shuffled_switch = 0;
  bit setup_shuffled = 1'b0;
  event line_started;
  longint cycle = 0;
  longint done_cycle = 0;
  int free_switches = 0;
  longint accept_cut = 0;
  longint accept_kept = 0;
  longint accept_edge = 0;

  always @(posedge clk) cycle++;

  task automatic fail(string reason);
    errors++;
    if (errors < 12) $display("ERROR %0t %s", $time, reason);
  endtask

  function automatic spos_t to_spos(real distance);
    return spos_t'(longint'($floor(distance * 4096.0 + 0.5)));
  endfunction

  function automatic dir_t to_dir(real value);
    return dir_t'(longint'($floor(value * 8388608.0 + 0.5)));
  endfunction

  function automatic normal_t to_normal(real value);
    return normal_t'(longint'($floor(value * 16384.0 + 0.5)));
  endfunction

  // Geometry of one line: probe kind 0 linear, 1 phased, 2 convex
  task automatic make_line(output line_t line, input int kind, input int start, input int length,
                           input int step, input int fnum, input int beams, input int bank,
                           input real steer_deg, input int dead_count, input int accept = 0);
    real pitch, radius, angle, theta;
    int aperture_start;
    line.start  = start;
    line.length = length;
    line.step   = step;
    line.fnum   = fnum;
    line.beams  = beams;
    line.tap    = 1'b0;
    line.bank   = bank;
    line.accept = accept;
    aperture_start = $urandom_range(0, 127);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int e;
      e = aperture_start + ((c - aperture_start) % 64 + 64) % 64;
      line.normal_sin_q[c] = to_normal(0.0);
      line.normal_cos_q[c] = to_normal(1.0);
      unique case (kind)
        0: begin
          pitch = 0.3 / SAMPLE_UNIT_MM;
          line.pos_x[c] = (real'(e) - 95.5) * pitch;
          line.pos_z[c] = 0.0;
        end
        1: begin
          pitch = 0.2 / SAMPLE_UNIT_MM;
          line.pos_x[c] = (real'(e % 64) - 31.5) * pitch;
          line.pos_z[c] = 0.0;
        end
        default: begin
          radius = 60.0 / SAMPLE_UNIT_MM;
          angle = (real'(e) - 95.5) * 0.35 / 60.0;
          line.pos_x[c] = radius * $sin(angle);
          line.pos_z[c] = radius * $cos(angle) - radius;
          line.normal_sin_q[c] = to_normal($sin(angle));
          line.normal_cos_q[c] = to_normal($cos(angle));
        end
      endcase
      line.dead[c] = 1'b0;
    end
    for (int n = 0; n < dead_count; n++) line.dead[$urandom_range(0, NUM_CHANNELS-1)] = 1'b1;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      real center_x, center_z;
      center_x = 0.5 * (line.pos_x[31] + line.pos_x[32]);
      center_z = 0.5 * (line.pos_z[31] + line.pos_z[32]);
      theta = (steer_deg + 0.6 * (real'(b) - 1.5)) * PI / 180.0;
      if (kind == 2) begin
        theta = $atan2(center_x, center_z + 60.0 / SAMPLE_UNIT_MM) + (real'(b) - 1.5) * 0.004 +
            steer_deg * PI / 180.0;
      end
      line.org_x[b] = center_x + (kind == 0 ? (real'(b) - 1.5) * 6.0 : 0.0);
      line.org_z[b] = center_z;
      line.dir_x[b] = $sin(theta);
      line.dir_z[b] = $cos(theta);
    end
    // Quantize, then compute the lateral distances from the quantized inputs
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      line.pos_q[c].x = to_spos(line.pos_x[c]);
      line.pos_q[c].z = to_spos(line.pos_z[c]);
    end
    for (int b = 0; b < NUM_BEAMS; b++) begin
      line.org_q[b].x = to_spos(line.org_x[b]);
      line.org_q[b].z = to_spos(line.org_z[b]);
      line.sin_q[b]   = to_dir(line.dir_x[b]);
      line.cos_q[b]   = to_dir(line.dir_z[b]);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        real dx, dz, ux, uz, cross_value;
        dx = (real'(line.pos_q[c].x) - real'(line.org_q[b].x)) / 4096.0;
        dz = (real'(line.pos_q[c].z) - real'(line.org_q[b].z)) / 4096.0;
        ux = real'(line.sin_q[b]) / 8388608.0;
        uz = real'(line.cos_q[b]) / 8388608.0;
        cross_value = dx * uz - dz * ux;
        line.lateral[c][b] = (cross_value < 0.0) ? -cross_value : cross_value;
        // Documented quantization of the lateral distance
        line.slack[c][b] = 0.05 + ((dx < 0 ? -dx : dx) + (dz < 0 ? -dz : dz)) / 262144.0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Model: admissible weights of a pair in a zone
  // --------------------------------------------------------------------------
  typedef struct {
    bit zero_ok;
    int index_low;
    int index_high;
  } allowed_t;

  // Acceptance of a pair at the zone's first depth: 1 inside, 0 outside, 2
  // within the documented tolerance of the cutoff angle
  function automatic int accepted(line_t line, int c, int b, int zone);
    real s, r, fx, fz, vx, vz, nx, nz, length, cosine, angle, limit, tolerance;
    s = real'(line.step) / 16384.0;
    r = real'(line.start + ZONE * zone) * s;
    fx = real'(line.org_q[b].x) / 4096.0 + r * real'(line.sin_q[b]) / 8388608.0;
    fz = real'(line.org_q[b].z) / 4096.0 + r * real'(line.cos_q[b]) / 8388608.0;
    vx = fx - real'(line.pos_q[c].x) / 4096.0;
    vz = fz - real'(line.pos_q[c].z) / 4096.0;
    nx = real'(line.normal_sin_q[c]);
    nz = real'(line.normal_cos_q[c]);
    length = $sqrt(vx * vx + vz * vz);
    cosine = (vx * nx + vz * nz) / (length * $sqrt(nx * nx + nz * nz));
    if (cosine > 1.0) cosine = 1.0;
    if (cosine < -1.0) cosine = -1.0;
    angle = $acos(cosine);
    limit = $acos(real'(line.accept) / 4096.0);
    tolerance = 1.0 / 1024.0 + (1.0 / 16.0 + real'(zone) / 16384.0) / length;
    if (angle - limit > tolerance) return 0;
    if (limit - angle > tolerance) return 1;
    return 2;
  endfunction

  function automatic allowed_t allowed(line_t line, int c, int b, int zone, bit use_accept = 1'b1);
    allowed_t a;
    real r, r_before, p, spread, relative, p_low, p_high, s;
    int acceptance;
    a.zero_ok = 1'b1;
    a.index_low = 0;
    a.index_high = -1;
    if (line.tap || line.dead[c] || b > line.beams) return a;
    acceptance = use_accept ? accepted(line, c, b, zone) : 1;
    if (acceptance == 0) return a;
    s = real'(line.step) / 16384.0;
    r = real'(line.start + ZONE * zone) * s;
    if (r < 16.0) r = 16.0;
    // Newton tracking from zone 3 on underestimates 1/r by up to (16 s / r)^2
    relative = 1.0 / 8192.0;
    if (zone >= 3) begin
      r_before = real'(line.start + ZONE * (zone - 1)) * s;
      if (r_before < 16.0) r_before = 16.0;
      relative += 1.05 * (ZONE * s / r_before) * (ZONE * s / r_before);
    end
    p = 16.0 * real'(line.fnum) * line.lateral[c][b] / r;
    spread = 16.0 * real'(line.fnum) * line.slack[c][b] / r + 1.0 / 128.0;
    p_low = p * (1.0 - relative) - spread;
    p_high = p + spread;
    if (p_low >= 128.0) return a;
    a.index_low = (p_low < 0.0) ? 0 : int'($floor(p_low));
    a.index_high = (p_high >= 128.0) ? 127 : int'($floor(p_high));
    a.zero_ok = (p_high >= 128.0) || acceptance == 2;
    return a;
  endfunction

  function automatic bit weight_ok(allowed_t a, int bank, apod_weight_t value);
    if (value == 0 && a.zero_ok) return 1'b1;
    for (int i = a.index_low; i <= a.index_high; i++) begin
      if (apod_table[bank][i] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit can_be_nonzero(allowed_t a, int bank);
    for (int i = a.index_low; i <= a.index_high; i++) begin
      if (apod_table[bank][i] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit must_be_nonzero(allowed_t a, int bank);
    if (a.zero_ok || a.index_high < a.index_low) return 1'b0;
    for (int i = a.index_low; i <= a.index_high; i++) begin
      if (apod_table[bank][i] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Setup broadcast
  // --------------------------------------------------------------------------
  // Channels go in channel order as the delay engine sends them, or shuffled
  task automatic broadcast(line_t line, int tag, bit shuffle = 1'b0);
    int order[NUM_CHANNELS];
    @(negedge clk);
    setup_entry = '0;
    setup_entry.start_sample = 16'(line.start);
    setup_entry.length = 16'(line.length);
    setup_entry.depth_step = DEPTH_STEP_W'(line.step);
    setup_entry.f_number = FNUM_W'(line.fnum);
    setup_entry.accept_cos = CUTOFF_W'(line.accept);
    setup_entry.beams_minus_one = BEAM_W'(line.beams);
    setup_entry.out_mode = line.tap ? OUT_TAP : OUT_BEAM;
    setup_entry.aperture_start = '0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      setup_entry.beam[b].direction.sin_v = line.sin_q[b];
      setup_entry.beam[b].direction.cos_v = line.cos_q[b];
      setup_origin[b] = line.org_q[b];
    end
    setup_banks = '0;
    setup_banks[TABLE_APOD] = 1'(line.bank);
    setup_tag = line_tag_t'(tag);
    setup_entry_valid = 1'b1;
    @(negedge clk);
    setup_entry_valid = 1'b0;
    repeat (ENTRY_GAP - 1 + $urandom_range(0, 6)) @(negedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) order[c] = c;
    if (shuffle) order.shuffle();
    setup_shuffled = shuffle;
    if (!line.tap) begin
      for (int n = 0; n < NUM_CHANNELS; n++) begin
        setup_elem_valid = 1'b1;
        setup_channel = CHANNEL_W'(order[n]);
        setup_elem = '0;
        setup_elem.dead = line.dead[order[n]];
        setup_elem.normal_sin = line.normal_sin_q[order[n]];
        setup_elem.normal_cos = line.normal_cos_q[order[n]];
        setup_pos = line.pos_q[order[n]];
        @(negedge clk);
        setup_elem_valid = 1'b0;
        setup_pos = '0;
        if ($urandom_range(0, 3) == 0) @(negedge clk);
      end
    end
    setup_done = 1'b1;
    done_cycle = cycle;
    @(negedge clk);
    setup_done = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Front: beats of the queued lines, checked as they advance
  // --------------------------------------------------------------------------
  // F0 takes the beat ahead on every advance and on every cycle that F0 is
  // empty. The beat ahead is announced a cycle before it can enter F0, as the
  // delay engine does, because the engine registers its readiness from it.
  typedef struct {
    bit           valid;
    marker_t      marker;
    depth_index_t depth;
    int           k;
    int           stall_percent;
    int           number;
  } beat_t;

  beat_t beat_queue[$];
  beat_t front_beat;
  beat_t ahead_beat;
  bit ahead_queued;
  line_t line_of[int];
  int pushed_count = 0;
  int entered_count = 0;
  int taken_count = 0;
  int waited = 0;
  bit start_ready_seen = 1'b0;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] active_expected;
  bit pending_zero[NUM_CHANNELS][NUM_BEAMS];
  bit pending_next[NUM_CHANNELS][NUM_BEAMS];

  function automatic beat_t empty_beat();
    beat_t beat;
    beat.valid = 1'b0;
    beat.marker = '0;
    beat.depth = '0;
    beat.k = 0;
    beat.stall_percent = 0;
    beat.number = -1;
    return beat;
  endfunction

  function automatic void push_beat(marker_t marker, depth_index_t depth, int k, int stall_percent);
    beat_t beat;
    beat.valid = 1'b1;
    beat.marker = marker;
    beat.depth = depth;
    beat.k = k;
    beat.stall_percent = stall_percent;
    beat.number = pushed_count++;
    beat_queue.push_back(beat);
  endfunction

  function automatic void drive_front();
    front_valid  = front_beat.valid;
    front_marker = front_beat.marker;
    front_depth  = front_beat.depth;
    ahead_valid  = ahead_beat.valid;
    ahead_marker = ahead_beat.marker;
  endfunction

  // Weights and activity of a line beat at its advance
  task automatic check_beat(beat_t beat);
    line_t line;
    int zone;
    allowed_t now_allowed;
    allowed_t next_allowed;
    line = line_of[int'(beat.marker.tag)];
    zone = beat.k / ZONE;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        now_allowed  = allowed(line, c, b, zone);
        next_allowed = allowed(line, c, b, zone + 1);
        if (beat.k % ZONE == 0 && !line.tap && !line.dead[c] && b <= line.beams) begin
          int acceptance;
          acceptance = accepted(line, c, b, zone);
          if (acceptance == 0 && can_be_nonzero(allowed(line, c, b, zone, 1'b0), line.bank))
            accept_cut++;
          if (acceptance == 1 && line.accept != 0) accept_kept++;
          if (acceptance == 2) accept_edge++;
        end
        if (!weight_ok(now_allowed, line.bank, weight[c][b])) begin
          fail($sformatf(
               "k=%0d c=%0d b=%0d weight %0d outside [%0d,%0d] zero %0d",
               beat.k,
               c,
               b,
               weight[c][b],
               now_allowed.index_low,
               now_allowed.index_high,
               now_allowed.zero_ok
               ));
        end
        if (weight[c][b] != 0 && !active[c][b]) fail("weighted pair not active");
        if (weight[c][b] != 0) weighted++;
        if (weight[c][b] == 0 && active[c][b] && !can_be_nonzero(next_allowed, line.bank))
          fail($sformatf("k=%0d c=%0d b=%0d active without weight", beat.k, c, b));
        if (weight[c][b] == 0 && !active[c][b] && must_be_nonzero(next_allowed, line.bank))
          fail($sformatf("k=%0d c=%0d b=%0d next zone weight not active", beat.k, c, b));
        // The next zone must honour what this zone announced
        if (beat.k % ZONE == 0 && beat.k != 0) begin
          if (pending_zero[c][b] && (pending_next[c][b] != (weight[c][b] != 0)))
            fail($sformatf(
                 "k=%0d c=%0d b=%0d active flag of the previous zone wrong", beat.k, c, b));
        end
        if (beat.k % ZONE == ZONE - 1) begin
          pending_zero[c][b] = (weight[c][b] == 0);
          pending_next[c][b] = active[c][b];
        end
        checked++;
      end
    end
  endtask

  task automatic check_token();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (weight[c][b] != 0 || active[c][b]) fail("token with weights");
      end
    end
  endtask

  // Hold or advance the beat at F0
  task automatic decide_beat();
    if (!front_beat.valid) return;
    if (front_beat.marker.token && !ready) fail("not ready for a token");
    if (!ready) begin
      if (front_beat.k != 0) fail($sformatf("ready low inside a line at k=%0d", front_beat.k));
      waited++;
      if (waited == 2000) fail("ready never rose");
      return;
    end

    // Cycles from the setup end to o_ready when the start waits for the setup
    if (front_beat.k == 0 && !front_beat.marker.token && !start_ready_seen) begin
      start_ready_seen = 1'b1;
      if (waited != 0) begin
        int cost;
        cost = int'(cycle - done_cycle);
        if (setup_shuffled && cost > worst_shuffled_switch) worst_shuffled_switch = cost;
        if (!setup_shuffled && cost > worst_switch) worst_switch = cost;
      end
      // A setup that finished well before the switch must cost nothing
      if (cycle - done_cycle > 40) begin
        if (waited != 0) fail($sformatf("switch waited %0d cycles after an early setup", waited));
        free_switches++;
      end
    end
    if ($urandom_range(0, 99) < front_beat.stall_percent) return;

    if (front_beat.marker.token) check_token();
    else check_beat(front_beat);
    advance = 1'b1;
  endtask

  bit enabled_r = 1'b0;
  bit started_r = 1'b0;

  always @(posedge clk) begin
    enabled_r <= advance || !front_valid;
    started_r <= advance && front_marker.start && !front_marker.token;
    if (advance) taken_count++;
  end

  // The activity announced a cycle ahead must be the activity of the beat that
  // F0 then holds
  always @(negedge clk) begin
    if (!rst_n) begin
      beat_queue.delete();
      front_beat = empty_beat();
      ahead_beat = empty_beat();
      ahead_queued = 1'b0;
      start_ready_seen = 1'b0;
      advance = 1'b0;
      drive_front();
    end else begin
      if (started_r)->line_started;
      if (enabled_r) begin
        front_beat = ahead_beat;
        if (ahead_queued) void'(beat_queue.pop_front());
        if (front_beat.valid) begin
          entered_count = front_beat.number + 1;
          waited = 0;
          start_ready_seen = 1'b0;
        end
      end
      ahead_queued = beat_queue.size() != 0;
      ahead_beat = ahead_queued ? beat_queue[0] : empty_beat();
      drive_front();
      advance = 1'b0;
      #1;
      if (front_valid && active !== active_expected)
        fail("activity differs from the one announced");
      decide_beat();
      active_expected = advance ? active_ahead[1] : active_ahead[0];
    end
  end

  // The task returns once the last beat is at F0, so the next line can follow
  // without a gap. With drain set it waits until that beat has advanced.
  task automatic run_line(line_t line, int stall_percent, int tag, int stop = -1,
                          bit drain = 1'b0);
    marker_t marker;
    int last;
    line_of[tag] = line;
    for (int k = 0; k < line.length; k++) begin
      if (k == stop) break;
      marker = '0;
      marker.start = (k == 0);
      marker.last = (k == line.length - 1);
      marker.tag = line_tag_t'(tag);
      push_beat(marker, 16'(line.start + k), k, stall_percent);
    end
    last = pushed_count;
    if (drain) while (taken_count < last) @(negedge clk);
    else while (entered_count < last) @(negedge clk);
  endtask

  task automatic run_token(int tag);
    marker_t marker;
    marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: line_tag_t'(tag)};
    push_beat(marker, '0, 0, 0);
    while (entered_count < pushed_count) @(negedge clk);
  endtask
  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  line_t lines[$];

  task automatic sequence_lines();
    line_t previous;
    // First line alone, then each setup overlaps the running line
    broadcast(lines[0], 0);
    repeat (30) @(negedge clk);
    for (int n = 0; n < lines.size(); n++) begin
      if (n + 1 < lines.size()) begin
        fork
          run_line(lines[n], 20, n);
          begin
            @(line_started);
            repeat ($urandom_range(0, 20)) @(negedge clk);
            broadcast(lines[n+1], n + 1, n % 2 == 1);
          end
        join
      end else begin
        run_line(lines[n], 20, n, -1, 1'b1);
      end
      if (n == 2) run_token(LINE_TAGS - 1);
    end
  endtask

  initial begin
    line_t line;
    int seed;
    // Without the plusarg the simulator's own seed holds
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    setup_entry_valid = 1'b0;
    setup_tag = '0;
    setup_banks = '0;
    setup_entry = '0;
    setup_origin = '0;
    setup_elem_valid = 1'b0;
    setup_channel = '0;
    setup_elem = '0;
    setup_pos = '0;
    setup_done = 1'b0;
    front_valid = 1'b0;
    front_marker = '0;
    front_depth = '0;
    advance = 1'b0;
    // Bank 0 rectangular, bank 1 Hann reaching zero at the last entry
    for (int i = 0; i < APOD_ENTRIES; i++) begin
      apod_table[0][i] = 12'd4095;
      apod_table[1][i] =
          12'(int'($floor(4095.0 * 0.5 * (1.0 + $cos(PI * real'(i) / 127.0)) + 0.5)));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Aperture growth on linear, phased and convex probes with both tables
    make_line(line, 0, 160, 700, 16'h2000, 32, 3, 0, 0.0, 3);
    lines.push_back(line);
    make_line(line, 1, 200, 900, 16'h2000, 24, 3, 1, 40.0, 2);
    lines.push_back(line);
    make_line(line, 2, 120, 500, 16'h2000, 16, 1, 1, 0.0, 0);
    lines.push_back(line);
    make_line(line, 0, 400, 30, 16'h3000, 40, 3, 0, -20.0, 4);
    lines.push_back(line);
    make_line(line, 0, 100, 200, 16'h2000, 32, 0, 1, 10.0, 1);
    line.tap = 1'b1;
    lines.push_back(line);
    make_line(line, 1, 50, 12, 16'h2800, 8, 2, 0, -45.0, 5);
    lines.push_back(line);
    make_line(line, 0, 2000, 400, 16'h2000, 255, 3, 1, 5.0, 8);
    lines.push_back(line);
    make_line(line, 2, 10, 300, 16'h2000, 20, 3, 0, 0.0, 2);
    lines.push_back(line);

    // Acceptance cutoff: convex probe of 60 mm radius with 45-degree lines,
    // phased probe steered past and inside the cutoff
    make_line(line, 2, 100, 800, 16'h2000, 12, 3, 1, 45.0, 1, 2896);
    lines.push_back(line);
    make_line(line, 2, 60, 400, 16'h2000, 8, 3, 0, -45.0, 0, 0);
    lines.push_back(line);
    make_line(line, 1, 40, 900, 16'h2000, 10, 3, 1, 45.0, 2, 3138);
    lines.push_back(line);
    make_line(line, 1, 80, 600, 16'h2000, 16, 3, 0, -30.0, 0, 2048);
    lines.push_back(line);
    sequence_lines();

    // Start right after the setup of a line that follows an idle front
    make_line(line, 0, 300, 100, 16'h2000, 32, 3, 1, 0.0, 0);
    broadcast(line, 12);
    run_line(line, 0, 12, -1, 1'b1);

    // Reset in mid-line, then a fresh setup and line
    make_line(line, 1, 150, 400, 16'h2000, 24, 3, 1, -30.0, 2);
    broadcast(line, 13, 1'b1);
    run_line(line, 10, 13, 77, 1'b1);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (!ready) fail("not ready after reset");
    @(negedge clk);
    make_line(line, 0, 500, 300, 16'h2000, 40, 3, 0, 15.0, 3);
    broadcast(line, 14);
    run_line(line, 10, 14, -1, 1'b1);

    repeat (10) @(negedge clk);
    $display(
        "WORST apod o_ready %0d cycles after setup done (%0d with shuffled channels), %0d free switches",
        worst_switch, worst_shuffled_switch, free_switches);
    $display(
        "ACCEPT cutoff: %0d pair-zones cut inside the lateral aperture, %0d kept, %0d at the edge",
        accept_cut, accept_kept, accept_edge);
    if (free_switches < 4) fail("too few overlapped switches");
    if (accept_cut < 100 || accept_kept < 100) fail("acceptance cutoff barely exercised");
    if (worst_switch > SWITCH_LIMIT) fail("line switch too slow");
    if (worst_shuffled_switch > SHUFFLED_SWITCH_LIMIT) fail("line switch too slow, shuffled");
    if (checked == 0) fail("nothing checked");
    if (errors == 0) begin
      $display("PASS tb_mbf_apod (%0d pair checks, %0d weighted)", checked, weighted);
      $finish;
    end else begin
      $display("FAIL tb_mbf_apod %0d errors", errors);
      $fatal(1, "tb_mbf_apod failed");
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbf_apod watchdog");
    $fatal(1, "watchdog");
  end

endmodule
/*verilator coverage_on*/
