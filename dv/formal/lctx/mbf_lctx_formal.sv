// ============================================================================
// mbf_lctx_formal.sv : proof harness of the line context store
// ============================================================================

module mbf_lctx_formal
  import mbf_pkg::*;
#(
    parameter int EVENT_SOURCES   = 7,
    parameter int RELEASE_SOURCES = 2,
    // Property group: 0 all, 1 ownership only, 2 status, 3 context, 4 settings
    parameter int GROUP           = 0
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_alloc,
    input line_ctx_t                         i_alloc_ctx,
    input logic                              i_cfg_we,
    input line_tag_t                         i_cfg_tag,
    input line_cfg_t                         i_cfg,
    input line_event_t [  EVENT_SOURCES-1:0] i_event,
    input logic        [RELEASE_SOURCES-1:0] i_release_valid,
    input line_tag_t   [RELEASE_SOURCES-1:0] i_release_tag
);

  logic                         free_valid;
  line_tag_t                    free_tag;
  logic         [LINE_TAGS-1:0] tag_busy;
  line_ctx_t    [LINE_TAGS-1:0] line_ctx;
  line_cfg_t    [LINE_TAGS-1:0] line_cfg;
  line_status_t [LINE_TAGS-1:0] line_status;

  mbf_lctx #(
      .EVENT_SOURCES  (EVENT_SOURCES),
      .RELEASE_SOURCES(RELEASE_SOURCES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_valid   (free_valid),
      .o_free_tag     (free_tag),
      .i_alloc        (i_alloc),
      .i_alloc_ctx    (i_alloc_ctx),
      .i_cfg_we       (i_cfg_we),
      .i_cfg_tag      (i_cfg_tag),
      .i_cfg          (i_cfg),
      .i_event        (i_event),
      .i_release_valid(i_release_valid),
      .i_release_tag  (i_release_tag),
      .o_tag_busy     (tag_busy),
      .o_line_ctx     (line_ctx),
      .o_line_cfg     (line_cfg),
      .o_line_status  (line_status)
  );

  // --------------------------------------------------------------------------
  // Watched tag and reset at the start
  // --------------------------------------------------------------------------
  // The watched tag has no reset and no input, so the solver picks any
  // constant value for the whole trace.
  line_tag_t watch_tag_r;
  logic      past_valid_r = 1'b0;
  logic      check;

  always_ff @(posedge i_clk) begin
    watch_tag_r  <= watch_tag_r;
    past_valid_r <= 1'b1;
  end

  assign check = past_valid_r && i_rst_n;

  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end
  end

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  logic         [LINE_TAGS-1:0] owned;
  logic                         newest_valid;
  line_tag_t                    newest_tag;
  line_ctx_t                    last_ctx;
  line_ctx_t                    watch_ctx;
  line_cfg_t                    watch_cfg;
  logic                         watch_cfg_valid;
  line_status_t                 watch_status;

  mbf_lctx_shadow #(
      .EVENT_SOURCES  (EVENT_SOURCES),
      .RELEASE_SOURCES(RELEASE_SOURCES)
  ) u_shadow (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_watch_tag      (watch_tag_r),
      .i_alloc          (i_alloc),
      .i_alloc_tag      (free_tag),
      .i_alloc_ctx      (i_alloc_ctx),
      .i_cfg_we         (i_cfg_we),
      .i_cfg_tag        (i_cfg_tag),
      .i_cfg            (i_cfg),
      .i_event          (i_event),
      .i_release_valid  (i_release_valid),
      .i_release_tag    (i_release_tag),
      .o_owned          (owned),
      .o_newest_valid   (newest_valid),
      .o_newest_tag     (newest_tag),
      .o_last_ctx       (last_ctx),
      .o_watch_ctx      (watch_ctx),
      .o_watch_cfg      (watch_cfg),
      .o_watch_cfg_valid(watch_cfg_valid),
      .o_watch_status   (watch_status)
  );

  // --------------------------------------------------------------------------
  // Environment: owners use only their own tags
  // --------------------------------------------------------------------------
  // The sequencer allocates only an offered tag (proved in the sequencer
  // harness). Releases, settings and events come from units that hold the tag.
  always_comb begin
    if (i_rst_n) begin
      assume (!i_alloc || free_valid);
      assume (!i_cfg_we || owned[i_cfg_tag]);
      for (int s = 0; s < EVENT_SOURCES; s++) begin
        assume (!i_event[s].valid || owned[i_event[s].tag]);
      end
      for (int r = 0; r < RELEASE_SOURCES; r++) begin
        assume (!i_release_valid[r] || owned[i_release_tag[r]]);
        for (int q = r + 1; q < RELEASE_SOURCES; q++) begin
          assume (!(i_release_valid[r] && i_release_valid[q]
                    && (i_release_tag[r] == i_release_tag[q])));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Exclusive ownership
  // --------------------------------------------------------------------------
  // Ownership is proved in every group, because the other groups need it
  // to close by induction
  if (GROUP >= 0) begin : g_own
    always_comb begin
      if (check) begin
        a_free_not_busy : assert (!free_valid || !tag_busy[free_tag]);
        a_free_not_owned : assert (!free_valid || !owned[free_tag]);
        a_full_when_all_owned : assert (free_valid == (owned != '1));
        for (int t = 0; t < LINE_TAGS; t++) begin
          assert (!free_valid || (t >= int'(free_tag)) || owned[t]);
        end
      end
    end

    // --------------------------------------------------------------------------
    // Nothing lost or duplicated: busy is set by one allocation, cleared by one
    // release
    // --------------------------------------------------------------------------
    always_comb begin
      if (check) begin
        a_busy_is_owned : assert (tag_busy == owned);
      end
    end

    // --------------------------------------------------------------------------
    // No settings write or event lands on a free tag
    // --------------------------------------------------------------------------
    always_comb begin
      if (check) begin
        a_cfg_on_busy : assert (!i_cfg_we || tag_busy[i_cfg_tag]);
        for (int s = 0; s < EVENT_SOURCES; s++) begin
          assert (!i_event[s].valid || tag_busy[i_event[s].tag]);
        end
        for (int r = 0; r < RELEASE_SOURCES; r++) begin
          assert (!i_release_valid[r] || tag_busy[i_release_tag[r]]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status, context and settings of the watched tag
  // --------------------------------------------------------------------------
  drop_cause_e past_cause_r;
  logic        past_owned_r;

  always_ff @(posedge i_clk) begin
    past_cause_r <= line_status[watch_tag_r].cause;
    past_owned_r <= i_rst_n && owned[watch_tag_r];
  end

  if ((GROUP == 0) || (GROUP == 2)) begin : g_status
    always_comb begin
      if (check && owned[watch_tag_r]) begin
        a_cause_stands :
        assert (!past_owned_r || (past_cause_r == DROP_NONE)
                                 || (line_status[watch_tag_r].cause == past_cause_r));
        a_status : assert (line_status[watch_tag_r] == watch_status);
      end
    end
  end

  if ((GROUP == 0) || (GROUP == 3)) begin : g_ctx
    always_comb begin
      if (check && owned[watch_tag_r]) begin
        a_ctx_seq : assert (line_ctx[watch_tag_r].seq == watch_ctx.seq);
        a_ctx_index : assert (line_ctx[watch_tag_r].index == watch_ctx.index);
        a_ctx_tx_desc : assert (line_ctx[watch_tag_r].tx_desc == watch_ctx.tx_desc);
        a_ctx_timestamp : assert (line_ctx[watch_tag_r].timestamp == watch_ctx.timestamp);
        a_ctx_banks : assert (line_ctx[watch_tag_r].banks == watch_ctx.banks);
        a_ctx_cause : assert (line_ctx[watch_tag_r].cause == watch_ctx.cause);
        a_ctx_adc_gaps : assert (line_ctx[watch_tag_r].adc_gaps == watch_ctx.adc_gaps);
        a_ctx_place : assert (line_ctx[watch_tag_r].place == watch_ctx.place);
      end
    end

    // BUSY run of the newest line. The store's own record of the newest tag
    // is tied to the model's so that induction closes.
    always_comb begin
      if (check) begin
        h_newest_valid : assert (u_dut.newest_valid_r == newest_valid);
        h_newest_tag : assert (!newest_valid || (u_dut.newest_tag_r == newest_tag));
      end
    end

    always_comb begin
      if (check && newest_valid && owned[newest_tag]) begin
        a_rejects : assert (line_ctx[newest_tag].rejects == last_ctx.rejects);
        a_reject_timestamp :
        assert (line_ctx[newest_tag].reject_timestamp == last_ctx.reject_timestamp);
        a_reject_index : assert (line_ctx[newest_tag].reject_index == last_ctx.reject_index);
        a_group_skip : assert (line_ctx[newest_tag].group_skip == last_ctx.group_skip);
      end
    end
  end

  if ((GROUP == 0) || (GROUP == 4)) begin : g_cfg
    always_comb begin
      if (check && owned[watch_tag_r]) begin
        a_cfg : assert (!watch_cfg_valid || (line_cfg[watch_tag_r] == watch_cfg));
      end
    end
  end

endmodule
