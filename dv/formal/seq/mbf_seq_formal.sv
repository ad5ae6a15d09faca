// ============================================================================
// mbf_seq_formal.sv : proof harness of the sequencer intake and queue
// ============================================================================

module mbf_seq_formal
  import mbf_pkg::*;
#(
    parameter bit LOSSLESS       = 1'b0,
    parameter bit DRAINED_WRITES = 1'b0,
    parameter bit SPACED         = 1'b0
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input regs_cfg_t                           i_cfg,
    input logic                                i_tx_trigger,
    input tx_desc_t                            i_tx_desc,
    input timestamp_t                          i_sample_count,
    input logic        [GAP_COUNT_W-1:0]       i_gap_count,
    input logic                                i_req_ready,
    input logic                                i_free_valid,
    input line_tag_t                           i_free_tag,
    input logic        [            1:0][63:0] i_seq_lt_rdata,
    input logic                                i_seq_lt_written,
    input line_index_t                         i_seq_lt_written_index,
    input logic        [            1:0][63:0] i_seq_entry0,
    input bank_set_t                           i_bank_active,
    input bank_set_t                           i_swap_pending,
    input bank_set_t                           i_swap_frame,
    input logic                                i_walk_we,
    input line_index_t                         i_walk_wdata,
    input logic                                i_seq_lt_gnt,
    input logic                                i_seq_yield,
    input logic                                i_track
);

  // The lossless task needs room for the bubbles of the restart targets
  localparam int INTAKE_DEPTH = LOSSLESS ? 8 : 4;
  localparam int INTAKE_PTR_W = $clog2(INTAKE_DEPTH);

  logic              req_valid;
  line_req_t         req;
  logic              alloc;
  line_ctx_t         alloc_ctx;
  line_event_t       line_event;
  logic              seq_lt_req;
  line_index_t       seq_lt_index;
  bank_set_t         swap_apply;
  line_index_t       walk_pos;
  logic              early_trigger;
  logic              trigger_lost;
  logic        [2:0] queue_count;
  logic        [2:0] options;

  // Triggers come with a valid sample, so the gap count is taken as given
  mbf_seq #(
      .INTAKE_DEPTH(INTAKE_DEPTH)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_tx_trigger    (i_tx_trigger),
      .i_tx_desc       (i_tx_desc),
      .i_sample_count  (i_sample_count),
      .i_gap_count     (i_gap_count),
      .i_adc_valid     (1'b1),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_req_ready     (i_req_ready),
      .i_free_valid    (i_free_valid),
      .i_free_tag      (i_free_tag),
      .o_alloc         (alloc),
      .o_alloc_ctx     (alloc_ctx),
      .o_event         (line_event),
      .o_seq_lt_req    (seq_lt_req),
      .o_seq_lt_index  (seq_lt_index),
      .i_seq_lt_gnt    (i_seq_lt_gnt),
      .i_seq_yield     (i_seq_yield),
      .i_seq_lt_rdata  (i_seq_lt_rdata),
      .i_seq_lt_written(i_seq_lt_written),
      .i_seq_lt_written_index(i_seq_lt_written_index),
      .i_seq_entry0    (i_seq_entry0),
      .i_bank_active   (i_bank_active),
      .i_swap_pending  (i_swap_pending),
      .i_swap_frame    (i_swap_frame),
      .o_swap_apply    (swap_apply),
      .i_walk_we       (i_walk_we),
      .i_walk_wdata    (i_walk_wdata),
      .o_walk_pos      (walk_pos),
      .o_early_trigger (early_trigger),
      .o_trigger_lost  (trigger_lost),
      .o_queue_count   (queue_count),
      .o_options       (options)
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
  logic                            decide;
  logic       [               4:0] intake_count;
  tx_desc_t                        head_desc;
  timestamp_t                      head_timestamp;
  logic       [   GAP_COUNT_W-1:0] head_gaps;
  logic       [               2:0] model_count;
  line_req_t                       model_head;
  logic                            model_pop;
  logic                            run_push;
  logic       [REJECT_COUNT_W-1:0] rejects;
  timestamp_t                      reject_timestamp;
  logic       [REJECT_COUNT_W-1:0] rejects_nxt;
  timestamp_t                      reject_timestamp_nxt;
  logic       [REJECT_COUNT_W-1:0] own_count;
  timestamp_t                      own_timestamp;
  logic                            item;
  line_tag_t                       item_tag;
  logic       [REJECT_COUNT_W-1:0] item_count;
  logic                            count_event;
  line_tag_t                       count_tag;
  logic       [REJECT_COUNT_W-1:0] count_value;
  logic                            lost;
  seq_num_t                        accepted;

  // The decision strobe is internal, every other input of the model is a port
  assign decide = u_dut.decide;

  mbf_seq_shadow #(
      .DEPTH(INTAKE_DEPTH)
  ) u_shadow (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_trigger             (i_tx_trigger && i_cfg.enable),
      .i_tx_desc             (i_tx_desc),
      .i_sample_count        (i_sample_count),
      .i_gap_count           (i_gap_count),
      .i_decide              (decide),
      .i_carry               (u_dut.u_decide.carry),
      .i_free_valid          (i_free_valid),
      .i_alloc               (alloc),
      .i_alloc_tag           (i_free_tag),
      .i_alloc_ctx           (alloc_ctx),
      .i_req_ready           (i_req_ready),
      .o_intake_count        (intake_count),
      .o_head_desc           (head_desc),
      .o_head_timestamp      (head_timestamp),
      .o_head_gaps           (head_gaps),
      .o_queue_count         (model_count),
      .o_queue_head          (model_head),
      .o_queue_pop           (model_pop),
      .o_run_push            (run_push),
      .o_rejects             (rejects),
      .o_reject_timestamp    (reject_timestamp),
      .o_rejects_nxt         (rejects_nxt),
      .o_reject_timestamp_nxt(reject_timestamp_nxt),
      .o_own_count           (own_count),
      .o_own_timestamp       (own_timestamp),
      .o_item                (item),
      .o_item_tag            (item_tag),
      .o_item_count          (item_count),
      .o_count_event         (count_event),
      .o_count_tag           (count_tag),
      .o_count_value         (count_value),
      .o_lost                (lost),
      .o_accepted            (accepted)
  );

  // --------------------------------------------------------------------------
  // Firing order: triggers are decided in arrival order, a run of the
  // sequencer is queued as soon as a tag is free and before any decision,
  // and requests leave in allocation order, numbered by one
  // --------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      a_decide_has_trigger : assert (!decide || (intake_count != '0));
      a_push_alone : assert (!run_push || !decide);
      a_alloc_decided :
      assert (alloc == (run_push || (decide && i_free_valid && (model_count != 3'd4))));
      a_alloc_room : assert (!alloc || (model_count != 3'd4));
      a_accept_desc : assert (!alloc || run_push || (alloc_ctx.tx_desc == head_desc));
      a_accept_timestamp :
      assert (!alloc || (alloc_ctx.timestamp == (run_push ? own_timestamp : head_timestamp)));
      a_accept_gaps : assert (!alloc || run_push || (alloc_ctx.adc_gaps == head_gaps));
      a_run_item :
      assert (!run_push || ((alloc_ctx.cause == DROP_BUSY) && (alloc_ctx.rejects == '0)
                                         && !alloc_ctx.place.valid));
      a_seq_by_one : assert (!alloc || (alloc_ctx.seq == accepted));
      a_queue_count : assert (queue_count == model_count);
      a_req_valid : assert (req_valid == (model_count != '0));
      a_req_head : assert (!req_valid || (req == model_head));
    end
  end

  // --------------------------------------------------------------------------
  // Nothing lost: every trigger while enabled is queued as a line or token or
  // counted in exactly one BUSY run, and the loss flag rises only where a
  // run is full. The run is offered to the context store in the cycle of the
  // reject, so that a reject right before an allocation is not dropped.
  // --------------------------------------------------------------------------
  always_comb begin
    if (check) begin
      a_lost_flag : assert (trigger_lost == lost);
      a_busy_count : assert (alloc || (alloc_ctx.rejects == rejects_nxt));
      a_busy_timestamp :
      assert (alloc || (rejects_nxt == '0) || (alloc_ctx.reject_timestamp == reject_timestamp_nxt));
      a_count_event :
      assert (count_event == (line_event.valid && (line_event.overrange_count != '0)));
      a_count_value :
      assert (!count_event || ((line_event.tag == count_tag)
                               && (line_event.overrange_count == count_value)
                               && (line_event.cause == DROP_NONE)));
    end
  end

  // Induction helpers: the sequencer's intake, queue, BUSY runs and sequence
  // number equal the model's
  always_comb begin
    if (check) begin
      h_intake_count : assert (u_dut.u_intake.intake_count_r == intake_count);
      h_intake_bound : assert (intake_count <= 5'(INTAKE_DEPTH));
      h_queue_bound : assert (model_count <= 3'd4);
      h_queue_count : assert (u_dut.u_queue.queue_count_r == model_count);
      h_seq : assert (u_dut.u_decide.seq_r == accepted);
      h_rejects : assert (u_dut.u_decide.tail_ctx_r.rejects == rejects);
      h_reject_timestamp :
      assert ((rejects == '0) || (u_dut.u_decide.tail_ctx_r.reject_timestamp == reject_timestamp));
      h_own : assert (u_dut.own_r.count == own_count);
      h_own_timestamp : assert ((own_count == '0) || (u_dut.own_r.timestamp == own_timestamp));
      h_own_empty : assert ((own_count == '0) || (model_count == '0));
      h_item : assert (u_dut.u_decide.tail_item_r == item);
      h_item_tag : assert (!item || (u_dut.u_decide.tail_tag_r == item_tag));
      h_item_count : assert (!item || (u_dut.u_decide.item_count_r == item_count));
      h_item_run : assert (!item || (rejects == '0));
      h_intake_wr :
      assert (u_dut.u_intake.intake_wr_r
              == INTAKE_PTR_W'(u_dut.u_intake.intake_rd_r + intake_count[INTAKE_PTR_W-1:0]));
      h_queue_wr : assert (u_dut.u_queue.queue_wr_r == 2'(u_dut.u_queue.queue_rd_r + model_count[1:0]));
      h_req_valid : assert (u_dut.u_queue.req_valid_r == (model_count != '0));
      h_head :
      assert ((intake_count == '0) || ((u_dut.u_intake.head_r == u_dut.u_intake.intake_r[u_dut.u_intake.intake_rd_r])
              && (u_dut.u_intake.head_overflow_r.count == u_dut.u_intake.overflow_r[u_dut.u_intake.intake_rd_r].count)
              && ((u_dut.u_intake.head_overflow_r.count == '0)
                  || (u_dut.u_intake.head_overflow_r.timestamp
                      == u_dut.u_intake.overflow_r[u_dut.u_intake.intake_rd_r].timestamp))));
      h_req : assert ((model_count == '0) || (u_dut.u_queue.req_r == u_dut.u_queue.queue_r[u_dut.u_queue.queue_rd_r]));
    end
  end

  for (genvar e = 0; e < INTAKE_DEPTH; e++) begin : g_entry
    always_comb begin
      if (check && (e < int'(intake_count))) begin
        assert (u_dut.u_intake.intake_r[INTAKE_PTR_W'(u_dut.u_intake.intake_rd_r+e)] == {
          u_shadow.intake_r[e].desc, u_shadow.intake_r[e].timestamp, u_shadow.intake_r[e].gaps
        });
        assert (u_dut.u_intake.overflow_r[INTAKE_PTR_W'(u_dut.u_intake.intake_rd_r+e)].count == u_shadow.intake_r[e].behind);
        assert ((u_shadow.intake_r[e].behind == '0)
                || (u_dut.u_intake.overflow_r[INTAKE_PTR_W'(u_dut.u_intake.intake_rd_r+e)].timestamp
                    == u_shadow.intake_r[e].behind_timestamp));
      end
    end
  end

  for (genvar e = 0; e < 4; e++) begin : g_queue
    always_comb begin
      if (check && (e < int'(model_count))) begin
        assert (u_dut.u_queue.queue_r[2'(u_dut.u_queue.queue_rd_r+e)] == u_shadow.queue_r[e]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Word stream of the sequencer, oldest first: held words, then reads in
  // flight. Each word is for the entry after the one before it, under the
  // frame length the stream was built with.
  // --------------------------------------------------------------------------
  function automatic line_index_t walk_following(line_index_t position);
    if ((LINE_INDEX_W + 1)'(position) + 1'b1 >= u_dut.u_walk.frame_length_r) begin
      return '0;
    end
    return position + 1'b1;
  endfunction

  logic        [1:0] stream_valid;
  line_index_t [1:0] stream_index;
  line_index_t       stream_fetch;

  always_comb begin
    line_index_t candidates[4];
    logic        present   [4];
    candidates   = '{u_dut.u_walk.buffer_index_r[0], u_dut.u_walk.buffer_index_r[1],
                     u_dut.u_walk.flight_index_r[1], u_dut.u_walk.flight_index_r[0]};
    present      = '{u_dut.u_walk.buffer_valid_r[0], u_dut.u_walk.buffer_valid_r[1],
                     u_dut.u_walk.flight_valid_r[1], u_dut.u_walk.flight_valid_r[0]};
    stream_valid = '0;
    stream_index = '0;
    stream_fetch = u_dut.u_walk.walk_r;
    for (int c = 0; c < 4; c++) begin
      if (present[c]) begin
        if (stream_valid[0]) begin
          stream_valid[1] = 1'b1;
          stream_index[1] = candidates[c];
        end else begin
          stream_valid[0] = 1'b1;
          stream_index[0] = candidates[c];
        end
        stream_fetch = walk_following(candidates[c]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Progress: a waiting trigger is decided within three cycles without
  // line-table writes, refused reads, pauses or run items, and a tracked
  // request leaves within four ready cycles
  // --------------------------------------------------------------------------
  logic [1:0] decide_wait_r;
  logic       tracked_r;
  logic [2:0] ahead_r;
  logic [2:0] ready_wait_r;
  logic       pop;

  assign pop = req_valid && i_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || decide || (intake_count == '0) || i_seq_lt_written || i_walk_we
        || u_dut.u_walk.frame_changed || (seq_lt_req && !i_seq_lt_gnt) || i_seq_yield || run_push) begin
      decide_wait_r <= '0;
    end else if (decide_wait_r != 2'd3) begin
      decide_wait_r <= decide_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r    <= 1'b0;
      ahead_r      <= '0;
      ready_wait_r <= '0;
    end else if (!tracked_r) begin
      if (alloc && i_track) begin
        tracked_r    <= 1'b1;
        ahead_r      <= queue_count - 3'(pop);
        ready_wait_r <= '0;
      end
    end else if (pop && (ahead_r == '0)) begin
      tracked_r <= 1'b0;
    end else begin
      if (pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
      if (i_req_ready && (ready_wait_r != 3'd7)) begin
        ready_wait_r <= ready_wait_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (check) begin
      a_decide_bound : assert (decide_wait_r <= 2'd2);
      a_track_offered : assert (!tracked_r || req_valid);
      a_track_bound : assert (!tracked_r || (ready_wait_r <= 3'd3));
      h_fetch_first :
      assert ((decide_wait_r != 2'd1) || u_dut.u_walk.head_valid || u_dut.u_walk.flight_valid_r[0]
              || (u_dut.o_seq_lt_req && i_seq_lt_gnt));
      h_fetch_second : assert ((decide_wait_r != 2'd2) || u_dut.u_walk.head_valid);
      h_stream_owned : assert (u_dut.u_walk.owned <= 3'd2);
      h_stream_order : assert (!u_dut.u_walk.buffer_valid_r[1] || u_dut.u_walk.buffer_valid_r[0]);
      h_stream_walk : assert (!stream_valid[0] || (stream_index[0] == u_dut.u_walk.walk_r));
      h_stream_next :
      assert (!stream_valid[1] || (stream_index[1] == walk_following(stream_index[0])));
      h_stream_fetch : assert (u_dut.u_walk.fetch_r == stream_fetch);
      h_stream_gap : assert (!stream_valid[1] || stream_valid[0]);
      h_track_ahead : assert (!tracked_r || (ahead_r < queue_count));
      h_track_wait : assert (!tracked_r || ((4'(ready_wait_r) + 4'(ahead_r)) <= 4'd3));
    end
  end

  // --------------------------------------------------------------------------
  // Triggers at any rate are all decided under the interface rules
  // --------------------------------------------------------------------------
  // The table takes no write in a cycle in which the sequencer reads it, and
  // the write is flagged in the cycle after it lands. The walk is written
  // only while disabled and the enable rises at least three cycles after a
  // walk write, every read of the sequencer is granted without a pause, so
  // no line setup reads the table, and a free tag is offered whenever the
  // firing queue is empty. Triggers may come in every cycle.
  if (LOSSLESS) begin : g_lossless
    logic [           1:0] walk_age_r;
    logic [LINE_INDEX_W:0] frame_length_r;
    logic                  seq_lt_req_r;

    always_ff @(posedge i_clk) begin
      frame_length_r <= i_cfg.frame_length;
      seq_lt_req_r   <= seq_lt_req;
      if (!i_rst_n) begin
        walk_age_r <= 2'd3;
      end else begin
        walk_age_r <= i_walk_we ? 2'd0 : ((walk_age_r == 2'd3) ? 2'd3 : walk_age_r + 1'b1);
      end
    end

    always_comb begin
      if (i_rst_n) begin
        assume (!(i_seq_lt_written && seq_lt_req_r));
        assume (!i_walk_we || !i_cfg.enable);
        assume (!i_cfg.enable || (walk_age_r >= 2'd2));
        assume (!i_cfg.enable || (i_cfg.frame_length == frame_length_r));
        assume (i_seq_lt_gnt && !i_seq_yield);
        assume (i_free_valid || (queue_count != '0));
        if (DRAINED_WRITES) begin
          assume (!(i_walk_we || (i_cfg.frame_length != frame_length_r)) || (intake_count == '0));
        end
      end
    end

    // Triggers two or more cycles apart, with the register bus at its own
    // pace. One APB transfer ends at most every second cycle, so the enable,
    // WALK_POS and FRAME_LEN change in separate cycles at least two apart, and
    // word 0 writes are reported at most every second cycle.
    if (SPACED) begin : g_spaced
      logic taken_r;
      logic enable_r;
      logic written_r;
      logic setting_r;
      logic setting;

      assign setting = i_walk_we || (i_cfg.enable != enable_r)
          || (i_cfg.frame_length != frame_length_r);

      always_ff @(posedge i_clk) begin
        taken_r   <= i_tx_trigger && i_cfg.enable && i_rst_n;
        enable_r  <= i_cfg.enable;
        written_r <= i_seq_lt_written && i_rst_n;
        setting_r <= setting && i_rst_n;
      end

      always_comb begin
        if (i_rst_n) begin
          assume (!(i_tx_trigger && i_cfg.enable && taken_r));
          assume ((i_cfg.frame_length != '0) && (i_cfg.frame_length <= (LINE_INDEX_W + 1)'(LINE_ENTRIES)));
          assume (!(i_seq_lt_written && written_r));
          assume (!(setting && setting_r));
          assume ((2'(i_walk_we) + 2'(i_cfg.enable != enable_r)
                   + 2'(i_cfg.frame_length != frame_length_r)) <= 2'd1);
        end
      end
    end

    // Fewer than three waiting triggers also leave room in the shipped intake.
    // The lemmas close the induction at k = 6: the sequencer never holds a
    // BUSY run under these rules, and a third trigger waits only in the cycle
    // after a trigger was taken.
    if (SPACED) begin : g_spaced_check
      always_comb begin
        if (check) begin
          a_spaced_wait : assert (!(i_tx_trigger && i_cfg.enable) || (intake_count < 5'd3));
          h_spaced_own : assert (own_count == '0);
          h_spaced_count : assert (intake_count <= 5'd3);
          h_spaced_three : assert ((intake_count != 5'd3) || g_spaced.taken_r);
        end
      end
    end

    always_comb begin
      if (check) begin
        a_intake_room :
        assert (!(i_tx_trigger && i_cfg.enable) || (intake_count < 5'(INTAKE_DEPTH)));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Missed decisions ahead, for the induction of the drained task
  // --------------------------------------------------------------------------
  // A trigger waits only for a missed decision, so the waiting triggers and
  // the decisions that the stream and the restart targets can still miss add
  // up to at most six. A short stream misses one decision per missing word. A
  // restart without the word of next(0) misses two, and one without the word
  // of next(next(0)) misses one more where the walk goes on from next(0),
  // unless that word is already the one missing from a stream of one word at
  // next(0). A walk at a target or at entry 0 sets up that target's word.
  if (LOSSLESS && DRAINED_WRITES) begin : g_drained
    logic [1:0] kept;
    logic [1:0] settled;
    logic [2:0] stream_debt;
    logic [2:0] restart_debt;
    logic [5:0] debt;

    for (genvar w = 0; w < 2; w++) begin : g_kept
      assign kept[w] = u_dut.u_walk.restart_valid_r[w]
          && (u_dut.u_walk.restart_index_r[w] == u_dut.u_walk.restart_target[w]);
    end

    assign settled[0] = kept[0] || (u_dut.u_walk.walk_r == u_dut.u_walk.restart_position) || (u_dut.u_walk.walk_r == '0);
    assign settled[1] = kept[1] || (u_dut.u_walk.walk_r == u_dut.u_walk.restart_second);
    assign stream_debt = (u_dut.u_walk.owned >= 3'd2) ? 3'd0 : 3'd2 - u_dut.u_walk.owned;

    always_comb begin
      case (settled)
        2'b11: restart_debt = 3'd0;
        2'b01:
        restart_debt = ((u_dut.u_walk.walk_r == u_dut.u_walk.restart_position) && (u_dut.u_walk.owned == 3'd1)
                        && u_dut.u_walk.head_valid) ? 3'd0 : 3'd1;
        2'b10: restart_debt = 3'd2;
        default: restart_debt = 3'd3;
      endcase
    end

    assign debt = 6'(intake_count) + 6'(stream_debt) + 6'(restart_debt);

    always_comb begin
      if (check) begin
        h_own_none : assert (own_count == '0);
        h_debt : assert (debt <= 6'd6);
      end
    end
  end

endmodule
