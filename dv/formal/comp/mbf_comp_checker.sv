// ============================================================================
// mbf_comp_checker.sv : accumulator group and bank properties
// ============================================================================

module mbf_comp_checker
  import mbf_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    // Accumulator ports
    input line_ctx_t    [LINE_TAGS-1:0] i_line_ctx,
    input line_cfg_t    [LINE_TAGS-1:0] i_line_cfg,
    input logic                         i_valid,
    input marker_t                      i_marker,
    input iq_pair_t     [NUM_BEAMS-1:0] i_iq,
    input logic                         i_out_valid,
    input marker_t                      i_out_marker,
    input iq_pair_t     [NUM_BEAMS-1:0] i_out_iq,
    // Ports of the first macro of each bank
    input logic         [          1:0] i_ram_en,
    input logic         [          1:0] i_ram_we,
    input logic         [1:0][    10:0] i_ram_addr,
    // Tracked sample and lane
    input logic         [          3:0] i_track_index,
    input logic         [    BEAM_W-1:0] i_track_beam,
    input logic                         i_track_q
);

  logic                         in_line;
  logic         [          3:0] beat;
  logic         [          3:0] beats;
  line_tag_t                    last_tag;
  logic                         any_item;
  logic                         expect_beat;
  marker_t                      expect_marker;
  logic                         expect_bypass;
  iq_pair_t     [NUM_BEAMS-1:0] expect_iq;
  logic                         expect_lane;
  iq_t                          expect_value;
  logic         [LINE_TAGS-1:0] absorbed;
  logic         [          1:0] read_due;
  logic         [          1:0] read_addr;
  logic                         owner;
  logic         [          3:0] owner_beats;

  mbf_comp_shadow u_shadow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_line_ctx     (i_line_ctx),
      .i_line_cfg     (i_line_cfg),
      .i_valid        (i_valid),
      .i_marker       (i_marker),
      .i_iq           (i_iq),
      .i_track_index  (i_track_index),
      .i_track_beam   (i_track_beam),
      .i_track_q      (i_track_q),
      .o_in_line      (in_line),
      .o_beat         (beat),
      .o_beats        (beats),
      .o_last_tag     (last_tag),
      .o_any_item     (any_item),
      .o_expect_beat  (expect_beat),
      .o_expect_marker(expect_marker),
      .o_expect_bypass(expect_bypass),
      .o_expect_iq    (expect_iq),
      .o_expect_lane  (expect_lane),
      .o_expect_value (expect_value),
      .o_absorbed     (absorbed),
      .o_read_due     (read_due),
      .o_read_addr    (read_addr),
      .o_owner        (owner),
      .o_owner_beats  (owner_beats)
  );

  // --------------------------------------------------------------------------
  // Nothing lost or duplicated
  // --------------------------------------------------------------------------
  iq_t out_lane;

  assign out_lane = i_track_q ? i_out_iq[i_track_beam].q : i_out_iq[i_track_beam].i;

  property p_beat;
    @(posedge i_clk) disable iff (!i_rst_n) expect_beat |-> (i_out_valid && (i_out_marker == expect_marker));
  endproperty
  a_beat :
  assert property (p_beat);

  property p_extra;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_out_valid && !expect_beat) |->
        (i_out_marker.start && i_out_marker.last && i_out_marker.token && absorbed[i_out_marker.tag]);
  endproperty
  a_extra :
  assert property (p_extra);

  property p_bypass;
    @(posedge i_clk) disable iff (!i_rst_n) (expect_beat && expect_bypass) |-> (i_out_iq == expect_iq);
  endproperty
  a_bypass :
  assert property (p_bypass);

  property p_sum;
    @(posedge i_clk) disable iff (!i_rst_n) expect_lane |-> (out_lane == expect_value);
  endproperty
  a_sum :
  assert property (p_sum);

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < 2; p++) begin : g_bank
    logic [3:0] ram_sample;

    assign ram_sample = {i_ram_addr[p][2:0], 1'(p)};

    property p_bank_read;
      @(posedge i_clk) disable iff (!i_rst_n)
      read_due[p] |-> (i_ram_en[p] && (i_ram_addr[p] == 11'(read_addr)));
    endproperty
    a_bank_read :
    assert property (p_bank_read);

    property p_bank_owned;
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_ram_en[p] && i_ram_we[p]) |->
          (owner && (i_ram_addr[p] < 11'd2) && (ram_sample < owner_beats));
    endproperty
    a_bank_owned :
    assert property (p_bank_owned);
  end

endmodule
