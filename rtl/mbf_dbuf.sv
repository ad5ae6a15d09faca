// ============================================================================
// mbf_dbuf.sv : channel delay buffer with shared beam windows
// ============================================================================

module mbf_dbuf
  import mbf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Ring write side
    input logic i_valid,
    input timestamp_t i_index,
    input ring_sample_t [NUM_CHANNELS-1:0] i_samples,
    input logic [GAP_COUNT_W-1:0] i_gap_count,
    // Next line, for window preload before the switch
    input logic i_next_valid,
    input timestamp_t i_next_ts,
    input ptr_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_next_ptr,
    // Front F0
    input logic i_front_valid,
    input marker_t i_front_marker,
    input timestamp_t i_line_ts,
    input logic [GAP_COUNT_W-1:0] i_line_gaps,
    input logic i_line_tap,
    input logic [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] i_line_tap_channels,
    input ptr_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_ptr,
    input logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_active,
    input logic i_advance,
    output logic o_ready,
    // F0 after the next enable of the delay engine, and the need it brings
    input logic i_ahead_token,
    input timestamp_t i_ahead_ts,
    input logic i_ahead_tap,
    input logic [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] i_ahead_tap_channels,
    input ptr_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_ptr_ahead,
    input logic [1:0][NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_active_ahead,
    // F1 beam samples
    output logic o_valid,
    output marker_t o_marker,
    output ring_sample_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] o_sample,
    // F1 tap samples
    output logic o_tap_valid,
    output marker_t o_tap_marker,
    output ring_sample_t [NUM_TAP_CHANNELS-1:0] o_tap_samples,
    // OVERRUN, WINDOW, ADC drops and the overrange count
    output line_event_t o_event
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int LANE_W = RING_ADDR_W - RING_WORD_ADDR_W;
  localparam int PAIRS = NUM_CHANNELS * NUM_BEAMS;
  localparam int GROUP_PAIRS = 16;
  localparam int GROUPS = PAIRS / GROUP_PAIRS;
  localparam int GROUP_COUNT_W = $clog2(GROUP_PAIRS + 1);
  localparam int BEAT_COUNT_W = $clog2(PAIRS + 1);
  localparam int RING_GROUPS = 8;
  localparam int RING_GROUP_CHANNELS = NUM_CHANNELS / RING_GROUPS;
  localparam logic [OVR_COUNT_W-1:0] COUNT_MAX = '1;

  // ==========================================================================
  // Ring write schedule
  // ==========================================================================
  // Slot 0 of every four cycles writes the last completed word, the other
  // three are read slots. A word completes at most once in four cycles, so a
  // single pending word never overflows.
  logic [          LANE_W-1:0] slot_r;
  logic                        pending_r;
  logic [RING_WORD_ADDR_W-1:0] pending_addr_r;
  logic                        commit;
  logic                        write_slot;
  logic                        write;

  assign commit     = i_valid && (i_index[LANE_W-1:0] == LANE_W'(RING_WORD_SAMPLES - 1));
  assign write_slot = (slot_r == '0);
  assign write      = write_slot && pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r    <= '0;
      pending_r <= 1'b0;
    end else begin
      slot_r    <= slot_r + 1'b1;
      pending_r <= commit || (pending_r && !write);
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      pending_addr_r <= i_index[RING_ADDR_W-1:LANE_W];
    end
  end

  // ==========================================================================
  // Ring counter
  // ==========================================================================
  // The channels take the ring count and fill of the next cycle. Each group of
  // channels holds its own copy of the counter, the pending word index and
  // the write decision, so the counter's loop and sum stay inside the group.
  // The copies are kept apart in synthesis, because merged copies would bring
  // back the wires across the block. The ring fill counts the samples written
  // since reset, so words from before a reset read as lost.
  logic write_ahead;

  // Write decision of the next cycle
  assign write_ahead = (slot_r == '1) && (commit || pending_r);

  (* keep *)logic       [RING_GROUPS-1:0]                copy_write_r;
  (* keep *)timestamp_t [RING_GROUPS-1:0]                copy_index_r;
  (* keep *)timestamp_t [RING_GROUPS-1:0]                copy_count_r;
  (* keep *)logic       [RING_GROUPS-1:0][RING_ADDR_W:0] copy_fill_r;
  timestamp_t [RING_GROUPS-1:0]                copy_count_nxt;
  logic       [RING_GROUPS-1:0][RING_ADDR_W:0] copy_fill_nxt;

  for (genvar g = 0; g < RING_GROUPS; g++) begin : g_ring_copy
    always_comb begin
      copy_count_nxt[g] = copy_count_r[g];
      copy_fill_nxt[g]  = copy_fill_r[g];
      if (copy_write_r[g]) begin
        copy_count_nxt[g] = copy_index_r[g] + timestamp_t'(RING_WORD_SAMPLES);
        if (copy_fill_r[g] != (RING_ADDR_W + 1)'(RING_DEPTH)) begin
          copy_fill_nxt[g] = copy_fill_r[g] + (RING_ADDR_W + 1)'(RING_WORD_SAMPLES);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        copy_write_r[g] <= 1'b0;
        copy_count_r[g] <= '0;
        copy_fill_r[g]  <= '0;
      end else begin
        copy_write_r[g] <= write_ahead;
        copy_count_r[g] <= copy_count_nxt[g];
        copy_fill_r[g]  <= copy_fill_nxt[g];
      end
    end

    always_ff @(posedge i_clk) begin
      if (commit) begin
        copy_index_r[g] <= {i_index[TIME_W-1:LANE_W], LANE_W'(0)};
      end
    end
  end

  // ==========================================================================
  // Window line state
  // ==========================================================================
  logic                          window_valid_r;
  logic                          window_done_r;
  timestamp_t                    window_ts_r;
  logic                          front_line;
  logic                          line_match;
  logic                          unmatched_start;
  logic                          line_end;
  logic                          window_free;
  logic                          restart;

  logic                          capture_valid_r;
  logic                          capture_new_r;
  timestamp_t                    capture_ts_r;
  ptr_t       [NUM_CHANNELS-1:0] capture_base_r;

  assign front_line = i_front_valid && !i_front_marker.token;
  assign line_match = window_valid_r && (window_ts_r == i_line_ts);
  assign unmatched_start = front_line && i_front_marker.start && !line_match;
  assign line_end = i_advance && front_line && i_front_marker.last && line_match;
  assign window_free = !window_valid_r || window_done_r || line_end || unmatched_start;
  // Two triggers in one ADC gap give two lines with one timestamp, so a
  // capture that starts a new preload also marks a new line.
  assign restart         = capture_valid_r && window_free
                        && (!window_valid_r || (capture_ts_r != window_ts_r) || capture_new_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= 1'b0;
      window_done_r  <= 1'b0;
      window_ts_r    <= '0;
    end else if (restart) begin
      window_valid_r <= 1'b1;
      window_done_r  <= 1'b0;
      window_ts_r    <= capture_ts_r;
    end else if (line_end) begin
      window_done_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Preload register
  // ==========================================================================
  // The preload port is registered before any use, and each channel keeps
  // only the lowest of its four pointers. Each ring group holds its own copy
  // of the valid bit for the capture multiplexers, so no single register
  // drives the choice across all channels.
  function automatic ptr_t lower(ptr_t first, ptr_t second);
    return (first < second) ? first : second;
  endfunction

  function automatic ptr_t lowest(ptr_t [NUM_BEAMS-1:0] ptr);
    return lower(lower(ptr[0], ptr[1]), lower(ptr[2], ptr[3]));
  endfunction

  logic                          preload_valid_r;
  logic                          preload_last_r;
  timestamp_t                    preload_ts_r;
  ptr_t       [NUM_CHANNELS-1:0] preload_base_r;
  (* keep *)logic       [ RING_GROUPS-1:0] preload_select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preload_valid_r  <= 1'b0;
      preload_last_r   <= 1'b0;
      preload_select_r <= '0;
    end else begin
      preload_valid_r  <= i_next_valid;
      preload_last_r   <= preload_valid_r;
      preload_select_r <= {RING_GROUPS{i_next_valid}};
    end
  end

  always_ff @(posedge i_clk) begin
    preload_ts_r <= i_next_ts;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      preload_base_r[c] <= lowest(i_next_ptr[c]);
    end
  end

  // ==========================================================================
  // Next-line capture
  // ==========================================================================
  // The bases come from the preload register. A start beat that finds no
  // capture of its own line supplies them from the front instead.
  logic                          capture;
  timestamp_t                    capture_ts;
  logic       [ RING_GROUPS-1:0] capture_group;
  ptr_t       [NUM_CHANNELS-1:0] capture_base;

  assign capture    = preload_valid_r || unmatched_start;
  assign capture_ts = preload_valid_r ? preload_ts_r : i_line_ts;

  for (genvar g = 0; g < RING_GROUPS; g++) begin : g_capture_group
    assign capture_group[g] = preload_select_r[g] || unmatched_start;

    for (genvar c = g * RING_GROUP_CHANNELS; c < (g + 1) * RING_GROUP_CHANNELS; c++) begin : g_base
      assign capture_base[c] = preload_select_r[g] ? preload_base_r[c] : lowest(i_ptr[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r <= 1'b0;
      capture_new_r   <= 1'b0;
    end else begin
      if (capture) begin
        capture_valid_r <= 1'b1;
      end
      if (preload_valid_r && !preload_last_r) begin
        capture_new_r <= 1'b1;
      end else if (restart) begin
        capture_new_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      capture_ts_r <= capture_ts;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (capture_group[c/RING_GROUP_CHANNELS]) begin
        capture_base_r[c] <= capture_base[c];
      end
    end
  end

  // ==========================================================================
  // Pairs needed by the beat
  // ==========================================================================
  logic [NUM_CHANNELS-1:0]                tap_select;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] need;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      tap_select[c] = 1'b0;
      for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
        tap_select[c] |= (i_line_tap_channels[t] == CHANNEL_W'(c));
      end
      for (int b = 0; b < NUM_BEAMS; b++) begin
        need[c][b] = i_line_tap ? ((b == 0) && tap_select[c]) : i_active[c][b];
      end
    end
  end

  // ==========================================================================
  // Channels
  // ==========================================================================
  logic                                           shift_enable;
  logic         [NUM_CHANNELS-1:0]                channel_ready;
  ring_sample_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] selected;
  logic         [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] lost;
  logic         [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] window_error;

  assign shift_enable = i_advance && front_line && line_match;

  // --------------------------------------------------------------------------
  // Readiness terms of the next cycle
  // --------------------------------------------------------------------------
  // Each term is formed for both outcomes of this cycle's advance, [1] if the
  // front advances and [0] if it holds. The delay engine moves its front also
  // while F0 is empty, so a held empty front takes the beat ahead.
  logic [1:0]                                  ahead_take;
  logic [1:0]                                  restart_ahead;
  logic [1:0]                                  token_ahead;
  logic [1:0]                                  match_ahead;
  logic [1:0][NUM_CHANNELS-1:0][NUM_BEAMS-1:0] need_ahead;
  logic                                        shift_ahead;
  logic                                        line_end_ahead;
  logic                                        token_r;
  logic                                        match_r;

  assign shift_ahead    = front_line && line_match;
  assign line_end_ahead = front_line && i_front_marker.last && line_match;

  for (genvar k = 0; k < 2; k++) begin : g_ahead
    logic                                             free_case;
    logic                                             tap_case;
    logic       [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] taps_case;
    timestamp_t                                       ts_case;

    assign ahead_take[k] = (k == 1) || !i_front_valid;
    assign free_case     = !window_valid_r || window_done_r || ((k == 1) && line_end_ahead)
                        || unmatched_start;
    assign restart_ahead[k] = capture_valid_r && free_case
                           && (!window_valid_r || (capture_ts_r != window_ts_r) || capture_new_r);

    assign token_ahead[k] = ahead_take[k] ? i_ahead_token : i_front_marker.token;
    assign tap_case = ahead_take[k] ? i_ahead_tap : i_line_tap;
    assign taps_case = ahead_take[k] ? i_ahead_tap_channels : i_line_tap_channels;
    assign ts_case = ahead_take[k] ? i_ahead_ts : i_line_ts;
    assign match_ahead[k] = restart_ahead[k] ? (capture_ts_r == ts_case)
                                             : (window_valid_r && (window_ts_r == ts_case));

    always_comb begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic selected_tap;
        selected_tap = 1'b0;
        for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
          selected_tap |= (taps_case[t] == CHANNEL_W'(c));
        end
        for (int b = 0; b < NUM_BEAMS; b++) begin
          need_ahead[k][c][b] = tap_case ? ((b == 0) && selected_tap) : i_active_ahead[k][c][b];
        end
      end
    end
  end

  // The beat fields of the delay engine hold through its reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r <= i_front_marker.token;
      match_r <= 1'b0;
    end else begin
      token_r <= i_advance ? token_ahead[1] : token_ahead[0];
      match_r <= i_advance ? match_ahead[1] : match_ahead[0];
    end
  end

  // --------------------------------------------------------------------------
  // Channel instances
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic [1:0][NUM_BEAMS-1:0] channel_need_ahead;

    assign channel_need_ahead[1] = need_ahead[1][c];
    assign channel_need_ahead[0] = need_ahead[0][c];

    mbf_dbuf_chan u_chan (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_sample_valid   (i_valid),
        .i_sample_lane    (i_index[LANE_W-1:0]),
        .i_sample         (i_samples[c]),
        .i_write          (write),
        .i_write_addr     (pending_addr_r),
        .i_read_slot      (!write_slot),
        .i_ring_count_next(copy_count_nxt[c/RING_GROUP_CHANNELS]),
        .i_ring_fill_next (copy_fill_nxt[c/RING_GROUP_CHANNELS]),
        .i_restart        (restart),
        .i_restart_base   (capture_base_r[c]),
        .i_restart_index  (capture_ts_r + timestamp_t'(capture_base_r[c])),
        .i_shift_enable   (shift_enable),
        .i_ptr            (i_ptr[c]),
        .i_need           (need[c]),
        .i_advance        (i_advance),
        .i_front_held     (i_front_valid),
        .i_shift_ahead    (shift_ahead),
        .i_restart_ahead  (restart_ahead),
        .i_ptr_ahead      (i_ptr_ahead[c]),
        .i_need_ahead     (channel_need_ahead),
        .o_ready          (channel_ready[c]),
        .o_sample         (selected[c]),
        .o_lost           (lost[c]),
        .o_window_error   (window_error[c])
    );
  end

  // Every term is a register
  assign o_ready = token_r || (match_r && (&channel_ready));

  // ==========================================================================
  // F1 output
  // ==========================================================================
  logic                                               beat;
  logic                                               out_valid_r;
  logic                                               out_tap_valid_r;
  marker_t                                            out_marker_r;
  ring_sample_t [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] out_sample_r;
  ring_sample_t [NUM_TAP_CHANNELS-1:0]                out_tap_r;

  assign beat = i_advance && i_front_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r     <= 1'b0;
      out_tap_valid_r <= 1'b0;
    end else begin
      out_valid_r     <= beat && (i_front_marker.token || !i_line_tap);
      out_tap_valid_r <= beat && !i_front_marker.token && i_line_tap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      out_marker_r <= i_front_marker;
      out_sample_r <= selected;
      for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
        out_tap_r[t] <= selected[i_line_tap_channels[t]][0];
      end
    end
  end

  assign o_valid       = out_valid_r;
  assign o_marker      = out_marker_r;
  assign o_sample      = out_sample_r;
  assign o_tap_valid   = out_tap_valid_r;
  assign o_tap_marker  = out_marker_r;
  assign o_tap_samples = out_tap_r;

  // ==========================================================================
  // Beat checks
  // ==========================================================================
  logic                    overrun_any;
  logic                    window_any;
  logic                    adc_mismatch;
  drop_cause_e             beat_cause;
  logic        [PAIRS-1:0] overrange_pairs;

  always_comb begin
    overrun_any = 1'b0;
    window_any  = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        overrun_any |= need[c][b] && lost[c][b];
        window_any |= need[c][b] && window_error[c][b];
        overrange_pairs[c*NUM_BEAMS+b] = need[c][b] && !window_error[c][b]
                                      && selected[c][b].overrange;
      end
    end
  end

  assign adc_mismatch = i_front_marker.last && (i_line_gaps != i_gap_count);

  always_comb begin
    if (overrun_any) begin
      beat_cause = DROP_OVERRUN;
    end else if (window_any) begin
      beat_cause = DROP_WINDOW;
    end else if (adc_mismatch) begin
      beat_cause = DROP_ADC;
    end else begin
      beat_cause = DROP_NONE;
    end
  end

  // ==========================================================================
  // Line events
  // ==========================================================================
  // Beat flags and overrange bits are registered with F1, counted in two
  // stages and summed per line. The event leaves after the last beat's count.
  logic                                              check_valid_r;
  logic                                              check_last_r;
  line_tag_t                                         check_tag_r;
  drop_cause_e                                       check_cause_r;
  logic        [       PAIRS-1:0]                    check_overrange_r;

  logic                                              group_valid_r;
  logic                                              group_last_r;
  line_tag_t                                         group_tag_r;
  drop_cause_e                                       group_cause_r;
  logic        [      GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_r;

  logic                                              sum_valid_r;
  logic                                              sum_last_r;
  line_tag_t                                         sum_tag_r;
  drop_cause_e                                       sum_cause_r;
  logic        [BEAT_COUNT_W-1:0]                    sum_count_r;

  logic        [ OVR_COUNT_W-1:0]                    line_count_r;
  drop_cause_e                                       line_cause_r;
  line_event_t                                       event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
      group_valid_r <= 1'b0;
      sum_valid_r   <= 1'b0;
    end else begin
      check_valid_r <= beat && front_line;
      group_valid_r <= check_valid_r;
      sum_valid_r   <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      check_last_r      <= i_front_marker.last;
      check_tag_r       <= i_front_marker.tag;
      check_cause_r     <= beat_cause;
      check_overrange_r <= overrange_pairs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      group_last_r  <= check_last_r;
      group_tag_r   <= check_tag_r;
      group_cause_r <= check_cause_r;
      for (int g = 0; g < GROUPS; g++) begin
        group_count_r[g] <=
            GROUP_COUNT_W'($countones(check_overrange_r[g*GROUP_PAIRS+:GROUP_PAIRS]));
      end
    end
  end

  logic [BEAT_COUNT_W-1:0] beat_count;

  always_comb begin
    beat_count = '0;
    for (int g = 0; g < GROUPS; g++) begin
      beat_count += BEAT_COUNT_W'(group_count_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_valid_r) begin
      sum_last_r  <= group_last_r;
      sum_tag_r   <= group_tag_r;
      sum_cause_r <= group_cause_r;
      sum_count_r <= beat_count;
    end
  end

  logic        [  OVR_COUNT_W:0] line_sum;
  logic        [OVR_COUNT_W-1:0] line_total;
  drop_cause_e                   line_cause;

  assign line_sum   = (OVR_COUNT_W + 1)'(line_count_r) + (OVR_COUNT_W + 1)'(sum_count_r);
  assign line_total = line_sum[OVR_COUNT_W] ? COUNT_MAX : line_sum[OVR_COUNT_W-1:0];
  assign line_cause = (line_cause_r != DROP_NONE) ? line_cause_r : sum_cause_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_count_r <= '0;
      line_cause_r <= DROP_NONE;
      event_r      <= '0;
    end else begin
      event_r.valid <= 1'b0;
      if (sum_valid_r) begin
        if (sum_last_r) begin
          line_count_r            <= '0;
          line_cause_r            <= DROP_NONE;
          event_r.valid           <= (line_cause != DROP_NONE) || (line_total != '0);
          event_r.tag             <= sum_tag_r;
          event_r.cause           <= line_cause;
          event_r.flags           <= '0;
          event_r.flags.overrange <= (line_total != '0);
          event_r.overrange_count <= line_total;
        end else begin
          line_count_r <= line_total;
          line_cause_r <= line_cause;
        end
      end
    end
  end

  assign o_event = event_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  timestamp_t next_index_r;
  logic       index_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_seen_r <= 1'b0;
    end else if (i_valid) begin
      index_seen_r <= 1'b1;
      next_index_r <= i_index + 1'b1;
    end
  end

  a_index_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && index_seen_r |-> i_index == next_index_r);

  // Ring counter of the channels as one register, kept for the checks only
  timestamp_t                 pending_index_r;
  timestamp_t                 ring_count_r;
  logic       [RING_ADDR_W:0] ring_fill_r;
  timestamp_t                 ring_count_nxt;
  logic       [RING_ADDR_W:0] ring_fill_nxt;

  always_comb begin
    ring_count_nxt = ring_count_r;
    ring_fill_nxt  = ring_fill_r;
    if (write) begin
      ring_count_nxt = pending_index_r + timestamp_t'(RING_WORD_SAMPLES);
      if (ring_fill_r != (RING_ADDR_W + 1)'(RING_DEPTH)) begin
        ring_fill_nxt = ring_fill_r + (RING_ADDR_W + 1)'(RING_WORD_SAMPLES);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_count_r <= '0;
      ring_fill_r  <= '0;
    end else begin
      ring_count_r <= ring_count_nxt;
      ring_fill_r  <= ring_fill_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      pending_index_r <= {i_index[TIME_W-1:LANE_W], LANE_W'(0)};
    end
  end

  // Every copy follows the counter exactly
  for (genvar g = 0; g < RING_GROUPS; g++) begin : g_copy_check
    a_copy_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_write_r[g] == write);

    a_copy_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending_r |-> copy_index_r[g] == pending_index_r);

    a_copy_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (copy_count_r[g] == ring_count_r) && (copy_count_nxt[g] == ring_count_nxt));

    a_copy_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (copy_fill_r[g] == ring_fill_r) && (copy_fill_nxt[g] == ring_fill_nxt));
  end

  a_preload_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      preload_select_r == {RING_GROUPS{preload_valid_r}});

  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit && pending_r |-> write);

  // The terms registered a cycle ahead agree with those of this cycle
  a_restart_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart == (i_advance ? restart_ahead[1] : restart_ahead[0]));

  a_token_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_front_valid |-> token_r == i_front_marker.token);

  a_match_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_front_valid |-> match_r == line_match);

  a_advance_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> i_front_valid && o_ready);

  a_line_advance_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance && front_line |-> line_match);

  // A clamped pair adds no lost or overrange flag to its beat
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_clamp_check
    for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
      a_clamp_no_flags :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          window_error[c][b] |-> !lost[c][b] && !overrange_pairs[c*NUM_BEAMS+b]);
    end
  end

  a_outputs_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_valid_r && out_tap_valid_r));

  a_event_at_line_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_r.valid |-> $past(
      sum_valid_r && sum_last_r
  ));

  // Bound that keeps the gap count of a line from wrapping. A line that
  // ends inside a gap can end before the sample of its trigger arrives, so
  // the span is signed.
  localparam logic signed [TIME_W-1:0] SPAN_LIMIT = LINE_SPAN_MAX;
  logic signed [TIME_W-1:0] line_span;

  assign line_span = i_index - i_line_ts;

  a_line_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && front_line && i_front_marker.last && index_seen_r |-> line_span <= SPAN_LIMIT);

  // Cover points
  c_dbuf_overrun_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      event_r.valid && event_r.cause == DROP_OVERRUN);
  c_dbuf_window_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      event_r.valid && event_r.cause == DROP_WINDOW);
  c_dbuf_adc_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) event_r.valid && event_r.cause == DROP_ADC);
  c_dbuf_line_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) restart && window_valid_r);
  c_dbuf_front_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) front_line && line_match && !o_ready);
  c_dbuf_tap_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_advance && front_line && i_line_tap);
`endif

endmodule
