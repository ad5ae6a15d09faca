// ============================================================================
// mbf_dbuf_chan.sv : sample ring and window of one channel
// ============================================================================

module mbf_dbuf_chan
  import mbf_pkg::*;
(
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    // Word assembly and ring write
    input  logic                                                           i_sample_valid,
    input  logic         [RING_ADDR_W-RING_WORD_ADDR_W-1:0]                i_sample_lane,
    input  ring_sample_t                                                   i_sample,
    input  logic                                                           i_write,
    input  logic         [            RING_WORD_ADDR_W-1:0]                i_write_addr,
    input  logic                                                           i_read_slot,
    input  timestamp_t                                                     i_ring_count_next,
    input  logic         [                   RING_ADDR_W:0]                i_ring_fill_next,
    // Window restart for a new line
    input  logic                                                           i_restart,
    input  ptr_t                                                           i_restart_base,
    input  timestamp_t                                                     i_restart_index,
    // Front F0
    input  logic                                                           i_shift_enable,
    input  ptr_t         [                   NUM_BEAMS-1:0]                i_ptr,
    input  logic         [                   NUM_BEAMS-1:0]                i_need,
    // Terms of the next cycle, [1] if the front advances and [0] if it holds
    input  logic                                                           i_advance,
    input  logic                                                           i_front_held,
    input  logic                                                           i_shift_ahead,
    input  logic         [                             1:0]                i_restart_ahead,
    input  ptr_t         [                   NUM_BEAMS-1:0]                i_ptr_ahead,
    input  logic         [                             1:0][NUM_BEAMS-1:0] i_need_ahead,
    output logic                                                           o_ready,
    output ring_sample_t [                   NUM_BEAMS-1:0]                o_sample,
    output logic         [                   NUM_BEAMS-1:0]                o_lost,
    output logic         [                   NUM_BEAMS-1:0]                o_window_error
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int LANE_W = RING_ADDR_W - RING_WORD_ADDR_W;
  localparam int BUFFER_SAMPLES = WINDOW_SAMPLES + 2 * RING_WORD_SAMPLES;
  localparam int VIEW_SAMPLES = WINDOW_SAMPLES + 1;
  localparam int FILL_W = $clog2(BUFFER_SAMPLES + 1);
  localparam int VIEW_W = $clog2(VIEW_SAMPLES);
  localparam int POS_W = FILL_W + 2;
  localparam int COUNT_W = LANE_W + 1;

  typedef logic signed [POS_W-1:0] pos_t;

  typedef struct packed {
    logic                 lost;
    ring_sample_t sample;
  } entry_t;

  typedef struct packed {
    logic written;
    logic lost;
  } ring_state_t;

  // ==========================================================================
  // Word assembly
  // ==========================================================================
  ring_sample_t [RING_WORD_SAMPLES-2:0] assembly_r;
  logic         [      RING_WORD_W-1:0] pending_word_r;

  always_ff @(posedge i_clk) begin
    if (i_sample_valid) begin
      for (int lane = 0; lane < RING_WORD_SAMPLES - 1; lane++) begin
        if (i_sample_lane == LANE_W'(lane)) begin
          assembly_r[lane] <= i_sample;
        end
      end
      if (i_sample_lane == LANE_W'(RING_WORD_SAMPLES - 1)) begin
        pending_word_r <= {i_sample, assembly_r};
      end
    end
  end

  // ==========================================================================
  // Ring read request
  // ==========================================================================
  timestamp_t                       load_r;
  logic        [        FILL_W-1:0] fill_r;
  logic        [        FILL_W-1:0] reserve_r;
  ptr_t                             base_r;
  logic                             read_pending_r;
  logic        [        LANE_W-1:0] read_lane_r;
  logic                             read_lost_r;
  pos_t                             read_offset_r;
  entry_t      [BUFFER_SAMPLES-1:0] buffer_r;
  ring_state_t                      ring_state_r;

  timestamp_t                       word_index;
  logic                             word_written;
  logic                             word_lost;
  logic        [       COUNT_W-1:0] request_count;
  logic                             request_space;
  logic                             request;

  assign word_index = {load_r[TIME_W-1:LANE_W], LANE_W'(0)};
  assign word_written = ring_state_r.written;
  assign word_lost = ring_state_r.lost;
  assign request_count = COUNT_W'(RING_WORD_SAMPLES) - COUNT_W'(load_r[LANE_W-1:0]);
  assign request_space = ((FILL_W + 1)'(reserve_r) + (FILL_W + 1)'(request_count))
                      <= (FILL_W + 1)'(BUFFER_SAMPLES);
  assign request = i_read_slot && !i_restart && word_written && request_space;

  // ==========================================================================
  // Ring state of the next load word
  // ==========================================================================
  // The ring count and fill arrive as their values of the next cycle, and the
  // state of every word that the load position can move to is registered
  // here. The long subtraction and the wires from the ring counter then stay
  // out of the load loop, which only selects a registered state.
  function automatic ring_state_t state_of(timestamp_t word, timestamp_t count,
                                           logic [RING_ADDR_W:0] fill);
    timestamp_t  ahead;
    ring_state_t state;
    ahead         = count - word;
    state.written = !ahead[TIME_W-1] && (ahead != '0);
    state.lost    = !ahead[TIME_W-1] && (ahead > timestamp_t'(fill));
    return state;
  endfunction

  // The three states are kept, because synthesis otherwise shares one
  // subtraction among them behind the late restart and step.
  timestamp_t  next_word_index;
  timestamp_t  restart_word_index;
  (* keep *)ring_state_t state_held;
  (* keep *)ring_state_t state_next_word;
  (* keep *)ring_state_t state_restart;

  assign next_word_index = word_index + timestamp_t'(RING_WORD_SAMPLES);

  // Load position after a skipped sample, chosen from registered terms so
  // that the late step never drives a carry chain
  timestamp_t load_skip;
  timestamp_t load_next;

  assign load_skip = (load_r[LANE_W-1:0] == LANE_W'(RING_WORD_SAMPLES - 1)) ? next_word_index
                   : {load_r[TIME_W-1:LANE_W], load_r[LANE_W-1:0] + LANE_W'(1)};

  assign restart_word_index = {i_restart_index[TIME_W-1:LANE_W], LANE_W'(0)};
  assign state_held = state_of(word_index, i_ring_count_next, i_ring_fill_next);
  assign state_next_word = state_of(next_word_index, i_ring_count_next, i_ring_fill_next);
  assign state_restart = state_of(restart_word_index, i_ring_count_next, i_ring_fill_next);

  // ==========================================================================
  // Ring macro
  // ==========================================================================
  logic [RING_WORD_ADDR_W-1:0] ring_addr;
  logic [     RING_WORD_W-1:0] ring_rdata;

  assign ring_addr = i_write ? i_write_addr : load_r[RING_ADDR_W-1:LANE_W];

  mbf_ram_sp #(
      .DEPTH(RING_WORDS),
      .WIDTH(RING_WORD_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_write | request),
      .i_we   (i_write),
      .i_addr (ring_addr),
      .i_wdata(pending_word_r),
      .i_wmask({RING_WORD_W{1'b1}}),
      .o_rdata(ring_rdata)
  );

  // ==========================================================================
  // Window step
  // ==========================================================================
  ptr_t [NUM_BEAMS-1:0] distance;
  logic [NUM_BEAMS-1:0] above_base;
  logic                 step;
  logic                 shift;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_distance
    assign distance[b]   = i_ptr[b] - base_r;
    assign above_base[b] = (i_ptr[b] != base_r);
  end

  assign step  = &above_base;
  assign shift = i_shift_enable && step;

  // ==========================================================================
  // Buffer load and shift
  // ==========================================================================
  // A word read one cycle earlier lands at read_offset_r + lane, moved down by
  // this cycle's step. Lanes that fall below entry 0 belong to samples the
  // window has already passed and are dropped. The entries are formed for a
  // held window first, and the late step only picks entry i or i + 1.
  ring_sample_t [RING_WORD_SAMPLES-1:0] read_word;
  logic                                 loaded;
  pos_t                                 land_offset;
  pos_t                                 land_end;
  pos_t                                 fill_shifted;
  pos_t                                 reserve_step;
  logic                                 skip;
  logic                                 word_step;
  entry_t       [     BUFFER_SAMPLES:0] held;
  entry_t       [   BUFFER_SAMPLES-1:0] buffer_nxt;

  assign read_word = ring_rdata;
  assign loaded = read_pending_r && !i_restart;
  assign land_offset = read_offset_r - pos_t'(shift);
  assign land_end = land_offset + pos_t'(RING_WORD_SAMPLES);
  assign fill_shifted = pos_t'(fill_r) - pos_t'(shift);
  assign reserve_step = pos_t'(reserve_r) + (request ? pos_t'(request_count) : pos_t'(0))
                      - pos_t'(shift);
  assign skip = shift && !request && (reserve_r == '0);
  assign word_step = request || (skip && (load_r[LANE_W-1:0] == LANE_W'(RING_WORD_SAMPLES - 1)));

  for (genvar i = 0; i < BUFFER_SAMPLES; i++) begin : g_entry
    pos_t lane_pos;
    logic hit;

    assign lane_pos = pos_t'(i) - read_offset_r;
    assign hit      = read_pending_r && (lane_pos >= pos_t'(read_lane_r))
                   && (lane_pos <= pos_t'(RING_WORD_SAMPLES - 1));

    always_comb begin
      if (hit) begin
        held[i].lost   = read_lost_r;
        held[i].sample = read_word[lane_pos[LANE_W-1:0]];
      end else begin
        held[i] = buffer_r[i];
      end
    end

    assign buffer_nxt[i] = shift ? held[i+1] : held[i];
  end

  // No lane lands past the last entry, so a step brings in an empty entry
  assign held[BUFFER_SAMPLES] = '0;

  always_ff @(posedge i_clk) begin
    buffer_r <= buffer_nxt;
  end

  // Load position of the next cycle, held unless a word is requested or skipped
  assign load_next = request ? next_word_index : (skip ? load_skip : load_r);

  // ==========================================================================
  // Window state
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r         <= '0;
      fill_r         <= '0;
      reserve_r      <= '0;
      base_r         <= '0;
      read_pending_r <= 1'b0;
      read_lane_r    <= '0;
      read_lost_r    <= 1'b0;
      read_offset_r  <= '0;
      ring_state_r   <= '0;
    end else begin
      read_pending_r <= request;
      if (request) begin
        read_lane_r   <= load_r[LANE_W-1:0];
        read_lost_r   <= word_lost;
        read_offset_r <= pos_t'(reserve_r) - pos_t'(shift) - pos_t'(load_r[LANE_W-1:0]);
      end

      if (i_restart) begin
        ring_state_r <= state_restart;
      end else if (word_step) begin
        ring_state_r <= state_next_word;
      end else begin
        ring_state_r <= state_held;
      end

      if (i_restart) begin
        load_r    <= i_restart_index;
        fill_r    <= '0;
        reserve_r <= '0;
        base_r    <= i_restart_base;
      end else begin
        base_r <= base_r + ptr_t'(shift);

        load_r <= load_next;

        reserve_r <= skip ? '0 : reserve_step[FILL_W-1:0];

        if (loaded) begin
          fill_r <= (land_end < 0) ? '0 : land_end[FILL_W-1:0];
        end else begin
          fill_r <= (fill_shifted < 0) ? '0 : fill_shifted[FILL_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Beam selection and readiness
  // ==========================================================================
  entry_t [2**VIEW_W-1:0] view;

  // The view index stays below VIEW_SAMPLES. The padding only keeps the
  // multiplexer a power of two for synthesis.
  //
  // A clamped pair does not hold the front and can read entry 15 or 16 before
  // the new line loads it, while the entry still holds a sample of the previous
  // line. The overrange bits of these two entries read as clear until they are
  // loaded, so a stale sample never leaves with its old flag. The gate uses
  // registered terms only, to keep it off the path of the late step.
  always_comb begin
    view = '0;
    for (int i = 0; i < VIEW_SAMPLES; i++) begin
      view[i] = buffer_r[i];
      if ((i >= WINDOW_SAMPLES - 1) && (fill_r <= FILL_W'(i))) begin
        view[i].sample.overrange = 1'b0;
      end
    end
  end

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
    logic [VIEW_W-1:0] view_index;

    assign o_window_error[b] = distance[b] >= (ptr_t'(WINDOW_SAMPLES) + ptr_t'(step));
    assign view_index = o_window_error[b] ? VIEW_W'(WINDOW_SAMPLES - 1) + VIEW_W'(step)
                                          : distance[b][VIEW_W-1:0];
    assign o_sample[b] = view[view_index].sample;

    // A clamped pair never reports its lost flag, loaded or not. The flag is
    // taken by the unclamped index, so the window compare only gates it.
    assign o_lost[b] = !o_window_error[b] && view[distance[b][VIEW_W-1:0]].lost;
  end

  // ==========================================================================
  // Readiness of the next cycle
  // ==========================================================================
  // The readiness is formed for both outcomes of this cycle's advance, from
  // the window state, pointers and need that each outcome leaves, and
  // i_advance only picks one at the register. A pair is ready when it is not
  // needed, its sample is loaded, or its index is so far above the base that
  // it is a window error whatever the step, so the pair never waits for data
  // the buffer cannot hold.
  //
  // The restart and the step of the window come late, from the line match of
  // the front, so the readiness is formed for a kept, a stepped and a
  // restarted window side by side and they only select the result.
  logic [1:0] ready_case;
  logic       ready_r;

  for (genvar k = 0; k < 2; k++) begin : g_case
    pos_t                 fill_keep_pos;
    pos_t                 fill_step_pos;
    logic [   FILL_W-1:0] fill_keep;
    logic [   FILL_W-1:0] fill_step;
    ptr_t                 fill_step_above;
    logic                 step_case;
    logic [NUM_BEAMS-1:0] pair_keep;
    logic [NUM_BEAMS-1:0] pair_step;
    logic [NUM_BEAMS-1:0] pair_restart;

    // Fill after a kept and after a stepped window
    assign fill_keep_pos   = read_pending_r ? read_offset_r + pos_t'(RING_WORD_SAMPLES)
                                            : pos_t'(fill_r);
    assign fill_step_pos = fill_keep_pos - pos_t'(1);
    assign fill_keep = (fill_keep_pos < 0) ? '0 : fill_keep_pos[FILL_W-1:0];
    assign fill_step = (fill_step_pos < 0) ? '0 : fill_step_pos[FILL_W-1:0];
    assign fill_step_above = ptr_t'(fill_step) + ptr_t'(1);

    assign step_case = (k == 1) && i_shift_ahead && step;

    for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_pair
      ptr_t ptr_case;
      ptr_t distance_keep;
      ptr_t distance_restart;

      // The delay engine moves its front while F0 is empty
      assign ptr_case = ((k == 1) || !i_front_held) ? i_ptr_ahead[b] : i_ptr[b];
      assign distance_keep = ptr_case - base_r;
      assign distance_restart = ptr_case - i_restart_base;

      // A stepped base is one higher, so the distance is one lower and wraps at zero
      assign pair_keep[b]    = !i_need_ahead[k][b] || (distance_keep >= ptr_t'(VIEW_SAMPLES))
                            || (distance_keep < ptr_t'(fill_keep));
      assign pair_step[b]    = !i_need_ahead[k][b] || (distance_keep == '0)
                            || (distance_keep >= ptr_t'(VIEW_SAMPLES + 1))
                            || (distance_keep < fill_step_above);
      assign pair_restart[b] = !i_need_ahead[k][b] || (distance_restart >= ptr_t'(VIEW_SAMPLES));
    end

    assign ready_case[k] = i_restart_ahead[k] ? (&pair_restart)
                         : (step_case ? (&pair_step) : (&pair_keep));
  end

  // Readiness right after reset is left low, since the window has no line
  // then and the delay buffer is not ready for a line beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= i_advance ? ready_case[1] : ready_case[0];
    end
  end

  assign o_ready = ready_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Readiness from this cycle's pointers, the reference of the check
  logic [NUM_BEAMS-1:0] pair_ready;
  logic                 ready_now;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_ready_now
    assign pair_ready[b] = !i_need[b] || (distance[b] >= ptr_t'(VIEW_SAMPLES))
                        || (distance[b] < ptr_t'(fill_r));
  end

  assign ready_now = &pair_ready;

  a_ready_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_ready == ready_now);

  timestamp_t window_index_r;
  timestamp_t read_index_r;

  // Absolute index of entry 0, kept for the checks only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_index_r <= '0;
    end else if (i_restart) begin
      window_index_r <= i_restart_index;
    end else begin
      window_index_r <= window_index_r + timestamp_t'(shift);
    end
    if (request) begin
      read_index_r <= word_index;
    end
  end

  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && request));

  a_fill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fill_r <= reserve_r) && (reserve_r <= FILL_W'(BUFFER_SAMPLES)));

  a_load_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_restart |-> load_r == window_index_r + timestamp_t'(reserve_r));

  // Every word lands where its absolute index says
  a_land_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loaded |-> (read_index_r - (window_index_r + timestamp_t'(shift)))
                 == timestamp_t'(signed'(land_offset)));

  a_land_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loaded && (land_offset + pos_t'(read_lane_r) >= 0)
      |-> land_offset + pos_t'(read_lane_r) == fill_shifted);

  // Ring count and fill of this cycle, kept for the checks only
  timestamp_t                 ring_count_r;
  logic       [RING_ADDR_W:0] ring_fill_r;
  timestamp_t                 ring_distance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_count_r <= '0;
      ring_fill_r  <= '0;
    end else begin
      ring_count_r <= i_ring_count_next;
      ring_fill_r  <= i_ring_fill_next;
    end
  end

  assign ring_distance = ring_count_r - word_index;

  // The skip and its load position are the reserve falling below zero and
  // the next sample
  a_skip_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (skip == (reserve_step < 0)) && (load_skip == load_r + 1'b1));

  // The registered state is that of the load word against this cycle's ring
  a_ring_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_state_r == state_of(
      word_index, ring_count_r, ring_fill_r
  ));

  // A word outside the ring is marked, and no word is read before it is written
  a_ring_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request |-> !ring_distance[TIME_W-1] && (ring_distance != '0)
               && ((ring_distance <= timestamp_t'(ring_fill_r)) || word_lost));

  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_fill_r <= (RING_ADDR_W + 1)'(RING_DEPTH));

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_check
    // The base never passes a pointer, so it never decreases
    a_base_below_ptr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shift_enable |-> base_r <= i_ptr[b]);

    a_needed_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_shift_enable && i_need[b] && !o_window_error[b] |-> distance[b] < ptr_t'(fill_r));

    // The sample's overrange bit is never stale before its entry is loaded
    a_clamp_overrange_loaded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_window_error[b] && o_sample[b].overrange |-> g_beam[b].view_index < fill_r);
  end

  ptr_t base_last_r;
  logic restart_last_r;
  logic reset_last_r;

  always_ff @(posedge i_clk) begin
    base_last_r    <= base_r;
    restart_last_r <= i_restart;
    reset_last_r   <= !i_rst_n;
  end

  // The kept base has no reset, so the step is not checked across a reset
  // edge. The disable condition alone misses this when the reset lasts one or
  // two edges.
  a_base_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !restart_last_r && !reset_last_r |-> (base_r - base_last_r) <= ptr_t'(1));
`endif

endmodule
