// ============================================================================
// mbf_lctx.sv : line context store indexed by tag
// ============================================================================

module mbf_lctx
  import mbf_pkg::*;
#(
    parameter int EVENT_SOURCES   = 5,
    parameter int RELEASE_SOURCES = 2
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Allocation at trigger acceptance (from the sequencer)
    output logic                               o_free_valid,
    output line_tag_t                          o_free_tag,
    input  logic                               i_alloc,
    input  line_ctx_t                          i_alloc_ctx,
    // Settings from the delay engine at setup
    input  logic                               i_cfg_we,
    input  line_tag_t                          i_cfg_tag,
    input  line_cfg_t                          i_cfg,
    // Drops and flags
    input  line_event_t  [  EVENT_SOURCES-1:0] i_event,
    // Release after the final descriptor, or of a swallowed member
    input  logic         [RELEASE_SOURCES-1:0] i_release_valid,
    input  line_tag_t    [RELEASE_SOURCES-1:0] i_release_tag,
    output logic         [      LINE_TAGS-1:0] o_tag_busy,
    output line_ctx_t    [      LINE_TAGS-1:0] o_line_ctx,
    output line_cfg_t    [      LINE_TAGS-1:0] o_line_cfg,
    output line_status_t [      LINE_TAGS-1:0] o_line_status
);

  localparam int COUNT_SUM_W = OVR_COUNT_W + $clog2(EVENT_SOURCES + 2);
  localparam logic [OVR_COUNT_W-1:0] COUNT_MAX = '1;

  logic         [LINE_TAGS-1:0] busy_r;
  logic         [LINE_TAGS-1:0] busy_nxt;
  line_ctx_t    [LINE_TAGS-1:0] ctx_r;
  line_cfg_t    [LINE_TAGS-1:0] cfg_r;
  line_status_t [LINE_TAGS-1:0] status_r;
  line_tag_t                    newest_tag_r;
  logic                         newest_valid_r;

  // --------------------------------------------------------------------------
  // Free tag, lowest index first
  // --------------------------------------------------------------------------
  always_comb begin
    o_free_valid = 1'b0;
    o_free_tag   = '0;
    for (int t = LINE_TAGS - 1; t >= 0; t--) begin
      if (!busy_r[t]) begin
        o_free_valid = 1'b1;
        o_free_tag   = line_tag_t'(t);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tag state
  // --------------------------------------------------------------------------
  always_comb begin
    busy_nxt = busy_r;
    for (int r = 0; r < RELEASE_SOURCES; r++) begin
      if (i_release_valid[r]) begin
        busy_nxt[i_release_tag[r]] = 1'b0;
      end
    end
    if (i_alloc && o_free_valid) begin
      busy_nxt[o_free_tag] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= '0;
      newest_valid_r <= 1'b0;
      newest_tag_r   <= '0;
    end else begin
      busy_r <= busy_nxt;
      if (i_alloc && o_free_valid) begin
        newest_valid_r <= 1'b1;
        newest_tag_r   <= o_free_tag;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------
  // While no tag is allocated, the reject fields and the group skip of
  // i_alloc_ctx carry the BUSY run of the newest line, so they are copied into
  // that line's context.
  always_ff @(posedge i_clk) begin
    if (i_alloc && o_free_valid) begin
      ctx_r[o_free_tag] <= i_alloc_ctx;
    end else if (newest_valid_r && busy_r[newest_tag_r]) begin
      ctx_r[newest_tag_r].rejects          <= i_alloc_ctx.rejects;
      ctx_r[newest_tag_r].reject_timestamp <= i_alloc_ctx.reject_timestamp;
      ctx_r[newest_tag_r].reject_index     <= i_alloc_ctx.reject_index;
      ctx_r[newest_tag_r].group_skip       <= i_alloc_ctx.group_skip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cfg_we) begin
      cfg_r[i_cfg_tag] <= i_cfg;
    end
  end

  // --------------------------------------------------------------------------
  // Status: first cause wins, flags OR, counts add with saturation
  // --------------------------------------------------------------------------
  for (genvar t = 0; t < LINE_TAGS; t++) begin : g_status
    drop_cause_e                   cause_nxt;
    line_flags_t                   flags_nxt;
    logic        [COUNT_SUM_W-1:0] count_sum;
    logic                          hit;

    always_comb begin
      cause_nxt = status_r[t].cause;
      flags_nxt = status_r[t].flags;
      count_sum = COUNT_SUM_W'(status_r[t].overrange_count);
      hit       = 1'b0;
      for (int s = 0; s < EVENT_SOURCES; s++) begin
        if (i_event[s].valid && (i_event[s].tag == line_tag_t'(t))) begin
          hit = 1'b1;
          if (cause_nxt == DROP_NONE) begin
            cause_nxt = i_event[s].cause;
          end
          flags_nxt = flags_nxt | i_event[s].flags;
          count_sum = count_sum + COUNT_SUM_W'(i_event[s].overrange_count);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_alloc && o_free_valid && (o_free_tag == line_tag_t'(t))) begin
        status_r[t].cause           <= i_alloc_ctx.cause;
        status_r[t].flags           <= '0;
        status_r[t].overrange_count <= '0;
      end else if (hit) begin
        status_r[t].cause <= cause_nxt;
        status_r[t].flags <= flags_nxt;
        status_r[t].overrange_count <= (count_sum > COUNT_SUM_W'(COUNT_MAX)) ? COUNT_MAX :
            count_sum[OVR_COUNT_W-1:0];
      end
    end
  end

  assign o_tag_busy    = busy_r;
  assign o_line_ctx    = ctx_r;
  assign o_line_cfg    = cfg_r;
  assign o_line_status = status_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_alloc_has_tag;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_valid;
  endproperty
  a_alloc_has_tag :
  assert property (p_alloc_has_tag)
  else $error("mbf_lctx: allocation with no free tag");

  property p_cfg_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_cfg_we |-> busy_r[i_cfg_tag];
  endproperty
  a_cfg_busy :
  assert property (p_cfg_busy)
  else $error("mbf_lctx: settings written to free tag %0d", i_cfg_tag);

  for (genvar s = 0; s < EVENT_SOURCES; s++) begin : g_event_check
    property p_event_busy;
      @(posedge i_clk) disable iff (!i_rst_n) i_event[s].valid |-> busy_r[i_event[s].tag];
    endproperty
    a_event_busy :
    assert property (p_event_busy)
    else $error("mbf_lctx: event from source %0d to free tag %0d", s, i_event[s].tag);
  end

  for (genvar r = 0; r < RELEASE_SOURCES; r++) begin : g_release_check
    property p_release_busy;
      @(posedge i_clk) disable iff (!i_rst_n) i_release_valid[r] |-> busy_r[i_release_tag[r]];
    endproperty
    a_release_busy :
    assert property (p_release_busy)
    else $error("mbf_lctx: release of free tag %0d by source %0d", i_release_tag[r], r);

    for (genvar q = r + 1; q < RELEASE_SOURCES; q++) begin : g_pair
      property p_release_once;
        @(posedge i_clk) disable iff (!i_rst_n)
        !(i_release_valid[r] && i_release_valid[q] && (i_release_tag[r] == i_release_tag[q]));
      endproperty
      a_release_once :
      assert property (p_release_once)
      else $error("mbf_lctx: tag %0d released twice in one cycle", i_release_tag[r]);
    end
  end
`endif

endmodule
