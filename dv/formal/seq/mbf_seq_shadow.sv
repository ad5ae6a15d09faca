// ============================================================================
// mbf_seq_shadow.sv : reference queues and BUSY run of the sequencer
// ============================================================================

module mbf_seq_shadow
  import mbf_pkg::*;
(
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
    input  logic                            i_alloc,
    input  line_tag_t                       i_alloc_tag,
    input  line_ctx_t                       i_alloc_ctx,
    input  logic                            i_req_ready,
    // Intake model
    output logic       [               2:0] o_intake_count,
    output tx_desc_t                        o_head_desc,
    output timestamp_t                      o_head_timestamp,
    output logic       [   GAP_COUNT_W-1:0] o_head_gaps,
    // Firing queue model
    output logic       [               2:0] o_queue_count,
    output line_req_t                       o_queue_head,
    output logic                            o_queue_pop,
    // BUSY run and losses
    output logic       [REJECT_COUNT_W-1:0] o_rejects,
    output timestamp_t                      o_reject_timestamp,
    output logic                            o_lost,
    output seq_num_t                        o_accepted
);

  localparam int DEPTH = 4;
  localparam int REJECT_MAX = (1 << REJECT_COUNT_W) - 1;

  typedef struct packed {
    tx_desc_t               desc;
    timestamp_t             timestamp;
    logic [GAP_COUNT_W-1:0] gaps;
  } trigger_t;

  // --------------------------------------------------------------------------
  // Intake, kept as a shift register with the oldest entry at 0
  // --------------------------------------------------------------------------
  trigger_t [DEPTH-1:0] intake_r;
  logic     [      2:0] intake_count_r;
  logic                 intake_push;
  logic                 intake_lost;

  assign intake_push = i_trigger && (intake_count_r != 3'(DEPTH));
  assign intake_lost = i_trigger && (intake_count_r == 3'(DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_count_r <= '0;
    end else begin
      intake_count_r <= intake_count_r + 3'(intake_push) - 3'(i_decide);
    end
  end

  always_ff @(posedge i_clk) begin
    trigger_t [DEPTH-1:0] next;
    logic     [      2:0] fill;
    next = intake_r;
    fill = intake_count_r;
    if (i_decide) begin
      for (int e = 0; e < DEPTH - 1; e++) begin
        next[e] = next[e+1];
      end
      fill = fill - 1'b1;
    end
    if (intake_push) begin
      next[fill[1:0]] = '{desc: i_tx_desc, timestamp: i_sample_count, gaps: i_gap_count};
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
  line_req_t [DEPTH-1:0] queue_r;
  logic      [      2:0] queue_count_r;
  logic                  queue_pop;
  line_req_t             request;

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
    line_req_t [DEPTH-1:0] next;
    logic      [      2:0] fill;
    next = queue_r;
    fill = queue_count_r;
    if (queue_pop) begin
      for (int e = 0; e < DEPTH - 1; e++) begin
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
  // BUSY run, lost triggers and sequence count
  // --------------------------------------------------------------------------
  logic       [REJECT_COUNT_W-1:0] rejects_r;
  timestamp_t                      reject_timestamp_r;
  logic                            lost_r;
  seq_num_t                        accepted_r;
  logic                            reject;

  assign reject = i_decide && !i_alloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rejects_r  <= '0;
      lost_r     <= 1'b0;
      accepted_r <= '0;
    end else begin
      lost_r <= intake_lost || (reject && (queue_count_r == '0));
      if (i_alloc) begin
        if (!i_carry) begin
          rejects_r <= '0;
        end
        accepted_r <= accepted_r + 1'b1;
      end else if (reject && (queue_count_r != '0)) begin
        if (int'(rejects_r) != REJECT_MAX) begin
          rejects_r <= rejects_r + 1'b1;
        end
        if (rejects_r == '0) begin
          reject_timestamp_r <= intake_r[0].timestamp;
        end
      end
    end
  end

  assign o_rejects          = rejects_r;
  assign o_reject_timestamp = reject_timestamp_r;
  assign o_lost             = lost_r;
  assign o_accepted         = accepted_r;

endmodule
