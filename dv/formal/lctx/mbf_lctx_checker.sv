// ============================================================================
// mbf_lctx_checker.sv : line context store properties for simulation
// ============================================================================

module mbf_lctx_checker
  import mbf_pkg::*;
#(
    parameter int EVENT_SOURCES   = 7,
    parameter int RELEASE_SOURCES = 2
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input line_tag_t                          i_watch_tag,
    input logic                               i_free_valid,
    input line_tag_t                          i_free_tag,
    input logic                               i_alloc,
    input line_ctx_t                          i_alloc_ctx,
    input logic                               i_cfg_we,
    input line_tag_t                          i_cfg_tag,
    input line_cfg_t                          i_cfg,
    input line_event_t  [  EVENT_SOURCES-1:0] i_event,
    input logic         [RELEASE_SOURCES-1:0] i_release_valid,
    input line_tag_t    [RELEASE_SOURCES-1:0] i_release_tag,
    input logic         [      LINE_TAGS-1:0] i_tag_busy,
    input line_ctx_t    [      LINE_TAGS-1:0] i_line_ctx,
    input line_cfg_t    [      LINE_TAGS-1:0] i_line_cfg,
    input line_status_t [      LINE_TAGS-1:0] i_line_status
);

  logic         [LINE_TAGS-1:0] owned;
  logic                         newest_valid;
  line_tag_t                    newest_tag;
  line_ctx_t                    last_ctx;
  line_ctx_t                    watch_ctx;
  line_cfg_t                    watch_cfg;
  logic                         watch_cfg_valid;
  line_status_t                 watch_status;
  line_ctx_t                    ctx;
  line_ctx_t                    newest_ctx;
  line_status_t                 status;
  logic         [LINE_TAGS-1:0] lower_owned;

  mbf_lctx_shadow #(
      .EVENT_SOURCES  (EVENT_SOURCES),
      .RELEASE_SOURCES(RELEASE_SOURCES)
  ) u_shadow (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_watch_tag      (i_watch_tag),
      .i_alloc          (i_alloc),
      .i_alloc_tag      (i_free_tag),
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

  assign ctx        = i_line_ctx[i_watch_tag];
  assign newest_ctx = i_line_ctx[newest_tag];
  assign status     = i_line_status[i_watch_tag];

  always_comb begin
    for (int t = 0; t < LINE_TAGS; t++) begin
      lower_owned[t] = (t >= int'(i_free_tag)) || owned[t];
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  property p_alloc_offered;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> i_free_valid;
  endproperty
  m_alloc_offered :
  assert property (p_alloc_offered);

  property p_cfg_owned;
    @(posedge i_clk) disable iff (!i_rst_n) i_cfg_we |-> owned[i_cfg_tag];
  endproperty
  m_cfg_owned :
  assert property (p_cfg_owned);

  for (genvar s = 0; s < EVENT_SOURCES; s++) begin : g_event
    property p_event_owned;
      @(posedge i_clk) disable iff (!i_rst_n) i_event[s].valid |-> owned[i_event[s].tag];
    endproperty
    m_event_owned :
    assert property (p_event_owned);

    property p_event_busy;
      @(posedge i_clk) disable iff (!i_rst_n) i_event[s].valid |-> i_tag_busy[i_event[s].tag];
    endproperty
    a_event_on_busy :
    assert property (p_event_busy);
  end

  for (genvar r = 0; r < RELEASE_SOURCES; r++) begin : g_release
    property p_release_owned;
      @(posedge i_clk) disable iff (!i_rst_n) i_release_valid[r] |-> owned[i_release_tag[r]];
    endproperty
    m_release_owned :
    assert property (p_release_owned);

    property p_release_busy;
      @(posedge i_clk) disable iff (!i_rst_n) i_release_valid[r] |-> i_tag_busy[i_release_tag[r]];
    endproperty
    a_release_on_busy :
    assert property (p_release_busy);
  end

  // --------------------------------------------------------------------------
  // Exclusive ownership
  // --------------------------------------------------------------------------
  property p_free_not_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> !i_tag_busy[i_free_tag];
  endproperty
  a_free_not_busy :
  assert property (p_free_not_busy);

  property p_free_not_owned;
    @(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> !owned[i_free_tag];
  endproperty
  a_free_not_owned :
  assert property (p_free_not_owned);

  property p_full_when_all_owned;
    @(posedge i_clk) disable iff (!i_rst_n) i_free_valid == (owned != '1);
  endproperty
  a_full_when_all_owned :
  assert property (p_full_when_all_owned);

  property p_free_lowest;
    @(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> (lower_owned == '1);
  endproperty
  a_free_lowest :
  assert property (p_free_lowest);

  // --------------------------------------------------------------------------
  // Nothing lost or duplicated
  // --------------------------------------------------------------------------
  property p_busy_is_owned;
    @(posedge i_clk) disable iff (!i_rst_n) i_tag_busy == owned;
  endproperty
  a_busy_is_owned :
  assert property (p_busy_is_owned);

  property p_alloc_sets_busy;
    @(posedge i_clk) disable iff (!i_rst_n) (i_alloc && i_free_valid) |=> i_tag_busy[$past(
        i_free_tag
    )];
  endproperty
  a_alloc_sets_busy :
  assert property (p_alloc_sets_busy);

  // --------------------------------------------------------------------------
  // No settings write lands on a free tag
  // --------------------------------------------------------------------------
  property p_cfg_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_cfg_we |-> i_tag_busy[i_cfg_tag];
  endproperty
  a_cfg_on_busy :
  assert property (p_cfg_busy);

  // --------------------------------------------------------------------------
  // Watched tag
  // --------------------------------------------------------------------------
  property p_cause_stands;
    @(posedge i_clk) disable iff (!i_rst_n)
    (owned[i_watch_tag] && (status.cause != DROP_NONE))
    |=> !owned[i_watch_tag] || (status.cause == $past(
        status.cause
    ));
  endproperty
  a_cause_stands :
  assert property (p_cause_stands);

  property p_status;
    @(posedge i_clk) disable iff (!i_rst_n) owned[i_watch_tag] |-> (status == watch_status);
  endproperty
  a_status :
  assert property (p_status);

  property p_ctx;
    @(posedge i_clk) disable iff (!i_rst_n)
    owned[i_watch_tag] |-> (ctx.seq == watch_ctx.seq) && (ctx.index == watch_ctx.index)
        && (ctx.tx_desc == watch_ctx.tx_desc) && (ctx.timestamp == watch_ctx.timestamp)
        && (ctx.banks == watch_ctx.banks) && (ctx.cause == watch_ctx.cause)
        && (ctx.adc_gaps == watch_ctx.adc_gaps) && (ctx.place == watch_ctx.place);
  endproperty
  a_ctx :
  assert property (p_ctx);

  property p_cfg;
    @(posedge i_clk) disable iff (!i_rst_n)
    (owned[i_watch_tag] && watch_cfg_valid) |-> (i_line_cfg[i_watch_tag] == watch_cfg);
  endproperty
  a_cfg :
  assert property (p_cfg);

  property p_reject_copy;
    @(posedge i_clk) disable iff (!i_rst_n)
    (newest_valid && owned[newest_tag]) |-> (newest_ctx.rejects == last_ctx.rejects)
        && (newest_ctx.reject_timestamp == last_ctx.reject_timestamp)
        && (newest_ctx.reject_index == last_ctx.reject_index)
        && (newest_ctx.group_skip == last_ctx.group_skip);
  endproperty
  a_reject_copy :
  assert property (p_reject_copy);

endmodule
