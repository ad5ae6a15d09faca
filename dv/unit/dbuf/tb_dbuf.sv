// ============================================================================
// tb_dbuf.sv : delay buffer unit test against a sample-level model
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_dbuf;
  import mbf_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CYCLE_LIMIT = 300000;
  localparam int HISTORY = 16384;
  localparam int SETTLE = 24;
  localparam int SWITCH_LIMIT = 16;
  localparam int SWITCH_PRELOADED = 8;
  localparam int SWITCH_UNLOADED = 10;
  localparam int LOST_MARGIN = 40;
  localparam int SAFE_MARGIN = 8;
  localparam int EVENT_DELAY = 4;

  // Distances of the high pairs, from half the pointer range to near its top
  localparam int HIGH_FROM = 2 ** (PTR_W - 1);
  localparam int HIGH_SPAN = 2 ** PTR_W - 1 - HIGH_FROM - 256;

  localparam int KIND_BEAM = 0;
  localparam int KIND_TAP = 1;
  localparam int KIND_TOKEN = 2;

  localparam int NEXT_EARLY = 0;
  localparam int NEXT_NONE = 1;
  localparam int NEXT_LATE = 2;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   cycle = 0;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL tb_dbuf watchdog at cycle %0d", cycle);
      $fatal(1, "FAIL tb_dbuf watchdog");
    end
  end


  task automatic fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                                               adc_valid;
  timestamp_t                                         adc_index;
  ring_sample_t [    NUM_CHANNELS-1:0]                adc_samples;
  logic         [     GAP_COUNT_W-1:0]                gap_count;
  logic                                               next_valid;
  timestamp_t                                         next_ts;
  ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] next_ptr;
  logic                                               front_valid;
  marker_t                                            front_marker;
  timestamp_t                                         line_ts;
  logic         [     GAP_COUNT_W-1:0]                line_gaps;
  logic                                               line_tap;
  logic         [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] tap_channels;
  ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] ptr;
  logic         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] active;
  logic                                               advance;
  logic                                               ready;
  logic                                               ahead_token;
  timestamp_t                                         ahead_ts;
  logic                                               ahead_tap;
  logic         [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] ahead_tap_channels;
  ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] ptr_ahead;
  logic                                               apod_ready;
  logic                                               out_valid;
  marker_t                                            out_marker;
  ring_sample_t [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] out_sample;
  logic                                               tap_valid;
  marker_t                                            tap_marker;
  ring_sample_t [NUM_TAP_CHANNELS-1:0]                tap_samples;
  line_event_t                                        line_event;

  // Activity of the next cycle, [1] if the front advances and [0] if it holds
  logic [1:0][NUM_CHANNELS-1:0][NUM_BEAMS-1:0] active_ahead;

  assign advance = front_valid && ready && apod_ready;

  mbf_dbuf u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_valid             (adc_valid),
      .i_index             (adc_index),
      .i_samples           (adc_samples),
      .i_gap_count         (gap_count),
      .i_next_valid        (next_valid),
      .i_next_ts           (next_ts),
      .i_next_ptr          (next_ptr),
      .i_front_valid       (front_valid),
      .i_front_marker      (front_marker),
      .i_line_ts           (line_ts),
      .i_line_gaps         (line_gaps),
      .i_line_tap          (line_tap),
      .i_line_tap_channels (tap_channels),
      .i_ptr               (ptr),
      .i_active            (active),
      .i_advance           (advance),
      .o_ready             (ready),
      .i_ahead_token       (ahead_token),
      .i_ahead_ts          (ahead_ts),
      .i_ahead_tap         (ahead_tap),
      .i_ahead_tap_channels(ahead_tap_channels),
      .i_ptr_ahead         (ptr_ahead),
      .i_active_ahead      (active_ahead),
      .o_valid             (out_valid),
      .o_marker            (out_marker),
      .o_sample            (out_sample),
      .o_tap_valid         (tap_valid),
      .o_tap_marker        (tap_marker),
      .o_tap_samples       (tap_samples),
      .o_event             (line_event)
  );

  // ==========================================================================
  // Sample source
  // ==========================================================================
  // Samples from flag_from up to flag_to carry the overrange flag. The range is
  // only moved once every sample read afterwards lies past its end.
  timestamp_t flag_from;
  timestamp_t flag_to;

  initial begin
    flag_from = '0;
    flag_to   = '0;
  end

  function automatic ring_sample_t sample_of(int channel, timestamp_t index);
    logic [31:0] hash;
    ring_sample_t sample;
    hash             = index * 32'h9E37_79B1 ^ (32'(channel) * 32'h85EB_CA77);
    hash             = hash ^ (hash >> 15);
    hash             = hash * 32'h2C1B_3C6D;
    hash             = hash ^ (hash >> 12);
    sample.value     = hash[14:0];
    sample.overrange = (hash[31:26] == 6'd0) || ((index - flag_from) < (flag_to - flag_from));
    return sample;
  endfunction

  timestamp_t adc_count;
  int         adc_gap_percent;
  int         delivered_cycle [HISTORY];
  logic       adc_last_valid;

  initial begin
    adc_valid       = 1'b0;
    adc_index       = '0;
    adc_samples     = '0;
    gap_count       = '0;
    adc_count       = '0;
    adc_gap_percent = 0;
    adc_last_valid  = 1'b0;
  end

  // Drive on the falling edge, sample on the rising edge
  always @(negedge clk) begin
    if (!rst_n) begin
      adc_valid <= 1'b0;
    end else begin
      logic valid;
      valid = ($urandom_range(99) >= adc_gap_percent);
      if (valid) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          adc_samples[c] <= sample_of(c, adc_count);
        end
        adc_index <= adc_count;
        delivered_cycle[adc_count%HISTORY] = cycle;
        adc_count                          = adc_count + 1;
      end else if (adc_last_valid) begin
        gap_count <= gap_count + 1'b1;
      end
      adc_valid <= valid;
      adc_last_valid = valid;
    end
  end

  // Word containing the sample complete for at least age cycles
  function automatic bit settled(timestamp_t index, int age);
    timestamp_t last;
    last = index | timestamp_t'(RING_WORD_SAMPLES - 1);
    if (last >= adc_count) begin
      return 1'b0;
    end
    if (adc_count - last >= timestamp_t'(HISTORY / 2)) begin
      return 1'b1;
    end
    return (cycle - delivered_cycle[last%HISTORY]) >= age;
  endfunction

  // ==========================================================================
  // Line descriptions
  // ==========================================================================
  typedef struct {
    int                                         kind;
    line_tag_t                                  tag;
    timestamp_t                                 ts;
    int                                         ts_offset;
    bit                                         ts_set;
    int                                         length;
    int                                         start;
    int                                         spread;
    int                                         rate;
    int                                         next_mode;
    int                                         idle;
    int                                         idle_before;
    int                                         trigger_cycle;
    int                                         drift_channel;
    int                                         drift_beam;
    bit                                         drift_needed;
    int                                         drift_start;
    int                                         far_channel;
    int                                         low_channel;
    int                                         low_depth;
    bit                                         high_pairs;
    bit                                         high_needed;
    bit                                         expect_overrun;
    logic [GAP_COUNT_W-1:0]                     gaps;
    logic [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] taps;
    int                                         seed;
  } line_t;

  line_t     line_queue  [$];
  line_tag_t tag_counter;

  initial tag_counter = '0;

  function automatic line_t new_line(int kind);
    line_t line;
    line.kind           = kind;
    line.tag            = tag_counter;
    line.ts             = '0;
    line.ts_offset      = 0;
    line.ts_set         = 1'b0;
    line.length         = 64 + $urandom_range(192);
    line.start          = 20 + $urandom_range(120);
    line.spread         = 12;
    line.rate           = 60 + $urandom_range(40);
    line.next_mode      = NEXT_EARLY;
    line.idle           = $urandom_range(3);
    line.drift_channel  = -1;
    line.drift_beam     = 0;
    line.drift_needed   = 1'b0;
    line.drift_start    = 0;
    line.far_channel    = -1;
    line.low_channel    = -1;
    line.low_depth      = 0;
    line.high_pairs     = 1'b0;
    line.high_needed    = 1'b0;
    line.expect_overrun = 1'b0;
    line.gaps           = gap_count;
    line.seed           = int'($urandom);
    for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
      line.taps[t] = CHANNEL_W'($urandom_range(NUM_CHANNELS - 1));
    end
    tag_counter = tag_counter + 1'b1;
    return line;
  endfunction

  function automatic int unsigned mix(int unsigned seed, int unsigned key);
    int unsigned hash;
    hash = seed ^ (key * 32'h9E37_79B1);
    hash = hash ^ (hash >> 16);
    hash = hash * 32'h7FEB_352D;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h846C_A68B;
    return hash ^ (hash >> 16);
  endfunction

  // The trigger is taken when the line reaches the head of the firing queue
  function automatic void trigger_head();
    line_t line;
    line = line_queue[0];
    if (!line.ts_set) begin
      line.ts            = adc_count + timestamp_t'(line.ts_offset);
      line.gaps          = gap_count;
      line.ts_set        = 1'b1;
      line.trigger_cycle = cycle;
      line_queue[0]      = line;
    end
  endfunction

  // Beam of channel c that starts at the channel's lowest pointer
  function automatic int zero_beam_of(line_t line, int c);
    return int'(mix(line.seed, 1000 + c) % NUM_BEAMS);
  endfunction

  // Beam of channel c that lies half the pointer range or more above the base
  function automatic int high_beam_of(line_t line, int c);
    return (zero_beam_of(line, c) + 1 + int'(mix(line.seed, 4000 + c) % (NUM_BEAMS - 1)))
         % NUM_BEAMS;
  endfunction

  // The last channel's high pair sits at the top of the pointer range
  function automatic ptr_t high_pointer(int low, int c);
    if (c == NUM_CHANNELS - 1) return '1;
    return ptr_t'(low + HIGH_FROM + (HIGH_SPAN * c) / (NUM_CHANNELS - 2));
  endfunction

  // Initial pointers of a line, a function of its description only
  function automatic void start_pointers(input line_t line,
                                         output ptr_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] start);
    int seed;
    seed = line.seed;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int channel_start;
      int zero_beam;
      channel_start = line.start + int'(mix(seed, c) % 48)
                    - ((c == line.low_channel) ? line.low_depth : 0);
      zero_beam     = zero_beam_of(line, c);
      for (int b = 0; b < NUM_BEAMS; b++) begin
        int offset;
        offset = (b == zero_beam) ? 0 : int'(mix(seed, 2000 + c * 4 + b) % (line.spread + 1));
        if (line.kind == KIND_TAP) begin
          start[c][b] = ptr_t'(line.start + ((b == 0) ? 0 : offset % 9));
        end else if (line.kind == KIND_TOKEN) begin
          start[c][b] = ptr_t'(mix(seed, 3000 + c * 4 + b));
        end else if (line.high_pairs && (b == high_beam_of(line, c))) begin
          start[c][b] = high_pointer(channel_start, c);
        end else if (c == line.far_channel) begin
          start[c][b] = ptr_t'(line.start + 600 + offset);
        end else if ((c == line.drift_channel) && (b == line.drift_beam) && (line.drift_start > 0))
        begin
          start[c][b] = ptr_t'(channel_start + line.drift_start);
        end else begin
          start[c][b] = ptr_t'(channel_start + offset);
        end
      end
    end
  endfunction

  // ==========================================================================
  // Front model
  // ==========================================================================
  // The front is a two-place pipeline like the delay engine's. F0 takes the
  // beat ahead on every advance and on every cycle that F0 is empty, and the
  // beat ahead is decided a cycle before it can enter F0, because the delay
  // buffer registers its readiness from the terms of the next cycle.
  typedef struct {
    bit                                     valid;
    line_t                                  line;
    int                                     beat;
    marker_t                                marker;
    bit                                     tap;
    ptr_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] ptr;
    logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] active;
  } slot_t;

  slot_t                                   front_slot;
  slot_t                                   ahead_slot;
  slot_t                                   last_slot;
  line_t                                   current;
  int                                      beat_index;
  int                                      present_cycle;
  int                                      next_delay;
  bit                                      start_advanced;
  int                                      apod_stall_percent;
  int                                      lines_done;
  int                                      switch_worst;
  int                                      switch_cost;
  int                                      stall_cycles;
  int                                      empty_cycles;
  int                                      preload_worst;
  int                                      preload_lines;
  int                                      mode_worst         [2];
  bit                                      next_preloaded;
  ptr_t  [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] head_start;

  // Generator of the beats ahead
  line_t                                   source_line;
  bit                                      source_valid;
  int                                      source_beat;
  int                                      source_idle;
  ptr_t  [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] source_ptr;
  logic  [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] source_active;

  initial begin
    front_valid        = 1'b0;
    front_marker       = '0;
    line_ts            = '0;
    line_gaps          = '0;
    line_tap           = 1'b0;
    tap_channels       = '0;
    ptr                = '0;
    active             = '0;
    next_valid         = 1'b0;
    next_ts            = '0;
    next_ptr           = '0;
    apod_ready         = 1'b1;
    last_slot.valid     = 1'b0;
    last_slot.beat      = 0;
    last_slot.marker    = '0;
    last_slot.tap       = 1'b0;
    last_slot.ptr       = '0;
    last_slot.active    = '0;
    last_slot.line.ts   = '0;
    last_slot.line.gaps = '0;
    last_slot.line.taps = '0;
    front_slot          = last_slot;
    ahead_slot          = last_slot;
    source_valid       = 1'b0;
    source_idle        = 0;
    source_ptr         = '0;
    source_active      = '0;
    next_delay         = 0;
    start_advanced     = 1'b0;
    apod_stall_percent = 0;
    lines_done         = 0;
    switch_worst       = 0;
    switch_cost        = 0;
    stall_cycles       = 0;
    empty_cycles       = 0;
    preload_worst      = 0;
    preload_lines      = 0;
    drive_front();
  end

  function automatic void new_active(input line_t line);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        source_active[c][b] = ($urandom_range(99) < 70);
        if ((c == line.far_channel) || (c == line.low_channel)) begin
          source_active[c][b] = 1'b0;
        end
        if ((c == line.drift_channel) && (b == line.drift_beam)) begin
          source_active[c][b] = line.drift_needed;
        end
        if (line.high_pairs && (line.kind == KIND_BEAM) && (b == high_beam_of(line, c))) begin
          source_active[c][b] = line.high_needed;
        end
      end
    end
  endfunction

  // Pointers move by 0 or 1; pairs stay inside the window except the drift pair
  function automatic void step_pointers();
    ptr_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] next;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ptr_t low;
      low = source_ptr[c][0];
      for (int b = 1; b < NUM_BEAMS; b++) begin
        if (source_ptr[c][b] < low) low = source_ptr[c][b];
      end
      for (int b = 0; b < NUM_BEAMS; b++) begin
        bit move;
        if (source_line.kind == KIND_TAP) begin
          move = 1'b1;
        end else if ((c == source_line.drift_channel) && (b == source_line.drift_beam)
                     && ((source_beat < source_line.length / 2)
                         || (c == source_line.low_channel))) begin
          move = (int'(source_ptr[c][b]) - int'(low) < 24);
        end else begin
          move = ($urandom_range(99) < source_line.rate)
              && (int'(source_ptr[c][b]) + 1 - int'(low) <= 15);
        end
        next[c][b] = source_ptr[c][b] + ptr_t'(move);
      end
    end
    source_ptr = next;
  endfunction

  // Next place of the stream: a beat, or an empty place that keeps the fields
  // of the place before it, as the delay engine's stages do
  function automatic slot_t next_slot();
    slot_t slot;
    slot        = last_slot;
    slot.valid  = 1'b0;
    slot.active = '0;
    if (source_valid) begin
      source_beat++;
      if (source_beat == source_line.length) begin
        source_valid = 1'b0;
        source_idle  = source_line.idle;
      end else begin
        step_pointers();
        if (source_beat % WINDOW_SAMPLES == 0) new_active(source_line);
      end
    end
    if (!source_valid) begin
      if (source_idle > 0) begin
        source_idle--;
      end else if (line_queue.size() != 0) begin
        trigger_head();
        source_line  = line_queue.pop_front();
        source_valid = 1'b1;
        source_beat  = 0;
        start_pointers(source_line, source_ptr);
        new_active(source_line);
        if (source_line.kind == KIND_TOKEN) source_line.length = 1;
      end
    end
    if (source_valid) begin
      slot.valid        = 1'b1;
      slot.line         = source_line;
      slot.beat         = source_beat;
      slot.marker.start = (source_beat == 0);
      slot.marker.last  = (source_beat == source_line.length - 1);
      slot.marker.token = (source_line.kind == KIND_TOKEN);
      slot.marker.tag   = source_line.tag;
      slot.tap          = (source_line.kind == KIND_TAP)
                       || ((source_line.kind == KIND_TOKEN) && source_line.seed[0]);
      slot.ptr          = source_ptr;
      slot.active       = source_active;
    end
    last_slot = slot;
    return slot;
  endfunction

  function automatic void drive_front();
    front_valid        = front_slot.valid;
    front_marker       = front_slot.marker;
    line_ts            = front_slot.line.ts;
    line_gaps          = front_slot.line.gaps;
    line_tap           = front_slot.tap;
    tap_channels       = front_slot.line.taps;
    ptr                = front_slot.ptr;
    active             = front_slot.active;
    ahead_token        = ahead_slot.marker.token;
    ahead_ts           = ahead_slot.line.ts;
    ahead_tap          = ahead_slot.tap;
    ahead_tap_channels = ahead_slot.line.taps;
    ptr_ahead          = ahead_slot.ptr;
    active_ahead[1]    = ahead_slot.active;
    active_ahead[0]    = front_slot.valid ? front_slot.active : ahead_slot.active;
  endfunction

  // Reset of the delay engine: both places empty, the generator stopped
  function automatic void clear_front();
    front_slot.valid = 1'b0;
    ahead_slot.valid = 1'b0;
    last_slot.valid  = 1'b0;
    source_valid     = 1'b0;
    source_idle      = 0;
    next_valid       = 1'b0;
    drive_front();
  endfunction

  function automatic bit front_busy();
    return (line_queue.size() != 0) || source_valid || front_slot.valid || ahead_slot.valid;
  endfunction

  // Next-line port as the delay engine shows it after its own setup time
  task automatic drive_next();
    bit show;
    line_t head;
    show = 1'b0;
    if (front_slot.valid && !start_advanced && (current.kind != KIND_TOKEN)) begin
      head = current;
      show = (current.next_mode == NEXT_EARLY)
          || ((current.next_mode == NEXT_LATE) && (cycle - present_cycle >= 3));
    end else if (next_delay == 0) begin
      if (ahead_slot.valid && ahead_slot.marker.start) begin
        head = ahead_slot.line;
        show = (head.kind != KIND_TOKEN) && (head.next_mode == NEXT_EARLY);
      end else if (line_queue.size() != 0) begin
        trigger_head();
        head = line_queue[0];
        show = (head.kind != KIND_TOKEN) && (head.next_mode == NEXT_EARLY);
      end
    end
    if (show) begin
      start_pointers(head, head_start);
      next_valid = 1'b1;
      next_ts    = head.ts;
      next_ptr   = head_start;
    end else begin
      next_valid = 1'b0;
      next_ts    = timestamp_t'($urandom);
      next_ptr   = '0;
    end
  endtask

  bit advanced_r;
  bit enabled_r;

  always @(posedge clk) begin
    advanced_r <= advance;
    enabled_r  <= advance || !front_valid;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (next_delay > 0) next_delay--;
      if (advanced_r && front_slot.marker.start) begin
        start_advanced = 1'b1;
        next_delay     = 20 + $urandom_range(60);
      end
      if (advanced_r && front_slot.marker.last) lines_done++;

      // Both places move on an advance and while F0 is empty
      if (enabled_r) begin
        front_slot = ahead_slot;
        ahead_slot = next_slot();
        if (front_slot.valid && front_slot.marker.start) begin
          current             = front_slot.line;
          start_advanced      = 1'b0;
          present_cycle       = cycle;
          switch_cost         = 0;
          current.idle_before = empty_cycles;
          empty_cycles        = 0;
        end
      end
      beat_index = front_slot.beat;
      if (!front_slot.valid) empty_cycles++;
      drive_front();
      apod_ready = ($urandom_range(99) >= apod_stall_percent);
      drive_next();
    end
  end

  // ==========================================================================
  // Expected outputs and events
  // ==========================================================================
  typedef struct {
    line_tag_t   tag;
    drop_cause_e cause;
    int          count;
    int          due;
    bit          check_count;
  } event_t;

  event_t       event_queue      [               $];
  drop_cause_e  line_cause;
  int           line_count;
  bit           line_ambiguous;

  bit           expect_valid;
  bit           expect_tap_valid;
  bit           expect_check;
  marker_t      expect_marker;
  ring_sample_t expect_sample    [    NUM_CHANNELS] [NUM_BEAMS];
  bit           expect_known     [    NUM_CHANNELS] [NUM_BEAMS];
  ring_sample_t expect_tap       [NUM_TAP_CHANNELS];
  int           checked_pairs;
  int           window_drops;
  int           overrun_drops;
  int           adc_drops;
  int           tap_beats;
  int           resets;
  timestamp_t   reset_floor;
  int           high_reads;
  int           high_bottom;
  int           high_top;
  int           high_lines       [2];

  initial begin
    line_cause       = DROP_NONE;
    line_count       = 0;
    line_ambiguous   = 1'b0;
    expect_valid     = 1'b0;
    expect_tap_valid = 1'b0;
    checked_pairs    = 0;
    window_drops     = 0;
    overrun_drops    = 0;
    adc_drops        = 0;
    tap_beats        = 0;
    resets           = 0;
    reset_floor      = '0;
    high_reads       = 0;
    high_bottom      = 2 ** PTR_W;
    high_top         = 0;
    high_lines       = '{default: 0};
  end

  // The load state and flags of the entry that each pair reads are taken from
  // inside the buffer, because a clamped pair does not hold the front and the
  // testbench cannot tell when that entry is loaded.
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] entry_loaded;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] entry_lost;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] entry_overrange;
  int                                     clamp_lost      [2];
  int                                     clamp_overrange [2];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_probe
    for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
      assign entry_loaded[c][b] = u_dut.g_channel[c].u_chan.g_beam[b].view_index
                               < u_dut.g_channel[c].u_chan.fill_r;
      assign entry_lost[c][b] =
          u_dut.g_channel[c].u_chan.buffer_r[u_dut.g_channel[c].u_chan.g_beam[b].view_index].lost;
      assign entry_overrange[c][b] = u_dut.g_channel[c].u_chan.buffer_r[
          u_dut.g_channel[c].u_chan.g_beam[b].view_index].sample.overrange;
    end
  end

  initial begin
    clamp_lost      = '{default: 0};
    clamp_overrange = '{default: 0};
  end

  function automatic bit needed(int c, int b);
    if (current.kind == KIND_TAP) begin
      if (b != 0) return 1'b0;
      for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
        if (int'(current.taps[t]) == c) return 1'b1;
      end
      return 1'b0;
    end
    return active[c][b];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_valid     <= 1'b0;
      expect_tap_valid <= 1'b0;
    end else begin
      // F1 comparison of the beat accepted on the previous edge
      if (out_valid !== expect_valid || tap_valid !== expect_tap_valid) begin
        fail($sformatf(
             "valid %b/%b, expected %b/%b", out_valid, tap_valid, expect_valid, expect_tap_valid));
      end
      if (expect_valid || expect_tap_valid) begin
        if (out_marker !== expect_marker || tap_marker !== expect_marker) begin
          fail("marker mismatch");
        end
      end
      if (expect_valid && expect_check) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          for (int b = 0; b < NUM_BEAMS; b++) begin
            if (expect_known[c][b]) begin
              checked_pairs++;
              if (out_sample[c][b] !== expect_sample[c][b]) begin
                fail($sformatf(
                     "tag %0d channel %0d beam %0d sample %h, expected %h",
                     expect_marker.tag,
                     c,
                     b,
                     out_sample[c][b],
                     expect_sample[c][b]
                     ));
              end
            end
          end
        end
      end
      if (expect_tap_valid && expect_check) begin
        for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
          checked_pairs++;
          if (tap_samples[t] !== expect_tap[t]) begin
            fail($sformatf("tap %0d sample %h, expected %h", t, tap_samples[t], expect_tap[t]));
          end
        end
      end

      // Model of the beat being accepted now
      expect_valid     <= 1'b0;
      expect_tap_valid <= 1'b0;
      if (front_valid && front_marker.token && !ready) begin
        fail("token beat not ready");
      end
      if (advance) begin
        model_beat();
      end else if (front_valid && !ready) begin
        check_stall();
      end
    end
  end

  function automatic bit before_reset(timestamp_t index);
    return int'(index - reset_floor) < 0;
  endfunction

  task automatic model_beat();
    bit          is_token;
    bit          overrun_beat;
    bit          window_beat;
    drop_cause_e cause;

    is_token = front_marker.token;
    expect_marker    <= front_marker;
    expect_valid     <= is_token || !line_tap;
    expect_tap_valid <= !is_token && line_tap;
    expect_check     <= !is_token && !current.expect_overrun;
    if (is_token) begin
      expect_check <= 1'b0;
    end
    if (is_token) begin
      return;
    end
    if (front_marker.start) begin
      line_cause     = DROP_NONE;
      line_count     = 0;
      line_ambiguous = 1'b0;
      if (switch_cost > switch_worst) switch_worst = switch_cost;
      if (next_preloaded && (switch_cost > mode_worst[0])) mode_worst[0] = switch_cost;
      if (!next_preloaded && (switch_cost > mode_worst[1])) mode_worst[1] = switch_cost;
      next_preloaded = 1'b0;
      if ((current.idle_before >= WINDOW_SAMPLES) && (current.next_mode == NEXT_EARLY)
          && (present_cycle - current.trigger_cycle >= WINDOW_SAMPLES)) begin
        preload_lines++;
        if (switch_cost > preload_worst) preload_worst = switch_cost;
      end
    end

    overrun_beat = 1'b0;
    window_beat  = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ptr_t low;
      low = ptr[c][0];
      for (int b = 1; b < NUM_BEAMS; b++) begin
        if (ptr[c][b] < low) low = ptr[c][b];
      end
      for (int b = 0; b < NUM_BEAMS; b++) begin
        int           index;
        timestamp_t   sample_index;
        ring_sample_t sample;
        bit           need;
        bit           clamped;
        bit           known;
        int           lag;
        index   = int'(ptr[c][b]) - int'(low);
        need    = needed(c, b);
        clamped = (index > WINDOW_SAMPLES - 1);
        if (index >= HIGH_FROM) begin
          high_reads++;
          if (index < high_bottom) high_bottom = index;
          if (index > high_top) high_top = index;
        end
        if (clamped) begin
          if (need) window_beat = 1'b1;
          index = WINDOW_SAMPLES - 1;
        end
        sample_index = line_ts + timestamp_t'(low) + timestamp_t'(index);
        sample       = sample_of(c, sample_index);
        lag          = int'(adc_count - sample_index);
        expect_sample[c][b] <= sample;
        known = need && !clamped;
        if (settled(
                sample_index, SETTLE
            ) && !before_reset(
                sample_index
            ) && (cycle - present_cycle >= SETTLE) && (lag <= RING_DEPTH - SAFE_MARGIN)) begin
          known = 1'b1;
        end
        expect_known[c][b] <= known;

        // A clamped pair does not hold the front
        if (need && !clamped && (sample_index >= adc_count)) begin
          fail($sformatf(
               "tag %0d channel %0d beam %0d advanced before sample %0d arrived",
               current.tag,
               c,
               b,
               sample_index
               ));
        end

        // Clamped reads of flagged entries, before and after the load
        if (need && clamped) begin
          if (entry_lost[c][b]) clamp_lost[entry_loaded[c][b]]++;
          if (entry_overrange[c][b]) clamp_overrange[entry_loaded[c][b]]++;
        end

        // A clamped pair reports no flag of its own sample
        if (need && !clamped) begin
          if (current.expect_overrun && front_marker.start
              && ((lag > RING_DEPTH + LOST_MARGIN) || before_reset(
                  sample_index
              ))) begin
            overrun_beat = 1'b1;
          end
          if (!current.expect_overrun && ((lag > RING_DEPTH - SAFE_MARGIN) || before_reset(
                  sample_index
              ))) begin
            line_ambiguous = 1'b1;
          end
          if (sample.overrange) line_count++;
        end
      end
    end
    if (current.kind == KIND_TAP) begin
      tap_beats++;
      for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
        expect_tap[t] <=
            sample_of(int'(current.taps[t]), line_ts + timestamp_t'(ptr[current.taps[t]][0]));
      end
    end

    if (overrun_beat) begin
      cause = DROP_OVERRUN;
    end else if (window_beat) begin
      cause = DROP_WINDOW;
    end else if (front_marker.last && (line_gaps != gap_count)) begin
      cause = DROP_ADC;
    end else begin
      cause = DROP_NONE;
    end
    if (line_cause == DROP_NONE) line_cause = cause;

    if (front_marker.last) begin
      event_t expected;
      next_preloaded = next_valid;
      if (line_ambiguous) begin
        fail($sformatf("tag %0d: front lagged the ring too far for a clean check", current.tag));
      end
      if (current.expect_overrun && (line_cause != DROP_OVERRUN)) begin
        fail($sformatf("tag %0d: overrun line was not late enough", current.tag));
      end
      if (current.high_pairs) begin
        high_lines[current.high_needed]++;
        if (line_cause != (current.high_needed ? DROP_WINDOW : DROP_NONE)) begin
          fail($sformatf("tag %0d: line with high pairs modelled as %s", current.tag,
                         line_cause.name()));
        end
      end
      case (line_cause)
        DROP_WINDOW:  window_drops++;
        DROP_OVERRUN: overrun_drops++;
        DROP_ADC:     adc_drops++;
        default:      ;
      endcase
      expected.tag         = current.tag;
      expected.cause       = line_cause;
      expected.count       = line_count;
      expected.due         = cycle + EVENT_DELAY;
      expected.check_count = !current.expect_overrun;
      if ((line_cause != DROP_NONE) || (line_count != 0)) begin
        event_queue.push_back(expected);
      end
    end
  endtask

  // A hold is allowed only while a needed sample is missing or the window loads
  task automatic check_stall();
    bit missing;
    if (front_marker.start) switch_cost++;
    stall_cycles++;
    if (cycle - present_cycle < SETTLE) return;
    missing = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ptr_t low;
      low = ptr[c][0];
      for (int b = 1; b < NUM_BEAMS; b++) begin
        if (ptr[c][b] < low) low = ptr[c][b];
      end
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (needed(c, b) && (int'(ptr[c][b]) - int'(low) <= WINDOW_SAMPLES)) begin
          if (!settled(line_ts + timestamp_t'(ptr[c][b]), SETTLE)) missing = 1'b1;
        end
      end
    end
    if (!missing) begin
      fail($sformatf(
           "tag %0d beat %0d held with every needed sample in the ring", current.tag, beat_index));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && line_event.valid) begin
      if (event_queue.size() == 0) begin
        fail($sformatf(
             "unexpected event tag %0d cause %s count %0d",
             line_event.tag,
             line_event.cause.name(),
             line_event.overrange_count
             ));
      end else begin
        event_t expected;
        int     count;
        bit     count_bad;
        expected  = event_queue.pop_front();
        count     = (expected.count > 65535) ? 65535 : expected.count;
        count_bad = (int'(line_event.overrange_count) != count)
                 || (line_event.flags.overrange !== (line_event.overrange_count != 0));
        if (cycle != expected.due) begin
          fail($sformatf("event tag %0d at cycle %0d, expected at %0d", line_event.tag, cycle,
                         expected.due));
        end
        if (line_event.tag !== expected.tag || line_event.cause !== expected.cause
            || (expected.check_count && count_bad)) begin
          fail($sformatf(
               "event tag %0d cause %s count %0d, expected tag %0d cause %s count %0d",
               line_event.tag,
               line_event.cause.name(),
               line_event.overrange_count,
               expected.tag,
               expected.cause.name(),
               count
               ));
        end
      end
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic wait_idle();
    int guard;
    guard = 0;
    while (front_busy()) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) begin
        $fatal(1, "FAIL tb_dbuf front never drained");
      end
    end
    repeat (12) @(posedge clk);
  endtask

  task automatic run_base();
    line_t line;
    for (int n = 0; n < 12; n++) begin
      line = new_line(KIND_BEAM);
      line.ts_offset = $urandom_range(40);
      line_queue.push_back(line);
    end
    wait_idle();
  endtask

  task automatic run_ready();
    line_t line;
    apod_stall_percent = 20;
    for (int n = 0; n < 8; n++) begin
      line             = new_line(KIND_BEAM);
      line.rate        = 90 + $urandom_range(10);
      line.far_channel = $urandom_range(NUM_CHANNELS - 1);
      line.next_mode   = n % 3;
      line_queue.push_back(line);
      wait_idle();
    end
    apod_stall_percent = 0;
  endtask

  task automatic run_window();
    line_t line;
    for (int n = 0; n < 6; n++) begin
      line               = new_line(KIND_BEAM);
      line.drift_channel = $urandom_range(NUM_CHANNELS - 1);
      line.drift_beam    = $urandom_range(NUM_BEAMS - 1);
      line.drift_needed  = n[0];
      line.rate          = 50;
      line_queue.push_back(line);
    end
    wait_idle();
  endtask

  task automatic run_overrun();
    line_t line;
    repeat (3000) @(posedge clk);
    line                = new_line(KIND_BEAM);
    line.ts_offset      = -2900;
    line.expect_overrun = 1'b1;
    line.next_mode      = NEXT_NONE;
    line_queue.push_back(line);
    wait_idle();
    line = new_line(KIND_BEAM);
    line_queue.push_back(line);
    wait_idle();
  endtask

  // A line whose needed pair lies above its window from the first beat on,
  // right behind a line that left lost or overrange flags in the window
  function automatic line_t clamp_line();
    line_t line;
    line               = new_line(KIND_BEAM);
    line.length        = 64;
    line.spread        = 2;
    line.rate          = 50;
    line.drift_channel = $urandom_range(NUM_CHANNELS - 1);
    line.drift_beam    = $urandom_range(NUM_BEAMS - 1);
    line.drift_needed  = 1'b1;
    line.drift_start   = 20;
    return line;
  endfunction

  task automatic run_clamp();
    line_t line;
    repeat (3000) @(posedge clk);
    for (int n = 0; n < 4; n++) begin
      while (int'(adc_count - flag_to) < 1000) @(posedge clk);

      // Lost flags of an overrun line
      line                = new_line(KIND_BEAM);
      line.ts_offset      = -2900;
      line.length         = 64;
      line.idle           = 0;
      line.expect_overrun = 1'b1;
      line_queue.push_back(line);
      line           = clamp_line();
      line.ts_offset = -300;
      line_queue.push_back(line);
      wait_idle();

      // Overrange flags of a complete line, with the next line's samples older
      // than the flagged range
      flag_from = adc_count;
      flag_to   = adc_count + 800;
      line      = new_line(KIND_BEAM);
      line.idle = 0;
      line_queue.push_back(line);
      line               = clamp_line();
      line.ts            = flag_from - 1000;
      line.ts_set        = 1'b1;
      line.trigger_cycle = cycle;
      line_queue.push_back(line);
      wait_idle();
    end
  endtask

  // A clamped pair whose entry holds a lost sample, then one whose entry holds
  // an overrange sample. Each pair of lines runs once straight behind the line
  // before it, so the first beats read the entry before it is loaded, and once
  // after an idle front, so every beat reads it loaded.
  task automatic run_clamp_flags();
    line_t line;
    clamp_lost      = '{default: 0};
    clamp_overrange = '{default: 0};
    for (int n = 0; n < 4; n++) begin
      while (int'(adc_count - flag_to) < 3000) @(posedge clk);

      // Lost samples: the clamped channel lies far behind the other channels
      line                = new_line(KIND_BEAM);
      line.ts_offset      = -2900;
      line.length         = 64;
      line.idle           = n[0] ? 2 * SETTLE : 0;
      line.expect_overrun = 1'b1;
      line_queue.push_back(line);
      line             = clamp_line();
      line.start       = 600;
      line.low_channel = line.drift_channel;
      line.low_depth   = 550;
      line.ts_offset   = -2300;
      line_queue.push_back(line);
      wait_idle();
      if (line_cause != DROP_WINDOW) begin
        fail($sformatf("tag %0d: clamp line modelled as %s", line.tag, line_cause.name()));
      end

      // Overrange samples: both lines read inside the flagged range
      flag_from = adc_count + 50;
      flag_to   = flag_from + 1500;
      while (int'(adc_count - flag_to) < 100) @(posedge clk);
      line               = new_line(KIND_BEAM);
      line.length        = 64;
      line.idle          = n[0] ? 2 * SETTLE : 0;
      line.ts            = flag_from + 200 - timestamp_t'(line.start);
      line.ts_set        = 1'b1;
      line.trigger_cycle = cycle;
      line_queue.push_back(line);
      line               = clamp_line();
      line.ts            = flag_from + 600 - timestamp_t'(line.start);
      line.ts_set        = 1'b1;
      line.trigger_cycle = cycle;
      line_queue.push_back(line);
      wait_idle();
      if (line_cause != DROP_WINDOW) begin
        fail($sformatf("tag %0d: clamp line modelled as %s", line.tag, line_cause.name()));
      end
    end

    $display("CLAMP lost reads %0d unloaded %0d loaded, overrange reads %0d unloaded %0d loaded",
             clamp_lost[0], clamp_lost[1], clamp_overrange[0], clamp_overrange[1]);
    if ((clamp_lost[0] == 0) || (clamp_lost[1] == 0) || (clamp_overrange[0] == 0)
        || (clamp_overrange[1] == 0)) begin
      fail("a clamped read of a flagged entry was never reached");
    end
  endtask

  // Every channel has one pair from half the pointer range up to its top above
  // the base. Needed, it drops the line with WINDOW, otherwise the line is kept.
  // The bases come from the preload and from the start beat.
  task automatic run_high_pair();
    line_t line;
    high_reads  = 0;
    high_bottom = 2 ** PTR_W;
    high_top    = 0;
    high_lines  = '{default: 0};
    for (int n = 0; n < 6; n++) begin
      line             = new_line(KIND_BEAM);
      line.length      = 64;
      line.start       = (n < 2) ? 0 : line.start;
      line.spread      = 8;
      line.high_pairs  = 1'b1;
      line.high_needed = !n[0];
      line.next_mode   = (n / 2) % 3;
      line_queue.push_back(line);
    end
    wait_idle();
    $display("HIGH reads %0d, distances %0d to %0d, lines %0d needed %0d not needed", high_reads,
             high_bottom, high_top, high_lines[1], high_lines[0]);
    if ((high_bottom != HIGH_FROM) || (high_top < HIGH_FROM + HIGH_SPAN) || (high_lines[0] == 0)
        || (high_lines[1] == 0)) begin
      fail("the high pairs were not reached");
    end
  endtask

  task automatic run_adc();
    line_t line;
    for (int n = 0; n < 6; n++) begin
      line = new_line(KIND_BEAM);
      line.length = 200;
      if (n >= 4) begin
        line.drift_channel = $urandom_range(NUM_CHANNELS - 1);
        line.drift_beam    = $urandom_range(NUM_BEAMS - 1);
        line.drift_needed  = 1'b1;
        line.rate          = 50;
      end
      line_queue.push_back(line);
      adc_gap_percent = n[0] ? 0 : 2;
      wait_idle();
      adc_gap_percent = 0;
    end
  endtask

  task automatic run_switch();
    line_t line;
    int    worst_before;
    repeat (1000) @(posedge clk);
    worst_before = switch_worst;
    switch_worst = 0;
    preload_worst = 0;
    mode_worst    = '{default: 0};
    for (int n = 0; n < 18; n++) begin
      line = new_line(KIND_BEAM);
      line.ts_offset = -600;
      line.length = 150;
      line.start = 30;
      line.idle = n[0] ? WINDOW_SAMPLES : 0;
      line.rate = 100;
      line.next_mode = (n / 2) % 3;
      line_queue.push_back(line);
    end
    wait_idle();
    $display("SWITCH worst %0d cycles, %0d after an idle front", switch_worst, preload_worst);
    $display("SWITCH preloaded before the line end %0d, otherwise %0d", mode_worst[0],
             mode_worst[1]);
    if ((mode_worst[0] > SWITCH_PRELOADED) || (mode_worst[1] > SWITCH_UNLOADED)) begin
      fail("line switch slower than specified");
    end
    if (preload_lines == 0) begin
      fail("no line was preloaded behind an idle front");
    end
    if (preload_worst != 0) begin
      fail($sformatf("preloaded line still waited %0d cycles", preload_worst));
    end
    if (switch_worst > SWITCH_LIMIT) begin
      fail($sformatf("line switch took %0d cycles", switch_worst));
    end
    if (switch_worst < worst_before) switch_worst = worst_before;
  endtask

  // Tap lines keep a constant lag, just inside and just outside the ring
  task automatic run_edge();
    line_t line;
    repeat (2200) @(posedge clk);
    for (int n = 0; n < 2; n++) begin
      line = new_line(KIND_TAP);
      line.start = 0;
      line.next_mode = NEXT_NONE;
      line.ts_offset = n[0] ? -(RING_DEPTH + LOST_MARGIN + 12) : -(RING_DEPTH - SAFE_MARGIN - 20);
      line.expect_overrun = n[0];
      line_queue.push_back(line);
      wait_idle();
    end
  endtask

  task automatic run_tap();
    line_t line;
    for (int n = 0; n < 9; n++) begin
      line = new_line((n % 3 == 1) ? KIND_TOKEN : ((n % 3 == 0) ? KIND_TAP : KIND_BEAM));
      line_queue.push_back(line);
    end
    wait_idle();
  endtask

  // Reset in the middle of a line, then a line presented right after reset
  task automatic run_reset();
    line_t line;
    repeat (600) @(posedge clk);
    line = new_line(KIND_BEAM);
    line.length = 250;
    line_queue.push_back(line);
    repeat (150 + $urandom_range(60)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    line_queue.delete();
    event_queue.delete();
    clear_front();
    repeat (3) @(negedge clk);
    // Samples from before the reset are gone, so the first line is an overrun
    for (int n = 0; n < 3; n++) begin
      line                = new_line((n == 1) ? KIND_TAP : KIND_BEAM);
      line.ts_offset      = (n == 0) ? -300 : 0;
      line.expect_overrun = (n == 0);
      line.next_mode      = NEXT_NONE;
      line_queue.push_back(line);
    end
    reset_floor = adc_count & ~timestamp_t'(RING_WORD_SAMPLES - 1);
    rst_n = 1'b1;
    resets++;
    wait_idle();
  endtask

  string scenario;

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "all";

    if (scenario == "all" || scenario == "base") run_base();
    if (scenario == "all" || scenario == "ready") run_ready();
    if (scenario == "all" || scenario == "window") run_window();
    if (scenario == "all" || scenario == "overrun") run_overrun();
    if (scenario == "all" || scenario == "adc") run_adc();
    if (scenario == "all" || scenario == "switch") run_switch();
    if (scenario == "all" || scenario == "tap") run_tap();
    if (scenario == "all" || scenario == "edge") run_edge();
    if (scenario == "all" || scenario == "reset") run_reset();
    if (scenario == "all" || scenario == "clamp") run_clamp();
    if (scenario == "all" || scenario == "clamp_flags") run_clamp_flags();
    if (scenario == "all" || scenario == "high_pair") run_high_pair();

    repeat (20) @(posedge clk);
    if (event_queue.size() != 0) begin
      fail($sformatf("%0d expected events never arrived", event_queue.size()));
    end
    $display("LINES %0d pairs checked %0d window %0d overrun %0d adc %0d tap beats %0d holds %0d",
             lines_done, checked_pairs, window_drops, overrun_drops, adc_drops, tap_beats,
             stall_cycles);
    $display("RESETS %0d", resets);
    if (checked_pairs == 0 || lines_done == 0) begin
      fail("nothing was checked");
    end
    if ((scenario == "all") && (window_drops == 0 || overrun_drops == 0 || adc_drops == 0
                                || tap_beats == 0)) begin
      fail("a drop kind was never exercised");
    end
    if (errors != 0) begin
      $display("FAIL tb_dbuf %0d errors", errors);
      $fatal(1, "FAIL tb_dbuf");
    end
    $display("PASS tb_dbuf");
    $finish;
  end

endmodule
/*verilator coverage_on*/
