// ============================================================================
// tb_cond.sv : channel conditioning unit test against a reference model
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_cond;
  import mbf_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CYCLE_LIMIT = 200000;
  localparam int LATENCY = 4;
  localparam int HP_FRAC = 16;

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
      $display("FAIL tb_cond watchdog at cycle %0d", cycle);
      $fatal(1, "FAIL tb_cond watchdog");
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
  logic                                           hp_bypass;
  logic         [             3:0]                hp_shift;
  logic         [NUM_CHANNELS-1:0][CHANNEL_W-1:0] lane_map;
  logic         [NUM_CHANNELS-1:0]                dead_channels;
  logic                                           adc_valid;
  logic         [NUM_CHANNELS-1:0][    ADC_W-1:0] adc_data;
  logic         [NUM_CHANNELS-1:0]                adc_overrange;
  timestamp_t                                     sample_count;
  logic         [ GAP_COUNT_W-1:0]                gap_count;
  logic                                           out_valid;
  timestamp_t                                     out_index;
  ring_sample_t [NUM_CHANNELS-1:0]                out_samples;

  mbf_cond u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_hp_bypass    (hp_bypass),
      .i_hp_shift     (hp_shift),
      .i_lane_map     (lane_map),
      .i_dead_channels(dead_channels),
      .i_adc_valid    (adc_valid),
      .i_adc_data     (adc_data),
      .i_adc_overrange(adc_overrange),
      .o_sample_count (sample_count),
      .o_gap_count    (gap_count),
      .o_valid        (out_valid),
      .o_index        (out_index),
      .o_samples      (out_samples)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  localparam int DATA_RANDOM = 0;
  localparam int DATA_DC = 1;
  localparam int DATA_EXTREME = 2;

  int gap_percent;
  bit scripted_valid;
  int data_mode;

  // Floor division by a power of two, written without shifts
  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if ((value % divisor != 0) && (value < 0)) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  longint     mean             [NUM_CHANNELS];
  real        mean_real        [NUM_CHANNELS];
  timestamp_t model_count;
  int         model_gaps;
  bit         model_last_valid;
  real        worst_real_error;
  longint     dc_residual;

  typedef struct {
    int           due;
    timestamp_t   index;
    ring_sample_t samples[NUM_CHANNELS];
  } expect_t;

  expect_t expect_queue[$];

  task automatic model_reset();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      mean[c]      = 0;
      mean_real[c] = 0.0;
    end
    model_count      = '0;
    model_gaps       = 0;
    model_last_valid = 1'b0;
    expect_queue.delete();
  endtask

  task automatic model_sample();
    expect_t expected;
    longint  step;
    real     difference;
    step           = longint'(1) << hp_shift;
    expected.due   = cycle + LATENCY;
    expected.index = model_count;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int     lane;
      longint x;
      longint y;
      lane = int'(lane_map[c]);
      x    = longint'(signed'(adc_data[lane]));
      // y = x - m rounded half up, then m += (x - m) / 2^shift with the
      // decay term truncated
      y = floor_div(x * 65536 - mean[c] + 32768, 65536);
      if (y > 16383 || y < -16384) begin
        fail($sformatf("model output %0d out of range", y));
      end
      if (dead_channels[c]) begin
        expected.samples[c] = '0;
      end else begin
        expected.samples[c].value     = hp_bypass ? SAMPLE_W'(x) : SAMPLE_W'(y);
        expected.samples[c].overrange = adc_overrange[lane];
      end
      mean[c]      = mean[c] - floor_div(mean[c], step) + x * (65536 / step);
      mean_real[c] = mean_real[c] + (real'(x) - mean_real[c]) / real'(step);
      difference   = real'(mean[c]) / 65536.0 - mean_real[c];
      if (difference < 0.0) difference = -difference;
      if (difference > worst_real_error) worst_real_error = difference;
      if ((data_mode == DATA_DC) && (model_count > 2000) && !hp_bypass) begin
        if (y < 0) y = -y;
        if (y > dc_residual) dc_residual = y;
      end
    end
    expect_queue.push_back(expected);
    model_count = model_count + 1'b1;
  endtask

  int checked_samples;

  always @(posedge clk) begin
    if (rst_n) begin
      // Time base
      if (sample_count !== model_count) begin
        fail($sformatf("sample count %0d, expected %0d", sample_count, model_count));
      end
      if (gap_count !== GAP_COUNT_W'(model_gaps)) begin
        fail($sformatf("gap count %0d, expected %0d", gap_count, model_gaps));
      end

      // Outputs
      if (out_valid) begin
        if (expect_queue.size() == 0) begin
          fail("output without input");
        end else begin
          expect_t expected;
          expected = expect_queue.pop_front();
          if (expected.due != cycle) begin
            fail($sformatf("latency %0d, expected %0d", cycle - expected.due + LATENCY, LATENCY));
          end
          if (out_index !== expected.index) begin
            fail($sformatf("index %0d, expected %0d", out_index, expected.index));
          end
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            checked_samples++;
            if (out_samples[c] !== expected.samples[c]) begin
              fail($sformatf(
                   "index %0d channel %0d sample %h, expected %h",
                   expected.index,
                   c,
                   out_samples[c],
                   expected.samples[c]
                   ));
            end
          end
        end
      end else if ((expect_queue.size() != 0) && (expect_queue[0].due <= cycle)) begin
        fail("output missing");
        void'(expect_queue.pop_front());
      end

      // Model update for the sample at the ports now
      if (adc_valid) begin
        model_sample();
      end else if (model_last_valid) begin
        model_gaps++;
      end
      model_last_valid = adc_valid;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int dc_level[NUM_CHANNELS];

  always @(negedge clk) begin
    if (!rst_n) begin
      adc_valid <= 1'b0;
    end else begin
      if (!scripted_valid) adc_valid <= ($urandom_range(99) >= gap_percent);
      for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
        case (data_mode)
          DATA_DC:      adc_data[lane] <= ADC_W'(dc_level[lane] + $urandom_range(2));
          DATA_EXTREME: adc_data[lane] <= $urandom_range(1) ? 14'h1FFF : 14'h2000;
          default:      adc_data[lane] <= ADC_W'($urandom);
        endcase
        adc_overrange[lane] <= ($urandom_range(99) < 5);
      end
    end
  end

  task automatic run_phase(input string name, input int samples, input bit permute,
                           input int dead_percent, input int shift, input bit bypass,
                           input int gaps, input int mode);
    int order[NUM_CHANNELS];
    rst_n = 1'b0;
    @(negedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      order[c] = c;
    end
    order.shuffle();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      lane_map[c] = permute ? CHANNEL_W'(order[c]) : CHANNEL_W'($urandom_range(NUM_CHANNELS - 1));
      dead_channels[c] = ($urandom_range(99) < dead_percent);
      dc_level[c] = $urandom_range(16383) - 8192;
    end
    hp_shift    = 4'(shift);
    hp_bypass   = bypass;
    gap_percent = gaps;
    data_mode   = mode;
    repeat (2) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    repeat (samples) @(posedge clk);
    gap_percent = 100;
    repeat (LATENCY + 4) @(posedge clk);
    if (expect_queue.size() != 0) begin
      fail($sformatf("%s: %0d outputs never came", name, expect_queue.size()));
    end
    $display("PHASE %s shift %0d bypass %0d dead %0d%% gaps %0d%% gaps counted %0d", name, shift,
             bypass, dead_percent, gaps, model_gaps);
  endtask

  // Gaps of one low cycle each after a valid cycle that stands for a trigger.
  // The count must move on by exactly the number of gaps, and with 256 of
  // them a count of eight bits would show the trigger's count again.
  task automatic gaps_across_line(int gaps);
    logic [GAP_COUNT_W-1:0] line_gaps;
    scripted_valid = 1'b1;
    @(negedge clk);
    adc_valid <= 1'b1;
    @(negedge clk);
    line_gaps = gap_count;
    for (int g = 0; g < gaps; g++) begin
      @(negedge clk);
      adc_valid <= 1'b0;
      @(negedge clk);
      adc_valid <= 1'b1;
    end
    repeat (2) @(negedge clk);
    if (int'(GAP_COUNT_W'(gap_count - line_gaps)) != gaps) begin
      fail($sformatf("%0d gaps across a line moved the count from %0d to %0d", gaps, line_gaps,
                     gap_count));
    end
    $display("GAPS %0d across a line, count %0d to %0d", gaps, line_gaps, gap_count);
    scripted_valid = 1'b0;
  endtask

  initial begin
    errors           = 0;
    scripted_valid   = 1'b0;
    checked_samples  = 0;
    worst_real_error = 0.0;
    dc_residual      = 0;
    gap_percent      = 100;
    data_mode        = DATA_RANDOM;
    hp_bypass        = 1'b0;
    hp_shift         = '0;
    lane_map         = '0;
    dead_channels    = '0;
    adc_valid        = 1'b0;
    adc_data         = '0;
    adc_overrange    = '0;
    rst_n            = 1'b0;
    model_reset();

    run_phase("map", 400, 1'b1, 0, 6, 1'b1, 0, DATA_RANDOM);
    run_phase("fanout", 400, 1'b0, 0, 3, 1'b0, 10, DATA_RANDOM);
    run_phase("dead", 400, 1'b1, 15, 2, 1'b0, 5, DATA_RANDOM);
    run_phase("extreme", 300, 1'b1, 5, 0, 1'b0, 0, DATA_EXTREME);
    run_phase("dc", 3000, 1'b1, 5, 7, 1'b0, 3, DATA_DC);
    for (int shift = 0; shift < 16; shift++) begin
      run_phase("shift", 200, 1'b0, 10, shift, 1'b0, 20, DATA_RANDOM);
    end
    run_phase("gaps", 600, 1'b1, 10, 15, 1'b0, 50, DATA_RANDOM);
    run_phase("wrap", 100, 1'b1, 0, 4, 1'b0, 0, DATA_RANDOM);
    gaps_across_line(256);
    gaps_across_line(257);
    repeat (LATENCY + 4) @(posedge clk);
    if (expect_queue.size() != 0) fail("wrap: outputs never came");

    $display("DC residual %0d LSB after settling", dc_residual);
    if (dc_residual > 4) begin
      fail("high-pass leaves a DC residual");
    end
    $display("CHECKED %0d samples, model mean within %f of the exact average", checked_samples,
             worst_real_error);
    if (worst_real_error > 1.0) begin
      fail("integer mean drifted from the exact average");
    end
    if (checked_samples == 0) begin
      fail("nothing was checked");
    end
    if (errors != 0) begin
      $display("FAIL tb_cond %0d errors", errors);
      $fatal(1, "FAIL tb_cond");
    end
    $display("PASS tb_cond");
    $finish;
  end

endmodule
/*verilator coverage_on*/
