// ============================================================================
// mbf_lctx_shadow.sv : reference model of tag ownership and status
// ============================================================================

module mbf_lctx_shadow
  import mbf_pkg::*;
#(
    parameter int EVENT_SOURCES   = 7,
    parameter int RELEASE_SOURCES = 2
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  line_tag_t                          i_watch_tag,
    input  logic                               i_alloc,
    input  line_tag_t                          i_alloc_tag,
    input  line_ctx_t                          i_alloc_ctx,
    input  logic                               i_cfg_we,
    input  line_tag_t                          i_cfg_tag,
    input  line_cfg_t                          i_cfg,
    input  line_event_t  [  EVENT_SOURCES-1:0] i_event,
    input  logic         [RELEASE_SOURCES-1:0] i_release_valid,
    input  line_tag_t    [RELEASE_SOURCES-1:0] i_release_tag,
    output logic         [      LINE_TAGS-1:0] o_owned,
    output logic                               o_newest_valid,
    output line_tag_t                          o_newest_tag,
    output line_ctx_t                          o_last_ctx,
    output line_ctx_t                          o_watch_ctx,
    output line_cfg_t                          o_watch_cfg,
    output logic                               o_watch_cfg_valid,
    output line_status_t                       o_watch_status
);

  localparam int COUNT_MAX = (1 << OVR_COUNT_W) - 1;

  logic         [LINE_TAGS-1:0] owned_r;
  logic                         newest_valid_r;
  line_tag_t                    newest_tag_r;
  line_ctx_t                    last_ctx_r;
  line_ctx_t                    watch_ctx_r;
  line_cfg_t                    watch_cfg_r;
  logic                         watch_cfg_valid_r;
  line_status_t                 watch_status_r;
  line_status_t                 watch_status_nxt;
  logic                         watch_alloc;

  assign watch_alloc = i_alloc && (i_alloc_tag == i_watch_tag);

  // --------------------------------------------------------------------------
  // Owners
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r        <= '0;
      newest_valid_r <= 1'b0;
      newest_tag_r   <= '0;
    end else begin
      for (int t = 0; t < LINE_TAGS; t++) begin
        for (int r = 0; r < RELEASE_SOURCES; r++) begin
          if (i_release_valid[r] && (int'(i_release_tag[r]) == t)) begin
            owned_r[t] <= 1'b0;
          end
        end
        if (i_alloc && (int'(i_alloc_tag) == t)) begin
          owned_r[t] <= 1'b1;
        end
      end
      if (i_alloc) begin
        newest_valid_r <= 1'b1;
        newest_tag_r   <= i_alloc_tag;
      end
    end
  end

  // Context input of the previous cycle, which the newest line takes
  always_ff @(posedge i_clk) begin
    last_ctx_r <= i_alloc_ctx;
  end

  // --------------------------------------------------------------------------
  // Watched tag: context, settings and status
  // --------------------------------------------------------------------------
  always_comb begin
    int unsigned count;
    watch_status_nxt = watch_status_r;
    count = int'(watch_status_r.overrange_count);
    for (int s = 0; s < EVENT_SOURCES; s++) begin
      if (i_event[s].valid && (i_event[s].tag == i_watch_tag)) begin
        if (watch_status_nxt.cause == DROP_NONE) begin
          watch_status_nxt.cause = i_event[s].cause;
        end
        watch_status_nxt.flags = watch_status_nxt.flags | i_event[s].flags;
        count = count + int'(i_event[s].overrange_count);
        if (count > COUNT_MAX) begin
          count = COUNT_MAX;
        end
      end
    end
    watch_status_nxt.overrange_count = OVR_COUNT_W'(count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_cfg_valid_r <= 1'b0;
    end else if (watch_alloc) begin
      watch_cfg_valid_r <= 1'b0;
    end else if (i_cfg_we && (i_cfg_tag == i_watch_tag)) begin
      watch_cfg_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_alloc) begin
      watch_ctx_r    <= i_alloc_ctx;
      watch_status_r <= '{cause: i_alloc_ctx.cause, flags: '0, overrange_count: '0};
    end else begin
      watch_status_r <= watch_status_nxt;
    end
    if (i_cfg_we && (i_cfg_tag == i_watch_tag)) begin
      watch_cfg_r <= i_cfg;
    end
  end

  assign o_owned           = owned_r;
  assign o_newest_valid    = newest_valid_r;
  assign o_newest_tag      = newest_tag_r;
  assign o_last_ctx        = last_ctx_r;
  assign o_watch_ctx       = watch_ctx_r;
  assign o_watch_cfg       = watch_cfg_r;
  assign o_watch_cfg_valid = watch_cfg_valid_r;
  assign o_watch_status    = watch_status_r;

endmodule
