// ============================================================================
// tb_comp.sv : compounding accumulator unit testbench
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_comp;
  import mbf_pkg::*;

  localparam int LATENCY = 4;
  localparam int WATCHDOG = 200000;
  localparam int SAMPLES = 4096;
  localparam int PLACEHOLDER = 32'h7fff_ffff;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  line_ctx_t    [LINE_TAGS-1:0] line_ctx;
  line_cfg_t    [LINE_TAGS-1:0] line_cfg;
  line_status_t [LINE_TAGS-1:0] line_status;
  logic                         in_valid;
  marker_t                      in_marker;
  iq_pair_t     [NUM_BEAMS-1:0] in_iq;
  logic                         out_valid;
  marker_t                      out_marker;
  iq_pair_t     [NUM_BEAMS-1:0] out_iq;
  line_event_t                  out_event;
  logic                         release_valid;
  line_tag_t                    release_tag;

  mbf_comp u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_line_ctx     (line_ctx),
      .i_line_cfg     (line_cfg),
      .i_line_status  (line_status),
      .i_valid        (in_valid),
      .i_marker       (in_marker),
      .i_iq           (in_iq),
      .o_valid        (out_valid),
      .o_marker       (out_marker),
      .o_iq           (out_iq),
      .o_event        (out_event),
      .o_release_valid(release_valid),
      .o_release_tag  (release_tag)
  );

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    int                       cycle;
    marker_t                  marker;
    iq_pair_t [NUM_BEAMS-1:0] iq;
  } beat_t;

  typedef struct {
    line_tag_t   tag;
    drop_cause_e cause;
    logic        saturated;
  } event_t;

  beat_t     expect_beats       [        $];
  event_t    expect_events      [        $];
  line_tag_t expect_releases    [        $];
  int        dropped_seen       [LINE_TAGS];
  bit        drop_expected      [LINE_TAGS];
  int        cycle = 0;
  int        errors = 0;
  int        beats_checked = 0;
  int        compound_drops = 0;
  int        out_starts = 0;
  string     scenario = "";

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL comp watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string text);
    errors++;
    $error("%s: %s (cycle %0d)", scenario, text, cycle);
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (expect_beats.size() > 0 && expect_beats[0].cycle < cycle) begin
        fail($sformatf("missing beat due at %0d", expect_beats[0].cycle));
        void'(expect_beats.pop_front());
      end
      if (out_valid && out_marker.start) out_starts++;
      if (out_valid) begin
        if (expect_beats.size() == 0) begin
          fail($sformatf("unexpected beat %p", out_marker));
        end else begin
          beat_t want;
          want = expect_beats.pop_front();
          beats_checked++;
          if (want.cycle != cycle) fail($sformatf("beat at %0d, expected %0d", cycle, want.cycle));
          if (want.marker != out_marker)
            fail($sformatf("marker %p, expected %p", out_marker, want.marker));
          if (want.iq != out_iq)
            fail($sformatf("tag %0d data %h, expected %h", out_marker.tag, out_iq, want.iq));
        end
      end
      if (out_event.valid) begin
        if (expect_events.size() == 0) begin
          fail($sformatf("unexpected event %p", out_event));
        end else begin
          event_t want;
          want = expect_events.pop_front();
          if (out_event.tag != want.tag || out_event.cause != want.cause
              || out_event.flags.compound_saturated != want.saturated
              || out_event.flags.filter_saturated) begin
            fail($sformatf("event %p, expected %p", out_event, want));
          end
          if (out_event.cause == DROP_COMPOUND) begin
            dropped_seen[out_event.tag]++;
            compound_drops++;
          end
        end
      end
      if (release_valid) begin
        if (expect_releases.size() == 0) begin
          fail($sformatf("unexpected release of tag %0d", release_tag));
        end else begin
          line_tag_t want;
          want = expect_releases.pop_front();
          if (want != release_tag)
            fail($sformatf("release of %0d, expected %0d", release_tag, want));
        end
      end
    end
  end

  // Paths that the scenarios must reach
  int collisions = 0;
  int pending_forwards = 0;
  int stage_forwards = 0;
  int saturation_events = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (|u_dut.collide) collisions++;
      if (u_dut.hit_pending) pending_forwards++;
      if (u_dut.hit_stage2) stage_forwards++;
      if (out_event.valid && out_event.flags.compound_saturated) saturation_events++;
    end
  end

  // A held write-back drained after its group was broken off or closed. The
  // group of the held write is that of the item in stage 2 when it was held.
  // The group at the input is that of the latest item started before this
  // cycle, because a drain in the cycle that an item enters still belongs to
  // the group before it.
  line_tag_t input_tag = '0;
  line_tag_t pending_tag = '0;
  int        late_writes = 0;
  int        tag_group   [LINE_TAGS];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_tag = '0;
    end else begin
      if ((|u_dut.drain) && (tag_group[pending_tag] != tag_group[input_tag])) begin
        late_writes++;
        fail($sformatf("late write-back of tag %0d to sample %0d after its group ended",
                       pending_tag, 2 * u_dut.pending_addr_r + u_dut.pending_bank_r));
      end
      if (|u_dut.collide) pending_tag = u_dut.stage2_r.marker.tag;
      if (in_valid && in_marker.start) input_tag = in_marker.tag;
    end
  end

  // A dropped line's event must reach the context store before its last beat
  always @(posedge i_clk) begin
    if (i_rst_n && out_valid && out_marker.last) begin
      if (drop_expected[out_marker.tag] && dropped_seen[out_marker.tag] == 0) begin
        fail($sformatf("tag %0d left before its COMPOUND event", out_marker.tag));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group model
  // --------------------------------------------------------------------------
  typedef enum {
    MODEL_BYPASS,
    MODEL_FIRST,
    MODEL_MIDDLE,
    MODEL_LAST,
    MODEL_SWALLOW
  } model_role_e;

  longint    acc               [NUM_BEAMS][2][SAMPLES];
  bit        group_open = 1'b0;
  int        group_expect;
  int        group_size;
  int        group_length;
  int        group_decim;
  int        groups_closed = 0;
  bit        group_broken;
  bit        group_saturated;
  bit        held_valid = 1'b0;
  line_tag_t held_tag;
  int        group_serial = 0;

  function automatic longint clamp(input longint value, input longint limit, inout bit clipped);
    if (value > limit - 1) begin
      clipped = 1'b1;
      return limit - 1;
    end
    if (value < -limit) begin
      clipped = 1'b1;
      return -limit;
    end
    return value;
  endfunction

  function automatic bit held_dropped();
    return held_valid && (line_status[held_tag].cause != DROP_NONE);
  endfunction

  function automatic void expect_drop(input line_tag_t tag);
    expect_events.push_back('{tag: tag, cause: DROP_COMPOUND, saturated: 1'b0});
    drop_expected[tag] = 1'b1;
    dropped_seen[tag]  = 0;
  endfunction

  function automatic void release_held();
    if (held_valid) begin
      expect_releases.push_back(held_tag);
      if (held_dropped()) group_broken = 1'b1;
      held_valid = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Line driver
  // --------------------------------------------------------------------------
  int hold_percent = 0;
  int stop_after = -1;
  int beat_gap = 0;
  int line_decim = 0;
  line_tag_t next_tag = '0;

  function automatic line_tag_t take_tag();
    next_tag = next_tag + 1'b1;
    drop_expected[next_tag] = 1'b0;
    return next_tag;
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge i_clk);
      in_valid <= 1'b0;
    end
  endtask

  task automatic drive_beat(input marker_t marker, input iq_pair_t [NUM_BEAMS-1:0] iq,
                            output int drive_cycle);
    @(posedge i_clk);
    while (($urandom() % 100) < hold_percent) begin
      in_valid <= 1'b0;
      @(posedge i_clk);
    end
    in_valid <= 1'b1;
    in_marker <= marker;
    in_iq <= iq;
    drive_cycle = cycle;
  endtask

  // Group place of a line or token, as word 0 of its entry gives it
  function automatic group_place_t make_place(input int members, input int member, input int length,
                                              input int decim);
    group_place_t place;
    place.valid = members > 1;
    place.members_minus_one = COMP_COUNT_W'((members > 1) ? members - 1 : 0);
    place.member = COMP_COUNT_W'(member);
    place.length = LINE_LEN_W'(length);
    place.decim_minus_one = DECIM_W'(decim);
    return place;
  endfunction

  // Classifies a line or token at its first beat as the specification does.
  // Returns the role, and whether the group's output is dropped.
  function automatic model_role_e classify(input line_tag_t tag, input group_place_t place,
                                           input int skip, input bit token,
                                           input drop_cause_e cause, output bit zero_out);
    bit match;
    bit closes;
    bit broken;
    zero_out = 1'b0;
    match = group_open && place.valid && int'(place.member) == group_expect
        && int'(place.members_minus_one) == group_size && int'(place.length) == group_length
        && int'(place.decim_minus_one) == group_decim;
    closes = int'(place.member) + skip == int'(place.members_minus_one);
    if (group_open && !match) begin
      // Abandoned: drop token on the held tag in the slot before this line
      beat_t inject;
      inject.cycle = PLACEHOLDER;
      inject.marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: held_tag};
      inject.iq = '0;
      expect_drop(held_tag);
      expect_beats.push_back(inject);
      held_valid = 1'b0;
      group_open = 1'b0;
    end
    if (!match) group_serial++;
    tag_group[tag] = group_serial;
    if (!place.valid) return MODEL_BYPASS;

    broken = (match ? group_broken : (place.member != 0)) || token || (skip != 0);
    if (!match) begin
      group_size = int'(place.members_minus_one);
      group_length = int'(place.length);
      group_decim = int'(place.decim_minus_one);
      group_saturated = 1'b0;
    end
    if (closes) begin
      if (match) begin
        if (held_dropped()) broken = 1'b1;
        release_held();
      end
      zero_out = broken || (cause != DROP_NONE);
      if (zero_out) expect_drop(tag);
      group_open = 1'b0;
      groups_closed++;
      return token ? MODEL_BYPASS : MODEL_LAST;
    end
    group_open   = 1'b1;
    group_expect = int'(place.member) + skip + 1;
    group_broken = broken;
    if (token) begin
      if (match) release_held();
      held_valid = 1'b1;
      held_tag   = tag;
      return MODEL_SWALLOW;
    end
    return match ? MODEL_MIDDLE : MODEL_FIRST;
  endfunction

  // Token at a given place; members 0 is a token of an uncompounded entry
  task automatic send_token_at(input line_tag_t tag, input int members, input int member,
                               input int length, input int skip = 0);
    int          when;
    beat_t       want;
    bit          zero_out;
    model_role_e role;
    drop_expected[tag] = 1'b0;
    line_ctx[tag] = '0;
    line_ctx[tag].cause = DROP_SEQUENCE;
    line_ctx[tag].place = make_place(members, member, length, line_decim);
    line_ctx[tag].group_skip = COMP_COUNT_W'(skip);
    line_status[tag] = '0;
    line_status[tag].cause = DROP_SEQUENCE;
    role = classify(tag, line_ctx[tag].place, skip, 1'b1, DROP_SEQUENCE, zero_out);
    drive_beat('{start: 1'b1, last: 1'b1, token: 1'b1, tag: tag}, '0, when);
    if (expect_beats.size() > 0 && expect_beats[$].cycle == PLACEHOLDER) begin
      expect_beats[$].cycle = when + LATENCY;
    end
    want.cycle = when + LATENCY + 1;
    want.marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: tag};
    want.iq = '0;
    if (role == MODEL_BYPASS) expect_beats.push_back(want);
  endtask

  // Token in the place of the member that the open group expects
  task automatic send_token(input line_tag_t tag);
    if (group_open) send_token_at(tag, group_size + 1, group_expect, group_length);
    else send_token_at(tag, 0, 0, 0);
  endtask

  // Token on a tag whose settings were never written
  task automatic send_unset_token();
    line_tag_t tag;
    tag = take_tag();
    line_cfg[tag] = 'x;
    send_token(tag);
  endtask

  // members 0 means an uncompounded line; kind 0 random, 1 large
  task automatic send_line(input line_tag_t tag, input int members, input int member,
                           input int weight, input int length, input drop_cause_e cause,
                           input int kind, input bit tap = 1'b0, input int skip = 0);
    model_role_e                 role;
    bit                          zero_out;
    bit                          clipped;
    int                          when;
    beat_t                       want;
    iq_pair_t    [NUM_BEAMS-1:0] iq;

    line_cfg[tag] = '0;
    line_cfg[tag].beams_minus_one = BEAM_W'($urandom());
    line_cfg[tag].length = LINE_LEN_W'(length);
    line_cfg[tag].decim_minus_one = DECIM_W'(line_decim);
    line_cfg[tag].out_mode = tap ? OUT_TAP : OUT_BEAM;
    line_cfg[tag].comp_members_minus_one = COMP_COUNT_W'((members == 0) ? 0 : members - 1);
    line_cfg[tag].comp_member = COMP_COUNT_W'(member);
    line_cfg[tag].comp_weight = COMP_WEIGHT_W'(weight);
    line_status[tag] = '0;
    line_status[tag].cause = cause;
    line_ctx[tag] = '0;
    line_ctx[tag].place = make_place(tap ? 0 : members, member, length, line_decim);
    line_ctx[tag].group_skip = COMP_COUNT_W'(skip);
    drop_expected[tag] = 1'b0;

    role = classify(tag, line_ctx[tag].place, skip, 1'b0, cause, zero_out);

    for (int k = 0; k < length; k++) begin
      if (k == stop_after) return;
      if (k > 0) idle(beat_gap);
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (kind == 1) begin
          iq[b].i = ($urandom() % 2) ? 16'sd32767 : -16'sd32768;
          iq[b].q = ($urandom() % 2) ? 16'sd30000 : -16'sd31000;
        end else begin
          iq[b].i = IQ_W'($urandom());
          iq[b].q = IQ_W'($urandom());
        end
      end
      drive_beat('{start: (k == 0), last: (k == length - 1), token: 1'b0, tag: tag}, iq, when);
      if (k == 0 && expect_beats.size() > 0 && expect_beats[$].cycle == PLACEHOLDER) begin
        expect_beats[$].cycle = when + LATENCY;
      end
      want.cycle = when + LATENCY + 1;
      want.marker = '{start: (k == 0), last: (k == length - 1), token: 1'b0, tag: tag};
      want.iq = iq;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        for (int c = 0; c < 2; c++) begin
          longint x;
          longint total;
          x = (c == 0) ? longint'($signed(iq[b].i)) : longint'($signed(iq[b].q));
          clipped = 1'b0;
          case (role)
            MODEL_FIRST: acc[b][c][k] = x * weight;
            MODEL_MIDDLE: acc[b][c][k] = clamp(acc[b][c][k] + x * weight, 1 << 23, clipped);
            MODEL_LAST: begin
              total = clamp(acc[b][c][k] + x * weight, 1 << 23, clipped);
              total = clamp((total + 64) >>> 7, 1 << 15, clipped);
              if (zero_out) total = 0;
              if (c == 0) want.iq[b].i = IQ_W'(total);
              else want.iq[b].q = IQ_W'(total);
            end
            default: ;
          endcase
          if (clipped && !zero_out) group_saturated = 1'b1;
        end
      end
      if (role == MODEL_BYPASS || role == MODEL_LAST) expect_beats.push_back(want);
    end

    if (role == MODEL_LAST && !zero_out && group_saturated) begin
      expect_events.push_back('{tag: tag, cause: DROP_NONE, saturated: 1'b1});
    end
    if (role == MODEL_FIRST || role == MODEL_MIDDLE) begin
      release_held();
      held_valid = 1'b1;
      held_tag   = tag;
    end
  endtask

  // Reset in the middle of a member line, then a token in the first cycle
  // after it. The reset forgets the open group and its held tag.
  task automatic reset_mid_line();
    beat_t     want;
    line_tag_t tag;
    tag = take_tag();
    @(posedge i_clk);
    i_rst_n  <= 1'b0;
    in_valid <= 1'b0;
    expect_beats = expect_beats.find(x) with (x.cycle <= cycle);
    expect_events.delete();
    expect_releases.delete();
    group_open          = 1'b0;
    held_valid          = 1'b0;
    line_ctx[tag]       = '0;
    line_ctx[tag].cause = DROP_SEQUENCE;
    repeat (3) @(posedge i_clk);
    i_rst_n   <= 1'b1;
    in_valid  <= 1'b1;
    in_marker <= '{start: 1'b1, last: 1'b1, token: 1'b1, tag: tag};
    in_iq     <= '0;
    want.cycle = cycle + LATENCY + 1;
    want.marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: tag};
    want.iq = '0;
    expect_beats.push_back(want);
  endtask

  // Whole group with weights that sum to one
  task automatic send_group(input int members, input int length, input int drop_member,
                            input int kind);
    for (int m = 0; m < members; m++) begin
      send_line(take_tag(), members, m, 128 / members, length,
                (m == drop_member) ? DROP_WINDOW : DROP_NONE, kind);
    end
  endtask

  task automatic check_point(input string name);
    idle(LATENCY + 6);
    if (expect_beats.size() != 0) fail("beats left over");
    if (expect_events.size() != 0) fail("events left over");
    if (expect_releases.size() != 0) fail("releases left over");
    $display("scenario %s: %0d beats checked, %0d COMPOUND drops, %0d errors", name, beats_checked,
             compound_drops, errors);
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  initial begin
    int          drops_before;
    int          starts_before;
    int          ratios        [3];
    int          sizes         [3];
    drop_cause_e causes        [6];
    ratios = '{1, 2, 5};
    sizes = '{2, 3, 16};
    causes = '{DROP_SEQUENCE, DROP_CONFIG, DROP_ADC, DROP_OVERRUN, DROP_WINDOW, DROP_DELAY};

    in_valid = 1'b0;
    in_marker = '0;
    in_iq = '0;
    line_ctx = '0;
    line_cfg = '0;
    line_status = '0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);

    // Uncompounded lines, tap lines and tokens keep the fixed latency
    scenario = "passthrough";
    hold_percent = 30;
    for (int n = 0; n < 12; n++) begin
      send_line(take_tag(), 0, 0, 0, 1 + ($urandom() % 40), DROP_NONE, 0, n % 5 == 4);
      if (n % 3 == 2) send_token(take_tag());
    end
    check_point(scenario);

    // Eight firings compounded
    scenario = "group8";
    hold_percent = 25;
    send_group(8, 300, -1, 0);
    send_line(take_tag(), 0, 0, 0, 20, DROP_NONE, 0);
    send_group(8, 77, -1, 0);
    check_point(scenario);

    // One member dropped upstream gives exactly one COMPOUND drop
    scenario = "member_drop";
    drops_before = compound_drops;
    send_group(8, 64, 3, 0);
    check_point(scenario);
    if (compound_drops - drops_before != 1)
      fail("member drop did not give exactly one COMPOUND drop");
    drops_before = compound_drops;
    send_group(4, 33, 3, 0);
    check_point(scenario);
    if (compound_drops - drops_before != 1)
      fail("last member drop did not give exactly one COMPOUND drop");

    // R = 1 at full rate: members back to back, odd and short lengths meet
    // in one bank at the line boundary
    scenario = "full_rate";
    hold_percent = 0;
    send_group(5, 257, -1, 0);
    send_group(3, 1, -1, 0);
    send_group(4, 3, -1, 0);
    send_group(2, 2, -1, 0);
    send_group(6, 129, -1, 0);
    send_line(take_tag(), 0, 0, 0, 9, DROP_NONE, 0);
    send_group(16, 41, -1, 0);
    check_point(scenario);

    // Tokens in place of members, abandoned and stray groups
    scenario = "missing";
    hold_percent = 10;
    drops_before = compound_drops;
    send_line(take_tag(), 4, 0, 32, 25, DROP_NONE, 0);
    send_token(take_tag());
    send_line(take_tag(), 4, 2, 32, 25, DROP_NONE, 0);
    send_line(take_tag(), 4, 3, 32, 25, DROP_NONE, 0);
    send_line(take_tag(), 3, 0, 40, 18, DROP_NONE, 0);
    send_line(take_tag(), 3, 1, 40, 18, DROP_NONE, 0);
    send_token(take_tag());
    send_line(take_tag(), 5, 0, 20, 30, DROP_NONE, 0);
    send_line(take_tag(), 5, 1, 20, 30, DROP_NONE, 0);
    send_line(take_tag(), 0, 0, 0, 12, DROP_NONE, 0);
    send_line(take_tag(), 5, 2, 20, 30, DROP_NONE, 0);
    send_line(take_tag(), 5, 3, 20, 30, DROP_NONE, 0);
    send_line(take_tag(), 5, 4, 20, 30, DROP_NONE, 0);
    send_line(take_tag(), 2, 0, 64, 10, DROP_NONE, 0);
    send_line(take_tag(), 3, 0, 64, 10, DROP_NONE, 0);
    send_line(take_tag(), 3, 1, 64, 10, DROP_NONE, 0);
    send_line(take_tag(), 3, 2, 64, 11, DROP_NONE, 0);
    check_point(scenario);
    hold_percent = 0;
    send_line(take_tag(), 2, 0, 64, 6, DROP_NONE, 0);
    send_line(take_tag(), 2, 1, 64, 6, DROP_NONE, 0, 1'b1);
    send_group(2, 6, -1, 0);
    check_point(scenario);

    // Saturation of the accumulator and of the output
    scenario = "saturation";
    hold_percent = 5;
    for (int m = 0; m < 6; m++) send_line(take_tag(), 6, m, 255, 40, DROP_NONE, 1);
    for (int m = 0; m < 3; m++) send_line(take_tag(), 3, m, 200, 40, DROP_NONE, 1);
    send_group(4, 50, -1, 0);
    check_point(scenario);

    // Random mix
    scenario = "random";
    for (int n = 0; n < 40; n++) begin
      int pick;
      pick = $urandom() % 10;
      hold_percent = ($urandom() % 2) ? 0 : 20;
      if (pick < 5)
        send_group(2 + ($urandom() % 7), 1 + ($urandom() % 90), ($urandom() % 6 == 0) ? 1 : -1, 0);
      else if (pick < 8) send_line(take_tag(), 0, 0, 0, 1 + ($urandom() % 50), DROP_NONE, 0);
      else if (pick < 9) send_token(take_tag());
      else send_line(take_tag(), 4, $urandom() % 4, 50, 1 + ($urandom() % 20), DROP_NONE, 0);
    end
    check_point(scenario);

    // Members, tokens and other lines in the cycle after a line's last beat,
    // with the beat spacing of R = 1, 2 and 5
    scenario = "behind";
    hold_percent = 0;
    foreach (ratios[r]) begin
      beat_gap   = ratios[r] - 1;
      line_decim = ratios[r] - 1;
      send_group(3, 21, -1, 0);
      send_group(2, 16, -1, 0);
      send_group(4, 9, 2, 0);
      send_line(take_tag(), 3, 0, 40, 12, DROP_NONE, 0);
      send_unset_token();
      send_line(take_tag(), 3, 2, 40, 12, DROP_NONE, 0);
      send_line(take_tag(), 3, 0, 40, 13, DROP_NONE, 0);
      send_line(take_tag(), 0, 0, 0, 7, DROP_NONE, 0);
      send_line(take_tag(), 2, 0, 64, 8, DROP_NONE, 0);
      send_line(take_tag(), 2, 1, 64, 8, DROP_NONE, 0);
      send_unset_token();
      send_group(5, 11, -1, 0);
    end
    beat_gap   = 0;
    line_decim = 0;
    check_point(scenario);

    // Tokens and upstream drops in the first, a middle and the last place of
    // groups of 2, 3 and 16. Every group leaves exactly one line or token and
    // one COMPOUND drop.
    scenario = "places";
    hold_percent = 0;
    foreach (sizes[z]) begin
      int size;
      int places[3];
      size   = sizes[z];
      places = '{0, size / 2, size - 1};
      foreach (places[q]) begin
        foreach (causes[c]) begin
          drops_before  = compound_drops;
          starts_before = out_starts;
          for (int m = 0; m < size; m++) begin
            if (m != places[q]) begin
              send_line(take_tag(), size, m, 128 / size, 9, DROP_NONE, 0);
            end else if (causes[c] == DROP_SEQUENCE || causes[c] == DROP_CONFIG) begin
              send_token_at(take_tag(), size, m, 9);
            end else begin
              send_line(take_tag(), size, m, 128 / size, 9, causes[c], 0);
            end
          end
          check_point($sformatf(
                      "%s size %0d place %0d %s", scenario, size, places[q], causes[c].name()));
          if (compound_drops - drops_before != 1 || out_starts - starts_before != 1) begin
            fail($sformatf(
                 "group of %0d with %s at place %0d: %0d outputs, %0d COMPOUND drops",
                 size,
                 causes[c].name(),
                 places[q],
                 out_starts - starts_before,
                 compound_drops - drops_before
                 ));
          end
        end
      end
    end

    // Places taken by a BUSY run after each member. The group goes on at the
    // place after the run, or ends at the member when the run took the last
    // place, with one output either way.
    scenario = "busy_skip";
    foreach (sizes[z]) begin
      int size;
      size = sizes[z];
      for (int first = 0; first < size - 1; first++) begin
        for (int run = 1; first + run <= size - 1; run += (size > 3) ? 5 : 1) begin
          drops_before  = compound_drops;
          starts_before = out_starts;
          for (int m = 0; m < size; m++) begin
            if (m > first && m <= first + run) continue;
            if (m == first && (first % 2) == 1) begin
              send_token_at(take_tag(), size, m, 11, run);
            end else begin
              send_line(take_tag(), size, m, 128 / size, 11, DROP_NONE, 0, 1'b0,
                        (m == first) ? run : 0);
            end
          end
          check_point($sformatf("%s size %0d run of %0d after %0d", scenario, size, run, first));
          if (compound_drops - drops_before != 1 || out_starts - starts_before != 1) begin
            fail($sformatf(
                 "group of %0d, run of %0d after %0d: %0d outputs, %0d COMPOUND drops",
                 size,
                 run,
                 first,
                 out_starts - starts_before,
                 compound_drops - drops_before
                 ));
          end
        end
      end
      // Intact group of the same size right after
      drops_before  = compound_drops;
      starts_before = out_starts;
      send_group(size, 11, -1, 0);
      check_point(scenario);
      if (compound_drops != drops_before || out_starts - starts_before != 1)
        fail("intact group after BUSY runs");
    end

    // A member whose last sample is even, broken off in the next cycle by
    // the closing line of another group. That line's read of sample 0 meets
    // the member's write-back in bank 0. The next group reuses the sample of
    // that write-back, at once or behind one more closing line.
    scenario = "late_writeback";
    hold_percent = 0;
    foreach (ratios[r]) begin
      if (ratios[r] == 5) continue;
      beat_gap   = ratios[r] - 1;
      line_decim = ratios[r] - 1;
      for (int members = 1; members <= 2; members++) begin
        for (int length = 3; length <= 5; length += 2) begin
          for (int breaker = 1; breaker <= 3; breaker++) begin
            for (int next = 0; next < 3; next++) begin
              int next_length;
              next_length = (next == 0) ? 2 : ((next == 1) ? length : length + 3);
              drops_before = compound_drops;
              for (int m = 0; m < members; m++) begin
                send_line(take_tag(), 3, m, 40, length, DROP_NONE, 0);
              end
              send_line(take_tag(), 2, 1, 64, breaker, DROP_NONE, 0);
              if (next == 2) send_line(take_tag(), 2, 1, 64, 1, DROP_NONE, 0);
              send_group(3, next_length, -1, 0);
              check_point($sformatf("%s R %0d members %0d length %0d breaker %0d next %0d",
                                    scenario, ratios[r], members, length, breaker,
                                    next_length));
              if (compound_drops - drops_before != ((next == 2) ? 3 : 2))
                fail("broken-off group and closing line did not each give one COMPOUND drop");
            end
          end
        end
      end
    end
    beat_gap   = 0;
    line_decim = 0;

    // Reset in mid-traffic with a group open
    scenario = "reset";
    hold_percent = 0;
    send_line(take_tag(), 3, 0, 40, 30, DROP_NONE, 0);
    stop_after = 12;
    send_line(take_tag(), 3, 1, 40, 30, DROP_NONE, 0);
    stop_after = -1;
    reset_mid_line();
    send_group(3, 30, -1, 0);
    send_line(take_tag(), 0, 0, 0, 10, DROP_NONE, 0);
    check_point(scenario);

    $display(
        "paths: %0d collisions, %0d pending forwards, %0d stage forwards, %0d saturation events",
        collisions, pending_forwards, stage_forwards, saturation_events);
    $display("late write-backs: %0d", late_writes);
    if (collisions == 0 || pending_forwards == 0 || stage_forwards == 0)
      fail("bank collision paths not reached");
    if (saturation_events == 0) fail("no saturation event");
    if (errors == 0) begin
      $display("PASS comp (%0d beats, %0d COMPOUND drops)", beats_checked, compound_drops);
      $finish;
    end else begin
      $display("FAIL comp %0d mismatches", errors);
      $fatal(1, "comp failed");
    end
  end

endmodule
/*verilator coverage_on*/
