// ============================================================================
// mbf_apod_out.sv : weight sets, outputs and readiness of the front
// ============================================================================

module mbf_apod_out
  import mbf_pkg::*;
  import mbf_apod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Front F0 and the beat ahead
    input logic i_front_valid,
    input marker_t i_front_marker,
    input logic i_start,
    input logic i_sample,
    input logic i_advance,
    input logic i_switch,
    input logic i_zone_end,
    input logic i_ahead_valid,
    input marker_t i_ahead_marker,
    // Line state
    input logic i_shadow_tap,
    input logic i_shadow_tap_next,
    input logic i_shadow_ready_next,
    input logic i_line_tap,
    input logic i_epoch,
    input logic [ZONE_W-1:0] i_zone_pos,
    input logic i_stage_valid,
    // Weights from the evaluation pipeline
    input logic i_eval_write,
    input job_tag_t i_eval_tag,
    input apod_weight_t [LANES-1:0][NUM_BEAMS-1:0] i_eval_weight,
    // Outputs of F0
    output logic o_ready,
    output apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_weight,
    output pair_flags_t o_active,
    output logic [1:0][NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_active_ahead
);

  // --------------------------------------------------------------------------
  // Weight sets
  // --------------------------------------------------------------------------
  weight_set_t current_r;
  weight_set_t next_r;
  weight_set_t stage_r;
  weight_set_t shadow0_r;
  weight_set_t shadow1_r;

  always_ff @(posedge i_clk) begin
    if (i_switch) begin
      current_r <= shadow0_r;
      next_r    <= shadow1_r;
    end else if (i_zone_end) begin
      current_r <= next_r;
      next_r    <= stage_r;
    end

    if (i_eval_write) begin
      for (int j = 0; j < LANES; j++) begin
        case (i_eval_tag.dest)
          DEST_STAGE: begin
            if (i_eval_tag.epoch == i_epoch) begin
              stage_r[LANES*i_eval_tag.slot+j] <= i_eval_weight[j];
            end
          end
          DEST_SHADOW0: shadow0_r[LANES*i_eval_tag.slot+j] <= i_eval_weight[j];
          default:      shadow1_r[LANES*i_eval_tag.slot+j] <= i_eval_weight[j];
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  logic gate_off;

  assign gate_off = !i_front_valid || i_front_marker.token || (i_start ? i_shadow_tap : i_line_tap);

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (gate_off) begin
          o_weight[c][b] = '0;
          o_active[c][b] = 1'b0;
        end else if (i_start) begin
          o_weight[c][b] = shadow0_r[c][b];
          o_active[c][b] = |shadow0_r[c][b] || |shadow1_r[c][b];
        end else begin
          o_weight[c][b] = current_r[c][b];
          o_active[c][b] = |current_r[c][b] || |next_r[c][b];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Activity of the next cycle
  // --------------------------------------------------------------------------
  // The weight sets and the front that each outcome of this cycle's advance
  // leaves give the activity of the next cycle. Only a set's nonzero flags
  // are needed, so the written lanes are reduced before the selection.
  pair_flags_t current_nonzero;
  pair_flags_t next_nonzero;
  pair_flags_t stage_nonzero;
  pair_flags_t shadow0_nonzero;
  pair_flags_t shadow1_nonzero;
  pair_flags_t shadow0_next;
  pair_flags_t shadow1_next;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        logic slot_hit;
        logic lane_nonzero;
        current_nonzero[c][b] = |current_r[c][b];
        next_nonzero[c][b] = |next_r[c][b];
        stage_nonzero[c][b] = |stage_r[c][b];
        shadow0_nonzero[c][b] = |shadow0_r[c][b];
        shadow1_nonzero[c][b] = |shadow1_r[c][b];
        slot_hit = i_eval_write && (i_eval_tag.slot == SLOT_W'(c / LANES));
        lane_nonzero = |i_eval_weight[c%LANES][b];
        shadow0_next[c][b]    = (slot_hit && (i_eval_tag.dest == DEST_SHADOW0)) ? lane_nonzero
                                                                             : shadow0_nonzero[c][b];
        shadow1_next[c][b]    = (slot_hit && (i_eval_tag.dest != DEST_STAGE)
                                 && (i_eval_tag.dest != DEST_SHADOW0)) ? lane_nonzero
                                                                     : shadow1_nonzero[c][b];
      end
    end
  end

  logic [1:0] ready_case;
  logic       ready_r;
  logic       stage_landed;

  assign stage_landed      = i_eval_write && (i_eval_tag.dest == DEST_STAGE)
                          && (i_eval_tag.epoch == i_epoch) && (&i_eval_tag.slot);

  for (genvar k = 0; k < 2; k++) begin : g_ahead
    logic        switch_case;
    logic        zone_case;
    logic        valid_case;
    logic        token_case;
    logic        start_case;
    logic        line_tap_case;
    logic        gate_off_case;
    pair_flags_t current_case;
    pair_flags_t next_case;
    logic        zone_last_case;
    logic        stage_valid_case;

    assign switch_case = (k == 1) && i_start;
    assign zone_case = (k == 1) && i_sample && (&i_zone_pos);
    assign valid_case = ((k == 1) || !i_front_valid) ? i_ahead_valid : i_front_valid;
    assign token_case = ((k == 1) || !i_front_valid) ? i_ahead_marker.token : i_front_marker.token;
    assign start_case    = valid_case && !token_case
                        && (((k == 1) || !i_front_valid) ? i_ahead_marker.start : i_front_marker.start);
    assign line_tap_case = switch_case ? i_shadow_tap : i_line_tap;
    assign gate_off_case = !valid_case || token_case
                        || (start_case ? i_shadow_tap_next : line_tap_case);
    assign current_case  = switch_case ? shadow0_nonzero
                         : (zone_case ? next_nonzero : current_nonzero);
    assign next_case = switch_case ? shadow1_nonzero : (zone_case ? stage_nonzero : next_nonzero);

    // Readiness terms
    assign zone_last_case   = switch_case ? 1'b0
                            : (((k == 1) && i_sample) ? (i_zone_pos == ZONE_W'(2**ZONE_W - 2))
                                                        : (&i_zone_pos));
    assign stage_valid_case = !switch_case && (stage_landed || (!zone_case && i_stage_valid));
    assign ready_case[k]    = !(start_case && !(i_shadow_tap_next || i_shadow_ready_next))
                           && !(valid_case && !start_case && !token_case && zone_last_case
                                && !stage_valid_case);

    always_comb begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < NUM_BEAMS; b++) begin
          if (gate_off_case) begin
            o_active_ahead[k][c][b] = 1'b0;
          end else if (start_case) begin
            o_active_ahead[k][c][b] = shadow0_next[c][b] || shadow1_next[c][b];
          end else begin
            o_active_ahead[k][c][b] = current_case[c][b] || next_case[c][b];
          end
        end
      end
    end
  end

  // A reset of the front leaves F0 empty, where the engine is ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b1;
    end else begin
      ready_r <= i_advance ? ready_case[1] : ready_case[0];
    end
  end

  assign o_ready = ready_r;

  // Marker fields that other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_front_marker.last, i_front_marker.tag, i_ahead_marker.last,
                           i_ahead_marker.tag};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_advance_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_ready);

  a_token_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_front_valid && i_front_marker.token |-> o_ready);
`endif

endmodule
