// ============================================================================
// tb_tap_delay.sv : tap delay line in flops and in RAM
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_tap_delay;
  import mbf_pkg::*;

  localparam int CYCLE_LIMIT = 20000;
  localparam int BEATS = 3000;
  localparam int SHORT = 5;
  localparam int LONG = 100;
  // Back-end latencies that the top level gives the tap path
  localparam int BACK = ROT_LATENCY + SUM_LATENCY + BFILT_LATENCY + COMP_LATENCY;
  localparam int BACK_PLAIN = ROT_LATENCY + SUM_LATENCY + BFILT_LATENCY;
  localparam int HISTORY = 256;

  typedef struct packed {
    logic                                valid;
    marker_t                             marker;
    ring_sample_t [NUM_TAP_CHANNELS-1:0] samples;
  } beat_t;

  logic  clk;
  logic  rst_n;
  int    cycle = 0;
  int    errors;
  int    checked;
  beat_t in_beat;
  beat_t short_beat;
  beat_t long_beat;
  beat_t back_beat;
  beat_t back_plain_beat;
  beat_t history[HISTORY];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "FAIL tb_tap_delay watchdog");
    end
  end

  mbf_tap_delay #(
      .LATENCY(SHORT)
  ) u_short (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_beat.valid),
      .i_marker (in_beat.marker),
      .i_samples(in_beat.samples),
      .o_valid  (short_beat.valid),
      .o_marker (short_beat.marker),
      .o_samples(short_beat.samples)
  );

  mbf_tap_delay #(
      .LATENCY(LONG)
  ) u_long (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_beat.valid),
      .i_marker (in_beat.marker),
      .i_samples(in_beat.samples),
      .o_valid  (long_beat.valid),
      .o_marker (long_beat.marker),
      .o_samples(long_beat.samples)
  );

  mbf_tap_delay #(
      .LATENCY(BACK)
  ) u_back (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_beat.valid),
      .i_marker (in_beat.marker),
      .i_samples(in_beat.samples),
      .o_valid  (back_beat.valid),
      .o_marker (back_beat.marker),
      .o_samples(back_beat.samples)
  );

  mbf_tap_delay #(
      .LATENCY(BACK_PLAIN)
  ) u_back_plain (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_beat.valid),
      .i_marker (in_beat.marker),
      .i_samples(in_beat.samples),
      .o_valid  (back_plain_beat.valid),
      .o_marker (back_plain_beat.marker),
      .o_samples(back_plain_beat.samples)
  );

  // Compare against the input seen LATENCY edges earlier
  task automatic compare(input string name, input beat_t actual, input int latency, input int now);
    beat_t expected;
    if (now < latency) begin
      expected = '0;
    end else begin
      expected = history[(now-latency)%HISTORY];
    end
    if (actual.valid !== expected.valid) begin
      errors++;
      $display("ERROR %s cycle %0d valid %b, expected %b", name, now, actual.valid, expected.valid);
    end else if (expected.valid) begin
      checked++;
      if (actual !== expected) begin
        errors++;
        $display("ERROR %s cycle %0d beat %h, expected %h", name, now, actual, expected);
      end
    end
  endtask

  int step;

  always @(posedge clk) begin
    if (rst_n) begin
      compare("short", short_beat, SHORT, step);
      compare("long", long_beat, LONG, step);
      compare("back", back_beat, BACK, step);
      compare("back_plain", back_plain_beat, BACK_PLAIN, step);
      history[step%HISTORY] = in_beat;
      step++;
    end
  end

  always @(negedge clk) begin
    in_beat.valid   <= rst_n && ($urandom_range(99) < 60);
    in_beat.marker  <= marker_t'($urandom);
    in_beat.samples <= {$urandom, $urandom};
  end

  initial begin
    errors  = 0;
    checked = 0;
    step    = 0;
    in_beat = '0;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (BEATS) @(posedge clk);
    $display("CHECKED %0d beats", checked);
    if (checked == 0) errors++;
    if (errors != 0) begin
      $display("FAIL tb_tap_delay %0d errors", errors);
      $fatal(1, "FAIL tb_tap_delay");
    end
    $display("PASS tb_tap_delay");
    $finish;
  end

endmodule
/*verilator coverage_on*/
