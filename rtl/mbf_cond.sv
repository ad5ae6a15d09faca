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
  localparam int HP_SHIFT_W = 4;
  localparam int HP_DIGIT_W = 2;
  localparam int HP_DIGITS = HP_SHIFT_W / HP_DIGIT_W;
  localparam int HP_DIGIT_VALUES = 2 ** HP_DIGIT_W;

  // The lane map is split into a selection within a group of lanes and a
  // selection of the group, each a cycle of its own.
  localparam int LANE_SELECT_W = CHANNEL_W / 2;
  localparam int GROUP_SELECT_W = CHANNEL_W - LANE_SELECT_W;
  localparam int GROUP_LANES = 2 ** LANE_SELECT_W;
  localparam int LANE_GROUPS = 2 ** GROUP_SELECT_W;
  localparam int LANE_SLOTS = GROUP_LANES * LANE_GROUPS;

  typedef logic signed [HP_ACC_W-1:0] hp_acc_t;
  typedef logic signed [HP_DIFF_W-1:0] hp_diff_t;

  typedef struct packed {
    logic        overrange;
    adc_sample_t data;
  } lane_sample_t;

  // ==========================================================================
  // Time base
  // ==========================================================================
  // The counters keep their loops local. The sequencer, the register file and
  // the delay buffer read copies that load the same next value, so the copies
  // equal the counters in every cycle and must not be merged with them.
  timestamp_t                   count_r;
  logic       [GAP_COUNT_W-1:0] gap_count_r;
  logic                         last_valid_r;
  (* keep *)timestamp_t                   count_copy_r;
  (* keep *)logic       [GAP_COUNT_W-1:0] gap_count_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r          <= '0;
      count_copy_r     <= '0;
      gap_count_r      <= '0;
      gap_count_copy_r <= '0;
      last_valid_r     <= 1'b0;
    end else begin
      if (i_adc_valid) begin
        count_r      <= count_r + 1'b1;
        count_copy_r <= count_r + 1'b1;
      end
      if (!i_adc_valid && last_valid_r) begin
        gap_count_r      <= gap_count_r + 1'b1;
        gap_count_copy_r <= gap_count_r + 1'b1;
      end
      last_valid_r <= i_adc_valid;
    end
  end

  assign o_sample_count = count_copy_r;
  assign o_gap_count    = gap_count_copy_r;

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
  // Lane map select
  // ==========================================================================
  // Every channel and group takes its own copy of the lane select, so that
  // each copy drives one group multiplexer. The copies of a channel are
  // equal and must not be merged.
  (* keep *) logic [NUM_CHANNELS-1:0][LANE_GROUPS-1:0][LANE_SELECT_W-1:0] lane_select_r;
  logic [NUM_CHANNELS-1:0][GROUP_SELECT_W-1:0] group_select_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int g = 0; g < LANE_GROUPS; g++) begin
        lane_select_r[c][g] <= i_lane_map[c][LANE_SELECT_W-1:0];
      end
      group_select_r[c] <= i_lane_map[c][CHANNEL_W-1:LANE_SELECT_W];
    end
  end

  // ==========================================================================
  // Lane map, selection within each group
  // ==========================================================================
  // Slots past the last lane exist only for a channel count that is not a
  // power of two, and read as zero.
  lane_sample_t [LANE_SLOTS-1:0] lane_slot;

  always_comb begin
    lane_slot = '0;
    for (int l = 0; l < NUM_CHANNELS; l++) begin
      lane_slot[l] = '{overrange: in_overrange_r[l], data: in_data_r[l]};
    end
  end

  logic                                             group_valid_r;
  timestamp_t                                       group_index_r;
  lane_sample_t [NUM_CHANNELS-1:0][LANE_GROUPS-1:0] group_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
    end else begin
      group_valid_r <= in_valid_r;
    end
  end

  // The stages of the lane map load in every cycle. Their contents matter
  // only where the valid beside them is high.
  always_ff @(posedge i_clk) begin
    group_index_r <= in_index_r;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int g = 0; g < LANE_GROUPS; g++) begin
        group_sample_r[c][g] <= lane_slot[g*GROUP_LANES+int'(lane_select_r[c][g])];
      end
    end
  end

  // ==========================================================================
  // Lane map, selection of the group
  // ==========================================================================
  logic                           map_valid_r;
  timestamp_t                     map_index_r;
  adc_sample_t [NUM_CHANNELS-1:0] map_data_r;
  logic        [NUM_CHANNELS-1:0] map_overrange_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_valid_r <= 1'b0;
    end else begin
      map_valid_r <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    map_index_r <= group_index_r;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      map_data_r[c]      <= group_sample_r[c][group_select_r[c]].data;
      map_overrange_r[c] <= group_sample_r[c][group_select_r[c]].overrange;
    end
  end

  // ==========================================================================
  // Settings copies
  // ==========================================================================
  // Each channel takes its own registered copies of the static settings to
  // keep the fanout of the select lines small. The shift is held as one-hot
  // base-4 digits, once for the decay term and once for the input term, so
  // that the mean loop holds no shift decode. The copies are equal and must
  // not be merged.
  typedef logic [HP_DIGITS-1:0][HP_DIGIT_VALUES-1:0] shift_select_t;

  function automatic shift_select_t shift_select(input logic [HP_SHIFT_W-1:0] shift);
    for (int d = 0; d < HP_DIGITS; d++) begin
      shift_select[d] = HP_DIGIT_VALUES'(1) << shift[d*HP_DIGIT_W+:HP_DIGIT_W];
    end
  endfunction

  (* keep *)shift_select_t [NUM_CHANNELS-1:0] decay_select_r;
  (* keep *)shift_select_t [NUM_CHANNELS-1:0] input_select_r;
  (* keep *)logic          [NUM_CHANNELS-1:0] bypass_r;
  logic          [NUM_CHANNELS-1:0] dead_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      decay_select_r[c] <= shift_select(i_hp_shift);
      input_select_r[c] <= shift_select(i_hp_shift);
      bypass_r[c]       <= i_hp_bypass;
      dead_r[c]         <= i_dead_channels[c];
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

    // Shifts by one-hot digits, lowest digit first
    hp_acc_t [HP_DIGITS:0] input_step;
    hp_acc_t [HP_DIGITS:0] decay_step;
    hp_acc_t               input_shifted;
    hp_acc_t               decay_shifted;

    // Each shift is assigned apart from its mask, because the unsigned mask
    // in the same expression would make it a logical shift.
    always_comb begin
      input_step    = '0;
      decay_step    = '0;
      input_step[0] = input_scaled;
      decay_step[0] = mean_r[c];
      for (int d = 0; d < HP_DIGITS; d++) begin
        for (int v = 0; v < HP_DIGIT_VALUES; v++) begin
          input_shifted = input_step[d] >>> (v << (d * HP_DIGIT_W));
          decay_shifted = decay_step[d] >>> (v << (d * HP_DIGIT_W));
          input_step[d+1] = input_step[d+1] | ({HP_ACC_W{input_select_r[c][d][v]}} & input_shifted);
          decay_step[d+1] = decay_step[d+1] | ({HP_ACC_W{decay_select_r[c][d][v]}} & decay_shifted);
        end
      end
    end

    assign input_term = input_step[HP_DIGITS];
    assign decay_term = decay_step[HP_DIGITS];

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

    for (genvar d = 0; d < HP_DIGITS; d++) begin : g_digit
      a_shift_digit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(decay_select_r[c][d]));
    end

    a_shift_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) input_select_r[c] == decay_select_r[c]);

    a_dead_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r && $past(
        dead_r[c]
    ) |-> out_samples_r[c] == '0);

    // Both levels of the lane map give the lane of a one-level crossbar
    logic         [2:0][CHANNEL_W-1:0] lane_history_r;
    lane_sample_t [1:0]                direct_lane_r;

    always_ff @(posedge i_clk) begin
      lane_history_r <= {lane_history_r[1:0], i_lane_map[c]};
      direct_lane_r  <= {direct_lane_r[0], lane_slot[i_lane_map[c]]};
    end

    a_lane_map :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        map_valid_r && (lane_history_r[1] == lane_history_r[2])
        |-> {map_overrange_r[c], map_data_r[c]} == direct_lane_r[1]);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> count_r == $past(
      count_r
  ) + timestamp_t'($past(
      i_adc_valid
  )));

  // The copies that leave the unit equal the counters
  a_count_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_copy_r == count_r) && (gap_count_copy_r == gap_count_r));

  // A sample leaves four cycles after the port with the count of its own cycle
  a_sample_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> $past(
      i_adc_valid, 4
  ) && (out_index_r == $past(
      count_r, 4
  )));

  a_valid_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> (map_valid_r == $past(
      in_valid_r, 2
  )) && (!map_valid_r || (map_index_r == $past(
      in_index_r, 2
  ))));
`endif

endmodule
