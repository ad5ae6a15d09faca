// ============================================================================
// mbf_apod.sv : aperture and apodization engine
// ============================================================================

module mbf_apod
  import mbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Window tables of both banks
    input apod_weight_t [1:0][APOD_ENTRIES-1:0] i_apod_table,
    // Setup broadcast
    input logic i_setup_entry_valid,
    input line_tag_t i_setup_tag,
    input bank_set_t i_setup_banks,
    input line_entry_t i_setup_entry,
    input spoint_t [NUM_BEAMS-1:0] i_setup_origin,
    input logic i_setup_elem_valid,
    input logic [CHANNEL_W-1:0] i_setup_channel,
    input element_t i_setup_elem,
    input spoint_t i_setup_pos,
    input logic i_setup_done,
    // Front F0
    input logic i_front_valid,
    input marker_t i_front_marker,
    input depth_index_t i_front_depth,
    input logic i_advance,
    output logic o_ready,
    output apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_weight,
    // Nonzero weight in the current or next zone
    output logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_active,
    // F0 after the next enable of the delay engine
    input logic i_ahead_valid,
    input marker_t i_ahead_marker,
    // o_active of the next cycle, [1] if the front advances and [0] if it holds
    output logic [1:0][NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_active_ahead
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int LANES = 8;
  localparam int LANE_W = $clog2(LANES);
  localparam int SLOTS = NUM_CHANNELS / LANES;
  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int ZONE_W = 4;
  localparam int ZONE_INDEX_W = 13;
  localparam int BOUND_W = 2 * ZONE_INDEX_W;
  localparam int BOUND_WORD_W = NUM_BEAMS * BOUND_W;
  localparam int SIN_W = 13;
  localparam int OFFSET_W = 23;
  localparam int STEP_W = 22;
  localparam int SLOT_COUNT_W = LANE_W + 1;
  localparam int LANDED_W = SLOT_W + 2;
  localparam int RECIP_W = 28;
  localparam int GATE_W = 26;
  localparam int GATE_WORD_W = NUM_BEAMS * GATE_W;
  localparam int STORE_DEPTH = 2 << SLOT_W;

  localparam int DIFF_W = SPOS_W + 1;
  localparam int DIFF_SHIFT = 6;
  localparam int DIFF_KEEP_W = DIFF_W - DIFF_SHIFT;
  localparam int DIR_SHIFT = 5;
  localparam int DIR_KEEP_W = DIR_W - DIR_SHIFT;
  localparam int CROSS_W = DIFF_KEEP_W + DIR_KEEP_W + 1;
  localparam int DIFF_LOW_W = 11;
  localparam int DIFF_HIGH_W = DIFF_KEEP_W - DIFF_LOW_W;
  localparam int DIR_LOW_W = 10;
  localparam int DIR_HIGH_W = DIR_KEEP_W - DIR_LOW_W;
  localparam int PIECE_W = DIFF_HIGH_W + DIR_LOW_W + 2;
  localparam int LATERAL_SHIFT = 18;
  localparam int LATERAL_W = 22;
  localparam int KEPT_W = CROSS_W - LATERAL_SHIFT;
  localparam int SCALED_W = LATERAL_W + FNUM_W;

  localparam logic [GATE_W-1:0] GATE_OFF = '1;

  typedef enum logic [1:0] {
    DEST_STAGE   = 2'd0,
    DEST_SHADOW0 = 2'd1,
    DEST_SHADOW1 = 2'd2
  } dest_e;

  typedef struct packed {
    dest_e             dest;
    logic [SLOT_W-1:0] slot;
    logic              epoch;
  } job_tag_t;

  localparam int TAG_W = $bits(job_tag_t);

  typedef apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] weight_set_t;

  // --------------------------------------------------------------------------
  // Front events
  // --------------------------------------------------------------------------
  logic start_now;
  logic sample_now;
  logic line_switch;
  logic zone_end;
  logic [ZONE_W-1:0] zone_pos_r;

  assign start_now   = i_front_valid && i_front_marker.start && !i_front_marker.token;
  assign sample_now  = i_front_valid && !i_front_marker.start && !i_front_marker.token;
  assign line_switch = i_advance && start_now;
  assign zone_end    = i_advance && sample_now && (&zone_pos_r);

  // --------------------------------------------------------------------------
  // Shadow line settings
  // --------------------------------------------------------------------------
  // The fields of the entry that the line constants and the acceptance cutoff
  // read are registered here, since the entry comes from the delay engine and
  // feeds multipliers of every beam.
  logic                            shadow_pending_r;
  line_tag_t                       shadow_tag_r;
  logic                            shadow_bank_r;
  logic                            shadow_tap_r;
  logic         [      FNUM_W-1:0] shadow_fnum_r;
  logic         [      BEAM_W-1:0] shadow_beams_r;
  logic signed  [  DIR_KEEP_W-1:0] dir_x_r           [NUM_BEAMS];
  logic signed  [  DIR_KEEP_W-1:0] dir_z_r           [NUM_BEAMS];
  depth_index_t                    setup_start_r;
  logic         [DEPTH_STEP_W-1:0] setup_step_r;
  logic         [    CUTOFF_W-1:0] setup_cos_r;
  direction_t   [   NUM_BEAMS-1:0] setup_direction_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_pending_r <= 1'b0;
      shadow_tag_r     <= '0;
      shadow_bank_r    <= 1'b0;
      shadow_tap_r     <= 1'b0;
      shadow_fnum_r    <= '0;
      shadow_beams_r   <= '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        dir_x_r[b] <= '0;
        dir_z_r[b] <= '0;
      end
      setup_start_r     <= '0;
      setup_step_r      <= '0;
      setup_cos_r       <= '0;
      setup_direction_r <= '0;
    end else begin
      if (i_setup_entry_valid) begin
        setup_start_r <= i_setup_entry.start_sample;
        setup_step_r  <= i_setup_entry.depth_step;
        setup_cos_r   <= i_setup_entry.accept_cos;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          setup_direction_r[b] <= i_setup_entry.beam[b].direction;
        end
      end

      if (i_setup_entry_valid) begin
        shadow_pending_r <= 1'b1;
        shadow_tag_r     <= i_setup_tag;
        shadow_bank_r    <= i_setup_banks[TABLE_APOD];
        shadow_tap_r     <= i_setup_entry.out_mode == OUT_TAP;
        shadow_fnum_r    <= i_setup_entry.f_number;
        shadow_beams_r   <= i_setup_entry.beams_minus_one;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          dir_x_r[b] <= DIR_KEEP_W'(i_setup_entry.beam[b].direction.sin_v >>> DIR_SHIFT);
          dir_z_r[b] <= DIR_KEEP_W'(i_setup_entry.beam[b].direction.cos_v >>> DIR_SHIFT);
        end
      end else if (line_switch) begin
        shadow_pending_r <= 1'b0;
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
      scaled[b] = geo4_lateral_r[b] * shadow_fnum_r;
      if (geo4_dead_r || shadow_tap_r || BEAM_W'(b) > shadow_beams_r
          || |scaled[b][SCALED_W-1:GATE_W]) begin
        gate_word[b*GATE_W+:GATE_W] = GATE_OFF;
      end else begin
        gate_word[b*GATE_W+:GATE_W] = scaled[b][GATE_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Gate store: one RAM per lane, current and shadow line
  // --------------------------------------------------------------------------
  logic                                         line_set_r;
  logic                                         issue;
  logic                                         issue_set;
  logic [SLOT_W-1:0]                            issue_slot;
  logic [ LANES-1:0][NUM_BEAMS-1:0][GATE_W-1:0] gate_read;

  for (genvar j = 0; j < LANES; j++) begin : g_store
    logic [GATE_WORD_W-1:0] read_word;

    mbf_ram_tp #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(GATE_WORD_W)
    ) u_store (
        .i_clk    (i_clk),
        .i_wr_en  (geo4_valid_r && geo4_channel_r[LANE_W-1:0] == LANE_W'(j)),
        .i_wr_addr({~line_set_r, SLOT_W'(geo4_channel_r >> LANE_W)}),
        .i_wr_data(gate_word),
        .i_rd_en  (issue),
        .i_rd_addr({issue_set, issue_slot}),
        .o_rd_data(read_word)
    );

    assign gate_read[j] = read_word;
  end

  // --------------------------------------------------------------------------
  // Acceptance cutoff: accepted zone interval of every pair
  // --------------------------------------------------------------------------
  logic                                                  line_ready;
  logic [       SIN_W-1:0]                               line_sin;
  logic [   NUM_BEAMS-1:0][   OFFSET_W-1:0]              line_offset_x;
  logic [   NUM_BEAMS-1:0][   OFFSET_W-1:0]              line_offset_z;
  logic [   NUM_BEAMS-1:0][     STEP_W-1:0]              line_step_x;
  logic [   NUM_BEAMS-1:0][     STEP_W-1:0]              line_step_z;
  logic [   NUM_BEAMS-1:0][DIFF_KEEP_W-1:0]              diff_x;
  logic [   NUM_BEAMS-1:0][DIFF_KEEP_W-1:0]              diff_z;
  logic                                                  bound_valid;
  logic [   CHANNEL_W-1:0]                               bound_channel;
  logic [BOUND_WORD_W-1:0]                               bound_word;
  logic [       LANES-1:0][  NUM_BEAMS-1:0][BOUND_W-1:0] bound_read;

  mbf_apod_line #(
      .SIN_W   (SIN_W),
      .OFFSET_W(OFFSET_W),
      .STEP_W  (STEP_W)
  ) u_line (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_setup    (i_setup_entry_valid),
      .i_start    (setup_start_r),
      .i_step     (setup_step_r),
      .i_cos      (setup_cos_r),
      .i_direction(setup_direction_r),
      .o_ready    (line_ready),
      .o_sin      (line_sin),
      .o_offset_x (line_offset_x),
      .o_offset_z (line_offset_z),
      .o_step_x   (line_step_x),
      .o_step_z   (line_step_z)
  );

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      diff_x[b] = geo1_dx_r[b];
      diff_z[b] = geo1_dz_r[b];
    end
  end

  mbf_apod_accept #(
      .DIFF_W  (DIFF_KEEP_W),
      .SIN_W   (SIN_W),
      .OFFSET_W(OFFSET_W),
      .STEP_W  (STEP_W),
      .ZONE_W  (ZONE_INDEX_W)
  ) u_accept (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cos       (setup_cos_r),
      .i_sin       (line_sin),
      .i_offset_x  (line_offset_x),
      .i_offset_z  (line_offset_z),
      .i_step_x    (line_step_x),
      .i_step_z    (line_step_z),
      .i_valid     (geo1_valid_r),
      .i_channel   (geo1_channel_r),
      .i_normal_sin(geo1_normal_sin_r),
      .i_normal_cos(geo1_normal_cos_r),
      .i_diff_x    (diff_x),
      .i_diff_z    (diff_z),
      .o_valid     (bound_valid),
      .o_channel   (bound_channel),
      .o_bounds    (bound_word)
  );

  for (genvar j = 0; j < LANES; j++) begin : g_bound_store
    logic [BOUND_WORD_W-1:0] read_word;

    mbf_ram_tp #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(BOUND_WORD_W)
    ) u_store (
        .i_clk    (i_clk),
        .i_wr_en  (bound_valid && bound_channel[LANE_W-1:0] == LANE_W'(j)),
        .i_wr_addr({~line_set_r, SLOT_W'(bound_channel >> LANE_W)}),
        .i_wr_data(bound_word),
        .i_rd_en  (issue),
        .i_rd_addr({issue_set, issue_slot}),
        .o_rd_data(read_word)
    );

    assign bound_read[j] = read_word;
  end

  // --------------------------------------------------------------------------
  // Reciprocal depth
  // --------------------------------------------------------------------------
  logic                            seed_ready;
  logic [        2:0][RECIP_W-1:0] seed;
  logic                            run_valid;
  logic [RECIP_W-1:0]              run_recip;
  logic                            job_take;

  mbf_apod_recip #(
      .RECIP_W(RECIP_W),
      .SEEDS  (3)
  ) u_recip (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_setup      (i_setup_entry_valid),
      .i_setup_start(i_setup_entry.start_sample),
      .i_setup_step (i_setup_entry.depth_step),
      .o_seed_ready (seed_ready),
      .o_seed       (seed),
      .i_switch     (line_switch),
      .i_take       (job_take),
      .o_run_valid  (run_valid),
      .o_run        (run_recip)
  );

  // --------------------------------------------------------------------------
  // Zone jobs
  // --------------------------------------------------------------------------
  // The running line's job fills the stage set with the zone after next. The
  // shadow job fills zones 0 and 1 of the next line in the cycles left over,
  // one slot of eight channels as soon as all of them have their bounds.
  logic                                           line_bank_r;
  logic                                           line_tap_r;
  logic                                           epoch_r;
  logic                                           job_pending_r;
  logic                                           job_active_r;
  logic         [      SLOT_W-1:0]                job_slot_r;
  logic         [     RECIP_W-1:0]                job_recip_r;
  logic         [ZONE_INDEX_W-1:0]                job_zone_r;
  logic         [ZONE_INDEX_W-1:0]                next_zone_r;
  logic         [SLOT_COUNT_W-1:0]                slot_count_r    [SLOTS];
  logic         [       SLOTS-1:0]                slot_full;
  logic         [       SLOTS-1:0]                issued_r        [    2];
  logic         [       SLOTS-1:0]                candidates;
  logic         [    LANDED_W-1:0]                shadow_landed_r;
  logic                                           shadow_open;
  logic                                           shadow_job_zone;
  logic         [      SLOT_W-1:0]                shadow_job_slot;
  logic                                           shadow_ready_r;
  logic         [ZONE_INDEX_W-1:0]                issue_zone;
  logic                                           stage_valid_r;
  logic                                           issue_current;
  logic                                           issue_shadow;
  logic                                           issue_bank;
  logic         [     RECIP_W-1:0]                issue_recip;
  job_tag_t                                       issue_tag;
  logic                                           eval_write;
  job_tag_t                                       eval_tag;
  logic         [       TAG_W-1:0]                eval_tag_bits;
  apod_weight_t [       LANES-1:0][NUM_BEAMS-1:0] eval_weight;

  // Slots whose channels all have their bounds, zone 0 ahead of zone 1
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      slot_full[j] = slot_count_r[j] == SLOT_COUNT_W'(LANES);
    end
    shadow_job_zone = ~|(slot_full & ~issued_r[0]);
    candidates      = slot_full & ~issued_r[shadow_job_zone];
    shadow_job_slot = '0;
    for (int j = SLOTS - 1; j >= 0; j--) begin
      if (candidates[j]) shadow_job_slot = SLOT_W'(j);
    end
  end

  assign shadow_open   = shadow_pending_r && seed_ready && !shadow_tap_r && |candidates;
  assign job_take      = job_pending_r && !job_active_r && run_valid && !line_switch;
  assign issue_current = job_active_r;
  assign issue_shadow  = !job_active_r && shadow_open;
  assign issue         = issue_current || issue_shadow;
  assign issue_slot    = issue_current ? job_slot_r : shadow_job_slot;
  assign issue_set     = issue_current ? line_set_r : ~line_set_r;
  assign issue_bank    = issue_current ? line_bank_r : shadow_bank_r;
  assign issue_recip   = issue_current ? job_recip_r : seed[shadow_job_zone];
  assign issue_zone    = issue_current ? job_zone_r : ZONE_INDEX_W'(shadow_job_zone);

  always_comb begin
    issue_tag.slot  = issue_slot;
    issue_tag.epoch = epoch_r;
    if (issue_current) begin
      issue_tag.dest = DEST_STAGE;
    end else if (shadow_job_zone) begin
      issue_tag.dest = DEST_SHADOW1;
    end else begin
      issue_tag.dest = DEST_SHADOW0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_set_r    <= 1'b0;
      line_bank_r   <= 1'b0;
      line_tap_r    <= 1'b1;
      epoch_r       <= 1'b0;
      zone_pos_r    <= '0;
      job_pending_r <= 1'b0;
      job_active_r  <= 1'b0;
      job_slot_r    <= '0;
      job_recip_r   <= '0;
      job_zone_r    <= '0;
      next_zone_r   <= '0;
      for (int j = 0; j < SLOTS; j++) slot_count_r[j] <= '0;
      issued_r[0]     <= '0;
      issued_r[1]     <= '0;
      shadow_landed_r <= '0;
      shadow_ready_r  <= 1'b0;
      stage_valid_r   <= 1'b0;
    end else begin
      // Line switch and zone position
      if (line_switch) begin
        line_set_r    <= ~line_set_r;
        line_bank_r   <= shadow_bank_r;
        line_tap_r    <= shadow_tap_r;
        epoch_r       <= ~epoch_r;
        zone_pos_r    <= ZONE_W'(1);
        next_zone_r   <= ZONE_INDEX_W'(2);
        job_pending_r <= 1'b1;
        job_active_r  <= 1'b0;
        stage_valid_r <= 1'b0;
      end else begin
        if (i_advance && sample_now) begin
          zone_pos_r <= zone_pos_r + 1'b1;
        end
        if (zone_end) begin
          job_pending_r <= 1'b1;
          stage_valid_r <= 1'b0;
        end else if (job_take) begin
          job_pending_r <= 1'b0;
        end

        // Running job
        if (job_take) begin
          job_active_r <= 1'b1;
          job_slot_r   <= '0;
          job_recip_r  <= run_recip;
          job_zone_r   <= next_zone_r;
          next_zone_r  <= next_zone_r + 1'b1;
        end else if (issue_current) begin
          job_slot_r <= job_slot_r + 1'b1;
          if (&job_slot_r) begin
            job_active_r <= 1'b0;
          end
        end

        if (eval_write && eval_tag.dest == DEST_STAGE && eval_tag.epoch == epoch_r
            && &eval_tag.slot) begin
          stage_valid_r <= 1'b1;
        end
      end

      // Shadow job, slot by slot once the seeds are in
      if (i_setup_entry_valid) begin
        for (int j = 0; j < SLOTS; j++) slot_count_r[j] <= '0;
        issued_r[0]     <= '0;
        issued_r[1]     <= '0;
        shadow_landed_r <= '0;
        shadow_ready_r  <= 1'b0;
      end else begin
        if (bound_valid) begin
          slot_count_r[SLOT_W'(bound_channel >> LANE_W)] <=
              slot_count_r[SLOT_W'(bound_channel >> LANE_W)] + 1'b1;
        end
        if (issue_shadow) begin
          issued_r[shadow_job_zone][shadow_job_slot] <= 1'b1;
        end
        if (eval_write && eval_tag.dest != DEST_STAGE) begin
          shadow_landed_r <= shadow_landed_r + 1'b1;
          if (shadow_landed_r == LANDED_W'(2 * SLOTS - 1)) begin
            shadow_ready_r <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Evaluation pipeline
  // --------------------------------------------------------------------------
  // The window table is registered at the edge of the unit ahead of the 32
  // lane multiplexers. A bank is never written while a line uses it, so the
  // cycle of delay is never seen in a weight.
  apod_weight_t [1:0][APOD_ENTRIES-1:0] apod_table_r;

  always_ff @(posedge i_clk) begin
    apod_table_r <= i_apod_table;
  end

  mbf_apod_eval #(
      .LANES  (LANES),
      .GATE_W (GATE_W),
      .RECIP_W(RECIP_W),
      .TAG_W  (TAG_W),
      .ZONE_W (ZONE_INDEX_W)
  ) u_eval (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_apod_table(apod_table_r),
      .i_issue     (issue),
      .i_tag       (issue_tag),
      .i_bank      (issue_bank),
      .i_recip     (issue_recip),
      .i_zone      (issue_zone),
      .i_gate      (gate_read),
      .i_bounds    (bound_read),
      .o_write     (eval_write),
      .o_tag       (eval_tag_bits),
      .o_weight    (eval_weight)
  );

  assign eval_tag = job_tag_t'(eval_tag_bits);

  // --------------------------------------------------------------------------
  // Weight sets
  // --------------------------------------------------------------------------
  weight_set_t current_r;
  weight_set_t next_r;
  weight_set_t stage_r;
  weight_set_t shadow0_r;
  weight_set_t shadow1_r;

  always_ff @(posedge i_clk) begin
    if (line_switch) begin
      current_r <= shadow0_r;
      next_r    <= shadow1_r;
    end else if (zone_end) begin
      current_r <= next_r;
      next_r    <= stage_r;
    end

    if (eval_write) begin
      for (int j = 0; j < LANES; j++) begin
        case (eval_tag.dest)
          DEST_STAGE: begin
            if (eval_tag.epoch == epoch_r) begin
              stage_r[LANES*eval_tag.slot+j] <= eval_weight[j];
            end
          end
          DEST_SHADOW0: shadow0_r[LANES*eval_tag.slot+j] <= eval_weight[j];
          default:      shadow1_r[LANES*eval_tag.slot+j] <= eval_weight[j];
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  logic gate_off;

  assign gate_off = !i_front_valid || i_front_marker.token
                 || (start_now ? shadow_tap_r : line_tap_r);

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (gate_off) begin
          o_weight[c][b] = '0;
          o_active[c][b] = 1'b0;
        end else if (start_now) begin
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
  logic                                   shadow_tap_next;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] current_nonzero;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] next_nonzero;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] stage_nonzero;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] shadow0_nonzero;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] shadow1_nonzero;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] shadow0_next;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] shadow1_next;

  assign shadow_tap_next = i_setup_entry_valid ? (i_setup_entry.out_mode == OUT_TAP) : shadow_tap_r;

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
        slot_hit = eval_write && (eval_tag.slot == SLOT_W'(c / LANES));
        lane_nonzero = |eval_weight[c%LANES][b];
        shadow0_next[c][b]    = (slot_hit && (eval_tag.dest == DEST_SHADOW0)) ? lane_nonzero
                                                                             : shadow0_nonzero[c][b];
        shadow1_next[c][b]    = (slot_hit && (eval_tag.dest != DEST_STAGE)
                                 && (eval_tag.dest != DEST_SHADOW0)) ? lane_nonzero
                                                                     : shadow1_nonzero[c][b];
      end
    end
  end

  logic [1:0] ready_case;
  logic       ready_r;
  logic       shadow_ready_next;
  logic       stage_landed;

  assign shadow_ready_next = !i_setup_entry_valid
                          && (shadow_ready_r || (eval_write && (eval_tag.dest != DEST_STAGE)
                              && (shadow_landed_r == LANDED_W'(2 * SLOTS - 1))));
  assign stage_landed      = eval_write && (eval_tag.dest == DEST_STAGE)
                          && (eval_tag.epoch == epoch_r) && (&eval_tag.slot);

  for (genvar k = 0; k < 2; k++) begin : g_ahead
    logic                                   switch_case;
    logic                                   zone_case;
    logic                                   valid_case;
    logic                                   token_case;
    logic                                   start_case;
    logic                                   line_tap_case;
    logic                                   gate_off_case;
    logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] current_case;
    logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] next_case;
    logic                                   zone_last_case;
    logic                                   stage_valid_case;

    assign switch_case = (k == 1) && start_now;
    assign zone_case = (k == 1) && sample_now && (&zone_pos_r);
    assign valid_case = ((k == 1) || !i_front_valid) ? i_ahead_valid : i_front_valid;
    assign token_case = ((k == 1) || !i_front_valid) ? i_ahead_marker.token : i_front_marker.token;
    assign start_case    = valid_case && !token_case
                        && (((k == 1) || !i_front_valid) ? i_ahead_marker.start : i_front_marker.start);
    assign line_tap_case = switch_case ? shadow_tap_r : line_tap_r;
    assign gate_off_case = !valid_case || token_case
                        || (start_case ? shadow_tap_next : line_tap_case);
    assign current_case  = switch_case ? shadow0_nonzero
                         : (zone_case ? next_nonzero : current_nonzero);
    assign next_case = switch_case ? shadow1_nonzero : (zone_case ? stage_nonzero : next_nonzero);

    // Readiness terms
    assign zone_last_case   = switch_case ? 1'b0
                            : (((k == 1) && sample_now) ? (zone_pos_r == ZONE_W'(2**ZONE_W - 2))
                                                        : (&zone_pos_r));
    assign stage_valid_case = !switch_case && (stage_landed || (!zone_case && stage_valid_r));
    assign ready_case[k]    = !(start_case && !(shadow_tap_next || shadow_ready_next))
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

  // Fields of the broadcast that other units use
  logic unused_inputs;
  assign unused_inputs = ^{i_setup_entry, i_setup_elem, i_setup_done, i_front_depth,
                           i_front_marker.last, i_ahead_marker.last, i_ahead_marker.tag};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Readiness formed from this cycle's front, the reference of the check. A
  // tap line is usable at once, because its weights are all zero.
  logic shadow_usable;
  logic ready_now;

  assign shadow_usable = shadow_tap_r || shadow_ready_r;
  assign ready_now = !(start_now && !shadow_usable) && !(sample_now && &zone_pos_r && !stage_valid_r);

  a_advance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> i_front_valid);

  a_advance_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_ready);

  a_ready_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_ready == ready_now);

  a_setup_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup_entry_valid |-> !shadow_pending_r);

  a_switch_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_switch |-> shadow_pending_r && shadow_tag_r == i_front_marker.tag);

  a_token_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_front_valid && i_front_marker.token |-> o_ready);

  // A zone job always lands before its zone is needed
  a_stage_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample_now && &zone_pos_r |-> stage_valid_r);

  a_job_recip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zone_end |-> !job_active_r && !job_pending_r);

  // The line constants must be in before the first element reaches them
  a_line_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) geo1_valid_r |-> line_ready);

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bound_valid |-> slot_count_r[SLOT_W'(bound_channel >> LANE_W)] < SLOT_COUNT_W'(LANES));

  a_shadow_issue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_shadow |-> !issued_r[shadow_job_zone][shadow_job_slot]);

  a_shadow_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eval_write && eval_tag.dest != DEST_STAGE |-> shadow_pending_r);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // A pair is cut when its accepted interval leaves out a zone of the line
  logic [ZONE_INDEX_W-1:0] line_last_zone;
  logic [   NUM_BEAMS-1:0] bound_cut;

  always_comb begin
    line_last_zone = ZONE_INDEX_W'((i_setup_entry.length - 1'b1) >> 4);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      bound_cut[b] = (BEAM_W'(b) <= i_setup_entry.beams_minus_one)
          && ((bound_word[b*BOUND_W+ZONE_INDEX_W+:ZONE_INDEX_W] != '0)
          || (bound_word[b*BOUND_W+:ZONE_INDEX_W] < line_last_zone));
    end
  end

  c_apod_accept_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      bound_valid && i_setup_entry.out_mode == OUT_BEAM && |bound_cut);
  c_apod_dead_element :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup_elem_valid && i_setup_elem.dead && i_setup_entry.out_mode == OUT_BEAM);
`endif

endmodule
