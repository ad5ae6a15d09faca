// ============================================================================
// tb_bfilt.sv : beam filter unit testbench
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_bfilt;
  import mbf_pkg::*;

  localparam int LATENCY = BFILT_LATENCY;
  localparam int WATCHDOG = 400000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #5 i_clk = ~i_clk;

  filter_bank_t [          1:0] filter_bank;
  line_ctx_t    [LINE_TAGS-1:0] line_ctx;
  line_cfg_t    [LINE_TAGS-1:0] line_cfg;
  logic                         in_valid;
  marker_t                      in_marker;
  beam_sum_t    [NUM_BEAMS-1:0] sum_i;
  beam_sum_t    [NUM_BEAMS-1:0] sum_q;
  logic                         out_valid;
  marker_t                      out_marker;
  iq_pair_t     [NUM_BEAMS-1:0] out_iq;
  line_event_t                  out_event;

  mbf_bfilt u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_filter_bank(filter_bank),
      .i_line_ctx   (line_ctx),
      .i_line_cfg   (line_cfg),
      .i_valid      (in_valid),
      .i_marker     (in_marker),
      .i_sum_i      (sum_i),
      .i_sum_q      (sum_q),
      .o_valid      (out_valid),
      .o_marker     (out_marker),
      .o_iq         (out_iq),
      .o_event      (out_event)
  );

  // --------------------------------------------------------------------------
  // Expected beats and events
  // --------------------------------------------------------------------------
  typedef struct {
    int      cycle;
    marker_t marker;
    longint  i[NUM_BEAMS];
    longint  q[NUM_BEAMS];
  } beat_t;

  typedef struct {
    int        cycle;
    line_tag_t tag;
  } flag_t;

  beat_t expect_beats        [$];
  flag_t expect_flags        [$];
  int    cycle = 0;
  int    errors = 0;
  int    beats_checked = 0;
  int    saturated_lines = 0;
  string scenario = "";

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL bfilt watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string text);
    errors++;
    $error("%s: %s (cycle %0d)", scenario, text, cycle);
  endtask

  // Compare every output beat with the model, cycle for cycle
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (expect_beats.size() > 0 && expect_beats[0].cycle < cycle) begin
        fail($sformatf("missing beat due at cycle %0d", expect_beats[0].cycle));
        void'(expect_beats.pop_front());
      end
      if (out_valid) begin
        if (expect_beats.size() == 0) begin
          fail("unexpected beat");
        end else begin
          beat_t want;
          want = expect_beats.pop_front();
          beats_checked++;
          if (want.cycle != cycle) begin
            fail($sformatf("beat at cycle %0d, expected %0d", cycle, want.cycle));
          end
          if (out_marker != want.marker) begin
            fail($sformatf("marker %p, expected %p", out_marker, want.marker));
          end
          for (int b = 0; b < NUM_BEAMS; b++) begin
            if (longint'($signed(
                    out_iq[b].i
                )) != want.i[b] || longint'($signed(
                    out_iq[b].q
                )) != want.q[b]) begin
              fail($sformatf(
                   "tag %0d beam %0d iq %0d,%0d expected %0d,%0d",
                   out_marker.tag,
                   b,
                   $signed(
                       out_iq[b].i
                   ),
                   $signed(
                       out_iq[b].q
                   ),
                   want.i[b],
                   want.q[b]
                   ));
            end
          end
        end
      end
      if (expect_flags.size() > 0 && expect_flags[0].cycle < cycle) begin
        fail("missing saturation event");
        void'(expect_flags.pop_front());
      end
      if (out_event.valid) begin
        if (expect_flags.size() == 0 || expect_flags[0].cycle != cycle
            || expect_flags[0].tag != out_event.tag || !out_event.flags.filter_saturated
            || out_event.cause != DROP_NONE) begin
          fail($sformatf("unexpected event %p", out_event));
        end else begin
          void'(expect_flags.pop_front());
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  function automatic longint floor_shift(input longint value, input int shift);
    return value >>> shift;
  endfunction

  function automatic longint saturate(input longint value, output bit clipped);
    clipped = 1'b0;
    if (value > 32767) begin
      clipped = 1'b1;
      return 32767;
    end
    if (value < -32768) begin
      clipped = 1'b1;
      return -32768;
    end
    return value;
  endfunction

  // Four boxcars of length R convolved
  function automatic void cic_kernel(input int ratio, output longint kernel[]);
    longint work[];
    longint next[];
    work = new[1];
    work[0] = 1;
    for (int stage = 0; stage < 4; stage++) begin
      next = new[work.size() + ratio - 1];
      foreach (next[k]) next[k] = 0;
      foreach (work[k]) begin
        for (int m = 0; m < ratio; m++) next[k+m] += work[k];
      end
      work = next;
    end
    kernel = work;
  endfunction

  function automatic int log2_floor(input longint value);
    int result = 0;
    while ((longint'(1) << (result + 1)) <= value) result++;
    return result;
  endfunction

  // Gain at output index j from the table by real interpolation
  function automatic longint model_gain(input filter_bank_t bank, input int j, input int ratio);
    real    position;
    int     entry;
    longint fraction;
    longint base;
    longint step;
    longint gain;
    longint fourth;
    int     shift;
    real    residual;
    position = real'(j) / (2.0 ** bank.gain_shift);
    entry = int'($floor(position));
    if (entry >= GAIN_ENTRIES - 1) begin
      gain = longint'(bank.gain[GAIN_ENTRIES-1]);
    end else begin
      fraction = longint'($floor((position - entry) * 65536.0));
      base = longint'(bank.gain[entry]);
      step = longint'(bank.gain[entry+1]) - base;
      gain = base + longint'($floor((real'(step) * real'(fraction) + 32768.0) / 65536.0));
    end
    fourth = longint'(ratio) ** 4;
    shift = log2_floor(fourth);
    residual = $floor(32768.0 * (2.0 ** shift) / real'(fourth) + 0.5);
    return longint'($floor((real'(gain) * residual + 16384.0) / 32768.0));
  endfunction

  // --------------------------------------------------------------------------
  // Line driver
  // --------------------------------------------------------------------------
  int hold_percent = 0;
  int stop_after = -1;

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge i_clk);
      in_valid <= 1'b0;
    end
  endtask

  task automatic send_token(input line_tag_t tag);
    beat_t want;
    @(posedge i_clk);
    in_valid <= 1'b1;
    in_marker <= '{start: 1'b1, last: 1'b1, token: 1'b1, tag: tag};
    sum_i <= '0;
    sum_q <= '0;
    want.cycle  = cycle + LATENCY + 1;
    want.marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: tag};
    for (int b = 0; b < NUM_BEAMS; b++) begin
      want.i[b] = 0;
      want.q[b] = 0;
    end
    expect_beats.push_back(want);
  endtask

  // kind 0: random full scale, 1: impulse at sample 0, 2: constant, 3: small
  task automatic send_line(input line_tag_t tag, input int ratio, input int beams, input int length,
                           input bit bank_select, input int kind);
    longint       x           [NUM_BEAMS][2][];
    longint       y           [       ];
    longint       v           [NUM_BEAMS][2][];
    longint       kernel      [       ];
    longint       result      [NUM_BEAMS][2][];
    longint       gain        [       ];
    int           outputs;
    int           offset;
    int           shift;
    bit           clipped;
    bit           any_clipped;
    beat_t        want;
    filter_bank_t bank;
    int           j;

    line_cfg[tag] = '0;
    line_cfg[tag].beams_minus_one = BEAM_W'(beams - 1);
    line_cfg[tag].decim_minus_one = DECIM_W'(ratio - 1);
    line_cfg[tag].length = LINE_LEN_W'(length);
    line_ctx[tag] = '0;
    line_ctx[tag].banks[TABLE_FILT] = bank_select;
    bank = filter_bank[bank_select];

    outputs = (length + ratio - 1) / ratio;
    offset = (length - 1) % ratio;
    shift = log2_floor(longint'(ratio) ** 4);
    cic_kernel(ratio, kernel);

    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int c = 0; c < 2; c++) begin
        x[b][c] = new[length];
        for (int k = 0; k < length; k++) begin
          case (kind)
            0: x[b][c][k] = longint'($signed(SUM_W'($urandom())));
            1: x[b][c][k] = (k == 0) ? longint'((c == 0) ? 1 << 20 : -(1 << 19)) >>> b : 0;
            2: x[b][c][k] = (c == 0) ? 3000000 - 400000 * b : -2000000 + 300000 * b;
            default: x[b][c][k] = longint'($signed(SUM_W'($urandom()))) >>> 6;
          endcase
        end
        // CIC and normalization
        y = new[outputs];
        v[b][c] = new[outputs];
        foreach (y[jj]) begin
          int last;
          last  = offset + jj * ratio;
          y[jj] = 0;
          foreach (kernel[k]) begin
            if (last - k >= 0) y[jj] += kernel[k] * x[b][c][last-k];
          end
          v[b][c][jj] = floor_shift(y[jj] + (longint'(1) << (shift + 1)), shift + 2);
        end
        // FIR
        result[b][c] = new[outputs];
        for (int jj = 0; jj < outputs; jj++) begin
          longint sum;
          sum = 0;
          for (int t = 0; t < FIR_TAPS; t++) begin
            if (jj - t >= 0) sum += longint'(bank.fir[t]) * v[b][c][jj-t];
          end
          result[b][c][jj] = floor_shift(sum + 32768, 16);
        end
      end
    end
    gain = new[outputs];
    foreach (gain[jj]) gain[jj] = model_gain(bank, jj, ratio);

    // Drive and queue the expected beats
    j = 0;
    any_clipped = 1'b0;
    for (int k = 0; k < length; k++) begin
      if (k == stop_after) break;
      @(posedge i_clk);
      while (($urandom() % 100) < hold_percent) begin
        in_valid <= 1'b0;
        @(posedge i_clk);
      end
      in_valid  <= 1'b1;
      in_marker <= '{start: (k == 0), last: (k == length - 1), token: 1'b0, tag: tag};
      for (int b = 0; b < NUM_BEAMS; b++) begin
        sum_i[b] <= SUM_W'(x[b][0][k]);
        sum_q[b] <= SUM_W'(x[b][1][k]);
      end
      if (k == offset + j * ratio) begin
        want.cycle  = cycle + LATENCY + 1;
        want.marker = '{start: (j == 0), last: (j == outputs - 1), token: 1'b0, tag: tag};
        for (int b = 0; b < NUM_BEAMS; b++) begin
          bit used;
          used = (b < beams) && ((ratio > 1) || (b < 2));
          want.i[b] = used ?
              saturate(floor_shift(result[b][0][j] * gain[j] + (1 << 19), 20), clipped) : 0;
          any_clipped |= used && clipped;
          want.q[b] = used ?
              saturate(floor_shift(result[b][1][j] * gain[j] + (1 << 19), 20), clipped) : 0;
          any_clipped |= used && clipped;
        end
        expect_beats.push_back(want);
        if (j == outputs - 1 && any_clipped) begin
          expect_flags.push_back('{cycle: want.cycle, tag: tag});
          saturated_lines++;
        end
        j++;
      end
    end
  endtask

  // Reset in the middle of a line, then a token in the first cycle after it
  task automatic reset_mid_line();
    beat_t want;
    @(posedge i_clk);
    i_rst_n  <= 1'b0;
    in_valid <= 1'b0;
    expect_beats = expect_beats.find(x) with (x.cycle <= cycle);
    expect_flags = expect_flags.find(x) with (x.cycle <= cycle);
    repeat (3) @(posedge i_clk);
    i_rst_n   <= 1'b1;
    in_valid  <= 1'b1;
    in_marker <= '{start: 1'b1, last: 1'b1, token: 1'b1, tag: 4'd9};
    sum_i     <= '0;
    sum_q     <= '0;
    want.cycle  = cycle + LATENCY + 1;
    want.marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: 4'd9};
    for (int b = 0; b < NUM_BEAMS; b++) begin
      want.i[b] = 0;
      want.q[b] = 0;
    end
    expect_beats.push_back(want);
  endtask

  // --------------------------------------------------------------------------
  // Filter banks
  // --------------------------------------------------------------------------
  // Tables change only while no line is in flight
  task automatic drain();
    idle(LATENCY + 4);
    if (expect_beats.size() != 0) fail("beats left after drain");
  endtask

  task automatic set_bank(input bit which, input int fir_kind, input int gain_kind,
                          input int gain_shift);
    filter_bank_t bank;
    bank = filter_bank[which];
    for (int t = 0; t < FIR_TAPS; t++) begin
      case (fir_kind)
        0: bank.fir[t] = (t == 0) ? fir_coef_t'(65536) : '0;
        1: bank.fir[t] = fir_coef_t'($urandom());
        default: bank.fir[t] = fir_coef_t'($signed(14'($urandom())));
      endcase
    end
    for (int e = 0; e < GAIN_ENTRIES; e++) begin
      case (gain_kind)
        0: bank.gain[e] = gain_t'(4096);
        1: bank.gain[e] = gain_t'(2048 + 97 * e + ((e % 3 == 0) ? 700 : 0));
        2: bank.gain[e] = gain_t'($urandom());
        default: bank.gain[e] = gain_t'($urandom() % 8192);
      endcase
    end
    bank.gain_shift = 5'(gain_shift);
    filter_bank[which] = bank;
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  line_tag_t next_tag = '0;

  function automatic line_tag_t take_tag();
    next_tag = next_tag + 1'b1;
    return next_tag;
  endfunction

  task automatic check_point(input string name);
    drain();
    $display("scenario %s: %0d beats checked, %0d errors", name, beats_checked, errors);
  endtask

  initial begin
    int ratios[4];

    ratios = '{1, 2, 5, 16};

    in_valid = 1'b0;
    in_marker = '0;
    sum_i = '0;
    sum_q = '0;
    line_ctx = '0;
    line_cfg = '0;
    filter_bank = '0;
    set_bank(1'b0, 0, 0, 0);
    set_bank(1'b1, 0, 0, 0);
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (2) @(posedge i_clk);

    // CIC alone, delta FIR and unity gain
    scenario = "cic";
    hold_percent = 30;
    foreach (ratios[r]) begin
      send_line(take_tag(), ratios[r], (ratios[r] == 1) ? 2 : 4, 97 + 13 * r, 1'b0, 0);
      send_line(take_tag(), ratios[r], (ratios[r] == 1) ? 2 : 3, 64 + ratios[r], 1'b0, 2);
      send_line(take_tag(), ratios[r], 1, 1 + r, 1'b0, 3);
    end
    check_point(scenario);

    // FIR impulse response
    scenario = "fir_impulse";
    set_bank(1'b1, 1, 0, 0);
    hold_percent = 0;
    send_line(take_tag(), 1, 2, 40, 1'b1, 1);
    send_line(take_tag(), 3, 4, 120, 1'b1, 1);
    send_line(take_tag(), 2, 4, 80, 1'b1, 1);
    check_point(scenario);

    // FIR random, both banks, random decimation and beams
    scenario = "fir_random";
    set_bank(1'b0, 2, 3, 2);
    set_bank(1'b1, 1, 3, 4);
    hold_percent = 20;
    for (int n = 0; n < 24; n++) begin
      int ratio;
      ratio = 1 + ($urandom() % 16);
      send_line(take_tag(), ratio, (ratio == 1) ? 1 + ($urandom() % 2) : 1 + ($urandom() % 4),
                1 + ($urandom() % 300), 1'($urandom()), (n % 4 == 3) ? 0 : 3);
      if ($urandom() % 4 == 0) send_token(take_tag());
    end
    check_point(scenario);

    // Gain interpolation over depth
    scenario = "gain";
    hold_percent = 10;
    set_bank(1'b0, 0, 1, 0);
    set_bank(1'b1, 0, 2, 3);
    send_line(take_tag(), 1, 2, 200, 1'b0, 2);
    send_line(take_tag(), 2, 4, 700, 1'b1, 2);
    drain();
    set_bank(1'b0, 0, 1, 20);
    set_bank(1'b1, 0, 1, 1);
    send_line(take_tag(), 4, 4, 400, 1'b0, 3);
    send_line(take_tag(), 1, 2, 300, 1'b1, 3);
    check_point(scenario);

    // Saturation sets the flag once per line
    scenario = "saturation";
    set_bank(1'b0, 0, 2, 0);
    set_bank(1'b1, 2, 2, 1);
    for (int n = 0; n < 6; n++) begin
      send_line(take_tag(), 1 + (n % 3), 2 + (n % 2), 50 + 7 * n, 1'(n), 0);
    end
    check_point(scenario);

    // Two beams at R = 1, full rate, lines back to back
    scenario = "full_rate";
    hold_percent = 0;
    set_bank(1'b0, 2, 3, 3);
    set_bank(1'b1, 1, 3, 0);
    for (int n = 0; n < 10; n++) begin
      send_line(take_tag(), 1, 2, 60 + n, 1'(n), (n == 4) ? 1 : 3);
    end
    check_point(scenario);

    // Line restart: back to back lines that switch decimation, beams and
    // banks, first output on the first sample, tokens in between
    scenario = "restart";
    for (int n = 0; n < 30; n++) begin
      int ratio;
      int length;
      ratio  = (n % 3 == 0) ? 1 : 2 + ($urandom() % 15);
      length = (n % 2 == 0) ? 1 + ratio * (1 + ($urandom() % 8)) : 1 + ($urandom() % 90);
      send_line(take_tag(), ratio, (ratio == 1) ? 2 : 4, length, 1'($urandom()), 3);
      if (n % 7 == 6) send_token(take_tag());
    end
    check_point(scenario);

    // A token or a new line in the cycle after a line's last beat. The
    // token's tag holds no settings, as for a line rejected before setup.
    scenario = "behind";
    hold_percent = 0;
    set_bank(1'b0, 2, 3, 2);
    set_bank(1'b1, 1, 1, 1);
    foreach (ratios[r]) begin
      int ratio;
      line_tag_t tag;
      ratio = (r == 3) ? 5 : r + 1;
      for (int n = 0; n < 4; n++) begin
        send_line(take_tag(), ratio, (ratio == 1) ? 2 : 4, 4 * ratio + n, 1'(n), 3);
        tag = take_tag();
        line_cfg[tag] = 'x;
        send_token(tag);
        send_line(take_tag(), ratio, (ratio == 1) ? 1 : 3, 3 * ratio + 2 * n + 1, 1'(n + 1), 0);
        send_line(take_tag(), ratio, 1, 1 + n, 1'(n), 3);
      end
    end
    check_point(scenario);

    // Reset in mid-traffic: nothing of the cut line may appear, and the
    // filter must start clean
    scenario = "reset";
    hold_percent = 0;
    stop_after = 45;
    send_line(take_tag(), 3, 4, 200, 1'b0, 0);
    stop_after = -1;
    reset_mid_line();
    send_line(take_tag(), 3, 4, 100, 1'b0, 0);
    send_line(take_tag(), 1, 2, 50, 1'b1, 3);
    check_point(scenario);

    if (saturated_lines == 0) fail("no saturation was exercised");
    if (errors == 0) begin
      $display("PASS bfilt (%0d beats, %0d saturated lines)", beats_checked, saturated_lines);
      $finish;
    end else begin
      $display("FAIL bfilt %0d mismatches", errors);
      $fatal(1, "bfilt failed");
    end
  end

endmodule
/*verilator coverage_on*/
