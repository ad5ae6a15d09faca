// ============================================================================
// mbf_seq_checker.sv : sequencer queue properties for simulation
// ============================================================================

module mbf_seq_checker
  import mbf_pkg::*;
#(
    parameter int INTAKE_DEPTH = 4
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    // Sequencer ports
    input logic                          i_enable,
    input logic                          i_tx_trigger,
    input tx_desc_t                      i_tx_desc,
    input timestamp_t                    i_sample_count,
    input logic        [GAP_COUNT_W-1:0] i_gap_count,
    input logic                          i_req_valid,
    input line_req_t                     i_req,
    input logic                          i_req_ready,
    input logic                          i_free_valid,
    input line_tag_t                     i_free_tag,
    input logic                          i_alloc,
    input line_ctx_t                     i_alloc_ctx,
    input logic                          i_seq_lt_written,
    input logic                          i_seq_lt_req,
    input logic                          i_seq_lt_gnt,
    input logic                          i_seq_yield,
    input line_event_t                   i_event,
    input logic                          i_walk_we,
    input logic                          i_trigger_lost,
    input logic        [            2:0] i_queue_count,
    // Decision strobe inside the sequencer
    input logic                          i_decide,
    input logic                          i_frame_changed,
    input logic                          i_carry,
    // Stream and restart targets inside the sequencer
    input line_index_t                   i_walk_pos,
    input logic        [            2:0] i_stream_owned,
    input logic                          i_stream_head,
    input logic        [            1:0] i_restart_valid,
    input line_index_t [            1:0] i_restart_index,
    input line_index_t [            1:0] i_restart_target,
    // Request to follow, and high while the stimulus keeps the interface
    // rules under which no trigger is lost
    input logic                          i_track,
    input logic                          i_lossless,
    // High while the triggers are also two or more cycles apart
    input logic                          i_spaced
);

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

  mbf_seq_shadow #(
      .DEPTH(INTAKE_DEPTH)
  ) u_shadow (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_trigger             (i_tx_trigger && i_enable),
      .i_tx_desc             (i_tx_desc),
      .i_sample_count        (i_sample_count),
      .i_gap_count           (i_gap_count),
      .i_decide              (i_decide),
      .i_carry               (i_carry),
      .i_free_valid          (i_free_valid),
      .i_alloc               (i_alloc),
      .i_alloc_tag           (i_free_tag),
      .i_alloc_ctx           (i_alloc_ctx),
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
  // Firing order
  // --------------------------------------------------------------------------
  property p_decide_has_trigger;
    @(posedge i_clk) disable iff (!i_rst_n) i_decide |-> (intake_count != '0);
  endproperty
  a_decide_has_trigger :
  assert property (p_decide_has_trigger);

  property p_push_alone;
    @(posedge i_clk) disable iff (!i_rst_n) run_push |-> !i_decide;
  endproperty
  a_push_alone :
  assert property (p_push_alone);

  property p_alloc_decided;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_alloc == (run_push || (i_decide && i_free_valid && (model_count != 3'd4)));
  endproperty
  a_alloc_decided :
  assert property (p_alloc_decided);

  property p_accept_head;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc && !run_push) |-> (i_alloc_ctx.tx_desc == head_desc)
        && (i_alloc_ctx.timestamp == head_timestamp) && (i_alloc_ctx.adc_gaps == head_gaps);
  endproperty
  a_accept_head :
  assert property (p_accept_head);

  property p_run_item;
    @(posedge i_clk) disable iff (!i_rst_n)
    run_push |-> (i_alloc_ctx.cause == DROP_BUSY) && (i_alloc_ctx.timestamp == own_timestamp)
        && (i_alloc_ctx.rejects == '0) && !i_alloc_ctx.place.valid;
  endproperty
  a_run_item :
  assert property (p_run_item);

  property p_seq_by_one;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> (i_alloc_ctx.seq == accepted);
  endproperty
  a_seq_by_one :
  assert property (p_seq_by_one);

  property p_queue_count;
    @(posedge i_clk) disable iff (!i_rst_n) i_queue_count == model_count;
  endproperty
  a_queue_count :
  assert property (p_queue_count);

  property p_req_head;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_req_valid == (model_count != '0)) && (!i_req_valid || (i_req == model_head));
  endproperty
  a_req_head :
  assert property (p_req_head);

  // --------------------------------------------------------------------------
  // Nothing lost
  // --------------------------------------------------------------------------
  property p_lost_flag;
    @(posedge i_clk) disable iff (!i_rst_n) i_trigger_lost == lost;
  endproperty
  a_lost_flag :
  assert property (p_lost_flag);

  property p_busy_run;
    @(posedge i_clk) disable iff (!i_rst_n)
    !i_alloc |-> (i_alloc_ctx.rejects == rejects_nxt)
        && ((rejects_nxt == '0) || (i_alloc_ctx.reject_timestamp == reject_timestamp_nxt));
  endproperty
  a_busy_run :
  assert property (p_busy_run);

  property p_count_event;
    @(posedge i_clk) disable iff (!i_rst_n)
    (count_event == (i_event.valid && (i_event.overrange_count != '0)))
        && (!count_event || ((i_event.tag == count_tag)
        && (i_event.overrange_count == count_value)));
  endproperty
  a_count_event :
  assert property (p_count_event);

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------
  logic waiting;

  assign waiting = (intake_count != '0) && !i_decide && !i_seq_lt_written && !i_walk_we
      && !i_frame_changed && !(i_seq_lt_req && !i_seq_lt_gnt) && !i_seq_yield && !run_push;

  property p_decide_bound;
    @(posedge i_clk) disable iff (!i_rst_n) waiting ##1 waiting |=> !waiting;
  endproperty
  a_decide_bound :
  assert property (p_decide_bound);

  // One accepted request is tracked at a time, chosen by i_track
  logic       tracked_r;
  logic [2:0] ahead_r;
  logic [2:0] ready_wait_r;
  logic       pop;

  assign pop = i_req_valid && i_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r    <= 1'b0;
      ahead_r      <= '0;
      ready_wait_r <= '0;
    end else if (!tracked_r) begin
      if (i_alloc && i_track) begin
        tracked_r    <= 1'b1;
        ahead_r      <= i_queue_count - 3'(pop);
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

  property p_track_offered;
    @(posedge i_clk) disable iff (!i_rst_n) tracked_r |-> i_req_valid;
  endproperty
  a_track_offered :
  assert property (p_track_offered);

  property p_track_bound;
    @(posedge i_clk) disable iff (!i_rst_n) tracked_r |-> (ready_wait_r <= 3'd3);
  endproperty
  a_track_bound :
  assert property (p_track_bound);

  // --------------------------------------------------------------------------
  // Under the interface rules every trigger is decided, at any trigger rate
  // --------------------------------------------------------------------------
  property p_intake_room;
    @(posedge i_clk) disable iff (!i_rst_n || !i_lossless)
    (i_tx_trigger && i_enable) |-> (intake_count != 5'(INTAKE_DEPTH));
  endproperty
  a_intake_room :
  assert property (p_intake_room);

  property p_spaced_wait;
    @(posedge i_clk) disable iff (!i_rst_n || !i_lossless || !i_spaced)
    (i_tx_trigger && i_enable) |-> (intake_count < 5'd3);
  endproperty
  a_spaced_wait :
  assert property (p_spaced_wait);

  // Lemmas of the spaced proof
  property p_spaced_own;
    @(posedge i_clk) disable iff (!i_rst_n || !i_lossless || !i_spaced) own_count == '0;
  endproperty
  a_spaced_own :
  assert property (p_spaced_own);

  property p_spaced_three;
    @(posedge i_clk) disable iff (!i_rst_n || !i_lossless || !i_spaced)
    (intake_count <= 5'd3) && ((intake_count != 5'd3) || $past(i_tx_trigger && i_enable));
  endproperty
  a_spaced_three :
  assert property (p_spaced_three);

  // --------------------------------------------------------------------------
  // Missed decisions ahead, while every walk and frame length write since
  // reset has found the intake drained
  // --------------------------------------------------------------------------
  logic       drained_r;
  logic [1:0] kept;
  logic [1:0] settled;
  logic [2:0] stream_debt;
  logic [2:0] restart_debt;
  logic [5:0] debt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_r <= 1'b1;
    end else if (!i_lossless || ((i_walk_we || i_frame_changed) && (intake_count != '0))) begin
      drained_r <= 1'b0;
    end
  end

  for (genvar w = 0; w < 2; w++) begin : g_kept
    assign kept[w] = i_restart_valid[w] && (i_restart_index[w] == i_restart_target[w]);
  end

  assign settled[0]  = kept[0] || (i_walk_pos == i_restart_target[0]) || (i_walk_pos == '0);
  assign settled[1]  = kept[1] || (i_walk_pos == i_restart_target[1]);
  assign stream_debt = (i_stream_owned >= 3'd2) ? 3'd0 : 3'd2 - i_stream_owned;

  always_comb begin
    case (settled)
      2'b11: restart_debt = 3'd0;
      2'b01:
      restart_debt = ((i_walk_pos == i_restart_target[0]) && (i_stream_owned == 3'd1)
                               && i_stream_head) ? 3'd0 : 3'd1;
      2'b10: restart_debt = 3'd2;
      default: restart_debt = 3'd3;
    endcase
  end

  assign debt = 6'(intake_count) + 6'(stream_debt) + 6'(restart_debt);

  property p_own_none;
    @(posedge i_clk) disable iff (!i_rst_n || !drained_r || !i_lossless) own_count == '0;
  endproperty
  a_own_none :
  assert property (p_own_none);

  property p_debt;
    @(posedge i_clk) disable iff (!i_rst_n || !drained_r || !i_lossless) debt <= 6'd6;
  endproperty
  a_debt :
  assert property (p_debt);

endmodule
