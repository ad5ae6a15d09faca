// ============================================================================
// tb_delay.sv : delay engine against the exact double-precision delay
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_delay #(
    parameter bit HAS_WAVE_TX = 1'b1
);

  import mbf_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam real FS = 64.0e6;
  localparam real TABLE_LSB = 1.0e-6 / 64.0;
  localparam real PI = 3.14159265358979323846;
  localparam real TOLERANCE = 1.0 / 32.0 + 1.0e-9;
  localparam int MAX_LINES = 64;
  localparam int SETUP_BUDGET = 128;
  localparam int SAMPLES = 2000;
  localparam int CYCLE_LIMIT = 2000000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   seed_value;
  bit   long_sweep;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                                               req_valid;
  line_req_t                                          req;
  logic                                               req_ready;
  logic                                               lt_req;
  logic                                               lt_bank;
  line_index_t                                        lt_index;
  logic         [                 3:0]                lt_word;
  logic                                               lt_gnt;
  logic                                               lt_rvalid;
  logic         [                63:0]                lt_rdata;
  logic                                               geo_req;
  logic                                               geo_bank;
  logic         [       ELEMENT_W-1:0]                geo_element;
  logic                                               geo_gnt;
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
  logic                                               advance;
  line_event_t                                        event_out;

  mbf_delay #(
      .HAS_WAVE_TX(HAS_WAVE_TX)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_req_valid        (req_valid),
      .i_req              (req),
      .o_req_ready        (req_ready),
      .o_lt_req           (lt_req),
      .o_lt_bank          (lt_bank),
      .o_lt_index         (lt_index),
      .o_lt_word          (lt_word),
      .i_lt_gnt           (lt_gnt),
      .i_lt_rvalid        (lt_rvalid),
      .i_lt_rdata         (lt_rdata),
      .o_geo_req          (geo_req),
      .o_geo_bank         (geo_bank),
      .o_geo_element      (geo_element),
      .i_geo_gnt          (geo_gnt),
      .i_geo_rvalid       (geo_rvalid),
      .i_geo_rdata        (geo_rdata),
      .i_geo_scale        (geo_scale),
      .o_setup_entry_valid(setup_entry_valid),
      .o_setup_tag        (setup_tag),
      .o_setup_banks      (setup_banks),
      .o_setup_entry      (setup_entry),
      .o_setup_origin     (setup_origin),
      .o_setup_elem_valid (setup_elem_valid),
      .o_setup_channel    (setup_channel),
      .o_setup_elem       (setup_elem),
      .o_setup_pos        (setup_pos),
      .o_setup_done       (setup_done),
      .o_cfg_we           (cfg_we),
      .o_cfg_tag          (cfg_tag),
      .o_cfg              (cfg),
      .o_next_valid       (next_valid),
      .o_next_ts          (next_ts),
      .o_next_ptr         (next_ptr),
      .o_front_valid      (front_valid),
      .o_front_marker     (front_marker),
      .o_front_depth      (front_depth),
      .o_line_ts          (line_ts),
      .o_line_gaps        (line_gaps),
      .o_line_tap         (line_tap),
      .o_line_tap_channels(line_tap_channels),
      .o_ptr              (ptr),
      .o_frac             (frac),
      .i_active           (active),
      .i_advance          (advance),
      .o_event            (event_out)
  );

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL tb_delay watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // --------------------------------------------------------------------------
  // Table models
  // --------------------------------------------------------------------------
  logic     [63:0] line_table   [2][LINE_ENTRIES] [LINE_WORDS64];
  element_t        geo_table    [2][NUM_ELEMENTS];
  bit              grant_random;
  logic            lt_hold_r;
  logic            geo_hold_r;

  // Grants in the request cycle, or on a random half of the cycles
  always @(posedge clk) begin
    lt_hold_r  <= grant_random && ($urandom_range(0, 1) == 0);
    geo_hold_r <= grant_random && ($urandom_range(0, 1) == 0);
  end

  assign lt_gnt  = lt_req && !lt_hold_r;
  assign geo_gnt = geo_req && !geo_hold_r;

  always @(posedge clk) begin
    lt_rvalid  <= lt_req && lt_gnt;
    lt_rdata   <= line_table[lt_bank][lt_index][lt_word];
    geo_rvalid <= geo_req && geo_gnt;
    geo_rdata  <= (int'(geo_element) < NUM_ELEMENTS) ? geo_table[geo_bank][geo_element] : '0;
  end

  // --------------------------------------------------------------------------
  // Line descriptions
  // --------------------------------------------------------------------------
  typedef struct {
    string name;
    bit    token;
    int    bank;
    int    index;
    int    tag;
    int    ts;
    int    model;
    bit    tap;
    int    ap_start;
    int    start;
    int    length;
    int    step;
    int    offset;
    int    tx_sin;
    int    tx_cos;
    int    src_x;
    int    src_z;
    int    org_x[NUM_BEAMS];
    int    org_z[NUM_BEAMS];
    int    dir_sin[NUM_BEAMS];
    int    dir_cos[NUM_BEAMS];
    int    taps[NUM_TAP_CHANNELS];
  } line_t;

  line_t lines[MAX_LINES];
  int    line_count;
  int    issued = 0;
  int    accept_cycle[MAX_LINES];
  int    setup_line;
  int    elem_seen;

  // Geometry held in each bank, as codes and scale
  int    probe_x[2][NUM_ELEMENTS];
  int    probe_z[2][NUM_ELEMENTS];
  real   speed[2];

  // Worst error by geometry name
  real   worst[string];
  int    lagged = 0;
  bit    beat_definite;
  bit    event_due = 1'b0;
  int    due_line;
  int    step_override = 0;
  int    checked[string];

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int quant(real value, real lsb);
    return $rtoi((value / lsb) + ((value >= 0.0) ? 0.5 : -0.5));
  endfunction

  function automatic real scale_of(int bank);
    return real'(geo_scale[bank]) / (2.0 ** 36);
  endfunction

  // Linear probe (kind 0), convex (1), phased is linear with fewer elements
  task automatic load_probe(int bank, int kind, int count, real pitch, real radius, real c);
    real offset;
    real angle;
    real x;
    real z;
    speed[bank]     = c;
    geo_scale[bank] = scale_t'(quant(FS / c * TABLE_LSB, 2.0 ** -36));
    for (int e = 0; e < NUM_ELEMENTS; e++) begin
      if (e < count) begin
        offset = real'(e) - real'(count - 1) / 2.0;
        if (kind == 1) begin
          angle = offset * pitch / radius;
          x     = radius * $sin(angle);
          z     = radius * ($cos(angle) - 1.0);
        end else begin
          angle = 0.0;
          x     = offset * pitch;
          z     = 0.0;
        end
      end else begin
        angle = 0.0;
        x     = 0.0;
        z     = 0.0;
      end
      probe_x[bank][e]              = quant(x, TABLE_LSB);
      probe_z[bank][e]              = quant(z, TABLE_LSB);
      geo_table[bank][e].position.x = coord_t'(probe_x[bank][e]);
      geo_table[bank][e].position.z = coord_t'(probe_z[bank][e]);
      geo_table[bank][e].normal_sin = normal_t'(quant($sin(angle), 2.0 ** -14));
      geo_table[bank][e].normal_cos = normal_t'(quant($cos(angle), 2.0 ** -14));
      geo_table[bank][e].dead       = 1'b0;
    end
  endtask

  // Line entry words in the table layout
  task automatic write_entry(int id);
    logic [LINE_WORDS64-1:0][63:0] w;
    line_t l;
    l           = lines[id];
    w           = '0;
    w[0][0]     = 1'b1;
    w[0][8:1]   = 8'(id);
    w[0][10:9]  = 2'(l.model);
    w[0][12:11] = 2'd3;
    w[0][16:13] = 4'd1;
    w[0][17]    = 1'(l.tap);
    w[0][33:26] = 8'd128;
    w[0][49:34] = 16'(l.length);
    w[0][63:50] = 14'(l.step);
    w[1][15:0]  = 16'(l.start);
    w[1][23:16] = 8'(l.ap_start);
    w[1][31:24] = 8'd32;
    w[1][43:32] = 12'd2048;
    for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
      w[2][t*8+:6] = 6'(l.taps[t]);
    end
    w[2][55:32] = 24'(l.offset);
    w[3][24:0]  = 25'(l.tx_sin);
    w[3][56:32] = 25'(l.tx_cos);
    w[4][23:0]  = 24'(l.src_x);
    w[4][55:32] = 24'(l.src_z);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      w[5+2*b][23:0]  = 24'(l.org_x[b]);
      w[5+2*b][25:24] = 2'(b);
      w[5+2*b][55:32] = 24'(l.org_z[b]);
      w[6+2*b][24:0]  = 25'(l.dir_sin[b]);
      w[6+2*b][56:32] = 25'(l.dir_cos[b]);
    end
    for (int i = 0; i < LINE_WORDS64; i++) begin
      line_table[l.bank][l.index][i] = w[i];
    end
  endtask

  // Focused or wave line; theta is the centre direction, beams fan by spread
  task automatic add_line(string name, int bank, int model_in, int ap_start, real depth, int length,
                          real theta, real spread, real origin_x, real origin_z, real origin_arc,
                          real alpha, real source_z);
    line_t l;
    int    model;
    real   c;
    real   s;
    real   th;
    real   samples_per_m;
    real   arc;
    // A build without the wave models never sees those lines
    model = model_in;
    if (!HAS_WAVE_TX && model != 0) begin
      return;
    end
    c             = speed[bank];
    samples_per_m = FS / c;
    l.name        = name;
    l.token       = 0;
    l.bank        = bank;
    l.index       = line_count;
    l.tag         = line_count % LINE_TAGS;
    l.ts          = 1000 * line_count + 7;
    l.model       = model;
    l.tap         = 0;
    l.ap_start    = ap_start;
    l.length      = length;
    // A plane wave steps so that its fastest beam gains one sample per output sample
    s             = 0.5;
    if (model == 1) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        th = theta + spread * (real'(b) - 1.5);
        if (1.0 / (1.0 + $cos(alpha - th)) > s) begin
          s = 1.0 / (1.0 + $cos(alpha - th));
        end
      end
      for (int b = 0; b < NUM_BEAMS; b++) begin
        th = theta + spread * (real'(b) - 1.5);
        if (1.0 / (1.0 + $cos(alpha - th)) < s) begin
          s = 1.0 / (1.0 + $cos(alpha - th));
        end
      end
    end
    l.step   = (step_override != 0) ? step_override : $rtoi(s * 16384.0);
    s        = real'(l.step) / 16384.0;
    l.start  = quant(depth * samples_per_m / s, 1.0);
    l.tx_sin = quant($sin(alpha), 2.0 ** -23);
    l.tx_cos = quant($cos(alpha), 2.0 ** -23);
    l.src_x  = 0;
    l.src_z  = quant(source_z, TABLE_LSB);
    if (model == 1) begin
      l.offset = quant(0.03 * $sin(alpha < 0.0 ? -alpha : alpha) * samples_per_m, 1.0 / 256.0);
    end else if (model == 2) begin
      l.offset = quant(source_z * samples_per_m, 1.0 / 256.0);
    end else begin
      l.offset = 0;
    end
    for (int b = 0; b < NUM_BEAMS; b++) begin
      th = theta + spread * (real'(b) - 1.5);
      if (origin_arc > 0.0) begin
        arc        = th;
        l.org_x[b] = quant(origin_arc * $sin(arc), TABLE_LSB);
        l.org_z[b] = quant(origin_arc * ($cos(arc) - 1.0), TABLE_LSB);
      end else begin
        l.org_x[b] = quant(origin_x + 0.15e-3 * (real'(b) - 1.5), TABLE_LSB);
        l.org_z[b] = quant(origin_z, TABLE_LSB);
      end
      l.dir_sin[b] = quant($sin(th), 2.0 ** -23);
      l.dir_cos[b] = quant($cos(th), 2.0 ** -23);
    end
    for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
      l.taps[t] = 5 + 17 * t;
    end
    lines[line_count] = l;
    write_entry(line_count);
    line_count++;
  endtask

  task automatic add_tap(int bank, int start, int length);
    add_line("tap", bank, 0, 0, 0.0, length, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0, 0.0);
    lines[line_count-1].tap   = 1;
    lines[line_count-1].start = start;
    write_entry(line_count - 1);
  endtask

  task automatic add_token(int bank);
    lines[line_count].name  = "token";
    lines[line_count].token = 1;
    lines[line_count].bank  = bank;
    lines[line_count].index = line_count;
    lines[line_count].tag   = line_count % LINE_TAGS;
    lines[line_count].ts    = 1000 * line_count + 3;
    line_count++;
  endtask

  // --------------------------------------------------------------------------
  // Exact delay
  // --------------------------------------------------------------------------
  function automatic real exact_delay(int id, int channel, int beam, int k);
    line_t l;
    real   scale;
    real   s;
    real   r;
    real   px;
    real   pz;
    real   ex;
    real   ez;
    real   t_tx;
    int    element;
    l       = lines[id];
    scale   = scale_of(l.bank);
    s       = real'(l.step) / 16384.0;
    r       = real'(l.start + k) * s;
    px      = real'(l.org_x[beam]) * scale + r * real'(l.dir_sin[beam]) / (2.0 ** 23);
    pz      = real'(l.org_z[beam]) * scale + r * real'(l.dir_cos[beam]) / (2.0 ** 23);
    element = l.ap_start + ((channel - l.ap_start) % 64 + 64) % 64;
    ex      = real'(probe_x[l.bank][element]) * scale;
    ez      = real'(probe_z[l.bank][element]) * scale;
    case (l.model)
      1: t_tx = px * real'(l.tx_sin) / (2.0 ** 23) + pz * real'(l.tx_cos) / (2.0 ** 23);
      2: t_tx = $sqrt((px - real'(l.src_x) * scale) ** 2 + (pz - real'(l.src_z) * scale) ** 2);
      default: t_tx = r;
    endcase
    t_tx += real'(l.offset) / 256.0;
    return t_tx + $sqrt((px - ex) ** 2 + (pz - ez) ** 2);
  endfunction

  // --------------------------------------------------------------------------
  // Request driver
  // --------------------------------------------------------------------------
  // The count survives a reset, lines taken before it are lost
  always @(posedge clk) begin
    if (req_valid && req_ready) begin
      accept_cycle[issued] <= cycle;
      issued               <= issued + 1;
    end
  end

  always_comb begin
    req_valid = rst_n && (issued < line_count);
    req       = '0;
    if (issued < line_count) begin
      req.tag               = line_tag_t'(lines[issued].tag);
      req.index             = line_index_t'(lines[issued].index);
      req.banks             = '0;
      req.banks[TABLE_LINE] = 1'(lines[issued].bank);
      req.banks[TABLE_GEOM] = 1'(lines[issued].bank);
      req.timestamp         = timestamp_t'(lines[issued].ts);
      req.adc_gaps          = 8'(issued);
      req.token             = 1'(lines[issued].token);
    end
  end

  // --------------------------------------------------------------------------
  // Setup checks
  // --------------------------------------------------------------------------
  int setup_count;
  int setup_longest = 0;
  logic [NUM_CHANNELS-1:0] channels_seen;

  // The preload port is high exactly from a line's setup done until its start
  // is taken, and never for a token
  int preload_ts;
  int setup_ts;
  bit preload_open = 1'b0;
  int preload_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      preload_open = 1'b0;
    end else begin
      if (next_valid != (preload_open || setup_done)
          || (next_valid && next_ts != timestamp_t'(setup_done ? setup_ts : preload_ts))) begin
        $error("preload valid %0b timestamp %0d, expected %0b for timestamp %0d", next_valid,
               next_ts, preload_open || setup_done, setup_done ? setup_ts : preload_ts);
        errors++;
      end
      if (next_valid) begin
        preload_checked++;
      end
      if (setup_done) begin
        preload_ts   = setup_ts;
        preload_open = 1'b1;
      end
      if (front_valid && advance && front_marker.start && !front_marker.token) begin
        preload_open = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (setup_entry_valid) begin
        while (lines[setup_line].token) setup_line++;
        setup_ts      = lines[setup_line].ts;
        channels_seen = '0;
        if (setup_tag != line_tag_t'(lines[setup_line].tag)
            || setup_entry.start_sample != 16'(lines[setup_line].start)
            || setup_entry.length != 16'(lines[setup_line].length)) begin
          $error("setup entry of line %0d differs", setup_line);
          errors++;
        end
        if (!cfg_we || cfg_tag != setup_tag || cfg.length != 16'(lines[setup_line].length)
            || cfg.out_mode != out_mode_e'(lines[setup_line].tap) || cfg.beams_minus_one != 2'd3
            || cfg.decim_minus_one != 4'd1 || cfg.comp_weight != 8'd128
            || cfg.tap_channels[2] != 6'(lines[setup_line].taps[2])) begin
          $error("line settings of line %0d differ", setup_line);
          errors++;
        end
      end
      if (setup_elem_valid) begin
        real scale;
        int  element;
        element = lines[setup_line].ap_start
                  + ((int'(setup_channel) - lines[setup_line].ap_start) % 64 + 64) % 64;
        scale = scale_of(lines[setup_line].bank) * 4096.0;
        channels_seen[setup_channel] = 1'b1;
        if (abs_real(
                real'(setup_pos.x) - real'(probe_x[lines[setup_line].bank][element]) * scale
            ) > 0.51 || abs_real(
                real'(setup_pos.z) - real'(probe_z[lines[setup_line].bank][element]) * scale
            ) > 0.51 ||
                setup_elem.position.x != coord_t'(probe_x[lines[setup_line].bank][element])) begin
          $error("setup element of channel %0d differs", setup_channel);
          errors++;
        end
      end
      if (setup_done) begin
        real scale;
        scale = scale_of(lines[setup_line].bank) * 4096.0;
        if (!grant_random && cycle - accept_cycle[setup_line] > setup_longest) begin
          setup_longest = cycle - accept_cycle[setup_line];
        end
        if (!grant_random && cycle - accept_cycle[setup_line] > SETUP_BUDGET) begin
          $error("setup of line %0d took %0d cycles", setup_line, cycle - accept_cycle[setup_line]);
          errors++;
        end
        if (channels_seen != '1) begin
          $error("setup of line %0d missed channels", setup_line);
          errors++;
        end
        for (int b = 0; b < NUM_BEAMS; b++) begin
          if (abs_real(
                  real'(setup_origin[b].x) - real'(lines[setup_line].org_x[b]) * scale
              ) > 0.51 || abs_real(
                  real'(setup_origin[b].z) - real'(lines[setup_line].org_z[b]) * scale
              ) > 0.51) begin
            $error("setup origin of beam %0d differs", b);
            errors++;
          end
        end
        setup_count++;
        setup_line++;
      end
    end
  end

  // Front cycles lost between lines whose setup was done in time
  int ready_cycle[MAX_LINES] = '{default: 1 << 30};
  int last_taken_cycle;
  int switch_longest = 0;
  bit gap_open = 1'b0;
  int out_line;

  always @(posedge clk) begin
    if (rst_n && setup_done) begin
      ready_cycle[setup_line] <= cycle;
    end
    if (rst_n && front_valid && gap_open) begin
      gap_open <= 1'b0;
      if (cycle - last_taken_cycle - 1 > switch_longest) begin
        switch_longest <= cycle - last_taken_cycle - 1;
      end
      if (cycle - last_taken_cycle - 1 > 16) begin
        $error("line %0d started %0d cycles after its predecessor", out_line,
               cycle - last_taken_cycle - 1);
        errors++;
      end
    end
    if (!rst_n) begin
      gap_open <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Front checks
  // --------------------------------------------------------------------------
  int out_k;
  int event_count[MAX_LINES];
  bit event_expected[MAX_LINES];
  bit event_allowed[MAX_LINES];
  int last_front_line;
  ptr_t prev_ptr[NUM_CHANNELS][NUM_BEAMS];

  // Pointer rule wherever the exact delay leaves no doubt about the candidate
  function automatic void check_step(int id, int c, int b, int k, ptr_t previous);
    real  exact;
    int   low;
    int   high;
    ptr_t expected;
    exact = exact_delay(id, c, b, k);
    low   = $rtoi($floor(exact - 1.0 / 32.0));
    high  = $rtoi($floor(exact + 1.0 / 32.0));
    if (low != high || low < 0) begin
      return;
    end
    if (k == 0) begin
      expected = ptr_t'(low);
    end else if (low > int'(previous)) begin
      expected = previous + 1;
    end else begin
      expected = previous;
    end
    if (ptr[c][b] != expected) begin
      $error("line %0d k %0d pair %0d/%0d pointer %0d, rule gives %0d for %f", id, k, c, b,
             ptr[c][b], expected, exact);
      errors++;
    end
  endfunction

  function automatic void check_pair(int id, int c, int b, int k, logic is_active);
    real   exact;
    real   got;
    real   diff;
    real   error;
    line_t l;
    l     = lines[id];
    exact = exact_delay(id, c, b, k);
    got   = real'(ptr[c][b]) + real'($signed(frac[c][b])) / 32.0;
    diff  = exact - real'(ptr[c][b]);
    error = abs_real(got - exact);
    if (diff < -1.0 - 1.0 / 32.0) begin
      if ($signed(frac[c][b]) != -32) begin
        $error("line %0d k %0d pair %0d/%0d fraction %0d not clamped", id, k, c, b, int'($signed
               (frac[c][b])));
        errors++;
      end
      if (is_active) begin
        event_expected[id] = 1'b1;
        beat_definite      = 1'b1;
      end
      if (is_active) begin
        event_allowed[id] = 1'b1;
      end
      return;
    end
    if (diff < -1.0 + 1.0 / 32.0 && is_active) begin
      event_allowed[id] = 1'b1;
    end
    if (diff < -1.0 + 1.0 / 32.0 && $signed(frac[c][b]) == -32) begin
      return;
    end
    // A pointer that lags holds the fraction at its top, which is a delay
    // error on an active pair
    if (diff > 63.0 / 32.0 + 1.0 / 32.0) begin
      if ($signed(frac[c][b]) != 63) begin
        $error("line %0d k %0d pair %0d/%0d fraction %0d not held at 63", id, k, c, b, int'($signed
               (frac[c][b])));
        errors++;
      end
      if (is_active) begin
        event_expected[id] = 1'b1;
        event_allowed[id]  = 1'b1;
        beat_definite      = 1'b1;
      end
      lagged++;
      return;
    end
    if (diff > 63.0 / 32.0 - 1.0 / 32.0 && is_active) begin
      event_allowed[id] = 1'b1;
    end
    if (diff > 63.0 / 32.0 - 1.0 / 32.0 && $signed(frac[c][b]) == 63) begin
      return;
    end
    if (!worst.exists(l.name)) begin
      worst[l.name]   = 0.0;
      checked[l.name] = 0;
    end
    checked[l.name]++;
    if (error > worst[l.name]) begin
      worst[l.name] = error;
    end
    if (error > TOLERANCE) begin
      if (errors < 20) begin
        $error("line %0d (%s) k %0d pair %0d/%0d ptr %0d frac %0d exact %f error %f", id, l.name,
               k, c, b, ptr[c][b], int'($signed(frac[c][b])), exact, error);
      end
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && event_out.valid) begin
      if (event_out.cause != DROP_DELAY || int'(event_out.tag) != lines[last_front_line].tag) begin
        $error("event with cause %0d tag %0d", event_out.cause, event_out.tag);
        errors++;
      end
      event_count[last_front_line]++;
    end
    if (rst_n && front_valid) begin
      last_front_line <= out_line;
    end
    if (event_due) begin
      event_due <= 1'b0;
      if (!event_out.valid && event_count[due_line] == 0) begin
        $error("line %0d delay error not reported on its first late sample", due_line);
        errors++;
      end
    end
    if (rst_n && front_valid && advance) begin
      line_t l;
      l = lines[out_line];
      if (front_marker.tag != line_tag_t'(l.tag) || front_marker.token != 1'(l.token)
          || front_marker.start != (out_k == 0)
          || front_marker.last != (l.token || out_k == l.length - 1)
          || line_ts != timestamp_t'(l.ts)) begin
        $error("line %0d beat %0d marker or line data differ", out_line, out_k);
        errors++;
      end
      if (!l.token) begin
        if (front_depth != depth_index_t'(l.start + out_k) || line_tap != 1'(l.tap)) begin
          $error("line %0d beat %0d depth %0d", out_line, out_k, front_depth);
          errors++;
        end
        if (out_k == 0) begin
          if (!next_valid || next_ptr != ptr || next_ts != line_ts) begin
            $error("line %0d preload pointers differ from the first sample", out_line);
            errors++;
          end
        end
        beat_definite = 1'b0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          for (int b = 0; b < NUM_BEAMS; b++) begin
            if (l.tap) begin
              if (ptr[c][b] != ptr_t'(l.start + out_k) || frac[c][b] != '0) begin
                $error("tap line %0d pointer %0d", out_line, ptr[c][b]);
                errors++;
              end
            end else begin
              if (out_k > 0 && ptr[c][b] != prev_ptr[c][b] && ptr[c][b] != prev_ptr[c][b] + 1) begin
                $error("line %0d k %0d pair %0d/%0d pointer jumped %0d to %0d", out_line, out_k, c,
                       b, prev_ptr[c][b], ptr[c][b]);
                errors++;
              end
              check_step(out_line, c, b, out_k, prev_ptr[c][b]);
              prev_ptr[c][b] = ptr[c][b];
              check_pair(out_line, c, b, out_k, active[c][b]);
            end
          end
        end
      end
      // The first clearly late sample of a line must raise its event at once
      if (!l.token && beat_definite && event_count[out_line] == 0 && !event_due) begin
        event_due <= 1'b1;
        due_line  <= out_line;
      end
      if (l.token || out_k == l.length - 1) begin
        last_taken_cycle <= cycle;
        gap_open         <= (out_line + 1 < line_count)
                            && (lines[out_line + 1].token || ready_cycle[out_line + 1] < cycle);
        out_line++;
        out_k = 0;
      end else begin
        out_k++;
      end
    end
  end

  // Random stalls and active masks
  always @(posedge clk) begin
    if (!rst_n) begin
      active <= '1;
    end else if (front_valid && advance && front_marker.last) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < NUM_BEAMS; b++) begin
          active[c][b] <= ($urandom_range(0, 3) != 0);
        end
      end
    end
  end

  logic stall_r;
  always @(posedge clk) begin
    stall_r <= ($urandom_range(0, 99) < 25);
  end
  assign advance = front_valid && !stall_r;

  // --------------------------------------------------------------------------
  // Scenario
  // --------------------------------------------------------------------------
  task automatic run_lines();
    int limit;
    limit = cycle + 40 * SAMPLES * (line_count - out_line) + 10000;
    while (out_line < line_count && cycle < limit) begin
      @(posedge clk);
    end
    if (out_line < line_count) begin
      $error("lines stopped at %0d of %0d", out_line, line_count);
      errors++;
    end
  endtask

  real deg;

  initial begin
    errors       = 0;
    cycle        = 0;
    line_count   = 0;
    setup_line   = 0;
    setup_count  = 0;
    out_line     = 0;
    out_k        = 0;
    long_sweep   = $test$plusargs("LONG");
    grant_random = 1'b0;
    deg          = PI / 180.0;
    for (int i = 0; i < MAX_LINES; i++) begin
      event_count[i]    = 0;
      event_expected[i] = 1'b0;
      event_allowed[i]  = 1'b0;
    end
    rst_n = 1'b0;

    // Linear 0.3 mm, 192 elements at 1,540 m/s in bank 0, convex 60 mm at 1,400 in bank 1
    load_probe(0, 0, 192, 0.3e-3, 0.0, 1540.0);
    load_probe(1, 1, 192, 0.5e-3, 60.0e-3, 1400.0);
    add_line("linear", 0, 0, 64, 2.0e-3, SAMPLES, 0.0, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_line("linear", 0, 0, 0, 2.0e-3, SAMPLES, -45.0 * deg, 0.5 * deg, -20.0e-3, 0.0, 0.0, 0.0,
             0.0);
    add_token(0);
    add_line("linear", 0, 0, 128, 120.0e-3, SAMPLES, 20.0 * deg, 1.0 * deg, 10.0e-3, 0.0, 0.0, 0.0,
             0.0);
    add_line("linear", 0, 0, 100, 290.0e-3, 300, 45.0 * deg, 0.25 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_tap(0, 300, 200);
    add_line("convex", 1, 0, 128, 2.0e-3, SAMPLES, 45.0 * deg, 0.2 * deg, 0.0, 0.0, 60.0e-3, 0.0,
             0.0);
    add_line("convex", 1, 0, 32, 150.0e-3, SAMPLES, -30.0 * deg, 0.2 * deg, 0.0, 0.0, 60.0e-3, 0.0,
             0.0);
    add_line("convex", 1, 0, 128, 280.0e-3, 600, 44.0 * deg, 0.2 * deg, 0.0, 0.0, 60.0e-3, 0.0,
             0.0);
    add_token(1);
    add_line("plane", 0, 1, 64, 2.0e-3, SAMPLES, 0.0, 0.5 * deg, 0.0, 0.0, 0.0, 15.0 * deg, 0.0);
    add_line("diverging", 0, 2, 64, 3.0e-3, SAMPLES, 10.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0,
             -10.0e-3);

    // Plane wave tilted 40 degrees with its beams steered along it, which
    // takes a depth step of 1/2, and the same line with the step of a 40-degree
    // tilt under beams straight down
    add_line("plane40", 0, 1, 64, 5.0e-3, 400, 40.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 40.0 * deg,
             0.0);
    step_override = $rtoi(16384.0 / (1.0 + $cos(40.0 * deg)) + 0.5);
    add_line("plane40_wrong_step", 0, 1, 64, 5.0e-3, 400, 40.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0,
             40.0 * deg, 0.0);
    add_token(0);

    // Diverging wave from a source on the beam axis, with a step of 1/2 and of 0.6
    step_override = 0;
    add_line("diverging_axis", 0, 2, 64, 5.0e-3, 400, 0.0, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, -10.0e-3);
    step_override = 9830;
    add_line("diverging_wrong_step", 0, 2, 64, 5.0e-3, 400, 0.0, 0.5 * deg, 0.0, 0.0, 0.0, 0.0,
             -10.0e-3);
    step_override = 0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    run_lines();

    // Phased 0.2 mm, 64 elements at 1,650 m/s, convex 40 mm at 1,650 m/s
    load_probe(0, 0, 64, 0.2e-3, 0.0, 1650.0);
    load_probe(1, 1, 192, 0.3e-3, 40.0e-3, 1650.0);
    add_line("phased", 0, 0, 0, 2.0e-3, SAMPLES, 45.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_line("phased", 0, 0, 0, 2.0e-3, SAMPLES, -45.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_line("phased", 0, 0, 0, 200.0e-3, SAMPLES, 30.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_line("convex40", 1, 0, 0, 2.0e-3, SAMPLES, -40.0 * deg, 0.3 * deg, 0.0, 0.0, 40.0e-3, 0.0,
             0.0);
    add_line("convex40", 1, 0, 64, 60.0e-3, SAMPLES, 5.0 * deg, 0.3 * deg, 0.0, 0.0, 40.0e-3, 0.0,
             0.0);
    add_line("plane", 0, 1, 0, 2.0e-3, SAMPLES, 0.0, 0.5 * deg, 0.0, 0.0, 0.0, -10.0 * deg, 0.0);
    // Steep plane wave against the beam: the delay of far elements falls
    add_line("delay_error", 0, 1, 0, 2.0e-3, 400, -40.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 40.0 * deg,
             0.0);
    add_token(0);
    // A depth step of almost one sample outruns the pointer
    step_override = 16383;
    add_line("lag", 0, 0, 0, 20.0e-3, 300, 20.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    step_override = 0;
    run_lines();

    // Phased at 1,400 m/s and a long linear line over the full depth
    load_probe(0, 0, 64, 0.2e-3, 0.0, 1400.0);
    add_line("phased", 0, 0, 0, 2.0e-3, SAMPLES, 45.0 * deg, 1.0 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_line("diverging", 0, 2, 0, 2.0e-3, SAMPLES, -30.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0,
             -5.0e-3);
    if (long_sweep) begin
      load_probe(1, 0, 192, 0.3e-3, 0.0, 1400.0);
      add_line("linear_full", 1, 0, 64, 2.0e-3, 27000, 20.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0,
               0.0);
    end
    run_lines();

    // Slow grants, then a reset in the middle of a line and lines after it.
    // The block never refuses a setup read, so the setup budget is not
    // judged while grants are slowed on purpose.
    $assertoff(0, u_dut.a_setup_budget);
    grant_random = 1'b1;
    load_probe(0, 0, 192, 0.3e-3, 0.0, 1480.0);
    add_line("linear", 0, 0, 40, 30.0e-3, 500, 12.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_line("reset", 0, 0, 40, 30.0e-3, 800, -12.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_line("reset", 0, 0, 40, 30.0e-3, 800, 0.0, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    while (!(out_line == line_count - 2 && out_k == 300)) begin
      @(posedge clk);
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int i = out_line; i < issued; i++) begin
      event_allowed[i] = 1'b1;
    end
    out_line   = issued;
    out_k      = 0;
    setup_line = issued;
    rst_n      = 1'b1;
    add_line("linear", 0, 0, 64, 10.0e-3, 400, 30.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    add_token(0);
    add_line("linear", 0, 0, 64, 10.0e-3, 400, -30.0 * deg, 0.5 * deg, 0.0, 0.0, 0.0, 0.0, 0.0);
    run_lines();
    grant_random = 1'b0;
    $asserton(0, u_dut.a_setup_budget);

    repeat (20) @(posedge clk);

    // Delay errors, once per line
    for (int i = 0; i < line_count; i++) begin
      if (event_count[i] > 1 || (event_expected[i] && event_count[i] != 1)
          || (!event_allowed[i] && event_count[i] != 0)) begin
        $error("line %0d (%s): %0d delay events, expected %0d allowed %0d", i, lines[i].name,
               event_count[i], event_expected[i], event_allowed[i]);
        errors++;
      end
    end
    for (int i = 0; i < line_count; i++) begin
      if (lines[i].name == "delay_error" && event_count[i] != 1) begin
        $error("steep plane-wave line %0d raised no delay error", i);
        errors++;
      end
    end
    for (int i = 0; i < line_count; i++) begin
      if ((lines[i].name == "plane40_wrong_step" || lines[i].name == "diverging_wrong_step"
           || lines[i].name == "lag") && event_count[i] != 1) begin
        $error("line %0d (%s) with too large a depth step raised %0d delay errors", i,
               lines[i].name, event_count[i]);
        errors++;
      end
      if ((lines[i].name == "plane40" || lines[i].name == "diverging_axis")
          && event_count[i] != 0) begin
        $error("line %0d (%s) with its own depth step raised %0d delay errors", i, lines[i].name,
               event_count[i]);
        errors++;
      end
    end
    if (preload_checked == 0) begin
      $error("the preload port was never checked");
      errors++;
    end
    foreach (worst[name]) begin
      $display("WORST %s %0.6f", name, worst[name]);
      $display("pairs checked %s %0d", name, checked[name]);
    end
    $display("setups %0d, lines %0d, delay events %0d, longest setup %0d cycles", setup_count,
             line_count, event_count.sum(), setup_longest);
    $display("longest line switch %0d cycles, lagging pairs %0d", switch_longest, lagged);
    if (lagged == 0) begin
      $error("the lagging pointer case did not occur");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_delay");
      $finish;
    end else begin
      $display("FAIL tb_delay %0d errors", errors);
      $fatal(1, "tb_delay failed");
    end
  end

endmodule
/*verilator coverage_on*/
