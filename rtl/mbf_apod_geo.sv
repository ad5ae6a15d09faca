// ============================================================================
// mbf_apod_geo.sv : lateral gate of every element and beam
// ============================================================================

module mbf_apod_geo
  import mbf_pkg::*;
  import mbf_apod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Line setup: beam directions and the shadow line's settings
    input logic i_setup,
    input direction_t [NUM_BEAMS-1:0] i_setup_direction,
    input spoint_t [NUM_BEAMS-1:0] i_setup_origin,
    input logic [FNUM_W-1:0] i_fnum,
    input logic [BEAM_W-1:0] i_beams,
    input logic i_tap,
    // Elements
    input logic i_setup_elem_valid,
    input logic [CHANNEL_W-1:0] i_setup_channel,
    input element_t i_setup_elem,
    input spoint_t i_setup_pos,
    // Offsets of the element for the acceptance cutoff
    output logic o_elem_valid,
    output logic [CHANNEL_W-1:0] o_elem_channel,
    output normal_t o_normal_sin,
    output normal_t o_normal_cos,
    output logic [NUM_BEAMS-1:0][DIFF_KEEP_W-1:0] o_diff_x,
    output logic [NUM_BEAMS-1:0][DIFF_KEEP_W-1:0] o_diff_z,
    // Gate store read by the zone jobs
    input logic i_line_set,
    input logic i_read,
    input logic i_read_set,
    input logic [SLOT_W-1:0] i_read_slot,
    output logic [LANES-1:0][NUM_BEAMS-1:0][GATE_W-1:0] o_gate
);

  // --------------------------------------------------------------------------
  // Beam directions of the shadow line
  // --------------------------------------------------------------------------
  logic signed [DIR_KEEP_W-1:0] dir_x_r[NUM_BEAMS];
  logic signed [DIR_KEEP_W-1:0] dir_z_r[NUM_BEAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        dir_x_r[b] <= '0;
        dir_z_r[b] <= '0;
      end
    end else if (i_setup) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        dir_x_r[b] <= DIR_KEEP_W'(i_setup_direction[b].sin_v >>> DIR_SHIFT);
        dir_z_r[b] <= DIR_KEEP_W'(i_setup_direction[b].cos_v >>> DIR_SHIFT);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Geometry: gate value per channel and beam
  // --------------------------------------------------------------------------
  // The gate is f_number times the lateral distance in Q16.6 sample units, so
  // 128 x = gate / (4 r) for the normalized lateral position x. A gate is
  // written four cycles after its element and the bounds of the same pair
  // eleven, so the gate is always in place when its slot is evaluated.
  logic                                         geo1_valid_r;
  logic        [  CHANNEL_W-1:0]                geo1_channel_r;
  logic                                         geo1_dead_r;
  normal_t                                      geo1_normal_sin_r;
  normal_t                                      geo1_normal_cos_r;
  logic signed [DIFF_KEEP_W-1:0]                geo1_dx_r         [NUM_BEAMS];
  logic signed [DIFF_KEEP_W-1:0]                geo1_dz_r         [NUM_BEAMS];
  logic                                         geo2_valid_r;
  logic        [  CHANNEL_W-1:0]                geo2_channel_r;
  logic                                         geo2_dead_r;
  logic signed [    PIECE_W-1:0]                geo2_part_r       [NUM_BEAMS] [4];
  logic                                         geo3_valid_r;
  logic        [  CHANNEL_W-1:0]                geo3_channel_r;
  logic                                         geo3_dead_r;
  logic        [     KEPT_W-1:0]                geo3_cross_r      [NUM_BEAMS];
  logic        [  NUM_BEAMS-1:0]                geo3_exact_r;
  logic                                         geo4_valid_r;
  logic        [  CHANNEL_W-1:0]                geo4_channel_r;
  logic                                         geo4_dead_r;
  logic        [  NUM_BEAMS-1:0][LATERAL_W-1:0] geo4_lateral_r;
  logic        [GATE_WORD_W-1:0]                gate_word;
  logic signed [    CROSS_W-1:0]                cross_value       [NUM_BEAMS];
  logic        [     KEPT_W-1:0]                magnitude         [NUM_BEAMS];
  logic signed [DIFF_HIGH_W-1:0]                dx_high           [NUM_BEAMS];
  logic signed [DIFF_HIGH_W-1:0]                dz_high           [NUM_BEAMS];
  logic signed [   DIFF_LOW_W:0]                dx_low            [NUM_BEAMS];
  logic signed [   DIFF_LOW_W:0]                dz_low            [NUM_BEAMS];
  logic signed [ DIR_HIGH_W-1:0]                dir_x_high        [NUM_BEAMS];
  logic signed [ DIR_HIGH_W-1:0]                dir_z_high        [NUM_BEAMS];
  logic signed [    DIR_LOW_W:0]                dir_x_low         [NUM_BEAMS];
  logic signed [    DIR_LOW_W:0]                dir_z_low         [NUM_BEAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geo1_valid_r <= 1'b0;
      geo2_valid_r <= 1'b0;
      geo3_valid_r <= 1'b0;
      geo4_valid_r <= 1'b0;
    end else begin
      geo1_valid_r <= i_setup_elem_valid;
      geo2_valid_r <= geo1_valid_r;
      geo3_valid_r <= geo2_valid_r;
      geo4_valid_r <= geo3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    // Offset of the element from each beam origin
    geo1_channel_r <= i_setup_channel;
    geo1_dead_r    <= i_setup_elem.dead;
    geo1_normal_sin_r <= i_setup_elem.normal_sin;
    geo1_normal_cos_r <= i_setup_elem.normal_cos;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      geo1_dx_r[b] <= DIFF_KEEP_W'(($signed(
          {i_setup_pos.x[SPOS_W-1], i_setup_pos.x}
      ) - $signed(
          {i_setup_origin[b].x[SPOS_W-1], i_setup_origin[b].x}
      )) >>> DIFF_SHIFT);
      geo1_dz_r[b] <= DIFF_KEEP_W'(($signed(
          {i_setup_pos.z[SPOS_W-1], i_setup_pos.z}
      ) - $signed(
          {i_setup_origin[b].z[SPOS_W-1], i_setup_origin[b].z}
      )) >>> DIFF_SHIFT);
    end

    // Cross product in four parts, by the upper and lower parts of offset
    // and direction
    geo2_channel_r <= geo1_channel_r;
    geo2_dead_r    <= geo1_dead_r;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      geo2_part_r[b][0] <= PIECE_W'(dx_high[b]) * PIECE_W'(dir_z_high[b])
                         - PIECE_W'(dz_high[b]) * PIECE_W'(dir_x_high[b]);
      geo2_part_r[b][1] <= PIECE_W'(dx_high[b]) * PIECE_W'(dir_z_low[b])
                         - PIECE_W'(dz_high[b]) * PIECE_W'(dir_x_low[b]);
      geo2_part_r[b][2] <= PIECE_W'(dx_low[b]) * PIECE_W'(dir_z_high[b])
                         - PIECE_W'(dz_low[b]) * PIECE_W'(dir_x_high[b]);
      geo2_part_r[b][3] <= PIECE_W'(dx_low[b]) * PIECE_W'(dir_z_low[b])
                         - PIECE_W'(dz_low[b]) * PIECE_W'(dir_x_low[b]);
    end

    // Cross product above the dropped bits, and whether those are zero
    geo3_channel_r <= geo2_channel_r;
    geo3_dead_r    <= geo2_dead_r;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      geo3_cross_r[b] <= cross_value[b][CROSS_W-1:LATERAL_SHIFT];
      geo3_exact_r[b] <= ~|cross_value[b][LATERAL_SHIFT-1:0];
    end

    // Lateral distance, saturated
    geo4_channel_r <= geo3_channel_r;
    geo4_dead_r    <= geo3_dead_r;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (|magnitude[b][KEPT_W-1:LATERAL_W]) begin
        geo4_lateral_r[b] <= '1;
      end else begin
        geo4_lateral_r[b] <= magnitude[b][LATERAL_W-1:0];
      end
    end
  end

  // Operands split at fixed bits, the low parts without sign
  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      dx_high[b]    = geo1_dx_r[b][DIFF_KEEP_W-1:DIFF_LOW_W];
      dz_high[b]    = geo1_dz_r[b][DIFF_KEEP_W-1:DIFF_LOW_W];
      dx_low[b]     = $signed({1'b0, geo1_dx_r[b][DIFF_LOW_W-1:0]});
      dz_low[b]     = $signed({1'b0, geo1_dz_r[b][DIFF_LOW_W-1:0]});
      dir_x_high[b] = dir_x_r[b][DIR_KEEP_W-1:DIR_LOW_W];
      dir_z_high[b] = dir_z_r[b][DIR_KEEP_W-1:DIR_LOW_W];
      dir_x_low[b]  = $signed({1'b0, dir_x_r[b][DIR_LOW_W-1:0]});
      dir_z_low[b]  = $signed({1'b0, dir_z_r[b][DIR_LOW_W-1:0]});
    end
  end

  // The negated cross product gains a carry into the kept bits only where the
  // dropped bits are all zero.
  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      cross_value[b] = (CROSS_W'(geo2_part_r[b][0]) <<< (DIFF_LOW_W + DIR_LOW_W))
                     + (CROSS_W'(geo2_part_r[b][1]) <<< DIFF_LOW_W)
                     + (CROSS_W'(geo2_part_r[b][2]) <<< DIR_LOW_W)
                     + CROSS_W'(geo2_part_r[b][3]);
      if (geo3_cross_r[b][KEPT_W-1]) begin
        magnitude[b] = ~geo3_cross_r[b] + KEPT_W'(geo3_exact_r[b]);
      end else begin
        magnitude[b] = geo3_cross_r[b];
      end
    end
  end

  // Gate per beam; dead elements, unused beams and tap lines are never inside
  logic [NUM_BEAMS-1:0][SCALED_W-1:0] scaled;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      scaled[b] = geo4_lateral_r[b] * i_fnum;
      if (geo4_dead_r || i_tap || BEAM_W'(b) > i_beams || |scaled[b][SCALED_W-1:GATE_W]) begin
        gate_word[b*GATE_W+:GATE_W] = GATE_OFF;
      end else begin
        gate_word[b*GATE_W+:GATE_W] = scaled[b][GATE_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Gate store: one RAM per lane, current and shadow line
  // --------------------------------------------------------------------------
  for (genvar j = 0; j < LANES; j++) begin : g_store
    logic [GATE_WORD_W-1:0] read_word;

    mbf_ram_tp #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(GATE_WORD_W)
    ) u_store (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (geo4_valid_r && geo4_channel_r[LANE_W-1:0] == LANE_W'(j)),
        .i_wr_addr({~i_line_set, SLOT_W'(geo4_channel_r >> LANE_W)}),
        .i_wr_data(gate_word),
        .i_rd_en  (i_read),
        .i_rd_addr({i_read_set, i_read_slot}),
        .o_rd_data(read_word)
    );

    assign o_gate[j] = read_word;
  end

  // --------------------------------------------------------------------------
  // Element offsets
  // --------------------------------------------------------------------------
  assign o_elem_valid   = geo1_valid_r;
  assign o_elem_channel = geo1_channel_r;
  assign o_normal_sin   = geo1_normal_sin_r;
  assign o_normal_cos   = geo1_normal_cos_r;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      o_diff_x[b] = geo1_dx_r[b];
      o_diff_z[b] = geo1_dz_r[b];
    end
  end

  // Fields of the element that other units use
  logic unused_inputs;
  assign unused_inputs = ^i_setup_elem;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A slot is read for the shadow line only once all its gates are written,
  // and the running line reads the other half of the store
  a_gate_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read && geo4_valid_r |-> {i_read_set, i_read_slot} != {~i_line_set, SLOT_W'(geo4_channel_r >> LANE_W)});
`endif

endmodule
