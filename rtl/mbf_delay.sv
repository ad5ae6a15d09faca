// ============================================================================
// mbf_delay.sv : focusing delay engine
// ============================================================================

module mbf_delay
  import mbf_pkg::*;
  import mbf_delay_pkg::*;
#(
    parameter bit HAS_TAP     = 1'b1,
    parameter bit HAS_WAVE_TX = 1'b1
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    // Firing queue head
    input  logic                                               i_req_valid,
    input  line_req_t                                          i_req,
    output logic                                               o_req_ready,
    // Line table read port (64-bit words, 16 per entry), 1-cycle read after grant
    output logic                                               o_lt_req,
    output logic                                               o_lt_bank,
    output line_index_t                                        o_lt_index,
    output logic         [                 3:0]                o_lt_word,
    input  logic                                               i_lt_gnt,
    input  logic                                               i_lt_rvalid,
    input  logic         [                63:0]                i_lt_rdata,
    // Geometry table read port, 1-cycle read after grant
    output logic                                               o_geo_req,
    output logic                                               o_geo_bank,
    output logic         [       ELEMENT_W-1:0]                o_geo_element,
    input  logic                                               i_geo_gnt,
    input  logic                                               i_geo_rvalid,
    input  element_t                                           i_geo_rdata,
    input  scale_t       [                 1:0]                i_geo_scale,
    // Setup broadcast
    output logic                                               o_setup_entry_valid,
    output line_tag_t                                          o_setup_tag,
    output bank_set_t                                          o_setup_banks,
    output line_entry_t                                        o_setup_entry,
    output spoint_t      [       NUM_BEAMS-1:0]                o_setup_origin,
    output logic                                               o_setup_elem_valid,
    output logic         [       CHANNEL_W-1:0]                o_setup_channel,
    output element_t                                           o_setup_elem,
    output spoint_t                                            o_setup_pos,
    output logic                                               o_setup_done,
    // Back-end settings of the line
    output logic                                               o_cfg_we,
    output line_tag_t                                          o_cfg_tag,
    output line_cfg_t                                          o_cfg,
    // Next line preload
    output logic                                               o_next_valid,
    output timestamp_t                                         o_next_ts,
    output ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_next_ptr,
    // Front F0
    output logic                                               o_front_valid,
    output marker_t                                            o_front_marker,
    output depth_index_t                                       o_front_depth,
    output timestamp_t                                         o_line_ts,
    output logic         [     GAP_COUNT_W-1:0]                o_line_gaps,
    output logic                                               o_line_tap,
    output logic         [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] o_line_tap_channels,
    output ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_ptr,
    output frac_t        [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_frac,
    input  logic         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_active,
    input  logic                                               i_advance,
    // F0 after the next enable
    output logic                                               o_ahead_valid,
    output marker_t                                            o_ahead_marker,
    output timestamp_t                                         o_ahead_ts,
    output logic                                               o_ahead_tap,
    output logic         [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] o_ahead_tap_channels,
    output ptr_t         [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_ptr_ahead,
    // DELAY drops
    output line_event_t                                        o_event,
    // CONFIG drops found at setup
    output line_event_t                                        o_setup_event
);

  localparam int WORD_COUNT_W = $clog2(LINE_WORDS64) + 1;
  localparam int CHANNEL_COUNT_W = CHANNEL_W + 1;
  localparam int BEAT_STAGES = DIV_STAGES + 2;
  localparam logic [ELEMENT_W-1:0] APERTURE_START_MAX = 128;

  typedef enum logic [1:0] {
    SH_EMPTY  = 2'd0,
    SH_SETUP  = 2'd1,
    SH_READY  = 2'd2,
    SH_LOADED = 2'd3
  } shadow_state_e;

  typedef enum logic [2:0] {
    SU_IDLE   = 3'd0,
    SU_TABLE  = 3'd1,
    SU_DECODE = 3'd2,
    SU_CONST  = 3'd3,
    SU_GEOM   = 3'd4,
    SU_DRAIN  = 3'd5
  } setup_state_e;

  typedef struct packed {
    logic                                       valid;
    marker_t                                    marker;
    depth_index_t                               depth;
    logic                                       tap;
    logic                                       diverging;
    timestamp_t                                 ts;
    logic [GAP_COUNT_W-1:0]                     gaps;
    logic [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] taps;
  } beat_t;

  // ==========================================================================
  // Request intake and shadow line
  // ==========================================================================
  shadow_state_e shadow_state_r;
  shadow_state_e shadow_state_nxt;
  line_req_t     shadow_req_r;
  setup_state_e  setup_state_r;
  logic          accept;
  logic          setup_finish;
  logic          setup_drop_r;
  logic          load;
  logic          load_sel;
  logic          front_start_taken;

  assign accept = i_req_valid && o_req_ready;

  always_comb begin
    shadow_state_nxt = shadow_state_r;
    case (shadow_state_r)
      SH_EMPTY: begin
        if (accept) begin
          shadow_state_nxt = i_req.token ? SH_READY : SH_SETUP;
        end
      end
      SH_SETUP: begin
        if (setup_finish || setup_drop_r) begin
          shadow_state_nxt = SH_READY;
        end
      end
      SH_READY: begin
        if (load) begin
          shadow_state_nxt = SH_LOADED;
        end
      end
      SH_LOADED: begin
        if (front_start_taken) begin
          shadow_state_nxt = SH_EMPTY;
        end
      end
      default: shadow_state_nxt = SH_EMPTY;
    endcase
  end

  // Ready comes from a register and rises one cycle after the release of
  // reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_state_r <= SH_EMPTY;
      o_req_ready    <= 1'b0;
    end else begin
      shadow_state_r <= shadow_state_nxt;
      o_req_ready    <= (shadow_state_nxt == SH_EMPTY);
    end
  end

  // A line dropped at setup runs on as a token
  always_ff @(posedge i_clk) begin
    if (accept) begin
      shadow_req_r <= i_req;
    end else if (setup_drop_r) begin
      shadow_req_r.token <= 1'b1;
    end
  end

  // ==========================================================================
  // Line table read
  // ==========================================================================
  logic        [WORD_COUNT_W-1:0] word_req_r;
  logic        [WORD_COUNT_W-1:0] word_rcv_r;
  line_words_t                    words_r;
  line_entry_t                    entry_r;
  logic                           entry_valid_r;

  assign o_lt_req   = (setup_state_r == SU_TABLE) && (word_req_r != WORD_COUNT_W'(LINE_WORDS64));
  assign o_lt_bank  = shadow_req_r.banks[TABLE_LINE];
  assign o_lt_index = shadow_req_r.index;
  assign o_lt_word  = word_req_r[3:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_req_r <= '0;
      word_rcv_r <= '0;
    end else if (accept) begin
      word_req_r <= '0;
      word_rcv_r <= '0;
    end else begin
      if (o_lt_req && i_lt_gnt) begin
        word_req_r <= word_req_r + WORD_COUNT_W'(1);
      end
      if (i_lt_rvalid) begin
        word_rcv_r <= word_rcv_r + WORD_COUNT_W'(1);
      end
    end
  end

  // Beams the line does not use follow beam 0, so that their pointers never
  // pull a channel's window base away from the beams in use
  function automatic line_entry_t fill_unused_beams(line_entry_t entry);
    line_entry_t filled;
    filled = entry;
    for (int b = 1; b < NUM_BEAMS; b++) begin
      if (BEAM_W'(b) > entry.beams_minus_one) begin
        filled.beam[b] = entry.beam[0];
      end
    end
    return filled;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_lt_rvalid) begin
      words_r[word_rcv_r[3:0]] <= i_lt_rdata;
    end
    if (setup_state_r == SU_DECODE) begin
      entry_r <= fill_unused_beams(decode_line_entry(words_r));
      if (!HAS_TAP) begin
        entry_r.out_mode <= OUT_BEAM;
      end
    end
  end

  // ==========================================================================
  // Setup sequence
  // ==========================================================================
  logic                                     const_focus_ready;
  logic                                     const_ready;
  pos_t     [      NUM_BEAMS-1:0]           focus_x;
  pos_t     [      NUM_BEAMS-1:0]           focus_z;
  svec_t    [      NUM_BEAMS-1:0]           svec_x;
  svec_t    [      NUM_BEAMS-1:0]           svec_z;
  logic     [      NUM_BEAMS-1:0][CQ_W-1:0] curve;
  ttx_t     [      NUM_BEAMS-1:0]           tx_t0;
  ttx_t     [      NUM_BEAMS-1:0]           tx_step;
  scale_t                                   scale_r;
  logic                                     diverging;
  logic                                     aperture_fault;

  logic     [CHANNEL_COUNT_W-1:0]           geo_req_r;
  logic     [CHANNEL_COUNT_W-1:0]           geo_rcv_r;
  logic     [CHANNEL_COUNT_W-1:0]           res_count_r;
  logic                                     geo_rvalid_r;
  element_t                                 geo_rdata_r;
  logic                                     inject_source;
  logic                                     slot_valid;
  element_t                                 slot_elem;
  logic     [      CHANNEL_W-1:0]           channel_offset;

  logic                                     res_valid;
  logic                                     res_source;
  logic     [      CHANNEL_W-1:0]           res_channel;
  res_t     [      NUM_BEAMS-1:0]           res_res;
  diff_t    [      NUM_BEAMS-1:0]           res_diff;
  dist_t    [      NUM_BEAMS-1:0]           res_dist;
  ptr_t     [      NUM_BEAMS-1:0]           res_ptr;

  // The scale of the line's bank is held a cycle, long before the first use,
  // so the multipliers start from a register rather than the port
  always_ff @(posedge i_clk) begin
    scale_r <= i_geo_scale[shadow_req_r.banks[TABLE_GEOM]];
  end

  assign diverging = HAS_WAVE_TX && (entry_r.tx_model == TX_DIVERGING);

  // Aperture check on the registered words, ahead of the decode register
  assign aperture_fault = (decode_line_entry(words_r).aperture_start > APERTURE_START_MAX);

  assign inject_source = (setup_state_r == SU_CONST) && const_focus_ready && !entry_valid_r;
  assign setup_finish  = (setup_state_r == SU_DRAIN) && const_ready
                         && (res_count_r == CHANNEL_COUNT_W'(NUM_CHANNELS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_state_r <= SU_IDLE;
      entry_valid_r <= 1'b0;
      setup_drop_r  <= 1'b0;
      o_setup_done  <= 1'b0;
    end else begin
      entry_valid_r <= (setup_state_r == SU_DECODE) && !aperture_fault;
      setup_drop_r  <= (setup_state_r == SU_DECODE) && aperture_fault;
      o_setup_done  <= setup_finish;
      case (setup_state_r)
        SU_IDLE: begin
          if (accept && !i_req.token) begin
            setup_state_r <= SU_TABLE;
          end
        end
        SU_TABLE: begin
          if (i_lt_rvalid && word_rcv_r == WORD_COUNT_W'(LINE_WORDS64 - 1)) begin
            setup_state_r <= SU_DECODE;
          end
        end
        SU_DECODE: setup_state_r <= aperture_fault ? SU_IDLE : SU_CONST;
        SU_CONST: begin
          if (inject_source) begin
            setup_state_r <= SU_GEOM;
          end
        end
        SU_GEOM: begin
          if (o_geo_req && i_geo_gnt && geo_req_r == CHANNEL_COUNT_W'(NUM_CHANNELS - 1)) begin
            setup_state_r <= SU_DRAIN;
          end
        end
        SU_DRAIN: begin
          if (setup_finish) begin
            setup_state_r <= SU_IDLE;
          end
        end
        default:   setup_state_r <= SU_IDLE;
      endcase
    end
  end

  // Geometry reads, channel c takes element s + ((c - s) mod 64)
  assign channel_offset = geo_req_r[CHANNEL_W-1:0] - entry_r.aperture_start[CHANNEL_W-1:0];
  assign o_geo_req      = (setup_state_r == SU_GEOM);
  assign o_geo_bank     = shadow_req_r.banks[TABLE_GEOM];
  assign o_geo_element  = entry_r.aperture_start + ELEMENT_W'(channel_offset);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geo_req_r   <= '0;
      geo_rcv_r   <= '0;
      res_count_r <= '0;
    end else if (accept) begin
      geo_req_r   <= '0;
      geo_rcv_r   <= '0;
      res_count_r <= '0;
    end else begin
      if (o_geo_req && i_geo_gnt) begin
        geo_req_r <= geo_req_r + CHANNEL_COUNT_W'(1);
      end
      if (geo_rvalid_r) begin
        geo_rcv_r <= geo_rcv_r + CHANNEL_COUNT_W'(1);
      end
      if (res_valid && !res_source) begin
        res_count_r <= res_count_r + CHANNEL_COUNT_W'(1);
      end
    end
  end

  // The geometry word is registered at the port, because it comes late from
  // the table memory and would otherwise run into the scaling multipliers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geo_rvalid_r <= 1'b0;
    end else begin
      geo_rvalid_r <= i_geo_rvalid;
    end
    geo_rdata_r <= i_geo_rdata;
  end

  // The transmit source goes through the sweep ahead of the channels
  always_comb begin
    slot_elem = geo_rdata_r;
    if (inject_source) begin
      slot_elem            = '0;
      slot_elem.position.x = entry_r.tx_source.x;
      slot_elem.position.z = entry_r.tx_source.z;
    end
  end

  assign slot_valid = inject_source || geo_rvalid_r;

  mbf_delay_const #(
      .HAS_WAVE_TX(HAS_WAVE_TX)
  ) u_const (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (entry_valid_r),
      .i_entry      (entry_r),
      .i_scale      (scale_r),
      .o_focus_ready(const_focus_ready),
      .o_ready      (const_ready),
      .o_focus_x    (focus_x),
      .o_focus_z    (focus_z),
      .o_svec_x     (svec_x),
      .o_svec_z     (svec_z),
      .o_cq         (curve),
      .o_origin     (o_setup_origin),
      .o_t0         (tx_t0),
      .o_tstep      (tx_step)
  );

  mbf_delay_setup #(
      .HAS_WAVE_TX(HAS_WAVE_TX)
  ) u_setup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slot_valid  (slot_valid),
      .i_slot_source (inject_source),
      .i_slot_channel(geo_rcv_r[CHANNEL_W-1:0]),
      .i_slot_elem   (slot_elem),
      .i_scale       (scale_r),
      .i_focus_x     (focus_x),
      .i_focus_z     (focus_z),
      .i_svec_x      (svec_x),
      .i_svec_z      (svec_z),
      .i_cq          (curve),
      .i_t0          (tx_t0),
      .i_diverging   (diverging),
      .o_elem_valid  (o_setup_elem_valid),
      .o_elem_channel(o_setup_channel),
      .o_elem        (o_setup_elem),
      .o_elem_pos    (o_setup_pos),
      .o_res_valid   (res_valid),
      .o_res_source  (res_source),
      .o_res_channel (res_channel),
      .o_res_res     (res_res),
      .o_res_diff    (res_diff),
      .o_res_dist    (res_dist),
      .o_res_ptr     (res_ptr)
  );

  // ==========================================================================
  // Setup broadcast and back-end settings
  // ==========================================================================
  assign o_setup_entry_valid          = entry_valid_r;
  assign o_setup_tag                  = shadow_req_r.tag;
  assign o_setup_banks                = shadow_req_r.banks;
  assign o_setup_entry                = entry_r;

  assign o_cfg_we                     = entry_valid_r;
  assign o_cfg_tag                    = shadow_req_r.tag;
  assign o_cfg.beams_minus_one        = entry_r.beams_minus_one;
  assign o_cfg.decim_minus_one        = entry_r.decim_minus_one;
  assign o_cfg.length                 = entry_r.length;
  assign o_cfg.out_mode               = entry_r.out_mode;
  assign o_cfg.comp_members_minus_one = entry_r.comp_members_minus_one;
  assign o_cfg.comp_member            = entry_r.comp_member;
  assign o_cfg.comp_weight            = entry_r.comp_weight;
  assign o_cfg.tap_channels           = entry_r.tap_channels;

  // ==========================================================================
  // Next line preload
  // ==========================================================================
  // A tap line reads every channel from its start sample. The choice is made
  // as each channel's pointers are written, so the port is a plain register.
  ptr_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] next_ptr_r;
  ptr_t [   NUM_BEAMS-1:0]                next_ptr_nxt;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_next_ptr
    if (HAS_TAP) begin : g_tap
      assign next_ptr_nxt[b] = (entry_r.out_mode == OUT_TAP) ? ptr_t'(entry_r.start_sample)
                                                              : res_ptr[b];
    end else begin : g_beam
      assign next_ptr_nxt[b] = res_ptr[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_valid && !res_source) begin
      next_ptr_r[res_channel] <= next_ptr_nxt;
    end
  end

  assign o_next_valid = (shadow_state_r == SH_READY || shadow_state_r == SH_LOADED)
                        && !shadow_req_r.token;
  assign o_next_ts = shadow_req_r.timestamp;
  assign o_next_ptr = next_ptr_r;

  // ==========================================================================
  // Running line
  // ==========================================================================
  // The transmit time runs in two halves. The low half's carry is registered
  // and enters the high half one step later, which keeps the carry chain in
  // the loop short while the late enable selects its result.
  localparam int TTX_LOW_W = 25;
  localparam int TTX_HIGH_W = TTX_W - TTX_LOW_W;

  typedef logic [TTX_LOW_W-1:0] ttx_low_t;
  typedef logic [TTX_HIGH_W-1:0] ttx_high_t;

  beat_t        [       BEAT_STAGES:1]                beat_r;
  logic                                               en;
  logic                                               emit;
  logic                                               step;
  logic                                               track_step;
  logic                                               run_last;
  logic                                               run_valid_r;
  logic                                               run_token_r;
  line_tag_t                                          run_tag_r;
  timestamp_t                                         run_ts_r;
  logic         [     GAP_COUNT_W-1:0]                run_gaps_r;
  line_len_t                                          run_k_r;
  line_len_t                                          run_end_r;
  depth_index_t                                       run_depth_r;
  logic                                               run_tap_r;
  logic                                               run_diverging_r;
  logic         [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] run_taps_r;
  ddiff_t       [       NUM_BEAMS-1:0]                run_ddiff_r;
  ttx_low_t     [       NUM_BEAMS-1:0]                run_t_low_r;
  ttx_high_t    [       NUM_BEAMS-1:0]                run_t_high_r;
  logic         [       NUM_BEAMS-1:0]                run_t_carry_r;
  ttx_t         [       NUM_BEAMS-1:0]                run_tstep_r;
  beat_t                                              beat_new;

  // The whole pipeline holds while F0 waits for i_advance
  assign en         = i_advance || !beat_r[BEAT_STAGES].valid;
  assign emit       = en && run_valid_r;
  assign run_last   = run_token_r || (run_k_r == run_end_r);
  assign step       = emit && !run_last;
  assign load_sel   = (shadow_state_r == SH_READY) && (!run_valid_r || run_last);
  assign load       = load_sel && (!run_valid_r || en);

  // Tap lines leave the trackers alone, whatever geometry their entry holds
  assign track_step = step && !run_tap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
    end else if (load) begin
      run_valid_r <= 1'b1;
    end else if (emit && run_last) begin
      run_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      run_token_r     <= shadow_req_r.token;
      run_tag_r       <= shadow_req_r.tag;
      run_ts_r        <= shadow_req_r.timestamp;
      run_gaps_r      <= shadow_req_r.adc_gaps;
      run_k_r         <= '0;
      run_end_r       <= (entry_r.length == '0) ? '0 : entry_r.length - line_len_t'(1);
      run_depth_r     <= entry_r.start_sample;
      run_tap_r       <= (entry_r.out_mode == OUT_TAP);
      run_diverging_r <= diverging;
      run_taps_r      <= entry_r.tap_channels;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        run_ddiff_r[b]   <= {curve[b], 1'b0};
        run_t_low_r[b]   <= tx_t0[b][TTX_LOW_W-1:0];
        run_t_high_r[b]  <= tx_t0[b][TTX_W-1:TTX_LOW_W];
        run_t_carry_r[b] <= 1'b0;
        run_tstep_r[b]   <= tx_step[b];
      end
    end else if (step) begin
      run_k_r     <= run_k_r + line_len_t'(1);
      run_depth_r <= run_depth_r + depth_index_t'(1);
      for (int b = 0; b < NUM_BEAMS; b++) begin
        {run_t_carry_r[b], run_t_low_r[b]} <= (TTX_LOW_W + 1)'(run_t_low_r[b])
            + (TTX_LOW_W + 1)'(run_tstep_r[b][TTX_LOW_W-1:0]);
        run_t_high_r[b] <= run_t_high_r[b] + run_tstep_r[b][TTX_W-1:TTX_LOW_W]
            + ttx_high_t'(run_t_carry_r[b]);
      end
    end
  end

  // ==========================================================================
  // Beat pipeline to F0
  // ==========================================================================
  always_comb begin
    beat_new.valid        = 1'b1;
    beat_new.marker.start = run_token_r || (run_k_r == '0);
    beat_new.marker.last  = run_last;
    beat_new.marker.token = run_token_r;
    beat_new.marker.tag   = run_tag_r;
    beat_new.depth        = run_depth_r;
    beat_new.tap          = run_tap_r && !run_token_r;
    beat_new.diverging    = run_diverging_r;
    beat_new.ts           = run_ts_r;
    beat_new.gaps         = run_gaps_r;
    beat_new.taps         = run_taps_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= BEAT_STAGES; s++) begin
        beat_r[s].valid <= 1'b0;
      end
    end else if (en) begin
      beat_r[1] <= emit ? beat_new : '0;
      for (int s = 2; s <= BEAT_STAGES; s++) begin
        beat_r[s] <= beat_r[s-1];
      end
    end
  end

  // Linear transmit time, aligned with the fraction
  total_t [DIV_STAGES:1][NUM_BEAMS-1:0] lin_r;

  always_ff @(posedge i_clk) begin
    if (en) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        lin_r[1][b] <=
            lin_bias(ttx_t'({run_t_high_r[b] + ttx_high_t'(run_t_carry_r[b]), run_t_low_r[b]}));
      end
      for (int s = 2; s <= DIV_STAGES; s++) begin
        lin_r[s] <= lin_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Diverging-wave transmit distance of each beam
  // ==========================================================================
  root_t [NUM_BEAMS-1:0] tx_root;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_tx
    if (HAS_WAVE_TX) begin : g_lane
      dist_t tx_dist;
      quot_t tx_quot;

      mbf_delay_track u_track (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_en         (en),
          .i_step       (track_step),
          .i_load       (load),
          .i_load_sel   (load_sel),
          .i_shadow_we  (res_valid && res_source),
          .i_shadow_res (res_res[b]),
          .i_shadow_diff(res_diff[b]),
          .i_shadow_dist(res_dist[b]),
          .i_ddiff      (run_ddiff_r[b]),
          .o_dist       (tx_dist),
          .o_quot       (tx_quot)
      );

      assign tx_root[b] = beat_r[DIV_STAGES].diverging ? root_of(tx_dist, tx_quot) : '0;
    end else begin : g_none
      assign tx_root[b] = '0;
    end
  end

  // ==========================================================================
  // Channel and beam pairs
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] outside;
  ptr_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] pair_ahead;
  logic                                   front_load;

  assign front_load = en && beat_r[BEAT_STAGES-1].valid;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
      mbf_delay_pair u_pair (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_en         (en),
          .i_step       (track_step),
          .i_load       (load),
          .i_load_sel   (load_sel),
          .i_shadow_we  (res_valid && !res_source && res_channel == CHANNEL_W'(c)),
          .i_shadow_res (res_res[b]),
          .i_shadow_diff(res_diff[b]),
          .i_shadow_dist(res_dist[b]),
          .i_ddiff      (run_ddiff_r[b]),
          .i_tx_root    (tx_root[b]),
          .i_lin_bias   (lin_r[DIV_STAGES][b]),
          .i_front_load (front_load),
          .i_front_start(beat_r[BEAT_STAGES-1].marker.start),
          .i_front_tap  (beat_r[BEAT_STAGES-1].tap),
          .i_front_token(beat_r[BEAT_STAGES-1].marker.token),
          .i_front_depth(beat_r[BEAT_STAGES-1].depth),
          .o_ptr        (o_ptr[c][b]),
          .o_frac       (o_frac[c][b]),
          .o_outside    (outside[c][b]),
          .o_ptr_ahead  (pair_ahead[c][b])
      );
    end
  end

  // ==========================================================================
  // F0
  // ==========================================================================
  assign o_front_valid       = beat_r[BEAT_STAGES].valid;
  assign o_front_marker      = beat_r[BEAT_STAGES].marker;
  assign o_front_depth       = beat_r[BEAT_STAGES].depth;
  assign o_line_ts           = beat_r[BEAT_STAGES].ts;
  assign o_line_gaps         = beat_r[BEAT_STAGES].gaps;
  assign o_line_tap          = beat_r[BEAT_STAGES].tap;
  assign o_line_tap_channels = beat_r[BEAT_STAGES].taps;

  assign front_start_taken   = o_front_valid && o_front_marker.start && i_advance;

  // ==========================================================================
  // F0 after the next enable
  // ==========================================================================
  // The delay buffer forms its readiness a cycle early from these
  logic ahead_load;

  assign ahead_load           = beat_r[BEAT_STAGES-1].valid && !beat_r[BEAT_STAGES-1].marker.token;
  assign o_ahead_valid        = beat_r[BEAT_STAGES-1].valid;
  assign o_ahead_marker       = beat_r[BEAT_STAGES-1].marker;
  assign o_ahead_ts           = beat_r[BEAT_STAGES-1].ts;
  assign o_ahead_tap          = beat_r[BEAT_STAGES-1].tap;
  assign o_ahead_tap_channels = beat_r[BEAT_STAGES-1].taps;
  assign o_ptr_ahead          = ahead_load ? pair_ahead : o_ptr;

  // ==========================================================================
  // Delay error, once per line
  // ==========================================================================
  logic delay_hit;
  logic delay_fire;
  logic reported_r;

  assign delay_hit  = o_front_valid && i_advance && !o_front_marker.token && !o_line_tap
                      && |(outside & i_active);
  assign delay_fire = delay_hit && !reported_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reported_r    <= 1'b0;
      o_event.valid <= 1'b0;
    end else begin
      if (front_load && beat_r[BEAT_STAGES-1].marker.start) begin
        reported_r <= 1'b0;
      end else if (delay_fire) begin
        reported_r <= 1'b1;
      end
      o_event.valid <= delay_fire;
    end
    o_event.tag             <= o_front_marker.tag;
    o_event.cause           <= DROP_DELAY;
    o_event.flags           <= '0;
    o_event.overrange_count <= '0;
  end

  // ==========================================================================
  // CONFIG drop at setup
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_setup_event.valid <= 1'b0;
    end else begin
      o_setup_event.valid <= (setup_state_r == SU_DECODE) && aperture_fault;
    end
    o_setup_event.tag             <= shadow_req_r.tag;
    o_setup_event.cause           <= DROP_CONFIG;
    o_setup_event.flags           <= '0;
    o_setup_event.overrange_count <= '0;
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_lt_rvalid_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lt_rvalid |-> setup_state_r == SU_TABLE)
  else $error("mbf_delay: line-table data outside a setup");

  a_geo_rvalid_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_geo_rvalid |-> setup_state_r == SU_GEOM || setup_state_r == SU_DRAIN)
  else $error("mbf_delay: geometry data outside a setup");

  a_tx_time_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_valid && !res_source |-> const_ready)
  else $error("mbf_delay: channel result before the transmit terms");

  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> setup_state_r == SU_IDLE)
  else $error("mbf_delay: request taken during a setup");

  // Setup budget, every cycle from the request to the end of setup
  localparam int SETUP_BUDGET = 128;

  int   setup_age_r;
  logic setup_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_open_r <= 1'b0;
      setup_age_r  <= 0;
    end else if (accept && !i_req.token) begin
      setup_open_r <= 1'b1;
      setup_age_r  <= 0;
    end else if (setup_open_r) begin
      setup_age_r <= setup_age_r + 1;
      if (o_setup_done || setup_drop_r) begin
        setup_open_r <= 1'b0;
      end
    end
  end

  a_setup_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup_open_r |-> setup_age_r < SETUP_BUDGET)
  else $error("mbf_delay: setup past its budget of %0d cycles", SETUP_BUDGET);

  // The aperture engine's switch time rests on the channel order of the broadcast
  logic [CHANNEL_COUNT_W-1:0] broadcast_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      broadcast_count_r <= '0;
    end else if (o_setup_entry_valid) begin
      broadcast_count_r <= '0;
    end else if (o_setup_elem_valid) begin
      broadcast_count_r <= broadcast_count_r + 1'b1;
    end
  end

  a_broadcast_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_setup_elem_valid |-> o_setup_channel == broadcast_count_r[CHANNEL_W-1:0]
                                          && !broadcast_count_r[CHANNEL_W])
  else $error("mbf_delay: channel %0d broadcast out of order", o_setup_channel);

  a_loaded_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   shadow_state_r == SH_LOADED && front_start_taken
                   |-> o_front_marker.tag == shadow_req_r.tag)
  else $error("mbf_delay: line started out of order");

  a_front_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && en |=> o_front_valid == $past(
      o_ahead_valid
  ) && (!o_front_valid || (o_ptr == $past(
      o_ptr_ahead
  ) && o_front_marker == $past(
      o_ahead_marker
  ))))
  else $error("mbf_delay: F0 differs from the front announced a cycle ahead");

  // Reset clears a held F0 at edge A + 1 without an advance. After a reset of
  // one edge the disable condition no longer covers that edge, so the sampled
  // reset register leaves out the hold seen in the cycle that starts at edge A.
  a_front_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && o_front_valid && !i_advance
                   |=> o_front_valid && $stable(
      o_front_marker
  ) && $stable(
      o_front_depth
  ) && $stable(
      o_ptr
  ) && $stable(
      o_frac
  ))
  else $error("mbf_delay: F0 changed without i_advance");

  a_ptr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_front_valid && !o_front_marker.token |-> !$isunknown(
      o_ptr
  ))
  else $error("mbf_delay: unknown pointer at F0");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] frac_negative;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        frac_negative[c][b] = o_frac[c][b][FRAC_W-1];
      end
    end
  end

  c_delay_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_event.valid);
  c_delay_pointer_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_front_valid && i_advance && !o_front_marker.token && !o_front_marker.start && !o_line_tap
      && |(frac_negative & i_active));
  c_delay_plane_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_valid_r && entry_r.tx_model == TX_PLANE);
  c_delay_diverging_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_valid_r && entry_r.tx_model == TX_DIVERGING);
`endif

endmodule
