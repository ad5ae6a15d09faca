// ============================================================================
// mbf_apod_sched.sv : zone jobs of the running and shadow lines
// ============================================================================

module mbf_apod_sched
  import mbf_pkg::*;
  import mbf_apod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Front events
    input logic i_advance,
    input logic i_sample,
    input logic i_switch,
    input logic i_zone_end,
    output logic [ZONE_W-1:0] o_zone_pos,
    // Shadow line
    input logic i_setup,
    input logic i_shadow_pending,
    input logic i_shadow_bank,
    input logic i_shadow_tap,
    input logic i_bound_valid,
    input logic [CHANNEL_W-1:0] i_bound_channel,
    // Reciprocal depth
    input logic i_seed_ready,
    input logic [2:0][RECIP_W-1:0] i_seed,
    input logic i_run_valid,
    input logic [RECIP_W-1:0] i_run_recip,
    output logic o_take,
    // Issue to the evaluation pipeline
    output logic o_issue,
    output logic o_issue_set,
    output logic [SLOT_W-1:0] o_issue_slot,
    output logic o_issue_bank,
    output logic [RECIP_W-1:0] o_issue_recip,
    output logic [ZONE_INDEX_W-1:0] o_issue_zone,
    output job_tag_t o_issue_tag,
    input logic i_eval_write,
    input job_tag_t i_eval_tag,
    // Running line
    output logic o_line_set,
    output logic o_line_tap,
    output logic o_epoch,
    output logic o_stage_valid
);

  // --------------------------------------------------------------------------
  // Zone jobs
  // --------------------------------------------------------------------------
  // The running line's job fills the stage set with the zone after next. The
  // shadow job fills zones 0 and 1 of the next line in the cycles left over,
  // one slot of eight channels as soon as all of them have their bounds.
  logic                    line_set_r;
  logic                    line_bank_r;
  logic                    line_tap_r;
  logic                    epoch_r;
  logic [      ZONE_W-1:0] zone_pos_r;
  logic                    job_pending_r;
  logic                    job_active_r;
  logic [      SLOT_W-1:0] job_slot_r;
  logic [     RECIP_W-1:0] job_recip_r;
  logic [ZONE_INDEX_W-1:0] job_zone_r;
  logic [ZONE_INDEX_W-1:0] next_zone_r;
  logic [SLOT_COUNT_W-1:0] slot_count_r    [SLOTS];
  logic [       SLOTS-1:0] slot_full;
  logic [       SLOTS-1:0] issued_r        [    2];
  logic [       SLOTS-1:0] candidates;
  logic                    shadow_open;
  logic                    shadow_job_zone;
  logic [      SLOT_W-1:0] shadow_job_slot;
  logic                    stage_valid_r;
  logic                    job_take;
  logic                    issue_current;
  logic                    issue_shadow;
  logic [      SLOT_W-1:0] issue_slot;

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

  assign shadow_open   = i_shadow_pending && i_seed_ready && !i_shadow_tap && |candidates;
  assign job_take      = job_pending_r && !job_active_r && i_run_valid && !i_switch;
  assign issue_current = job_active_r;
  assign issue_shadow  = !job_active_r && shadow_open;
  assign issue_slot    = issue_current ? job_slot_r : shadow_job_slot;

  assign o_take        = job_take;
  assign o_issue       = issue_current || issue_shadow;
  assign o_issue_slot  = issue_slot;
  assign o_issue_set   = issue_current ? line_set_r : ~line_set_r;
  assign o_issue_bank  = issue_current ? line_bank_r : i_shadow_bank;
  assign o_issue_recip = issue_current ? job_recip_r : i_seed[shadow_job_zone];
  assign o_issue_zone  = issue_current ? job_zone_r : ZONE_INDEX_W'(shadow_job_zone);

  always_comb begin
    o_issue_tag.slot  = issue_slot;
    o_issue_tag.epoch = epoch_r;
    if (issue_current) begin
      o_issue_tag.dest = DEST_STAGE;
    end else if (shadow_job_zone) begin
      o_issue_tag.dest = DEST_SHADOW1;
    end else begin
      o_issue_tag.dest = DEST_SHADOW0;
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
      issued_r[0]   <= '0;
      issued_r[1]   <= '0;
      stage_valid_r <= 1'b0;
    end else begin
      // Line switch and zone position
      if (i_switch) begin
        line_set_r    <= ~line_set_r;
        line_bank_r   <= i_shadow_bank;
        line_tap_r    <= i_shadow_tap;
        epoch_r       <= ~epoch_r;
        zone_pos_r    <= ZONE_W'(1);
        next_zone_r   <= ZONE_INDEX_W'(2);
        job_pending_r <= 1'b1;
        job_active_r  <= 1'b0;
        stage_valid_r <= 1'b0;
      end else begin
        if (i_advance && i_sample) begin
          zone_pos_r <= zone_pos_r + 1'b1;
        end
        if (i_zone_end) begin
          job_pending_r <= 1'b1;
          stage_valid_r <= 1'b0;
        end else if (job_take) begin
          job_pending_r <= 1'b0;
        end

        // Running job
        if (job_take) begin
          job_active_r <= 1'b1;
          job_slot_r   <= '0;
          job_recip_r  <= i_run_recip;
          job_zone_r   <= next_zone_r;
          next_zone_r  <= next_zone_r + 1'b1;
        end else if (issue_current) begin
          job_slot_r <= job_slot_r + 1'b1;
          if (&job_slot_r) begin
            job_active_r <= 1'b0;
          end
        end

        if (i_eval_write && i_eval_tag.dest == DEST_STAGE && i_eval_tag.epoch == epoch_r
            && &i_eval_tag.slot) begin
          stage_valid_r <= 1'b1;
        end
      end

      // Shadow job, slot by slot once the seeds are in
      if (i_setup) begin
        for (int j = 0; j < SLOTS; j++) slot_count_r[j] <= '0;
        issued_r[0] <= '0;
        issued_r[1] <= '0;
      end else begin
        if (i_bound_valid) begin
          slot_count_r[SLOT_W'(i_bound_channel >> LANE_W)] <=
              slot_count_r[SLOT_W'(i_bound_channel >> LANE_W)] + 1'b1;
        end
        if (issue_shadow) begin
          issued_r[shadow_job_zone][shadow_job_slot] <= 1'b1;
        end
      end
    end
  end

  assign o_zone_pos    = zone_pos_r;
  assign o_line_set    = line_set_r;
  assign o_line_tap    = line_tap_r;
  assign o_epoch       = epoch_r;
  assign o_stage_valid = stage_valid_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A zone job always lands before its zone is needed
  a_stage_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sample && &zone_pos_r |-> stage_valid_r);

  a_job_recip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zone_end |-> !job_active_r && !job_pending_r);

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bound_valid |-> slot_count_r[SLOT_W'(i_bound_channel >> LANE_W)] < SLOT_COUNT_W'(LANES));

  a_shadow_issue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_shadow |-> !issued_r[shadow_job_zone][shadow_job_slot]);
`endif

endmodule
