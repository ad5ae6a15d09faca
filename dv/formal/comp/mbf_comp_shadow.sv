// ============================================================================
// mbf_comp_shadow.sv : group and sum model of the accumulator
// ============================================================================

module mbf_comp_shadow
  import mbf_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  line_ctx_t    [LINE_TAGS-1:0] i_line_ctx,
    input  line_cfg_t    [LINE_TAGS-1:0] i_line_cfg,
    input  logic                         i_valid,
    input  marker_t                      i_marker,
    input  iq_pair_t     [NUM_BEAMS-1:0] i_iq,
    // Tracked sample and lane
    input  logic         [          3:0] i_track_index,
    input  logic         [    BEAM_W-1:0] i_track_beam,
    input  logic                         i_track_q,
    // Input stream position
    output logic                         o_in_line,
    output logic         [          3:0] o_beat,
    output logic         [          3:0] o_beats,
    output line_tag_t                    o_last_tag,
    output logic                         o_any_item,
    // Expected output, four cycles after the input beat
    output logic                         o_expect_beat,
    output marker_t                      o_expect_marker,
    output logic                         o_expect_bypass,
    output iq_pair_t     [NUM_BEAMS-1:0] o_expect_iq,
    output logic                         o_expect_lane,
    output iq_t                          o_expect_value,
    output logic         [LINE_TAGS-1:0] o_absorbed,
    // Bank reads due this cycle and samples that the open group owns
    output logic         [          1:0] o_read_due,
    output logic         [          1:0] o_read_addr,
    output logic                         o_owner,
    output logic         [          3:0] o_owner_beats
);

  localparam int LATENCY = COMP_LATENCY;
  localparam logic signed [23:0] ACC_MAX = 24'sh7fffff;
  localparam logic signed [23:0] ACC_MIN = -24'sh800000;

  typedef enum logic [1:0] {
    ROLE_BYPASS = 2'd0,
    ROLE_MEMBER = 2'd1,
    ROLE_CLOSE  = 2'd2
  } role_e;

  function automatic logic [3:0] beat_count(logic [15:0] length, logic [DECIM_W-1:0] decim_minus_one);
    logic [16:0] rate;
    rate = 17'(decim_minus_one) + 17'd1;
    return 4'((17'(length) + rate - 17'd1) / rate);
  endfunction

  function automatic logic signed [23:0] saturate(logic signed [24:0] value);
    if (value > 25'(ACC_MAX)) return ACC_MAX;
    if (value < 25'(ACC_MIN)) return ACC_MIN;
    return value[23:0];
  endfunction

  function automatic iq_t normalize(logic signed [23:0] total);
    logic signed [24:0] rounded;
    logic signed [17:0] scaled;
    rounded = 25'(total) + 25'sd64;
    scaled  = 18'(rounded >>> 7);
    if (scaled > 18'sd32767) return 16'sh7fff;
    if (scaled < -18'sd32768) return -16'sh8000;
    return scaled[15:0];
  endfunction

  // --------------------------------------------------------------------------
  // Open group
  // --------------------------------------------------------------------------
  logic                           open_r;
  logic [COMP_COUNT_W-1:0]        group_size_r;
  line_len_t                      group_length_r;
  logic [DECIM_W-1:0]             group_decim_r;
  logic [COMP_COUNT_W:0]          expected_r;
  logic                           intact_r;
  logic                           group_first_r;
  line_tag_t                      held_tag_r;
  logic signed [23:0]             acc_r;

  // Item in the input stream
  logic                           in_line_r;
  logic [3:0]                     beat_r;
  logic [3:0]                     beats_r;
  line_tag_t                      last_tag_r;
  logic                           any_item_r;
  role_e                          role_r;
  logic                           first_r;
  logic                           clean_r;
  logic [COMP_WEIGHT_W-1:0]       weight_r;

  // Decision at the first beat
  line_ctx_t                      ctx;
  line_cfg_t                      cfg;
  logic                           start;
  logic                           continues;
  logic [COMP_COUNT_W:0]          reach;
  logic                           closes;
  role_e                          role;
  logic                           first;
  logic                           clean;
  logic [3:0]                     beat;
  logic [3:0]                     beats;
  logic [COMP_WEIGHT_W-1:0]       weight;

  assign ctx   = i_line_ctx[i_marker.tag];
  assign cfg   = i_line_cfg[i_marker.tag];
  assign start = i_valid && i_marker.start;
  assign reach = (COMP_COUNT_W + 1)'(ctx.place.member) + (COMP_COUNT_W + 1)'(ctx.group_skip);

  assign continues = open_r && ctx.place.valid
      && (ctx.place.members_minus_one == group_size_r)
      && (ctx.place.length == group_length_r)
      && (ctx.place.decim_minus_one == group_decim_r)
      && ((COMP_COUNT_W + 1)'(ctx.place.member) == expected_r);
  assign closes = (reach == (COMP_COUNT_W + 1)'(ctx.place.members_minus_one));

  always_comb begin
    role  = role_r;
    first = first_r;
    clean = clean_r;
    if (start) begin
      first = !continues;
      if (!ctx.place.valid) begin
        role  = ROLE_BYPASS;
        clean = 1'b0;
      end else begin
        role  = closes ? ROLE_CLOSE : ROLE_MEMBER;
        clean = !i_marker.token && (ctx.group_skip == '0)
            && (continues ? intact_r : (ctx.place.member == '0));
      end
    end
  end

  assign beat   = start ? 4'd0 : beat_r;
  assign beats  = start ? beat_count(cfg.length, cfg.decim_minus_one) : beats_r;
  assign weight = start ? cfg.comp_weight : weight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_line_r  <= 1'b0;
      beat_r     <= '0;
      beats_r    <= '0;
      any_item_r <= 1'b0;
      last_tag_r <= '0;
      role_r     <= ROLE_BYPASS;
      first_r    <= 1'b0;
      clean_r    <= 1'b0;
      weight_r   <= '0;
    end else if (i_valid) begin
      in_line_r  <= !i_marker.last;
      beat_r     <= beat + 1'b1;
      beats_r    <= beats;
      any_item_r <= 1'b1;
      last_tag_r <= i_marker.tag;
      role_r     <= role;
      first_r    <= first;
      clean_r    <= clean;
      weight_r   <= weight;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r         <= 1'b0;
      group_size_r   <= '0;
      group_length_r <= '0;
      group_decim_r  <= '0;
      expected_r     <= '0;
      intact_r       <= 1'b0;
      held_tag_r     <= '0;
    end else if (start) begin
      if (!ctx.place.valid) begin
        open_r <= 1'b0;
      end else begin
        open_r         <= !closes;
        group_size_r   <= ctx.place.members_minus_one;
        group_length_r <= ctx.place.length;
        group_decim_r  <= ctx.place.decim_minus_one;
        expected_r     <= reach + 1'b1;
        intact_r       <= clean;
        held_tag_r     <= i_marker.tag;
      end
    end
  end

  // Members that are not the closing item never show on the output, except
  // as the drop token that is inserted when their group is broken off
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_absorbed <= '0;
    end else if (start && (role == ROLE_MEMBER)) begin
      o_absorbed[i_marker.tag] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Sum of the tracked lane at the tracked sample
  // --------------------------------------------------------------------------
  iq_t                x;
  logic signed [23:0] product;
  logic signed [23:0] total;
  logic               tracked;

  assign x       = i_track_q ? i_iq[i_track_beam].q : i_iq[i_track_beam].i;
  assign product = 24'(x) * $signed({1'b0, weight});
  assign tracked = i_valid && (beat == i_track_index) && (role != ROLE_BYPASS);
  assign total   = first ? product : saturate(25'(acc_r) + 25'(product));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else if (tracked) begin
      acc_r <= total;
    end
  end

  // --------------------------------------------------------------------------
  // Output pipeline
  // --------------------------------------------------------------------------
  logic     [LATENCY-1:0]                 pipe_beat_r;
  marker_t  [LATENCY-1:0]                 pipe_marker_r;
  logic     [LATENCY-1:0]                 pipe_bypass_r;
  iq_pair_t [LATENCY-1:0][NUM_BEAMS-1:0]  pipe_iq_r;
  logic     [LATENCY-1:0]                 pipe_lane_r;
  iq_t      [LATENCY-1:0]                 pipe_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_beat_r <= '0;
      pipe_lane_r <= '0;
    end else begin
      pipe_beat_r[0]   <= i_valid && (role != ROLE_MEMBER);
      pipe_marker_r[0] <= i_marker;
      pipe_bypass_r[0] <= (role == ROLE_BYPASS);
      pipe_iq_r[0]     <= i_iq;
      pipe_lane_r[0]   <= tracked && (role == ROLE_CLOSE) && !i_marker.token;
      pipe_value_r[0]  <= clean ? normalize(total) : '0;
      for (int s = 1; s < LATENCY; s++) begin
        pipe_beat_r[s]   <= pipe_beat_r[s-1];
        pipe_marker_r[s] <= pipe_marker_r[s-1];
        pipe_bypass_r[s] <= pipe_bypass_r[s-1];
        pipe_iq_r[s]     <= pipe_iq_r[s-1];
        pipe_lane_r[s]   <= pipe_lane_r[s-1];
        pipe_value_r[s]  <= pipe_value_r[s-1];
      end
    end
  end

  assign o_expect_beat   = pipe_beat_r[LATENCY-1];
  assign o_expect_marker = pipe_marker_r[LATENCY-1];
  assign o_expect_bypass = pipe_bypass_r[LATENCY-1];
  assign o_expect_iq     = pipe_iq_r[LATENCY-1];
  assign o_expect_lane   = pipe_lane_r[LATENCY-1];
  assign o_expect_value  = pipe_value_r[LATENCY-1];

  // --------------------------------------------------------------------------
  // Bank reads and ownership
  // --------------------------------------------------------------------------
  // A member that is not the first of its group reads its sample in the cycle
  // after the beat enters. Sample k lies in bank k mod 2 at address k / 2.
  logic       read_due_r;
  logic [3:0] read_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_due_r  <= 1'b0;
      read_beat_r <= '0;
    end else begin
      read_due_r  <= i_valid && !i_marker.token && (role != ROLE_BYPASS) && !first;
      read_beat_r <= beat;
    end
  end

  assign o_read_due  = read_due_r ? (read_beat_r[0] ? 2'b10 : 2'b01) : 2'b00;
  assign o_read_addr = read_beat_r[2:1];

  // The banks belong to the open group, and to every group item for two
  // cycles after each of its beats, the write-back slot of that beat. A
  // group that is broken off still writes back its last beats.
  logic [1:0]      tail_r;
  logic [1:0][3:0] tail_beats_r;
  logic [3:0]      group_beats;
  logic [3:0]      owner_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r       <= '0;
      tail_beats_r <= '0;
    end else begin
      tail_r          <= {tail_r[0], i_valid && (role != ROLE_BYPASS)};
      tail_beats_r[0] <= beats;
      tail_beats_r[1] <= tail_beats_r[0];
    end
  end

  assign group_beats = open_r ? beat_count(group_length_r, group_decim_r) : '0;

  always_comb begin
    owner_beats = group_beats;
    for (int s = 0; s < 2; s++) begin
      if (tail_r[s] && (tail_beats_r[s] > owner_beats)) begin
        owner_beats = tail_beats_r[s];
      end
    end
  end

  assign o_owner       = open_r || (tail_r != '0);
  assign o_owner_beats = owner_beats;

  assign o_in_line  = in_line_r;
  assign o_beat     = beat_r;
  assign o_beats    = beats_r;
  assign o_last_tag = last_tag_r;
  assign o_any_item = any_item_r;

endmodule
