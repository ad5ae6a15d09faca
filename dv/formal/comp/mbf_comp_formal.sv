// ============================================================================
// mbf_comp_formal.sv : proof harness of the compounding accumulator
// ============================================================================

module mbf_comp_formal
  import mbf_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input line_ctx_t    [LINE_TAGS-1:0] i_line_ctx,
    input line_cfg_t    [LINE_TAGS-1:0] i_line_cfg,
    input line_status_t [LINE_TAGS-1:0] i_line_status,
    input logic                         i_valid,
    input marker_t                      i_marker,
    input iq_pair_t     [NUM_BEAMS-1:0] i_iq,
    input logic         [          3:0] i_track_index,
    input logic         [    BEAM_W-1:0] i_track_beam,
    input logic                         i_track_q
);

  localparam int MAX_BEATS = 4;

  logic                         valid;
  marker_t                      marker;
  iq_pair_t     [NUM_BEAMS-1:0] iq;
  line_event_t                  line_event;
  logic                         release_valid;
  line_tag_t                    release_tag;

  mbf_comp u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_line_ctx     (i_line_ctx),
      .i_line_cfg     (i_line_cfg),
      .i_line_status  (i_line_status),
      .i_valid        (i_valid),
      .i_marker       (i_marker),
      .i_iq           (i_iq),
      .o_valid        (valid),
      .o_marker       (marker),
      .o_iq           (iq),
      .o_event        (line_event),
      .o_release_valid(release_valid),
      .o_release_tag  (release_tag)
  );

  // --------------------------------------------------------------------------
  // Reset at the start
  // --------------------------------------------------------------------------
  logic past_valid_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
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
  logic                           in_line;
  logic         [            3:0] beat;
  logic         [            3:0] beats;
  line_tag_t                      last_tag;
  logic                           any_item;
  logic                           expect_beat;
  marker_t                        expect_marker;
  logic                           expect_bypass;
  iq_pair_t     [NUM_BEAMS-1:0]   expect_iq;
  logic                           expect_lane;
  iq_t                            expect_value;
  logic         [  LINE_TAGS-1:0] absorbed;
  logic         [            1:0] read_due;
  logic         [            1:0] read_addr;
  logic                           owner;
  logic         [            3:0] owner_beats;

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
  // Environment
  // --------------------------------------------------------------------------
  // Contexts and settings stay fixed, every tag is used once in rising order,
  // no line is dropped upstream, and lines are short. Every weight is one,
  // because the products made the solver stall, and the sum of the members
  // still shows a sample lost or added twice.
  line_ctx_t [LINE_TAGS-1:0] line_ctx_r;
  line_cfg_t [LINE_TAGS-1:0] line_cfg_r;
  logic      [          3:0] track_index_r;
  logic      [   BEAM_W-1:0] track_beam_r;
  logic                      track_q_r;

  always_ff @(posedge i_clk) begin
    line_ctx_r    <= i_line_ctx;
    line_cfg_r    <= i_line_cfg;
    track_index_r <= i_track_index;
    track_beam_r  <= i_track_beam;
    track_q_r     <= i_track_q;
  end

  always_comb begin
    if (past_valid_r) begin
      assume (i_line_ctx == line_ctx_r);
      assume (i_line_cfg == line_cfg_r);
      assume (i_track_index == track_index_r);
      assume (i_track_beam == track_beam_r);
      assume (i_track_q == track_q_r);
    end
    assume (i_track_index < 4'(MAX_BEATS));
    assume (i_line_status == '0);
  end

  for (genvar t = 0; t < LINE_TAGS; t++) begin : g_tag
    group_place_t place;
    line_cfg_t    cfg;

    assign place = i_line_ctx[t].place;
    assign cfg   = i_line_cfg[t];

    always_comb begin
      assume ((cfg.length != '0) && (cfg.length <= line_len_t'(MAX_BEATS)));
      assume (cfg.decim_minus_one <= 4'd1);
      assume (cfg.comp_weight == 8'd128);
      assume (i_line_ctx[t].group_skip <= 4'd2);
      if (place.valid) begin
        assume ((place.members_minus_one != '0) && (place.members_minus_one <= 4'd2));
        assume ((5'(place.member) + 5'(i_line_ctx[t].group_skip)) <= 5'(place.members_minus_one));
        assume (place.length == cfg.length);
        assume (place.decim_minus_one == cfg.decim_minus_one);
        assume (cfg.out_mode == OUT_BEAM);
        assume (cfg.comp_members_minus_one == place.members_minus_one);
        assume (cfg.comp_member == place.member);
      end else begin
        assume ((cfg.comp_members_minus_one == '0) || (cfg.out_mode == OUT_TAP));
      end
    end
  end

  // An item is one token beat, or the beats of its decimated samples
  always_comb begin
    if (i_rst_n && i_valid) begin
      if (!in_line) begin
        assume (i_marker.start);
        assume (!any_item || (i_marker.tag > last_tag));
        if (i_marker.token) begin
          assume (i_marker.last);
        end else begin
          assume (i_marker.last == (u_shadow.beats == 4'd1));
        end
      end else begin
        assume (!i_marker.start && !i_marker.token);
        assume (i_marker.tag == last_tag);
        assume (i_marker.last == ((beat + 1'b1) == beats));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Nothing lost or duplicated: every beat of a line outside a group and of a
  // closing item leaves four cycles after it entered with its marker, members
  // leave nothing but the drop token of a broken group, a line outside a
  // group passes unchanged, and the closing line carries the weighted sum of
  // every member exactly once, or zero for a broken group
  // --------------------------------------------------------------------------
  iq_t out_lane;

  assign out_lane = track_q_r ? iq[track_beam_r].q : iq[track_beam_r].i;

  always_comb begin
    if (check) begin
      a_beat : assert (!expect_beat || (valid && (marker == expect_marker)));
      a_extra :
      assert (expect_beat || !valid || (marker.start && marker.last && marker.token
                                        && absorbed[marker.tag]));
      a_bypass : assert (!(expect_beat && expect_bypass) || (iq == expect_iq));
      a_sum : assert (!expect_lane || (out_lane == expect_value));
    end
  end

  // --------------------------------------------------------------------------
  // Banks: the read of a member's sample is never displaced, and only the
  // open group writes, on its own samples. A write of the sample that the
  // read wants in the same cycle stands for the read, since that read is
  // forwarded.
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < 2; p++) begin : g_bank
    logic       ram_en;
    logic       ram_we;
    logic [3:0] ram_sample;

    assign ram_en     = u_dut.g_bank[p].g_macro[0].u_ram.i_en;
    assign ram_we     = u_dut.g_bank[p].g_macro[0].u_ram.i_we;
    assign ram_sample = {u_dut.g_bank[p].g_macro[0].u_ram.i_addr[2:0], 1'(p)};

    always_comb begin
      if (check) begin
        a_bank_read :
        assert (!read_due[p] || (ram_en && (u_dut.g_bank[p].g_macro[0].u_ram.i_addr == 11'(read_addr))));
        a_bank_owned :
        assert (!(ram_en && ram_we) || (owner && (u_dut.g_bank[p].g_macro[0].u_ram.i_addr < 11'd2)
                                        && (ram_sample < owner_beats)));
      end
    end
  end

endmodule
