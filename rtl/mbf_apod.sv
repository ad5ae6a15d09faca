// ============================================================================
// mbf_apod.sv : aperture and apodization engine
// ============================================================================

module mbf_apod
  import mbf_pkg::*;
  import mbf_apod_pkg::*;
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
  // Front events
  // --------------------------------------------------------------------------
  logic              start_now;
  logic              sample_now;
  logic              line_switch;
  logic              zone_end;
  logic [ZONE_W-1:0] zone_pos;

  assign start_now   = i_front_valid && i_front_marker.start && !i_front_marker.token;
  assign sample_now  = i_front_valid && !i_front_marker.start && !i_front_marker.token;
  assign line_switch = i_advance && start_now;
  assign zone_end    = i_advance && sample_now && (&zone_pos);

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
  depth_index_t                    setup_start_r;
  logic         [DEPTH_STEP_W-1:0] setup_step_r;
  logic         [    CUTOFF_W-1:0] setup_cos_r;
  direction_t   [   NUM_BEAMS-1:0] setup_direction_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_pending_r  <= 1'b0;
      shadow_tag_r      <= '0;
      shadow_bank_r     <= 1'b0;
      shadow_tap_r      <= 1'b0;
      shadow_fnum_r     <= '0;
      shadow_beams_r    <= '0;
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
      end else if (line_switch) begin
        shadow_pending_r <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Geometry: gate value per channel and beam
  // --------------------------------------------------------------------------
  direction_t [NUM_BEAMS-1:0]                              setup_direction;
  logic                                                    elem_valid;
  logic       [CHANNEL_W-1:0]                              elem_channel;
  normal_t                                                 elem_normal_sin;
  normal_t                                                 elem_normal_cos;
  logic       [NUM_BEAMS-1:0][DIFF_KEEP_W-1:0]             diff_x;
  logic       [NUM_BEAMS-1:0][DIFF_KEEP_W-1:0]             diff_z;
  logic                                                    line_set;
  logic                                                    issue;
  logic                                                    issue_set;
  logic       [   SLOT_W-1:0]                              issue_slot;
  logic       [    LANES-1:0][  NUM_BEAMS-1:0][GATE_W-1:0] gate_read;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      setup_direction[b] = i_setup_entry.beam[b].direction;
    end
  end

  mbf_apod_geo u_geo (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_setup           (i_setup_entry_valid),
      .i_setup_direction (setup_direction),
      .i_setup_origin    (i_setup_origin),
      .i_fnum            (shadow_fnum_r),
      .i_beams           (shadow_beams_r),
      .i_tap             (shadow_tap_r),
      .i_setup_elem_valid(i_setup_elem_valid),
      .i_setup_channel   (i_setup_channel),
      .i_setup_elem      (i_setup_elem),
      .i_setup_pos       (i_setup_pos),
      .o_elem_valid      (elem_valid),
      .o_elem_channel    (elem_channel),
      .o_normal_sin      (elem_normal_sin),
      .o_normal_cos      (elem_normal_cos),
      .o_diff_x          (diff_x),
      .o_diff_z          (diff_z),
      .i_line_set        (line_set),
      .i_read            (issue),
      .i_read_set        (issue_set),
      .i_read_slot       (issue_slot),
      .o_gate            (gate_read)
  );

  // --------------------------------------------------------------------------
  // Acceptance cutoff: accepted zone interval of every pair
  // --------------------------------------------------------------------------
  logic                                                line_ready;
  logic [       SIN_W-1:0]                             line_sin;
  logic [   NUM_BEAMS-1:0][ OFFSET_W-1:0]              line_offset_x;
  logic [   NUM_BEAMS-1:0][ OFFSET_W-1:0]              line_offset_z;
  logic [   NUM_BEAMS-1:0][   STEP_W-1:0]              line_step_x;
  logic [   NUM_BEAMS-1:0][   STEP_W-1:0]              line_step_z;
  logic                                                bound_valid;
  logic [   CHANNEL_W-1:0]                             bound_channel;
  logic [BOUND_WORD_W-1:0]                             bound_word;
  logic [       LANES-1:0][NUM_BEAMS-1:0][BOUND_W-1:0] bound_read;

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
      .i_valid     (elem_valid),
      .i_channel   (elem_channel),
      .i_normal_sin(elem_normal_sin),
      .i_normal_cos(elem_normal_cos),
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
        .i_rst_n  (i_rst_n),
        .i_wr_en  (bound_valid && bound_channel[LANE_W-1:0] == LANE_W'(j)),
        .i_wr_addr({~line_set, SLOT_W'(bound_channel >> LANE_W)}),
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
  logic                                           issue_bank;
  logic         [     RECIP_W-1:0]                issue_recip;
  logic         [ZONE_INDEX_W-1:0]                issue_zone;
  job_tag_t                                       issue_tag;
  logic                                           line_tap;
  logic                                           epoch;
  logic                                           stage_valid;
  logic                                           eval_write;
  job_tag_t                                       eval_tag;
  logic         [       TAG_W-1:0]                eval_tag_bits;
  apod_weight_t [       LANES-1:0][NUM_BEAMS-1:0] eval_weight;

  mbf_apod_sched u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_advance       (i_advance),
      .i_sample        (sample_now),
      .i_switch        (line_switch),
      .i_zone_end      (zone_end),
      .o_zone_pos      (zone_pos),
      .i_setup         (i_setup_entry_valid),
      .i_shadow_pending(shadow_pending_r),
      .i_shadow_bank   (shadow_bank_r),
      .i_shadow_tap    (shadow_tap_r),
      .i_bound_valid   (bound_valid),
      .i_bound_channel (bound_channel),
      .i_seed_ready    (seed_ready),
      .i_seed          (seed),
      .i_run_valid     (run_valid),
      .i_run_recip     (run_recip),
      .o_take          (job_take),
      .o_issue         (issue),
      .o_issue_set     (issue_set),
      .o_issue_slot    (issue_slot),
      .o_issue_bank    (issue_bank),
      .o_issue_recip   (issue_recip),
      .o_issue_zone    (issue_zone),
      .o_issue_tag     (issue_tag),
      .i_eval_write    (eval_write),
      .i_eval_tag      (eval_tag),
      .o_line_set      (line_set),
      .o_line_tap      (line_tap),
      .o_epoch         (epoch),
      .o_stage_valid   (stage_valid)
  );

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
  // Shadow weights
  // --------------------------------------------------------------------------
  // The next line is ready once zones 0 and 1 of every slot have landed
  logic [LANDED_W-1:0] shadow_landed_r;
  logic                shadow_ready_r;
  logic                shadow_tap_next;
  logic                shadow_ready_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_landed_r <= '0;
      shadow_ready_r  <= 1'b0;
    end else if (i_setup_entry_valid) begin
      shadow_landed_r <= '0;
      shadow_ready_r  <= 1'b0;
    end else if (eval_write && eval_tag.dest != DEST_STAGE) begin
      shadow_landed_r <= shadow_landed_r + 1'b1;
      if (shadow_landed_r == LANDED_W'(2 * SLOTS - 1)) begin
        shadow_ready_r <= 1'b1;
      end
    end
  end

  assign shadow_tap_next = i_setup_entry_valid ? (i_setup_entry.out_mode == OUT_TAP) : shadow_tap_r;
  assign shadow_ready_next = !i_setup_entry_valid
                          && (shadow_ready_r || (eval_write && (eval_tag.dest != DEST_STAGE)
                              && (shadow_landed_r == LANDED_W'(2 * SLOTS - 1))));

  // --------------------------------------------------------------------------
  // Weight sets, outputs and readiness
  // --------------------------------------------------------------------------
  mbf_apod_out u_out (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_front_valid      (i_front_valid),
      .i_front_marker     (i_front_marker),
      .i_start            (start_now),
      .i_sample           (sample_now),
      .i_advance          (i_advance),
      .i_switch           (line_switch),
      .i_zone_end         (zone_end),
      .i_ahead_valid      (i_ahead_valid),
      .i_ahead_marker     (i_ahead_marker),
      .i_shadow_tap       (shadow_tap_r),
      .i_shadow_tap_next  (shadow_tap_next),
      .i_shadow_ready_next(shadow_ready_next),
      .i_line_tap         (line_tap),
      .i_epoch            (epoch),
      .i_zone_pos         (zone_pos),
      .i_stage_valid      (stage_valid),
      .i_eval_write       (eval_write),
      .i_eval_tag         (eval_tag),
      .i_eval_weight      (eval_weight),
      .o_ready            (o_ready),
      .o_weight           (o_weight),
      .o_active           (o_active),
      .o_active_ahead     (o_active_ahead)
  );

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
  assign ready_now = !(start_now && !shadow_usable) && !(sample_now && &zone_pos && !stage_valid);

  a_advance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> i_front_valid);

  a_ready_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_ready == ready_now);

  a_setup_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup_entry_valid |-> !shadow_pending_r);

  a_switch_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_switch |-> shadow_pending_r && shadow_tag_r == i_front_marker.tag);

  // The line constants must be in before the first element reaches them
  a_line_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) elem_valid |-> line_ready);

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
