// ============================================================================
// mbf_rot.sv : phase-rotation weighting
// ============================================================================

module mbf_rot
  import mbf_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  filter_bank_t [             1:0]                i_filter_bank,
    // Setup broadcast (NCO profile per beam, filter bank)
    input  logic                                           i_setup_entry_valid,
    input  line_tag_t                                      i_setup_tag,
    input  bank_set_t                                      i_setup_banks,
    input  line_entry_t                                    i_setup_entry,
    // Front F0
    input  logic                                           i_front_valid,
    input  marker_t                                        i_front_marker,
    input  depth_index_t                                   i_front_depth,
    input  frac_t        [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_frac,
    input  apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_weight,
    input  logic                                           i_advance,
    // F1 samples from the delay buffer
    input  logic                                           i_valid,
    input  marker_t                                        i_marker,
    input  ring_sample_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_sample,
    // Weighted, rotated products
    output logic                                           o_valid,
    output marker_t                                        o_marker,
    output product_t     [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_prod_i,
    output product_t     [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_prod_q
);

  // Input registers, weighted sample, then the CORDIC stages of the lanes
  localparam int LATENCY = ROT_LATENCY;
  localparam int PROFILE_W = $clog2(NCO_PROFILES);
  localparam int GROUP_CHANNELS = (NUM_CHANNELS < 8) ? NUM_CHANNELS : 8;
  localparam int GROUPS = NUM_CHANNELS / GROUP_CHANNELS;

  // --------------------------------------------------------------------------
  // Shadow line
  // --------------------------------------------------------------------------
  logic                                     shadow_pending_r;
  line_tag_t                                shadow_tag_r;
  logic                                     shadow_bank_r;
  logic                                     shadow_tap_r;
  logic      [NUM_BEAMS-1:0][PROFILE_W-1:0] shadow_profile_r;

  logic                                     start_now;
  logic                                     line_switch;
  logic                                     sample_step;

  assign start_now   = i_front_valid && i_front_marker.start && !i_front_marker.token;
  assign line_switch = i_advance && start_now;
  assign sample_step = i_advance && i_front_valid && !i_front_marker.token;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_pending_r <= 1'b0;
      shadow_tag_r     <= '0;
      shadow_bank_r    <= 1'b0;
      shadow_tap_r     <= 1'b0;
      shadow_profile_r <= '0;
    end else begin
      if (i_setup_entry_valid) begin
        shadow_pending_r <= 1'b1;
        shadow_tag_r     <= i_setup_tag;
        shadow_bank_r    <= i_setup_banks[TABLE_FILT];
        shadow_tap_r     <= i_setup_entry.out_mode == OUT_TAP;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          shadow_profile_r[b] <= i_setup_entry.beam[b].nco_profile;
        end
      end else if (line_switch) begin
        shadow_pending_r <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // NCO profiles
  // --------------------------------------------------------------------------
  // Every beam keeps registered copies of its shadow and line profiles, so
  // that the filter bank does not lead into the NCO arithmetic. A bank in use
  // cannot be written, so the copies equal the bank for as long as they are
  // used.
  logic                                           shadow_bank_nxt;
  logic         [NUM_BEAMS-1:0][   PROFILE_W-1:0] shadow_profile_nxt;
  nco_segment_t [NUM_BEAMS-1:0][NCO_SEGMENTS-1:0] shadow_segments_r;
  nco_segment_t [NUM_BEAMS-1:0][NCO_SEGMENTS-1:0] line_segments_r;

  always_comb begin
    shadow_bank_nxt    = shadow_bank_r;
    shadow_profile_nxt = shadow_profile_r;
    if (i_setup_entry_valid) begin
      shadow_bank_nxt = i_setup_banks[TABLE_FILT];
      for (int b = 0; b < NUM_BEAMS; b++) begin
        shadow_profile_nxt[b] = i_setup_entry.beam[b].nco_profile;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      shadow_segments_r[b] <= i_filter_bank[shadow_bank_nxt].nco[shadow_profile_nxt[b]];
      if (line_switch) begin
        line_segments_r[b] <= shadow_segments_r[b];
      end
    end
  end

  // --------------------------------------------------------------------------
  // NCO per beam
  // --------------------------------------------------------------------------
  logic [NUM_BEAMS-1:0][ NCO_FREQ_W-1:0] omega_f1;
  logic [NUM_BEAMS-1:0][NCO_PHASE_W-1:0] theta_f1;
  logic [NUM_BEAMS-1:0]                  nco_ready;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_nco
    mbf_rot_nco u_nco (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_setup          (i_setup_entry_valid),
        .i_setup_start    (i_setup_entry.start_sample),
        .i_shadow_segments(shadow_segments_r[b]),
        .o_setup_ready    (nco_ready[b]),
        .i_start          (start_now),
        .i_step           (sample_step),
        .i_depth          (i_front_depth),
        .i_line_segments  (line_segments_r[b]),
        .o_omega          (omega_f1[b]),
        .o_theta          (theta_f1[b])
    );
  end

  // --------------------------------------------------------------------------
  // F1 weight and fraction
  // --------------------------------------------------------------------------
  // These registers load in every cycle rather than on i_advance, which comes
  // late from the front handshake and would otherwise enable thousands of
  // bits. Only a beat that i_valid marks is used, and its values were loaded
  // in the cycle that advanced it.
  apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] weight_f1_r;
  frac_t        [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] frac_f1_r;

  // A token carries no data, so its weights are forced to zero
  always_ff @(posedge i_clk) begin
    weight_f1_r <= i_front_marker.token ? '0 : i_weight;
    frac_f1_r   <= i_frac;
  end

  // --------------------------------------------------------------------------
  // F2 lane inputs
  // --------------------------------------------------------------------------
  // The samples from the delay buffer are registered where they enter, and
  // the weights and fractions a second time to stay with them.
  sample_t      [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] sample_f2_r;
  apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] weight_f2_r;
  frac_t        [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] frac_f2_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        sample_f2_r[c][b] <= i_sample[c][b].value;
      end
    end
    weight_f2_r <= weight_f1_r;
    frac_f2_r   <= frac_f1_r;
  end

  // Each group of lanes reads its own copy of the NCO outputs, so that an NCO
  // register drives only the copies. The copies are equal, so they are kept
  // apart from each other in synthesis.
  (* keep *)logic [GROUPS-1:0][NUM_BEAMS-1:0][ NCO_FREQ_W-1:0] omega_f2_r;

  (* keep *)logic [GROUPS-1:0][NUM_BEAMS-1:0][NCO_PHASE_W-1:0] theta_f2_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      omega_f2_r[g] <= omega_f1;
      theta_f2_r[g] <= theta_f1;
    end
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
      mbf_rot_lane u_lane (
          .i_clk   (i_clk),
          .i_weight(weight_f2_r[c][b]),
          .i_sample(sample_f2_r[c][b]),
          .i_frac  (frac_f2_r[c][b]),
          .i_omega (omega_f2_r[c/GROUP_CHANNELS][b]),
          .i_theta (theta_f2_r[c/GROUP_CHANNELS][b]),
          .o_prod_i(o_prod_i[c][b]),
          .o_prod_q(o_prod_q[c][b])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Valid and marker delay
  // --------------------------------------------------------------------------
  logic    [LATENCY-1:0] valid_r;
  marker_t [LATENCY-1:0] marker_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      marker_r <= '0;
    end else begin
      valid_r  <= {valid_r[LATENCY-2:0], i_valid};
      marker_r <= {marker_r[LATENCY-2:0], i_marker};
    end
  end

  assign o_valid  = valid_r[LATENCY-1];
  assign o_marker = marker_r[LATENCY-1];

  // Fields of the broadcast that other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_setup_entry, i_sample, i_filter_bank};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY >= 3)
    else $error("mbf_rot: latency %0d is below the input and two lane registers", LATENCY);
    assert (NUM_CHANNELS % GROUP_CHANNELS == 0)
    else $error("mbf_rot: %0d channels in groups of %0d", NUM_CHANNELS, GROUP_CHANNELS);
  end

  logic f1_valid_r;
  marker_t f1_marker_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r  <= 1'b0;
      f1_marker_r <= '0;
    end else begin
      f1_valid_r <= i_advance && i_front_valid;
      if (i_advance) begin
        f1_marker_r <= i_front_marker;
      end
    end
  end

  a_f1_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> f1_valid_r);

  a_f1_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_marker == f1_marker_r);

  a_advance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> i_front_valid);

  a_setup_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup_entry_valid |-> !shadow_pending_r);

  a_switch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_switch |-> shadow_pending_r && shadow_tag_r == i_front_marker.tag);

  // Tap lines carry zero weights, so their NCO may still be settling
  a_switch_nco_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_switch && !shadow_tap_r |-> &nco_ready);

  // F2: every group copy follows its NCO by one cycle, a token beat meets
  // zero weights, and the start beat of a line meets the zero phase of every
  // NCO
  for (genvar g = 0; g < GROUPS; g++) begin : g_group_check
    a_omega_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) omega_f2_r[g] == $past(omega_f1));

    a_theta_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) theta_f2_r[g] == $past(theta_f1));

    a_start_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[0] && marker_r[0].start && !marker_r[0].token |-> theta_f2_r[g] == '0);
  end

  a_token_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[0] && marker_r[0].token |-> weight_f2_r == '0);
`endif

endmodule
