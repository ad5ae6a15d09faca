// ============================================================================
// mbf_cond.sv : ADC lane mapping, dead-channel mask, DC high-pass
// ============================================================================

module mbf_cond
  import mbf_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // Static settings
    input  logic                                           i_hp_bypass,
    input  logic         [             3:0]                i_hp_shift,
    input  logic         [NUM_CHANNELS-1:0][CHANNEL_W-1:0] i_lane_map,
    input  logic         [NUM_CHANNELS-1:0]                i_dead_channels,
    // ADC lanes
    input  logic                                           i_adc_valid,
    input  logic         [NUM_CHANNELS-1:0][    ADC_W-1:0] i_adc_data,
    input  logic         [NUM_CHANNELS-1:0]                i_adc_overrange,
    // Time base
    output timestamp_t                                     o_sample_count,
    output logic         [ GAP_COUNT_W-1:0]                o_gap_count,
    // Conditioned samples, channel order
    output logic                                           o_valid,
    output timestamp_t                                     o_index,
    output ring_sample_t [NUM_CHANNELS-1:0]                o_samples
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int HP_FRAC = 16;
  localparam int HP_ACC_W = ADC_W + HP_FRAC;
  localparam int HP_DIFF_W = HP_ACC_W + 1;

  typedef logic signed [HP_ACC_W-1:0] hp_acc_t;
  typedef logic signed [HP_DIFF_W-1:0] hp_diff_t;

  // ==========================================================================
  // Time base
  // ==========================================================================
  timestamp_t                   count_r;
  logic       [GAP_COUNT_W-1:0] gap_count_r;
  logic                         last_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      gap_count_r  <= '0;
      last_valid_r <= 1'b0;
    end else begin
      if (i_adc_valid) begin
        count_r <= count_r + 1'b1;
      end
      if (!i_adc_valid && last_valid_r) begin
        gap_count_r <= gap_count_r + 1'b1;
      end
      last_valid_r <= i_adc_valid;
    end
  end

  assign o_sample_count = count_r;
  assign o_gap_count    = gap_count_r;

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic                                     in_valid_r;
  timestamp_t                               in_index_r;
  logic       [NUM_CHANNELS-1:0][ADC_W-1:0] in_data_r;
  logic       [NUM_CHANNELS-1:0]            in_overrange_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_adc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adc_valid) begin
      in_index_r     <= count_r;
      in_data_r      <= i_adc_data;
      in_overrange_r <= i_adc_overrange;
    end
  end

  // ==========================================================================
  // Lane map
  // ==========================================================================
  logic                           map_valid_r;
  timestamp_t                     map_index_r;
  adc_sample_t [NUM_CHANNELS-1:0] map_data_r;
  logic        [NUM_CHANNELS-1:0] map_overrange_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r <= 1'b0;
    end else begin
      map_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      map_index_r <= in_index_r;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        map_data_r[c]      <= in_data_r[i_lane_map[c]];
        map_overrange_r[c] <= in_overrange_r[i_lane_map[c]];
      end
    end
  end

  // ==========================================================================
  // Settings copies
  // ==========================================================================
  // Each channel takes its own registered copy of the static settings to keep
  // the fanout of the shift and select lines small. The copies are equal, so
  // synthesis must be told not to merge them.
  logic [NUM_CHANNELS-1:0][3:0] shift_r;
  logic [NUM_CHANNELS-1:0]      bypass_r;
  logic [NUM_CHANNELS-1:0]      dead_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      shift_r[c]  <= i_hp_shift;
      bypass_r[c] <= i_hp_bypass;
      dead_r[c]   <= i_dead_channels[c];
    end
  end

  // ==========================================================================
  // High-pass
  // ==========================================================================
  // The mean is kept in HP_FRAC fractional bits, so the input term
  // x * 2^(HP_FRAC - shift) is exact and only the decay term is truncated.
  hp_acc_t      [NUM_CHANNELS-1:0] mean_r;
  hp_acc_t      [NUM_CHANNELS-1:0] mean_nxt;
  ring_sample_t [NUM_CHANNELS-1:0] out_sample_nxt;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    hp_acc_t                    input_scaled;
    hp_acc_t                    input_term;
    hp_acc_t                    decay_term;
    // The fraction bits of the difference are dropped by the rounding
    /* verilator lint_off UNUSEDSIGNAL */
    hp_diff_t                   difference;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [SAMPLE_W-1:0] filtered;
    logic signed [SAMPLE_W-1:0] bypassed;

    assign input_scaled = hp_acc_t'(signed'(map_data_r[c])) <<< HP_FRAC;
    assign input_term = input_scaled >>> shift_r[c];
    assign decay_term = mean_r[c] >>> shift_r[c];
    assign mean_nxt[c] = mean_r[c] - decay_term + input_term;

    // Round half up. The difference of two 14-bit values always fits SAMPLE_W.
    assign difference = hp_diff_t'(input_scaled) - hp_diff_t'(mean_r[c])
                      + hp_diff_t'(2 ** (HP_FRAC - 1));
    assign filtered = difference[HP_FRAC+:SAMPLE_W];
    assign bypassed = SAMPLE_W'(signed'(map_data_r[c]));

    always_comb begin
      out_sample_nxt[c] = '0;
      if (!dead_r[c]) begin
        out_sample_nxt[c].value     = bypass_r[c] ? bypassed : filtered;
        out_sample_nxt[c].overrange = map_overrange_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_r <= '0;
    end else if (map_valid_r) begin
      mean_r <= mean_nxt;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  logic                            out_valid_r;
  timestamp_t                      out_index_r;
  ring_sample_t [NUM_CHANNELS-1:0] out_samples_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= map_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (map_valid_r) begin
      out_index_r   <= map_index_r;
      out_samples_r <= out_sample_nxt;
    end
  end

  assign o_valid   = out_valid_r;
  assign o_index   = out_index_r;
  assign o_samples = out_samples_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  localparam hp_acc_t MEAN_MIN = hp_acc_t'(-(2 ** (ADC_W - 1))) <<< HP_FRAC;
  localparam hp_acc_t MEAN_MAX = (hp_acc_t'(2 ** (ADC_W - 1) - 1) <<< HP_FRAC) + hp_acc_t'(2 ** (HP_FRAC - 1));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    // The mean stays inside the input range, which keeps the output in SAMPLE_W
    a_mean_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (mean_r[c] >= MEAN_MIN) && (mean_r[c] <= MEAN_MAX));

    a_output_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        map_valid_r |-> (g_channel[c].difference[HP_DIFF_W-1:HP_FRAC+SAMPLE_W-1] == '0)
                     || (g_channel[c].difference[HP_DIFF_W-1:HP_FRAC+SAMPLE_W-1] == '1));

    a_dead_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r && $past(
        dead_r[c]
    ) |-> out_samples_r[c] == '0);
  end

  timestamp_t expected_index_r;
  logic       index_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_seen_r <= 1'b0;
    end else if (out_valid_r) begin
      index_seen_r     <= 1'b1;
      expected_index_r <= out_index_r + 1'b1;
    end
  end

  a_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && index_seen_r |-> out_index_r == expected_index_r);

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> count_r == $past(count_r) + timestamp_t'($past(i_adc_valid)));
`endif

endmodule
