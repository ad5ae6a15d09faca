// ============================================================================
// mbf_dma_pack.sv : output DMA input stage and word packer
// ============================================================================

module mbf_dma_pack
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
#(
    parameter  int FIFO_DEPTH  = mbf_dma_pkg::DMA_FIFO_WORDS,
    localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH),
    localparam int FIFO_PTR_W  = FIFO_ADDR_W + 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Only the rejects, beam count and drop cause of a line are used here
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [                31:0] i_slot_stride,
    input  line_ctx_t    [       LINE_TAGS-1:0] i_line_ctx,
    input  line_cfg_t    [       LINE_TAGS-1:0] i_line_cfg,
    input  line_status_t [       LINE_TAGS-1:0] i_line_status,
    // verilator lint_on UNUSEDSIGNAL
    // Beam and tap streams
    input  logic                                i_valid,
    input  marker_t                             i_marker,
    input  iq_pair_t     [       NUM_BEAMS-1:0] i_iq,
    input  logic                                i_tap_valid,
    input  marker_t                             i_tap_marker,
    input  ring_sample_t [NUM_TAP_CHANNELS-1:0] i_tap_samples,
    // Open line dropped by a write response
    input  logic                                i_open_axi_error,
    // Line record updates
    output logic                                o_open,
    output line_tag_t                           o_open_tag,
    output logic                                o_open_token,
    output logic                                o_open_busy,
    output logic                                o_update,
    output logic         [    WORD_COUNT_W-1:0] o_words,
    output logic         [  SAMPLE_COUNT_W-1:0] o_samples,
    output logic                                o_ended,
    output drop_cause_e                         o_cause,
    output logic                                o_overflow,
    // FIFO write side
    output logic                                o_ram_wr_en,
    output logic         [     FIFO_ADDR_W-1:0] o_ram_wr_addr,
    output logic         [      AXI_DATA_W-1:0] o_ram_wr_data,
    output logic         [      FIFO_PTR_W-1:0] o_ram_wr_ptr,
    input  logic                                i_ram_pop
);

  localparam int COMBINED_LANES = WORD_LANES + CARRY_LANES;
  localparam int PQ_PTR_W = $clog2(PACK_QUEUE_DEPTH) + 1;
  localparam int SLOT_WORDS_W = 32 - WORD_BYTE_BITS;

  typedef logic [WORD_LANES-1:0][LANE_W-1:0] word_lanes_t;
  typedef logic [CARRY_LANES-1:0][LANE_W-1:0] carry_lanes_t;
  typedef logic [COMBINED_LANES-1:0][LANE_W-1:0] combined_lanes_t;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  logic                           beat_valid;
  marker_t                        beat_marker;
  // verilator lint_off UNUSEDSIGNAL
  line_cfg_t                      beat_cfg;
  // verilator lint_on UNUSEDSIGNAL
  word_lanes_t                    beat_lanes;
  logic        [LANE_COUNT_W-1:0] beat_lane_count;

  always_comb begin
    beat_valid  = i_valid | i_tap_valid;
    beat_marker = i_tap_valid ? i_tap_marker : i_marker;
    beat_cfg    = i_line_cfg[beat_marker.tag];
    beat_lanes  = '0;

    if (i_tap_valid) begin
      for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
        beat_lanes[t/2][(t%2)*RING_SAMPLE_W+:RING_SAMPLE_W] = i_tap_samples[t];
      end
      beat_lane_count = LANE_COUNT_W'(TAP_LANES);
    end else begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        beat_lanes[b] = {i_iq[b].q, i_iq[b].i};
      end
      beat_lane_count = LANE_COUNT_W'(beat_cfg.beams_minus_one) + 1'b1;
    end

    if (beat_marker.token) begin
      beat_lane_count = '0;
    end
  end

  logic                           in_valid_r;
  marker_t                        in_marker_r;
  word_lanes_t                    in_lanes_r;
  logic        [LANE_COUNT_W-1:0] in_lane_count_r;
  drop_cause_e                    in_upstream_r;
  logic                           in_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_marker_r     <= beat_marker;
    in_lanes_r      <= beat_lanes;
    in_lane_count_r <= beat_lane_count;
    in_upstream_r   <= i_line_status[beat_marker.tag].cause;
    in_busy_r       <= i_line_ctx[beat_marker.tag].rejects != '0;
  end

  // ==========================================================================
  // Lane packer
  // ==========================================================================
  carry_lanes_t                     carry_r;
  logic            [           1:0] occ_r;

  logic                             start;
  logic                             last;
  logic            [           1:0] cur_occ;
  carry_lanes_t                     cur_carry;
  word_lanes_t                      cur_lanes;
  combined_lanes_t                  combined;
  logic            [LANE_COUNT_W:0] total;
  logic                             full;
  logic            [           1:0] remain;
  logic                             flush;

  always_comb begin
    start = in_marker_r.start;
    last = in_marker_r.last;
    cur_occ = start ? 2'd0 : occ_r;
    cur_carry = start ? '0 : carry_r;

    // Carry lanes beyond the occupancy are zero, so the last word comes out
    // padded without a mask.
    // Lanes of unused beams are cleared here, behind the registered count
    for (int l = 0; l < WORD_LANES; l++) begin
      cur_lanes[l] = (l < int'(in_lane_count_r)) ? in_lanes_r[l] : '0;
    end
    combined  = combined_lanes_t'(cur_carry) |
        (combined_lanes_t'(cur_lanes) << (LANE_W * int'(cur_occ)));
    total = {2'b00, cur_occ} + {1'b0, in_lane_count_r};
    full = total >= (LANE_COUNT_W + 1)'(WORD_LANES);
    remain = full ? 2'(total - (LANE_COUNT_W + 1)'(WORD_LANES)) : 2'(total);
    flush = last && (remain != 2'd0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else if (in_valid_r) begin
      occ_r <= last ? 2'd0 : remain;
    end
  end

  // The carry lanes are data, read only behind a line start, so they take no
  // reset. A reset here sat on the slowest path from the late reset input.
  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      carry_r <= last ? '0 : (full ? combined[COMBINED_LANES-1:WORD_LANES] :
                                     combined[CARRY_LANES-1:0]);
    end
  end

  // Words of one beat, ahead of the accept stage
  logic                         acc_valid_r;
  marker_t                      acc_marker_r;
  logic                         acc_busy_r;
  drop_cause_e                  acc_upstream_r;
  logic        [           1:0] acc_emit_r;
  logic        [AXI_DATA_W-1:0] acc_word0_r;
  logic        [AXI_DATA_W-1:0] acc_word1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else begin
      acc_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    acc_marker_r   <= in_marker_r;
    acc_busy_r     <= in_busy_r;
    acc_upstream_r <= in_upstream_r;
    acc_emit_r     <= {1'b0, full} + {1'b0, flush};
    acc_word0_r    <= combined[WORD_LANES-1:0];
    acc_word1_r    <= AXI_DATA_W'(combined[COMBINED_LANES-1:WORD_LANES]);
  end

  // ==========================================================================
  // Accept stage: FIFO and slot room, drops
  // ==========================================================================
  localparam int ROOM_W = 2;
  localparam int ROOM_MAX = 3;
  localparam int ROOM_CLIP = 5;

  logic        [  WORD_COUNT_W-1:0] words_r;
  logic        [SAMPLE_COUNT_W-1:0] samples_r;
  logic                             dropped_r;
  drop_cause_e                      cause_r;
  logic        [        ROOM_W-1:0] room_r;
  logic        [    FIFO_PTR_W-1:0] used_r;

  logic                             acc_start;
  logic                             acc_last;
  logic                             acc_token;
  logic        [  WORD_COUNT_W-1:0] cur_words;
  logic        [SAMPLE_COUNT_W-1:0] cur_samples;
  logic                             cur_dropped;
  drop_cause_e                      cur_cause;
  logic        [        ROOM_W-1:0] cur_room;
  logic        [        ROOM_W-1:0] start_room;
  logic        [  SLOT_WORDS_W-1:0] slot_words;
  logic        [  SLOT_WORDS_W-1:0] slot_left;
  logic        [               2:0] slot_left_clip;
  logic        [               2:0] room_after;
  logic        [  WORD_COUNT_W-1:0] words_plus;
  logic                             upstream_drop;
  logic                             axi_drop;
  logic                             drop_now;
  logic                             fifo_fit;
  logic                             slot_fit;
  logic                             overflow;
  logic        [               1:0] push_count;

  assign slot_words = {
    i_slot_stride[31:BURST_BYTE_BITS], {(BURST_BYTE_BITS - WORD_BYTE_BITS) {1'b0}}
  };
  assign start_room = (slot_words > SLOT_WORDS_W'(ROOM_MAX)) ? ROOM_W'(ROOM_MAX) :
      ROOM_W'(slot_words);

  // The room left in the slot is kept as a small clipped count, so that the
  // fit test does not wait for a wide compare.
  always_comb begin
    acc_start     = acc_marker_r.start;
    acc_last      = acc_marker_r.last;
    acc_token     = acc_marker_r.token;
    cur_words     = acc_start ? '0 : words_r;
    cur_samples   = acc_start ? '0 : samples_r;
    cur_dropped   = !acc_start && dropped_r;
    cur_cause     = acc_start ? DROP_NONE : cause_r;
    cur_room      = acc_start ? start_room : room_r;

    upstream_drop = acc_upstream_r != DROP_NONE;
    axi_drop      = !acc_start && i_open_axi_error;
    drop_now      = cur_dropped || upstream_drop || axi_drop;
    case (acc_emit_r)
      2'd0:    fifo_fit = 1'b1;
      2'd1:    fifo_fit = used_r < FIFO_PTR_W'(FIFO_DEPTH);
      default: fifo_fit = used_r < FIFO_PTR_W'(FIFO_DEPTH - 1);
    endcase
    slot_fit       = acc_emit_r <= cur_room;
    overflow       = acc_valid_r && !acc_token && !drop_now && !(fifo_fit && slot_fit);
    push_count     = (acc_valid_r && !acc_token && !drop_now && !overflow) ? acc_emit_r : 2'd0;

    words_plus     = cur_words + WORD_COUNT_W'(acc_emit_r);
    slot_left      = slot_words - SLOT_WORDS_W'(cur_words);
    slot_left_clip = (slot_left > SLOT_WORDS_W'(ROOM_CLIP)) ? 3'(ROOM_CLIP) : 3'(slot_left);
    room_after     = slot_left_clip - {1'b0, push_count};
    if (room_after > 3'(ROOM_MAX)) begin
      room_after = 3'(ROOM_MAX);
    end
  end

  // Record update
  always_comb begin
    o_open       = acc_valid_r && acc_start;
    o_open_tag   = acc_marker_r.tag;
    o_open_token = acc_token;
    o_open_busy  = acc_busy_r;
    o_update     = acc_valid_r;
    o_words      = (push_count != 2'd0) ? words_plus : cur_words;
    o_samples    = (acc_token || (&cur_samples)) ? cur_samples : cur_samples + 1'b1;
    o_ended      = acc_last;
    o_overflow   = overflow;
    o_cause      = cur_cause;
    if (!cur_dropped) begin
      if (upstream_drop) begin
        o_cause = acc_upstream_r;
      end else if (overflow) begin
        o_cause = DROP_OVERFLOW;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r   <= '0;
      samples_r <= '0;
      dropped_r <= 1'b0;
      cause_r   <= DROP_NONE;
      room_r    <= '0;
    end else if (acc_valid_r) begin
      words_r   <= o_words;
      samples_r <= o_samples;
      dropped_r <= drop_now || overflow;
      cause_r   <= o_cause;
      room_r    <= ROOM_W'(room_after);
    end
  end

  // ==========================================================================
  // Pack queue and FIFO write
  // ==========================================================================
  logic [PACK_QUEUE_DEPTH-1:0][AXI_DATA_W-1:0] pq_data_r;
  logic [        PQ_PTR_W-1:0]                 pq_wr_r;
  logic [        PQ_PTR_W-1:0]                 pq_rd_r;
  logic [        PQ_PTR_W-1:0]                 pq_count;
  logic [      FIFO_PTR_W-1:0]                 ram_wr_ptr_r;
  logic                                        pq_pop;

  assign pq_count = pq_wr_r - pq_rd_r;
  assign pq_pop   = pq_count != '0;

  // Both candidate words are written into the free entries ahead of the
  // write pointer every cycle, and the pointer alone decides which count.
  // This keeps the late drop decision off the enables of the wide queue.
  always_ff @(posedge i_clk) begin
    if (pq_count < PQ_PTR_W'(PACK_QUEUE_DEPTH)) begin
      pq_data_r[pq_wr_r[PQ_PTR_W-2:0]] <= acc_word0_r;
    end
    if (pq_count < PQ_PTR_W'(PACK_QUEUE_DEPTH - 1)) begin
      pq_data_r[pq_wr_r[PQ_PTR_W-2:0]+1'b1] <= acc_word1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pq_wr_r      <= '0;
      pq_rd_r      <= '0;
      ram_wr_ptr_r <= '0;
      used_r       <= '0;
    end else begin
      pq_wr_r      <= pq_wr_r + PQ_PTR_W'(push_count);
      pq_rd_r      <= pq_rd_r + PQ_PTR_W'(pq_pop);
      ram_wr_ptr_r <= ram_wr_ptr_r + FIFO_PTR_W'(pq_pop);
      used_r       <= used_r + FIFO_PTR_W'(push_count) - FIFO_PTR_W'(i_ram_pop);
    end
  end

  assign o_ram_wr_en   = pq_pop;
  assign o_ram_wr_addr = ram_wr_ptr_r[FIFO_ADDR_W-1:0];
  assign o_ram_wr_data = pq_data_r[pq_rd_r[PQ_PTR_W-2:0]];
  assign o_ram_wr_ptr  = ram_wr_ptr_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic      line_open_r;
  line_tag_t line_tag_r;
  seq_num_t  last_seq_r;
  logic      seq_seen_r;
  seq_num_t  seq_step;

  assign seq_step = i_line_ctx[beat_marker.tag].seq - last_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_open_r <= 1'b0;
      line_tag_r  <= '0;
      last_seq_r  <= '0;
      seq_seen_r  <= 1'b0;
    end else if (beat_valid) begin
      line_open_r <= !beat_marker.last;
      line_tag_r  <= beat_marker.tag;
      if (beat_marker.start) begin
        last_seq_r <= i_line_ctx[beat_marker.tag].seq;
        seq_seen_r <= 1'b1;
      end
    end
  end

  a_streams_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_tap_valid));

  a_token_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && beat_marker.token |-> beat_marker.start && beat_marker.last);

  a_start_when_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid |-> (beat_marker.start == !line_open_r));

  a_same_tag_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && !beat_marker.start |-> beat_marker.tag == line_tag_r);

  // Sequence numbers never decrease, modulo wrap
  a_seq_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && beat_marker.start && seq_seen_r |->
      !seq_step[SEQ_W-1]);

  a_pack_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(pq_count) + int'(push_count) <= PACK_QUEUE_DEPTH);

  a_fifo_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_r <= FIFO_PTR_W'(FIFO_DEPTH) && !(i_ram_pop && used_r == '0));
`endif

endmodule
