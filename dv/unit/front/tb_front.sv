// ============================================================================
// tb_front.sv : applied delay of the front against the exact delay
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_front #(
    parameter bit HAS_WAVE_TX = 1'b1
);

  import mbf_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam real PI            = 3.14159265358979323846;
  localparam real TOLERANCE     = 1.0 / 32.0;
  localparam int  WEIGHT        = 4095;
  localparam int  PAIRS         = NUM_CHANNELS * NUM_BEAMS;
  localparam int  MAX_LINES     = 64;
  localparam int  MAX_FIRINGS   = 512;
  localparam int  MAX_LENGTH    = 4096;
  localparam int  MAX_PROFILES  = 3;
  localparam int  ENTRY_STRIDE  = 4;
  localparam int  STALL_PERCENT = 10;
  localparam int  GUARD         = 32;
  localparam int  LEAD          = 64;
  localparam int  RAMP_BASE     = 16;
  localparam int  IDLE_LIMIT    = 100000;
  localparam real RAMP_SLACK    = 0.3;
  localparam real GAIN_SLACK    = 1.0e-3;
  localparam real SIZE_SLACK    = 8.0;

  localparam int KIND_RAMP = 0;
  localparam int KIND_COS  = 1;
  localparam int KIND_SIN  = 2;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;
  string  scene;
  string  case_file;
  string  prefix = HAS_WAVE_TX ? "applied" : "applied_nowave";

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Front: delay engine, delay buffer and rotation
  // --------------------------------------------------------------------------
  logic                                               req_valid;
  line_req_t                                          req;
  logic                                               req_ready;
  logic                                               lt_req;
  logic                                               lt_bank;
  line_index_t                                        lt_index;
  logic         [                 3:0]                lt_word;
  logic                                               lt_rvalid;
  logic         [                63:0]                lt_rdata;
  logic                                               geo_req;
  logic                                               geo_bank;
  logic         [       ELEMENT_W-1:0]                geo_element;
  logic                                               geo_rvalid;
  element_t                                           geo_rdata;
  scale_t       [                 1:0]                geo_scale;
  logic                                               setup_entry_valid;
  line_tag_t                                          setup_tag;
  bank_set_t                                          setup_banks;
  line_entry_t                                        setup_entry;
  spoint_t      [       NUM_BEAMS-1:0]                setup_origin;
  logic                                               setup_elem_valid;
  logic         [       CHANNEL_W-1:0]                setup_channel;
  element_t                                           setup_elem;
  spoint_t                                            setup_pos;
  logic                                               setup_done;
  logic                                               cfg_we;
  line_tag_t                                          cfg_tag;
  line_cfg_t                                          cfg;
  logic                                               next_valid;
  timestamp_t                                         next_ts;
  ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] next_ptr;
  logic                                               front_valid;
  marker_t                                            front_marker;
  depth_index_t                                       front_depth;
  timestamp_t                                         line_ts;
  logic         [     GAP_COUNT_W-1:0]                line_gaps;
  logic                                               line_tap;
  logic         [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] line_tap_channels;
  ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] ptr;
  frac_t        [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] frac;
  logic         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] active;
  apod_weight_t [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] weight;
  logic                                               advance;
  line_event_t                                        delay_event;
  logic                                               ahead_valid;
  marker_t                                            ahead_marker;
  timestamp_t                                         ahead_ts;
  logic                                               ahead_tap;
  logic         [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] ahead_tap_channels;
  ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] ptr_ahead;

  logic                                               adc_valid;
  timestamp_t                                         adc_index;
  ring_sample_t [    NUM_CHANNELS-1:0]                adc_samples;
  logic                                               dbuf_ready;
  logic                                               f1_valid;
  marker_t                                            f1_marker;
  ring_sample_t [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] f1_sample;
  logic                                               tap_valid;
  marker_t                                            tap_marker;
  ring_sample_t [NUM_TAP_CHANNELS-1:0]                tap_samples;
  line_event_t                                        dbuf_event;

  filter_bank_t [                 1:0]                filter_bank;
  logic                                               prod_valid;
  marker_t                                            prod_marker;
  product_t     [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] prod_i;
  product_t     [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] prod_q;

  mbf_delay #(
      .HAS_WAVE_TX(HAS_WAVE_TX)
  ) u_delay (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_req_valid         (req_valid),
      .i_req               (req),
      .o_req_ready         (req_ready),
      .o_lt_req            (lt_req),
      .o_lt_bank           (lt_bank),
      .o_lt_index          (lt_index),
      .o_lt_word           (lt_word),
      .i_lt_gnt            (lt_req),
      .i_lt_rvalid         (lt_rvalid),
      .i_lt_rdata          (lt_rdata),
      .o_geo_req           (geo_req),
      .o_geo_bank          (geo_bank),
      .o_geo_element       (geo_element),
      .i_geo_gnt           (geo_req),
      .i_geo_rvalid        (geo_rvalid),
      .i_geo_rdata         (geo_rdata),
      .i_geo_scale         (geo_scale),
      .o_setup_entry_valid (setup_entry_valid),
      .o_setup_tag         (setup_tag),
      .o_setup_banks       (setup_banks),
      .o_setup_entry       (setup_entry),
      .o_setup_origin      (setup_origin),
      .o_setup_elem_valid  (setup_elem_valid),
      .o_setup_channel     (setup_channel),
      .o_setup_elem        (setup_elem),
      .o_setup_pos         (setup_pos),
      .o_setup_done        (setup_done),
      .o_cfg_we            (cfg_we),
      .o_cfg_tag           (cfg_tag),
      .o_cfg               (cfg),
      .o_next_valid        (next_valid),
      .o_next_ts           (next_ts),
      .o_next_ptr          (next_ptr),
      .o_front_valid       (front_valid),
      .o_front_marker      (front_marker),
      .o_front_depth       (front_depth),
      .o_line_ts           (line_ts),
      .o_line_gaps         (line_gaps),
      .o_line_tap          (line_tap),
      .o_line_tap_channels (line_tap_channels),
      .o_ptr               (ptr),
      .o_frac              (frac),
      .i_active            (active),
      .i_advance           (advance),
      .o_ahead_valid       (ahead_valid),
      .o_ahead_marker      (ahead_marker),
      .o_ahead_ts          (ahead_ts),
      .o_ahead_tap         (ahead_tap),
      .o_ahead_tap_channels(ahead_tap_channels),
      .o_ptr_ahead         (ptr_ahead),
      .o_event             (delay_event)
  );

  mbf_dbuf u_dbuf (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_valid             (adc_valid),
      .i_index             (adc_index),
      .i_samples           (adc_samples),
      .i_gap_count         ('0),
      .i_next_valid        (next_valid),
      .i_next_ts           (next_ts),
      .i_next_ptr          (next_ptr),
      .i_front_valid       (front_valid),
      .i_front_marker      (front_marker),
      .i_line_ts           (line_ts),
      .i_line_gaps         (line_gaps),
      .i_line_tap          (line_tap),
      .i_line_tap_channels (line_tap_channels),
      .i_ptr               (ptr),
      .i_active            (active),
      .i_advance           (advance),
      .o_ready             (dbuf_ready),
      .i_ahead_token       (ahead_marker.token),
      .i_ahead_ts          (ahead_ts),
      .i_ahead_tap         (ahead_tap),
      .i_ahead_tap_channels(ahead_tap_channels),
      .i_ptr_ahead         (ptr_ahead),
      .i_active_ahead      ({2{active}}),
      .o_valid             (f1_valid),
      .o_marker            (f1_marker),
      .o_sample            (f1_sample),
      .o_tap_valid         (tap_valid),
      .o_tap_marker        (tap_marker),
      .o_tap_samples       (tap_samples),
      .o_event             (dbuf_event)
  );

  mbf_rot u_rot (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_filter_bank      (filter_bank),
      .i_setup_entry_valid(setup_entry_valid),
      .i_setup_tag        (setup_tag),
      .i_setup_banks      (setup_banks),
      .i_setup_entry      (setup_entry),
      .i_front_valid      (front_valid),
      .i_front_marker     (front_marker),
      .i_front_depth      (front_depth),
      .i_frac             (frac),
      .i_weight           (weight),
      .i_advance          (advance),
      .i_valid            (f1_valid),
      .i_marker           (f1_marker),
      .i_sample           (f1_sample),
      .o_valid            (prod_valid),
      .o_marker           (prod_marker),
      .o_prod_i           (prod_i),
      .o_prod_q           (prod_q)
  );

  // Every pair is weighted and needed, in this cycle and the next
  assign active = '1;
  assign weight = {PAIRS{apod_weight_t'(WEIGHT)}};

  // Random holds of the front, as the aperture engine would add
  logic stall;
  always @(posedge clk) stall <= ($urandom_range(0, 99) < STALL_PERCENT);
  assign advance = front_valid && dbuf_ready && !stall;

  // --------------------------------------------------------------------------
  // Table models
  // --------------------------------------------------------------------------
  logic     [63:0] line_table [LINE_ENTRIES][LINE_WORDS64];
  element_t        geo_table  [2][NUM_ELEMENTS];

  always @(posedge clk) begin
    lt_rvalid  <= lt_req;
    lt_rdata   <= line_table[lt_index][lt_word];
    geo_rvalid <= geo_req;
    geo_rdata  <= (int'(geo_element) < NUM_ELEMENTS) ? geo_table[geo_bank][geo_element] : '0;
  end

  // --------------------------------------------------------------------------
  // Lines and firings
  // --------------------------------------------------------------------------
  // Every line is fired as a ramp, then as a cosine and a sine at each NCO
  // profile frequency, all at the same amplitude.
  int     profiles;
  longint freq_word  [MAX_PROFILES];
  real    amplitude;

  string  line_name  [MAX_LINES];
  int     line_bank  [MAX_LINES];
  int     line_length[MAX_LINES];
  int     line_low   [MAX_LINES];
  int     line_high  [MAX_LINES];
  int     line_count;

  int     firing_line   [MAX_FIRINGS];
  int     firing_kind   [MAX_FIRINGS];
  int     firing_profile[MAX_FIRINGS];
  longint firing_ts     [MAX_FIRINGS];
  longint firing_start  [MAX_FIRINGS];
  int     firing_count;
  int     issued;
  longint last_needed;
  longint beats_placed;
  longint beats_taken;

  function automatic real phase_of(int profile, longint offset);
    return real'((freq_word[profile] * offset) & 64'hFF_FFFF) / real'(1 << 24);
  endfunction

  // Lane value of a firing at sample ts + offset
  function automatic int value_of(int f, longint offset);
    real turn;
    turn = 2.0 * PI * phase_of(firing_profile[f], offset);
    case (firing_kind[f])
      KIND_RAMP: begin
        if (offset < line_low[firing_line[f]] - RAMP_BASE) return 0;
        return int'(offset) - line_low[firing_line[f]] + RAMP_BASE;
      end
      KIND_COS: begin
        return $rtoi($floor(amplitude * $cos(turn) + 0.5));
      end
      default: begin
        return $rtoi($floor(amplitude * $sin(turn) + 0.5));
      end
    endcase
  endfunction

  // ADC stream: each firing owns the samples from its start on
  longint adc_count;
  int     adc_firing;

  always @(negedge clk) begin
    if (!rst_n) begin
      adc_valid <= 1'b0;
    end else begin
      while (adc_firing + 1 < issued && firing_start[adc_firing + 1] <= adc_count) adc_firing++;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        adc_samples[c].overrange <= 1'b0;
        adc_samples[c].value     <= (adc_firing < issued && firing_start[adc_firing] <= adc_count)
            ? sample_t'(value_of(adc_firing, adc_count - firing_ts[adc_firing])) : '0;
      end
      adc_valid <= 1'b1;
      adc_index <= timestamp_t'(adc_count);
      adc_count++;
    end
  end

  // A firing is placed when the delay engine can take it, behind the samples
  // of the firing ahead and no earlier than the front can reach it. The
  // front runs slower than the stream while it is held, and a ring that
  // overruns fails the test with an OVERRUN event.
  logic accepted;

  always @(negedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if ((!req_valid || accepted) && req_ready && issued < firing_count) begin
      int     f;
      int     l;
      longint start;
      f     = issued;
      l     = firing_line[f];
      start = adc_count + LEAD + (beats_placed - beats_taken) * 5 / 4;
      if (last_needed + GUARD > start) start = last_needed + GUARD;
      firing_start[f] = start;
      firing_ts[f]    = start + RAMP_BASE - line_low[l];
      if (firing_ts[f] < 0) firing_ts[f] = 0;
      last_needed = firing_ts[f] + line_high[l];
      beats_placed += line_length[l];
      req                   = '0;
      req.tag               = line_tag_t'(f % LINE_TAGS);
      req.index             = line_index_t'(ENTRY_STRIDE * l + firing_profile[f]);
      req.banks[TABLE_GEOM] = 1'(line_bank[l]);
      req.timestamp         = timestamp_t'(firing_ts[f]);
      req_valid <= 1'b1;
    end else if (accepted) begin
      req_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    accepted <= rst_n && req_valid && req_ready;
    if (rst_n && req_valid && req_ready) issued <= issued + 1;
  end

  // --------------------------------------------------------------------------
  // Front beats
  // --------------------------------------------------------------------------
  int front_firing;
  int front_k;
  int beat_firing[$];
  int beat_k[$];

  always @(posedge clk) begin
    if (rst_n && front_valid && advance) begin
      int l;
      l = firing_line[front_firing];
      if (front_marker.token || front_marker.tag != line_tag_t'(front_firing % LINE_TAGS)
          || front_marker.start != (front_k == 0)
          || front_marker.last != (front_k == line_length[l] - 1)
          || line_ts != timestamp_t'(firing_ts[front_firing])) begin
        fail($sformatf("firing %0d beat %0d markers or timestamp differ", front_firing, front_k));
      end
      beats_taken++;
      beat_firing.push_back(front_firing);
      beat_k.push_back(front_k);
      if (front_k == line_length[l] - 1) begin
        front_firing++;
        front_k = 0;
      end else begin
        front_k++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && delay_event.valid) begin
      fail($sformatf("delay engine event, cause %0d tag %0d", delay_event.cause, delay_event.tag));
    end
    if (rst_n && dbuf_event.valid) begin
      fail($sformatf("delay buffer event, cause %0d tag %0d overrange %0d", dbuf_event.cause,
                     dbuf_event.tag, dbuf_event.overrange_count));
    end
    if (rst_n && tap_valid) fail("tap beat on a beam line");
  end

  // --------------------------------------------------------------------------
  // Measurement
  // --------------------------------------------------------------------------
  // Products of one pair are K a x exp(j phi) / 256. The ramp gives the
  // sample the pointer took, and the cosine and sine firings together give
  // the phase that the rotation added to it.
  real    gain;
  int     pointer   [MAX_LENGTH][PAIRS];
  int     cos_i     [MAX_LENGTH][PAIRS];
  int     cos_q     [MAX_LENGTH][PAIRS];
  real    exact     [MAX_LENGTH][PAIRS];
  real    worst     [string];
  longint checked   [string];
  real    worst_all;
  longint checked_all;
  int     done_firings;
  longint last_beat_cycle;

  function automatic void fail(string reason);
    errors++;
    if (errors <= 20) $display("ERROR %0t %s", $time, reason);
  endfunction

  task automatic load_exact(int l);
    int    handle;
    string path;
    path   = $sformatf("%s/exact_%03d.txt", scene, l);
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    for (int k = 0; k < line_length[l]; k++) begin
      for (int p = 0; p < PAIRS; p++) begin
        if ($fscanf(handle, "%f", exact[k][p]) != 1) begin
          fail($sformatf("%s ends at sample %0d", path, k));
          $fclose(handle);
          return;
        end
      end
    end
    $fclose(handle);
  endtask

  function automatic void measure_ramp(int f, int k);
    int  l;
    real value;
    int  level;
    l = firing_line[f];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        value = $sqrt(real'(prod_i[c][b]) ** 2 + real'(prod_q[c][b]) ** 2) / gain;
        level = $rtoi($floor(value + 0.5));
        pointer[k][c*NUM_BEAMS+b] = level + line_low[l] - RAMP_BASE;
        if (value - real'(level) > RAMP_SLACK || real'(level) - value > RAMP_SLACK
            || level < RAMP_BASE || level > RAMP_BASE + line_high[l] - line_low[l]) begin
          fail($sformatf("line %0d k %0d pair %0d/%0d ramp level %f is no sample of the line",
                         l, k, c, b, value));
        end
      end
    end
  endfunction

  // Each tone firing must have taken the sample that the ramp showed
  function automatic void measure_size(int f, int k);
    int  p;
    real size;
    real expected;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        p        = c * NUM_BEAMS + b;
        size     = $sqrt(real'(prod_i[c][b]) ** 2 + real'(prod_q[c][b]) ** 2);
        expected = gain * real'(value_of(f, pointer[k][p]));
        if (expected < 0.0) expected = -expected;
        if (size - expected > SIZE_SLACK || expected - size > SIZE_SLACK) begin
          fail($sformatf("line %0d firing %0d k %0d pair %0d/%0d product size %f, expected %f",
                         firing_line[f], f, k, c, b, size, expected));
        end
      end
    end
  endfunction

  function automatic void measure_phase(int f, int k);
    int    l;
    int    p;
    real   zr;
    real   zi;
    real   xc;
    real   xs;
    real   wr;
    real   wi;
    real   ratio;
    real   omega;
    real   period;
    real   delay;
    real   error;
    string key;
    l      = firing_line[f];
    omega  = real'(freq_word[firing_profile[f]]) / real'(1 << 24);
    period = 1.0 / omega;
    key    = $sformatf("%s_%s_%0.1fMHz", prefix, line_name[l], omega * 64.0);
    if (!worst.exists(key)) begin
      worst[key]   = 0.0;
      checked[key] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        p     = c * NUM_BEAMS + b;
        zr    = real'(cos_i[k][p]) - real'(prod_q[c][b]);
        zi    = real'(cos_q[k][p]) + real'(prod_i[c][b]);
        xc    = real'(value_of(f - 1, pointer[k][p]));
        xs    = real'(value_of(f, pointer[k][p]));
        wr    = zr * xc + zi * xs;
        wi    = zi * xc - zr * xs;
        ratio = $sqrt(zr ** 2 + zi ** 2) / (gain * $sqrt(xc ** 2 + xs ** 2));
        if (ratio < 1.0 - GAIN_SLACK || ratio > 1.0 + GAIN_SLACK) begin
          fail($sformatf("line %0d k %0d pair %0d/%0d product %f of the expected size", l, k, c,
                         b, ratio));
        end

        // Phase in turns plus the NCO phase of sample k gives omega times the fraction
        delay = ($atan2(wi, wr) / (2.0 * PI) + phase_of(firing_profile[f], k)) * period;
        delay = delay - period * $floor((delay - 0.5) / period + 0.5);
        error = real'(pointer[k][p]) + delay - exact[k][p];
        if (error < 0.0) error = -error;
        checked[key]++;
        checked_all++;
        if (error > worst[key]) worst[key] = error;
        if (error > worst_all) worst_all = error;
        if (error > TOLERANCE) begin
          fail($sformatf("line %0d %0.1f MHz k %0d pair %0d/%0d ptr %0d frac %f exact %f error %f",
                         l, omega * 64.0, k, c, b, pointer[k][p], delay, exact[k][p], error));
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && prod_valid) begin
      int f;
      int k;
      last_beat_cycle = cycle;
      if (beat_firing.size() == 0) begin
        fail("product beat without a front beat");
      end else begin
        f = beat_firing.pop_front();
        k = beat_k.pop_front();
        if (prod_marker.token || prod_marker.tag != line_tag_t'(f % LINE_TAGS)
            || prod_marker.start != (k == 0)
            || prod_marker.last != (k == line_length[firing_line[f]] - 1)) begin
          fail($sformatf("firing %0d product %0d markers differ", f, k));
        end
        case (firing_kind[f])
          KIND_RAMP: begin
            if (k == 0) load_exact(firing_line[f]);
            measure_ramp(f, k);
          end
          KIND_COS: begin
            measure_size(f, k);
            for (int c = 0; c < NUM_CHANNELS; c++) begin
              for (int b = 0; b < NUM_BEAMS; b++) begin
                cos_i[k][c*NUM_BEAMS+b] = int'(prod_i[c][b]);
                cos_q[k][c*NUM_BEAMS+b] = int'(prod_q[c][b]);
              end
            end
          end
          default: begin
            measure_size(f, k);
            measure_phase(f, k);
          end
        endcase
        if (k == line_length[firing_line[f]] - 1) done_firings++;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_beat_cycle > IDLE_LIMIT) begin
      $display("FAIL tb_front no product for %0d cycles, firing %0d of %0d", IDLE_LIMIT,
               done_firings, firing_count);
      $fatal(1, "tb_front stalled");
    end
  end

  // --------------------------------------------------------------------------
  // Case file
  // --------------------------------------------------------------------------
  task automatic read_case(int handle, output bit finished);
    string tag;
    int    bank;
    int    index;
    longint value;
    logic [63:0] word;
    finished = 1'b1;
    while ($fscanf(handle, "%s", tag) == 1) begin
      case (tag)
        "F": begin
          void'($fscanf(handle, "%d", profiles));
          if (profiles > MAX_PROFILES) fail("too many NCO profiles in the case");
          for (int p = 0; p < profiles; p++) void'($fscanf(handle, "%d", freq_word[p]));
        end
        "A": void'($fscanf(handle, "%f", amplitude));
        "G": ;
        "S": begin
          void'($fscanf(handle, "%d %d", bank, value));
          geo_scale[bank] = scale_t'(value);
        end
        "E": begin
          int x, z, s, c;
          void'($fscanf(handle, "%d %d %d %d %d %d", bank, index, x, z, s, c));
          geo_table[bank][index].position.x = coord_t'(x);
          geo_table[bank][index].position.z = coord_t'(z);
          geo_table[bank][index].normal_sin = normal_t'(s);
          geo_table[bank][index].normal_cos = normal_t'(c);
          geo_table[bank][index].dead       = 1'b0;
        end
        "L": begin
          void'($fscanf(handle, "%d", index));
          void'($fscanf(handle, "%s %d %d %d %d", line_name[index], line_bank[index],
                        line_length[index], line_low[index], line_high[index]));
          if (line_length[index] > MAX_LENGTH) fail("line too long for the testbench");
          line_count++;
          firing_line[firing_count]    = index;
          firing_kind[firing_count]    = KIND_RAMP;
          firing_profile[firing_count] = 0;
          firing_count++;
          for (int p = 0; p < profiles; p++) begin
            for (int kind = KIND_COS; kind <= KIND_SIN; kind++) begin
              firing_line[firing_count]    = index;
              firing_kind[firing_count]    = kind;
              firing_profile[firing_count] = p;
              firing_count++;
            end
          end
        end
        "W": begin
          void'($fscanf(handle, "%d", index));
          for (int w = 0; w < LINE_WORDS64; w++) begin
            void'($fscanf(handle, "%h", word));
            line_table[index][w] = word;
          end
        end
        "R": begin
          finished = 1'b0;
          return;
        end
        "Z": return;
        default: begin
          fail($sformatf("unknown row %s in the case", tag));
          return;
        end
      endcase
    end
    fail("case file ends without Z");
  endtask

  // --------------------------------------------------------------------------
  // Scenario
  // --------------------------------------------------------------------------
  initial begin
    int handle;
    bit finished;
    errors          = 0;
    cycle           = 0;
    line_count      = 0;
    firing_count    = 0;
    issued          = 0;
    done_firings    = 0;
    front_firing    = 0;
    front_k         = 0;
    adc_count       = 0;
    adc_firing      = 0;
    last_needed     = 0;
    beats_placed    = 0;
    beats_taken     = 0;
    last_beat_cycle = 0;
    worst_all       = 0.0;
    checked_all     = 0;
    profiles        = 0;
    amplitude       = 0.0;
    req             = '0;
    geo_scale       = '0;
    filter_bank     = '0;
    rst_n           = 1'b0;

    // CORDIC gain of 14 steps, output scale 1/256
    gain = real'(WEIGHT) / 256.0;
    for (int i = 0; i < CORDIC_STEPS; i++) gain *= $sqrt(1.0 + 2.0 ** (-2 * i));

    if (!$value$plusargs("SCENE=%s", scene)) begin
      $display("FAIL tb_front no +SCENE");
      $fatal(1, "no scene");
    end
    if (!$value$plusargs("CASE=%s", case_file)) case_file = "front.txt";
    handle = $fopen({scene, "/", case_file}, "r");
    if (handle == 0) begin
      $display("FAIL tb_front cannot open %s/%s", scene, case_file);
      $fatal(1, "no case file");
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    forever begin
      read_case(handle, finished);
      if (finished || errors > 0) break;

      // One segment per profile, the same in both filter banks
      for (int p = 0; p < profiles; p++) begin
        for (int bank = 0; bank < 2; bank++) begin
          filter_bank[bank].nco[p][0].freq = NCO_FREQ_W'(freq_word[p]);
        end
      end
      while (done_firings < firing_count) @(posedge clk);
    end
    $fclose(handle);

    repeat (20) @(posedge clk);
    if (checked_all == 0) fail("no pair was measured");
    if (done_firings != firing_count || firing_count != line_count * (1 + 2 * profiles)) begin
      fail($sformatf("%0d of %0d firings measured", done_firings, firing_count));
    end
    foreach (worst[key]) begin
      $display("WORST %s %0.6f", key, worst[key]);
      $display("pairs checked %s %0d", key, checked[key]);
    end
    $display("WORST %s_all %0.6f", prefix, worst_all);
    $display("pairs checked %s_all %0d on %0d lines", prefix, checked_all, line_count);
    if (errors == 0) begin
      $display("PASS tb_front");
      $finish;
    end else begin
      $display("FAIL tb_front %0d errors", errors);
      $fatal(1, "tb_front failed");
    end
  end

endmodule
/*verilator coverage_on*/
