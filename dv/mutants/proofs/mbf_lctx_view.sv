// ============================================================================
// mbf_lctx_view.sv : line context store as its ports define it
// ============================================================================

// The context of a free tag is undefined at the ports, so it reads as zero
// here and the proof compares only the contexts of allocated tags.
module mbf_lctx_view
  import mbf_pkg::*;
#(
    parameter int EVENT_SOURCES   = 5,
    parameter int RELEASE_SOURCES = 2
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    output logic                               o_free_valid,
    output line_tag_t                          o_free_tag,
    input  logic                               i_alloc,
    input  line_ctx_t                          i_alloc_ctx,
    input  logic                               i_cfg_we,
    input  line_tag_t                          i_cfg_tag,
    input  line_cfg_t                          i_cfg,
    input  line_event_t  [  EVENT_SOURCES-1:0] i_event,
    input  logic         [RELEASE_SOURCES-1:0] i_release_valid,
    input  line_tag_t    [RELEASE_SOURCES-1:0] i_release_tag,
    output logic         [      LINE_TAGS-1:0] o_tag_busy,
    output line_ctx_t    [      LINE_TAGS-1:0] o_line_ctx,
    output line_cfg_t    [      LINE_TAGS-1:0] o_line_cfg,
    output line_status_t [      LINE_TAGS-1:0] o_line_status
);

  line_ctx_t [LINE_TAGS-1:0] stored_ctx;

  mbf_lctx #(
      .EVENT_SOURCES  (EVENT_SOURCES),
      .RELEASE_SOURCES(RELEASE_SOURCES)
  ) u_lctx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_valid   (o_free_valid),
      .o_free_tag     (o_free_tag),
      .i_alloc        (i_alloc),
      .i_alloc_ctx    (i_alloc_ctx),
      .i_cfg_we       (i_cfg_we),
      .i_cfg_tag      (i_cfg_tag),
      .i_cfg          (i_cfg),
      .i_event        (i_event),
      .i_release_valid(i_release_valid),
      .i_release_tag  (i_release_tag),
      .o_tag_busy     (o_tag_busy),
      .o_line_ctx     (stored_ctx),
      .o_line_cfg     (o_line_cfg),
      .o_line_status  (o_line_status)
  );

  for (genvar t = 0; t < LINE_TAGS; t++) begin : g_view
    assign o_line_ctx[t] = o_tag_busy[t] ? stored_ctx[t] : '0;
  end

endmodule
