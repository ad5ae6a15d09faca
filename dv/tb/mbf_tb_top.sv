// ============================================================================
// mbf_tb_top.sv : top-level testbench of the beamformer
// ============================================================================


module mbf_tb_top
  import mbf_pkg::*;
  import mbf_tb_pkg::*;
#(
    parameter bit HAS_COMPOUND = 1'b1,
    parameter bit HAS_TAP      = 1'b1,
    parameter bit HAS_WAVE_TX  = 1'b1
);

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  always @(posedge clk) cycle++;

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  logic                                 adc_valid;
  logic   [NUM_CHANNELS-1:0][ADC_W-1:0] adc_data;
  logic   [NUM_CHANNELS-1:0]            adc_overrange;
  longint                               adc_index;
  logic                                 tx_trigger;
  logic   [   TX_DESC_W-1:0]            tx_desc;

  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic   [  APB_ADDR_W-1:0]            paddr;
  logic   [  APB_DATA_W-1:0]            pwdata;
  logic   [             3:0]            pstrb;
  logic   [             2:0]            pprot;
  logic   [  APB_DATA_W-1:0]            prdata;
  logic                                 pready;
  logic                                 pslverr;

  logic   [    AXI_ID_W-1:0]            awid;
  logic   [  AXI_ADDR_W-1:0]            awaddr;
  logic   [             7:0]            awlen;
  logic   [             2:0]            awsize;
  logic   [             1:0]            awburst;
  logic                                 awlock;
  logic   [             3:0]            awcache;
  logic   [             2:0]            awprot;
  logic   [             3:0]            awqos;
  logic                                 awvalid;
  logic                                 awready;
  logic   [  AXI_DATA_W-1:0]            wdata;
  logic   [  AXI_STRB_W-1:0]            wstrb;
  logic                                 wlast;
  logic                                 wvalid;
  logic                                 wready;
  logic   [    AXI_ID_W-1:0]            bid;
  logic   [             1:0]            bresp;
  logic                                 bvalid;
  logic                                 bready;
  logic                                 irq;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  mbf_top #(
      .HAS_COMPOUND(HAS_COMPOUND),
      .HAS_TAP     (HAS_TAP),
      .HAS_WAVE_TX (HAS_WAVE_TX)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_adc_valid    (adc_valid),
      .i_adc_data     (adc_data),
      .i_adc_overrange(adc_overrange),
      .i_tx_trigger   (tx_trigger),
      .i_tx_desc      (tx_desc),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awlock       (awlock),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_awqos        (awqos),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .i_bid          (bid),
      .i_bresp        (bresp),
      .i_bvalid       (bvalid),
      .o_bready       (bready),
      .o_irq          (irq)
  );

  // --------------------------------------------------------------------------
  // Bus-functional models
  // --------------------------------------------------------------------------
  mbf_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  mbf_axi_slave_mem u_axi (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awlock (awlock),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_awqos  (awqos),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready)
  );

  mbf_adc_model u_adc (
      .i_clk         (clk),
      .o_valid       (adc_valid),
      .o_data        (adc_data),
      .o_overrange   (adc_overrange),
      .o_sample_index(adc_index)
  );

  mbf_tx_model u_tx (
      .i_clk      (clk),
      .i_adc_valid(adc_valid),
      .i_adc_index(adc_index),
      .o_trigger  (tx_trigger),
      .o_desc     (tx_desc)
  );

  mbf_scoreboard u_scoreboard ();

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  // Progress is any APB transfer, AXI beat, response or trigger. Long
  // acquisitions without bus traffic stay well inside the default limit.
  string           test_name = "";
  longint unsigned watchdog_limit = 200000;
  longint unsigned last_progress = 0;
  int unsigned     seen_apb = 0;
  int unsigned     seen_beats = 0;
  int unsigned     seen_triggers = 0;

  always @(posedge clk) begin
    if (u_apb.transfer_count != seen_apb || u_axi.beat_count != seen_beats ||
        u_tx.fired.size() != seen_triggers || (bvalid && bready)) begin
      seen_apb = u_apb.transfer_count;
      seen_beats = u_axi.beat_count;
      seen_triggers = u_tx.fired.size();
      last_progress = cycle;
    end
    if (cycle - last_progress > watchdog_limit) begin
      report_fail($sformatf("watchdog: no progress for %0d cycles", watchdog_limit));
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Scene and ring settings
  // --------------------------------------------------------------------------
  real                          sound_speed = 1540.0;
  real                          frequency = 7.5e6;
  real                          pitch = 0.3e-3;
  real                          probe_radius = 0.0;
  int                           aperture_start = APERTURE_START;
  logic        [AXI_ADDR_W-1:0] ring_base = 32'h1000_0000;
  int unsigned                  slot_stride = 32'h8000;
  int unsigned                  slot_count = 16;
  logic        [AXI_ADDR_W-1:0] desc_base = 32'h0800_0000;
  int                           shadow_bank = 1 - RESET_ACTIVE_BANK;

  walk_model_c                  walk = new();
  line_entry_t                  entries                             [LINE_ENTRIES];
  int                           log_start = 0;
  int                           log_scanned = 0;
  int                           finals_seen = 0;
  logic        [          31:0] events_ignored = '0;

  // Element position and normal, centred linear array, or a convex arc when
  // probe_radius is set
  function automatic real element_angle(int element);
    if (probe_radius <= 0.0) return 0.0;
    return (real'(element) - real'(NUM_ELEMENTS - 1) / 2.0) * pitch / probe_radius;
  endfunction

  function automatic real element_x(int element);
    if (probe_radius > 0.0) return probe_radius * $sin(element_angle(element));
    return (real'(element) - real'(NUM_ELEMENTS - 1) / 2.0) * pitch;
  endfunction

  function automatic real element_z(int element);
    if (probe_radius > 0.0) return probe_radius * ($cos(element_angle(element)) - 1.0);
    return 0.0;
  endfunction

  // Element on each lane, with the identity lane map
  function automatic int lane_element(int lane);
    return aperture_start + ((lane - aperture_start) % NUM_CHANNELS + NUM_CHANNELS) % NUM_CHANNELS;
  endfunction

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Returns at the last edge of the block's reset, which comes one edge after
  // the port is first sampled high
  task automatic apply_reset(int cycles = 8);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Register and table programming
  // --------------------------------------------------------------------------
  // Every table word written, for read-back after a reset
  logic [31:0] table_written[logic [APB_ADDR_W-1:0]];

  task automatic write_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    u_apb.apb_write(addr, data, 1'b0);
    if (addr >= LINE_TABLE_BASE) table_written[addr] = data;
  endtask

  task automatic read_reg(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    u_apb.apb_read(addr, data, 1'b0);
  endtask

  task automatic set_enable(bit enable);
    write_reg(REG_CTRL, 32'(enable) << CTRL_ENABLE_BIT);
  endtask

  task automatic program_static();
    for (int word = 0; word < NUM_CHANNELS / LANE_MAP_PER_WORD; word++) begin
      logic [31:0] value = '0;
      for (int k = 0; k < LANE_MAP_PER_WORD; k++) begin
        value[k*LANE_MAP_FIELD_W+:LANE_MAP_FIELD_W] =
            LANE_MAP_FIELD_W'(word * LANE_MAP_PER_WORD + k);
      end
      write_reg(REG_LANE_MAP + APB_ADDR_W'(4 * word), value);
    end
    write_reg(REG_DEAD_MASK_LO, '0);
    write_reg(REG_DEAD_MASK_HI, '0);
    write_reg(REG_RING_BASE, ring_base);
    write_reg(REG_SLOT_STRIDE, slot_stride);
    write_reg(REG_SLOT_COUNT, slot_count);
    write_reg(REG_DESC_BASE, desc_base);
    u_scoreboard.configure(ring_base, slot_stride, slot_count, desc_base);
  endtask

  task automatic program_geometry(int bank);
    logic [APB_ADDR_W-1:0] base = GEOM_TABLE_BASE + APB_ADDR_W'(bank) * GEOM_TABLE_BANK_STRIDE;
    write_reg(base, geometry_scale(sound_speed));
    for (int element = 0; element < NUM_ELEMENTS; element++) begin
      logic [APB_ADDR_W-1:0] addr = geom_element_addr(bank, element);
      write_reg(addr, 32'(signed'(metres_to_coord(element_x(element)))));
      write_reg(addr + 4, 32'(signed'(metres_to_coord(element_z(element)))));
      write_reg(addr + 8, {real_to_normal($cos(element_angle(element))),
                           real_to_normal($sin(element_angle(element)))});
      write_reg(addr + 12, 32'h0);
    end
  endtask

  task automatic program_apodization(int bank);
    logic [APB_ADDR_W-1:0] base = APOD_TABLE_BASE + APB_ADDR_W'(bank) * APOD_TABLE_BANK_STRIDE;
    for (int entry = 0; entry < APOD_ENTRIES; entry++) begin
      write_reg(base + APB_ADDR_W'(4 * entry), APOD_FULL_SCALE);
    end
  endtask

  // Short low-pass FIR, flat gain and a fixed demodulation frequency
  task automatic program_filter(int bank);
    logic [APB_ADDR_W-1:0] base = FILT_TABLE_BASE + APB_ADDR_W'(bank) * FILT_TABLE_BANK_STRIDE;
    for (int tap = 0; tap < FIR_TAPS; tap++) begin
      fir_coef_t coefficient = (tap < 8) ? fir_coef_t'(1 << (FIR_COEF_W - 5)) : '0;
      write_reg(base + APB_ADDR_W'(FILT_FIR_OFFSET + 4 * tap), 32'(signed'(coefficient)));
    end
    for (int entry = 0; entry < GAIN_ENTRIES; entry++) begin
      write_reg(base + APB_ADDR_W'(FILT_GAIN_OFFSET + 4 * entry), GAIN_UNITY);
    end
    write_reg(base + APB_ADDR_W'(FILT_GAIN_SHIFT_OFFSET), 32'h0);
    for (int profile = 0; profile < NCO_PROFILES; profile++) begin
      for (int segment = 0; segment < NCO_SEGMENTS; segment++) begin
        logic [APB_ADDR_W-1:0] addr = base + APB_ADDR_W'(FILT_NCO_OFFSET +
            profile * FILT_NCO_PROFILE_STRIDE + segment * FILT_NCO_SEGMENT_STRIDE);
        write_reg(addr, 32'h0);
        write_reg(addr + 4, 32'(nco_freq_word(frequency)));
        write_reg(addr + 8, 32'h0);
      end
    end
  endtask

  task automatic program_line(int bank, int index, line_entry_t entry);
    line_words_t words = encode_line_entry(entry);
    for (int word = 0; word < LINE_WORDS64; word++) begin
      write_reg(line_word_addr(bank, index, 2 * word), words[word][31:0]);
      write_reg(line_word_addr(bank, index, 2 * word + 1), words[word][63:32]);
    end
    entries[index] = entry;
  endtask

  task automatic request_swap(bit at_frame = 1'b0);
    logic [31:0] value = '0;
    for (int t = 0; t < NUM_TABLES; t++) begin
      value[(at_frame?SWAP_AT_FRAME_LSB : SWAP_AT_LINE_LSB)+t] = 1'b1;
    end
    write_reg(REG_SWAP, value);
  endtask

  // Tables go to the shadow bank and become active at the first line
  task automatic program_tables(line_entry_t lines[$], int frame_length);
    u_apb.quiet = 1'b1;
    program_geometry(shadow_bank);
    program_apodization(shadow_bank);
    program_filter(shadow_bank);
    foreach (lines[index]) begin
      program_line(shadow_bank, index, lines[index]);
      walk.set_entry(index, lines[index].valid, lines[index].tx_desc, config_error(lines[index]));
    end
    request_swap();
    write_reg(REG_FRAME_LENGTH, frame_length);
    write_reg(REG_WALK_POS, 0);
    walk.frame_length = frame_length;
    walk.position = 0;
    u_apb.quiet = 1'b0;
  endtask

  function automatic bit config_error(line_entry_t entry);
    int decim = int'(entry.decim_minus_one) + 1;
    bit beam_line = (entry.out_mode == OUT_BEAM);
    if (entry.tx_model == TX_RESERVED || entry.length == 0) return 1'b1;
    if (!HAS_TAP && entry.out_mode == OUT_TAP) return 1'b1;
    if (!HAS_WAVE_TX && entry.tx_model != TX_FOCUSED) return 1'b1;
    if (!HAS_COMPOUND && entry.comp_members_minus_one != 0) return 1'b1;
    if (!beam_line) return 1'b0;
    if (entry.decim_minus_one == 0 && entry.beams_minus_one > 1) return 1'b1;
    if (entry.comp_members_minus_one != 0 && int'(entry.length) > 4096 * decim) return 1'b1;
    if (entry.depth_step < DEPTH_STEP_HALF) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Line entries
  // --------------------------------------------------------------------------
  // Focused line straight down from beam origins spread across the centre
  function automatic line_entry_t focused_entry(tx_desc_t desc, int beams, int length, int decim,
                                                int start_sample, real spacing = 0.0);
    line_entry_t entry = '0;
    entry.valid = 1'b1;
    entry.tx_desc = desc;
    entry.tx_model = TX_FOCUSED;
    entry.beams_minus_one = BEAM_W'(beams - 1);
    entry.aperture_start = ELEMENT_W'(aperture_start);
    entry.start_sample = depth_index_t'(start_sample);
    entry.length = line_len_t'(length);
    entry.depth_step = DEPTH_STEP_HALF;
    entry.decim_minus_one = DECIM_W'(decim - 1);
    entry.f_number = FNUM_W'(1 << FNUM_FRAC);
    entry.accept_cos = '0;
    entry.out_mode = OUT_BEAM;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      real offset = (real'(b) - real'(beams - 1) / 2.0) * spacing;
      entry.beam[b].origin.x = metres_to_coord(offset);
      entry.beam[b].origin.z = '0;
      entry.beam[b].direction.sin_v = real_to_dir(0.0);
      entry.beam[b].direction.cos_v = real_to_dir(1.0);
      entry.beam[b].nco_profile = '0;
    end
    return entry;
  endfunction

  function automatic int entry_samples(line_entry_t entry);
    return (int'(entry.length) + int'(entry.decim_minus_one)) / (int'(entry.decim_minus_one) + 1);
  endfunction

  // --------------------------------------------------------------------------
  // Firings
  // --------------------------------------------------------------------------
  // Decision of the walk model for a trigger. A line whose aperture passes
  // the last element is dropped with CONFIG at its setup, and a line from a
  // trigger inside a valid gap is an ADC drop.
  function automatic trigger_record_t decide_trigger(longint sample, tx_desc_t desc, bit in_gap);
    trigger_record_t record;
    record.sample = sample;
    record.result = walk.trigger(desc);
    record.entry = entries[record.result.index];
    record.force_cause = DROP_NONE;
    record.token_fields = 1'b0;
    if (record.result.accepted && int'(record.entry.aperture_start) > APERTURE_LAST) begin
      record.force_cause = DROP_CONFIG;
      record.token_fields = 1'b1;
    end else if (record.result.accepted && in_gap) begin
      record.force_cause = DROP_ADC;
    end
    return record;
  endfunction

  // Schedules a trigger and records the decision of the walk model
  task automatic fire(longint sample, tx_desc_t desc);
    u_scoreboard.triggers.push_back(decide_trigger(sample, desc, 1'b0));
    u_scoreboard.trigger_samples.push_back(sample);
    u_tx.fire_at(sample, desc);
  endtask

  // Trigger in cycle offset of the valid gap that ends before sample
  task automatic fire_in_gap(longint sample, int offset, tx_desc_t desc);
    u_scoreboard.triggers.push_back(decide_trigger(sample, desc, 1'b1));
    u_scoreboard.trigger_samples.push_back(sample);
    u_tx.fire_in_gap(sample, offset, desc);
  endtask

  // Drop that the design reports below the sequencer for trigger n
  function automatic void force_drop(int n, drop_cause_e cause);
    u_scoreboard.triggers[n].force_cause = cause;
  endfunction

  // Point echo on the beam axis at the given depth, starting at the trigger
  task automatic echo_point(longint sample, real target_x, real depth, real amplitude = 2000.0);
    real lane_x[NUM_CHANNELS];
    real lane_z[NUM_CHANNELS];
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      lane_x[lane] = element_x(lane_element(lane));
      lane_z[lane] = element_z(lane_element(lane));
    end
    u_adc.play_point(sample, lane_x, lane_z, target_x, depth, 0.0, 0.0, sound_speed, frequency,
                     amplitude);
  endtask

  // Output sample index (after decimation) at which a depth appears
  function automatic real depth_to_output(real depth, int start_sample, int decim);
    real round_trip = 2.0 * depth / sample_distance_m(sound_speed);
    return (round_trip - real'(start_sample)) / real'(decim);
  endfunction

  // --------------------------------------------------------------------------
  // Waiting and checking
  // --------------------------------------------------------------------------
  function automatic int count_finals();
    longint desc_end = longint'(desc_base) + longint'(slot_count) * DESC_BYTES;
    for (; log_scanned < u_axi.image.writes.size(); log_scanned++) begin
      axi_write_t write = u_axi.image.writes[log_scanned];
      if (log_scanned < log_start || write.error) continue;
      if (longint'(write.addr) >= longint'(desc_base) && longint'(write.addr) < desc_end) begin
        descriptor_t desc = decode_descriptor(write.data);
        if (desc.state == DESC_COMPLETE || desc.state == DESC_DROPPED) finals_seen++;
      end
    end
    return finals_seen;
  endfunction

  task automatic wait_lines(int count, longint unsigned limit = 400000);
    longint unsigned start = cycle;
    while (count_finals() < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        test_fail($sformatf("%0d of %0d descriptors after %0d cycles", count_finals(), count, limit
                  ));
      end
    end
    while (!u_axi.quiescent()) @(posedge clk);
    repeat (64) @(posedge clk);
  endtask

  // Starts a new check window, for instance after a reset
  function automatic void restart_log();
    log_start   = u_axi.image.writes.size();
    log_scanned = log_start;
    finals_seen = 0;
    u_scoreboard.reset_results();
  endfunction

  // Full check of the window, run by one service process so that the
  // scoreboard's checks are built once rather than at each call
  int check_requests = 0;
  int check_replies = 0;

  task automatic check_scoreboard();
    int ticket;
    check_requests++;
    ticket = check_requests;
    wait (check_replies >= ticket);
  endtask

  always begin
    wait (check_replies != check_requests);
    if (u_scoreboard.check_all(log_start) != 0) test_fail(u_scoreboard.first_failure);
    if (u_apb.mismatch_count != 0) test_fail("unexpected PSLVERR outcome");
    if (u_axi.protocol_errors != 0) test_fail("AXI protocol error");
    check_counters();
    check_replies++;
  end

  // Line and drop counters and sticky events against the expected outcomes
  task automatic check_counters();
    logic [31:0] value;
    logic [31:0] want_events = '0;
    int          complete = 0;
    int          dropped = 0;
    foreach (u_scoreboard.expected[n]) begin
      bit          line_complete = u_scoreboard.expected[n].complete;
      drop_cause_e cause = u_scoreboard.expected[n].cause;

      if (line_complete) begin
        complete++;
        want_events[EVENT_LINE_DONE] = 1'b1;
      end else begin
        dropped++;
        want_events[event_bit(cause)] = 1'b1;
      end
    end
    want_events[EVENT_EARLY_TRIGGER] = u_scoreboard.expect_early();
    read_reg(REG_LINE_COUNT, value);
    if (value != complete) test_fail($sformatf("LINE_COUNT %0d, expected %0d", value, complete));
    read_reg(REG_DROP_COUNT, value);
    if (value != dropped) test_fail($sformatf("DROP_COUNT %0d, expected %0d", value, dropped));
    read_reg(REG_EVENTS, value);
    value[EVENT_SWAP_DONE] = 1'b0;
    value &= ~events_ignored;
    want_events &= ~events_ignored;
    if (value != want_events) begin
      test_fail($sformatf("EVENTS 0x%08h, expected 0x%08h", value, want_events));
    end
  endtask

  task automatic test_pass();
    if (error_count != 0) test_fail($sformatf("%0d checker errors", error_count));
    $display("%0d cycles, %0.1f us simulated", cycle, $realtime / 1000.0);
    $display("PASS %s", test_name);
    $finish;
  endtask

  task automatic test_fail(string reason);
    report_fail(reason);
    $fatal(1, "%s failed", test_name);
  endtask

  // --------------------------------------------------------------------------
  // Beam data checks
  // --------------------------------------------------------------------------
  // Checks that beam energy peaks near the expected output sample and that
  // the rest of the line stays well below the peak.
  task automatic check_echo_peak(int line, int beams, int beam, real expected_sample,
                                 int tolerance = 40);
    int  samples = int'(u_scoreboard.lines[line].desc.sample_count);
    int  peak_sample = -1;
    int  peak = 0;
    real far_sum = 0.0;
    int  far_count = 0;
    for (int s = 0; s < samples; s++) begin
      int i_value, q_value, magnitude;
      u_scoreboard.sample_iq(line, beams, s, beam, i_value, q_value);
      magnitude = ((i_value < 0) ? -i_value : i_value) + ((q_value < 0) ? -q_value : q_value);
      if (magnitude > peak) begin
        peak = magnitude;
        peak_sample = s;
      end
      if (real'(s) < expected_sample - 3.0 * tolerance || real'(s) > expected_sample +
          3.0 * tolerance) begin
        far_sum += real'(magnitude);
        far_count++;
      end
    end
    $display("line %0d beam %0d: peak %0d at sample %0d, expected near %0.1f", line, beam, peak,
             peak_sample, expected_sample);
    if (peak == 0) test_fail($sformatf("line %0d beam %0d is all zero", line, beam));
    if (real'(peak_sample) < expected_sample - tolerance ||
        real'(peak_sample) > expected_sample + tolerance) begin
      test_fail(
          $sformatf(
          "line %0d beam %0d peaks at %0d, echo at %0.1f", line, beam, peak_sample, expected_sample
          ));
    end
    if (far_count > 0 && far_sum / real'(far_count) * 8.0 > real'(peak)) begin
      test_fail($sformatf(
                "line %0d beam %0d: mean level %0.1f away from the echo, peak %0d",
                line,
                beam,
                far_sum / real'(far_count),
                peak
                ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset-time checks
  // --------------------------------------------------------------------------
  // The DUT's reset register holds its power-up value until the first edge
  // loads the port, so the DUT's own assertions start after that edge. A test
  // that sets dut_assert_edge before the first edge starts them in the cycle
  // that begins at that edge instead.
  int dut_assert_edge = 1;

  initial begin
    $assertoff(0, u_dut);
    @(posedge clk);
    @(negedge clk);
    while (cycle < dut_assert_edge) @(negedge clk);
    $asserton(0, u_dut);
  end

  // The handshake outputs are quiet in every cycle that starts at an edge
  // that samples the reset port low
  property p_quiet_in_reset;
    @(posedge clk) disable iff (cycle < 4) $past(
        !rst_n
    ) |-> (!pready && !pslverr && !awvalid && !wvalid && !bready && !irq);
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else tb_error("DUT: PREADY, PSLVERR, AXI valid, BREADY or IRQ high in reset");

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "mbf_test_registers.svh"
  `include "mbf_test_lines.svh"
  `include "mbf_test_errors.svh"
  `include "mbf_test_reset.svh"
  `include "mbf_test_scene.svh"
  `include "mbf_test_review.svh"
  `include "mbf_test_trigger.svh"
  `include "mbf_test_perf.svh"
  `include "mbf_test_interval.svh"
  `include "mbf_test_release.svh"
  `include "mbf_test_random.svh"
  `include "mbf_test_storm.svh"
  `include "mbf_test_corners.svh"
  `include "mbf_test_tables.svh"
  `include "mbf_test_drain.svh"
  `include "mbf_test_overrange.svh"
  `include "mbf_test_rules.svh"
  `include "mbf_test_switch.svh"
  `include "mbf_test_reset_edge.svh"
  `include "mbf_test_restart.svh"
  `include "mbf_test_window.svh"

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  // Every group of tests waits in its own process. Verilator copies each task
  // into every process that calls it, so one dispatching process grew into a
  // single C++ function too large to compile.
  localparam int NUM_GROUPS = 21;

  bit started = 1'b0;
  int declined = 0;

  initial begin
    longint unsigned limit;
    u_scoreboard.image = u_axi.image;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_reset";
    report_name = test_name;
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
    $display("TEST %s (HAS_COMPOUND=%0b HAS_TAP=%0b HAS_WAVE_TX=%0b)", test_name, HAS_COMPOUND,
             HAS_TAP, HAS_WAVE_TX);
    started = 1'b1;
  end

  // A name that no group takes fails once the last group has passed on it
  task automatic conclude(bit found);
    if (found) begin
      test_pass();
    end else begin
      declined++;
      if (declined == NUM_GROUPS) test_fail("unknown test");
    end
  endtask

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "reg_reset":       test_reg_reset();
      "apb_after_reset": test_apb_after_reset();
      default:           found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "one_beam":       test_one_beam();
      "four_beams":     test_four_beams();
      "back_to_back":   test_back_to_back();
      "ring4":          test_ring4();
      "tap_after_beam": test_tap_after_beam();
      "full_rate":      test_full_rate();
      default:          found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "drop_mismatch":   test_drop_mismatch();
      "walk_restart":    test_walk_restart();
      "axi_error":       test_axi_error();
      "adc_gap":         test_adc_gap();
      "adc_gap_trigger": test_adc_gap_trigger();
      "aperture_edge":   test_aperture_edge();
      default:           found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "reset_mid":       test_reset_mid();
      "reset_axi_burst": test_reset_axi_burst();
      default:           found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "scene": test_scene();
      default: found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "swap_queued":       test_swap_queued();
      "swap_in_group":     test_swap_in_group();
      "recurring_entry0":  test_recurring_entry0();
      "busy_storm":        test_busy_storm();
      "inprogress_error":  test_inprogress_error();
      "compound8":         test_compound8();
      "compound_then_tap": test_compound_then_tap();
      "near_field":        test_near_field();
      "window_drop":       test_window_drop();
      default:             found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "release": test_release();
      default:   found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "random": test_random();
      default:  found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "storm_tags":       test_storm_tags();
      "storm_tags_drain": test_storm_tags_drain();
      "storm_sustained":  test_storm_sustained();
      "storm_walk_write": test_storm_walk_write();
      default:            found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    found = 1'b1;
    wait (started);
    case (test_name)
      "trig_short_frames": test_trig_short_frames();
      "trig_restart":      test_trig_restart();
      "trig_walk_pos":     test_trig_walk_pos();
      "trig_table_reads":  test_trig_table_reads();
      "trig_word0_swap":   test_trig_word0_swap();
      "trig_walk_drain":   test_trig_walk_drain();
      default:             found = 1'b0;
    endcase
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_perf_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_interval_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_corner_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_table_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_drain_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_overrange_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_rules_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_switch_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_reset_edge_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_restart_test(test_name, found);
    conclude(found);
  end

  initial begin
    bit found;
    wait (started);
    run_window_test(test_name, found);
    conclude(found);
  end

endmodule
