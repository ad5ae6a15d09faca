// ============================================================================
// mbf_seq_shadow.sv : reference queues and BUSY runs of the sequencer
// ============================================================================

module mbf_seq_shadow
  import mbf_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Triggers and decisions
    input  logic                            i_trigger,
    input  tx_desc_t                        i_tx_desc,
    input  timestamp_t                      i_sample_count,
    input  logic       [   GAP_COUNT_W-1:0] i_gap_count,
    input  logic                            i_decide,
    // The new line takes over the BUSY run of the newest one
    input  logic                            i_carry,
    // Allocation and queue head handshake
    input  logic                            i_free_valid,
    input  logic                            i_alloc,
    input  line_tag_t                       i_alloc_tag,
    input  line_ctx_t                       i_alloc_ctx,
    input  logic                            i_req_ready,
    // Intake model
    output logic       [               4:0] o_intake_count,
    output tx_desc_t                        o_head_desc,
    output timestamp_t                      o_head_timestamp,
    output logic       [   GAP_COUNT_W-1:0] o_head_gaps,
    // Firing queue model
    output logic       [               2:0] o_queue_count,
    output line_req_t                       o_queue_head,
    output logic                            o_queue_pop,
    // BUSY runs and losses
    output logic                            o_run_push,
    output logic       [REJECT_COUNT_W-1:0] o_rejects,
    output timestamp_t                      o_reject_timestamp,
    output logic       [REJECT_COUNT_W-1:0] o_rejects_nxt,
    output timestamp_t                      o_reject_timestamp_nxt,
    output logic       [REJECT_COUNT_W-1:0] o_own_count,
    output timestamp_t                      o_own_timestamp,
    output logic                            o_item,
    output line_tag_t                       o_item_tag,
    output logic       [REJECT_COUNT_W-1:0] o_item_count,
    output logic                            o_count_event,
    output line_tag_t                       o_count_tag,
    output logic       [REJECT_COUNT_W-1:0] o_count_value,
    output logic                            o_lost,
    output seq_num_t                        o_accepted
);

  localparam int QUEUE_DEPTH = 4;
  localparam int SUM_W = REJECT_COUNT_W + 1;
  localparam logic [REJECT_COUNT_W-1:0] REJECT_MAX = '1;

  typedef struct packed {
    tx_desc_t                  desc;
    timestamp_t                timestamp;
    logic [GAP_COUNT_W-1:0]    gaps;
    logic [REJECT_COUNT_W-1:0] behind;
    timestamp_t                behind_timestamp;
  } trigger_t;

  function automatic logic [REJECT_COUNT_W-1:0] saturate(logic [SUM_W-1:0] sum);
    return sum[REJECT_COUNT_W] ? REJECT_MAX : sum[REJECT_COUNT_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Intake, kept as a shift register with the oldest entry at 0. A trigger
  // that finds it full is counted behind the newest entry.
  // --------------------------------------------------------------------------
  trigger_t [DEPTH-1:0] intake_r;
  logic     [      4:0] intake_count_r;
  logic                 intake_push;
  logic                 overflow;
  logic                 overflow_lost;
  trigger_t             newest;

  assign intake_push   = i_trigger && (intake_count_r != 5'(DEPTH));
  assign overflow      = i_trigger && (intake_count_r == 5'(DEPTH));
  assign newest        = intake_r[DEPTH-1];
  assign overflow_lost = overflow && (newest.behind == REJECT_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_count_r <= '0;
    end else begin
      intake_count_r <= intake_count_r + 5'(intake_push) - 5'(i_decide);
    end
  end

  always_ff @(posedge i_clk) begin
    trigger_t [DEPTH-1:0] next;
    logic     [      4:0] fill;
    next = intake_r;
    fill = intake_count_r;
    if (overflow && !overflow_lost) begin
      if (next[DEPTH-1].behind == '0) begin
        next[DEPTH-1].behind_timestamp = i_sample_count;
      end
      next[DEPTH-1].behind = next[DEPTH-1].behind + 1'b1;
    end
    if (i_decide) begin
      for (int e = 0; e < DEPTH - 1; e++) begin
        next[e] = next[e+1];
      end
      fill = fill - 1'b1;
    end
    if (intake_push) begin
      next[fill] = '{
          desc: i_tx_desc,
          timestamp: i_sample_count,
          gaps: i_gap_count,
          behind: '0,
          behind_timestamp: '0
      };
    end
    intake_r <= next;
  end

  assign o_intake_count   = intake_count_r;
  assign o_head_desc      = intake_r[0].desc;
  assign o_head_timestamp = intake_r[0].timestamp;
  assign o_head_gaps      = intake_r[0].gaps;

  // --------------------------------------------------------------------------
  // Firing queue
  // --------------------------------------------------------------------------
  line_req_t [QUEUE_DEPTH-1:0] queue_r;
  logic      [            2:0] queue_count_r;
  logic                        queue_pop;
  line_req_t                   request;

  assign queue_pop = (queue_count_r != '0) && i_req_ready;

  always_comb begin
    request           = '0;
    request.tag       = i_alloc_tag;
    request.index     = i_alloc_ctx.index;
    request.banks     = i_alloc_ctx.banks;
    request.timestamp = i_alloc_ctx.timestamp;
    request.adc_gaps  = i_alloc_ctx.adc_gaps;
    request.token     = (i_alloc_ctx.cause != DROP_NONE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r + 3'(i_alloc) - 3'(queue_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    line_req_t [QUEUE_DEPTH-1:0] next;
    logic      [            2:0] fill;
    next = queue_r;
    fill = queue_count_r;
    if (queue_pop) begin
      for (int e = 0; e < QUEUE_DEPTH - 1; e++) begin
        next[e] = next[e+1];
      end
      fill = fill - 1'b1;
    end
    if (i_alloc) begin
      next[fill[1:0]] = request;
    end
    queue_r <= next;
  end

  assign o_queue_count = queue_count_r;
  assign o_queue_head  = queue_r[0];
  assign o_queue_pop   = queue_pop;

  // --------------------------------------------------------------------------
  // BUSY runs: the newest line or token's run, the sequencer's own run and
  // the count of a queued run item
  // --------------------------------------------------------------------------
  logic       [REJECT_COUNT_W-1:0] rejects_r;
  timestamp_t                      reject_timestamp_r;
  logic       [REJECT_COUNT_W-1:0] own_r;
  timestamp_t                      own_timestamp_r;
  logic                            item_r;
  line_tag_t                       item_tag_r;
  logic       [REJECT_COUNT_W-1:0] item_count_r;
  logic                            count_event_r;
  line_tag_t                       count_tag_r;
  logic       [REJECT_COUNT_W-1:0] count_value_r;
  logic                            lost_r;
  seq_num_t                        accepted_r;
  logic                            room;
  logic                            run_push;
  logic                            accept;
  logic                            reject;
  logic       [         SUM_W-1:0] step;
  logic       [         SUM_W-1:0] own_sum;
  logic       [         SUM_W-1:0] item_sum;
  logic       [         SUM_W-1:0] tail_sum;
  logic       [         SUM_W-1:0] carry_sum;
  logic                            to_own;
  logic                            to_item;
  logic                            to_tail;
  logic       [REJECT_COUNT_W-1:0] rejects_nxt;
  timestamp_t                      reject_timestamp_nxt;

  assign room      = i_free_valid && (queue_count_r != 3'(QUEUE_DEPTH));
  assign run_push  = (own_r != '0) && room;
  assign accept    = i_decide && room;
  assign reject    = i_decide && !room;
  assign step      = SUM_W'(1) + SUM_W'(intake_r[0].behind);
  assign to_own    = reject && ((own_r != '0) || (queue_count_r == '0));
  assign to_item   = reject && !to_own && item_r;
  assign to_tail   = reject && !to_own && !item_r;
  assign own_sum   = SUM_W'(own_r) + step;
  assign item_sum  = SUM_W'(item_count_r) + step;
  assign tail_sum  = SUM_W'(rejects_r) + step;
  assign carry_sum = SUM_W'(i_carry ? rejects_r : '0) + SUM_W'(intake_r[0].behind);

  // Run of the newest line or token after this cycle's decision
  always_comb begin
    rejects_nxt          = rejects_r;
    reject_timestamp_nxt = reject_timestamp_r;
    if (run_push) begin
      rejects_nxt = '0;
    end else if (accept) begin
      rejects_nxt = saturate(carry_sum);
      if (!(i_carry && (rejects_r != '0))) begin
        reject_timestamp_nxt = intake_r[0].behind_timestamp;
      end
    end else if (to_tail) begin
      rejects_nxt = saturate(tail_sum);
      if (rejects_r == '0) begin
        reject_timestamp_nxt = intake_r[0].timestamp;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    reject_timestamp_r <= reject_timestamp_nxt;
    if (!i_rst_n) begin
      rejects_r     <= '0;
      own_r         <= '0;
      item_r        <= 1'b0;
      item_count_r  <= '0;
      count_event_r <= 1'b0;
      lost_r        <= 1'b0;
      accepted_r    <= '0;
    end else begin
      lost_r <= overflow_lost || (to_own && own_sum[REJECT_COUNT_W])
          || (to_item && item_sum[REJECT_COUNT_W]) || (to_tail && tail_sum[REJECT_COUNT_W])
          || (accept && carry_sum[REJECT_COUNT_W]);
      count_event_r <= 1'b0;

      if (run_push) begin
        item_r        <= 1'b1;
        item_tag_r    <= i_alloc_tag;
        item_count_r  <= own_r;
        own_r         <= '0;
        accepted_r    <= accepted_r + 1'b1;
        count_event_r <= 1'b1;
        count_tag_r   <= i_alloc_tag;
        count_value_r <= own_r;
      end else if (accept) begin
        item_r     <= 1'b0;
        accepted_r <= accepted_r + 1'b1;
      end else if (to_own) begin
        own_r <= saturate(own_sum);
        if (own_r == '0) begin
          own_timestamp_r <= intake_r[0].timestamp;
        end
      end else if (to_item) begin
        item_count_r  <= saturate(item_sum);
        count_event_r <= (item_count_r != REJECT_MAX);
        count_tag_r   <= item_tag_r;
        count_value_r <= saturate(item_sum) - item_count_r;
      end
      rejects_r <= rejects_nxt;
    end
  end

  assign o_run_push             = run_push;
  assign o_rejects              = rejects_r;
  assign o_reject_timestamp     = reject_timestamp_r;
  assign o_rejects_nxt          = rejects_nxt;
  assign o_reject_timestamp_nxt = reject_timestamp_nxt;
  assign o_own_count            = own_r;
  assign o_own_timestamp        = own_timestamp_r;
  assign o_item                 = item_r;
  assign o_item_tag             = item_tag_r;
  assign o_item_count           = item_count_r;
  assign o_count_event          = count_event_r;
  assign o_count_tag            = count_tag_r;
  assign o_count_value          = count_value_r;
  assign o_lost                 = lost_r;
  assign o_accepted             = accepted_r;

endmodule
