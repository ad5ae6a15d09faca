// ============================================================================
// mbf_seq.sv : scan sequencer, trigger intake and firing queue
// ============================================================================

module mbf_seq
  import mbf_pkg::*;
#(
    parameter bit HAS_COMPOUND = 1'b1,
    parameter bit HAS_TAP      = 1'b1,
    parameter bit HAS_WAVE_TX  = 1'b1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Only the enable and the frame length are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  regs_cfg_t                           i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Transmit sequencer and time base
    input  logic                                i_tx_trigger,
    input  tx_desc_t                            i_tx_desc,
    input  timestamp_t                          i_sample_count,
    input  logic        [GAP_COUNT_W-1:0]       i_gap_count,
    // Firing queue head
    output logic                                o_req_valid,
    output line_req_t                           o_req,
    input  logic                                i_req_ready,
    // Tag allocation
    input  logic                                i_free_valid,
    input  line_tag_t                           i_free_tag,
    output logic                                o_alloc,
    output line_ctx_t                           o_alloc_ctx,
    output line_event_t                         o_event,
    // Line-table word 0 of both banks, data one cycle after the request
    output logic                                o_seq_lt_req,
    output line_index_t                         o_seq_lt_index,
    input  logic        [            1:0][63:0] i_seq_lt_rdata,
    input  logic                                i_seq_lt_written,
    input  logic        [            1:0][63:0] i_seq_entry0,
    // Banks
    input  bank_set_t                           i_bank_active,
    input  bank_set_t                           i_swap_pending,
    input  bank_set_t                           i_swap_frame,
    output bank_set_t                           o_swap_apply,
    // Walk position
    input  logic                                i_walk_we,
    input  line_index_t                         i_walk_wdata,
    output line_index_t                         o_walk_pos,
    // Status
    output logic                                o_early_trigger,
    output logic                                o_trigger_lost,
    output logic        [            2:0]       o_queue_count,
    output logic        [            2:0]       o_options
);

  localparam int INTAKE_DEPTH = 4;
  localparam int INTAKE_PTR_W = $clog2(INTAKE_DEPTH);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam logic [TIME_W-1:0] SWITCH_CYCLES = 16;
  localparam logic [DEPTH_STEP_W-1:0] DEPTH_STEP_MIN = 14'h2000;
  localparam int COMP_SAMPLES_LOG2 = 12;
  localparam logic [REJECT_COUNT_W-1:0] REJECT_MAX = '1;

  typedef struct packed {
    tx_desc_t               desc;
    timestamp_t             timestamp;
    logic [GAP_COUNT_W-1:0] gaps;
  } trigger_t;

  // --------------------------------------------------------------------------
  // Entry checks on word 0
  // --------------------------------------------------------------------------
  function automatic line_entry_t entry_of(logic [63:0] word0);
    line_words_t words;
    words    = '0;
    words[0] = word0;
    return decode_line_entry(words);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic config_error(line_entry_t entry);
    /* verilator lint_on UNUSEDSIGNAL */
    logic                beam_line;
    logic [LINE_LEN_W:0] comp_limit;
    beam_line = (entry.out_mode == OUT_BEAM);
    comp_limit = {(DECIM_W + 1)'(entry.decim_minus_one) + 1'b1, COMP_SAMPLES_LOG2'(0)};
    config_error = !entry.valid
        || (entry.tx_model == TX_RESERVED)
        || (!HAS_WAVE_TX && (entry.tx_model != TX_FOCUSED))
        || (!HAS_TAP && !beam_line)
        || (!HAS_COMPOUND && (entry.comp_members_minus_one != '0))
        || (entry.length == '0)
        || (beam_line && (entry.beams_minus_one > 2'd1) && (entry.decim_minus_one == '0))
        || (beam_line && (entry.comp_members_minus_one != '0)
            && ({1'b0, entry.length} > comp_limit))
        || (beam_line && (entry.depth_step < DEPTH_STEP_MIN));
  endfunction

  // --------------------------------------------------------------------------
  // Trigger intake
  // --------------------------------------------------------------------------
  trigger_t                    intake_r       [INTAKE_DEPTH];
  logic     [INTAKE_PTR_W-1:0] intake_wr_r;
  logic     [INTAKE_PTR_W-1:0] intake_rd_r;
  logic     [  INTAKE_PTR_W:0] intake_count_r;
  logic                        intake_push;
  logic                        intake_full;
  logic                        intake_valid;
  trigger_t                    head;
  logic                        decide;

  assign intake_full  = (intake_count_r == (INTAKE_PTR_W + 1)'(INTAKE_DEPTH));
  assign intake_valid = (intake_count_r != '0);
  assign intake_push  = i_tx_trigger && i_cfg.enable && !intake_full;
  assign head         = intake_r[intake_rd_r];

  always_ff @(posedge i_clk) begin
    if (intake_push) begin
      intake_r[intake_wr_r] <= '{desc: i_tx_desc, timestamp: i_sample_count, gaps: i_gap_count};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_wr_r    <= '0;
      intake_rd_r    <= '0;
      intake_count_r <= '0;
    end else begin
      if (intake_push) begin
        intake_wr_r <= intake_wr_r + 1'b1;
      end
      if (decide) begin
        intake_rd_r <= intake_rd_r + 1'b1;
      end
      intake_count_r <= intake_count_r + (INTAKE_PTR_W + 1)'(intake_push)
          - (INTAKE_PTR_W + 1)'(decide);
    end
  end

  // --------------------------------------------------------------------------
  // Word 0 prefetch of the walk entry
  // --------------------------------------------------------------------------
  line_index_t             walk_r;
  line_index_t             walk_nxt;
  logic                    fetch_valid_r;
  logic                    fetch_busy_r;
  logic        [1:0][63:0] fetch_word_r;
  logic                    invalidate;

  // A write to word 0 of the walk entry that lands in the read-data cycle is
  // already merged into the data. One that lands on a held prefetch forces a
  // new read, yet a decision in that cycle may use the held words, because the
  // write can only target a bank that is neither active nor pending.
  assign invalidate     = decide || i_walk_we || (i_seq_lt_written && fetch_valid_r);
  assign o_seq_lt_req   = !fetch_valid_r && !fetch_busy_r;
  assign o_seq_lt_index = walk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      fetch_busy_r  <= 1'b0;
    end else if (invalidate) begin
      fetch_valid_r <= 1'b0;
      fetch_busy_r  <= 1'b0;
    end else begin
      fetch_busy_r <= o_seq_lt_req;
      if (fetch_busy_r) begin
        fetch_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_busy_r) begin
      fetch_word_r <= i_seq_lt_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  logic                        queue_room;
  logic                        accept;
  logic                        reject;
  logic                        boundary_line;
  logic                        boundary_frame;
  bank_set_t                   apply;
  bank_set_t                   banks;
  logic                        line_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  line_entry_t                 entry_active;
  /* verilator lint_on UNUSEDSIGNAL */
  line_entry_t                 entry_walk;
  line_entry_t                 entry_zero;
  line_entry_t                 entry_used;
  logic                        restart;
  logic                        mismatch;
  logic                        aliased;
  line_index_t                 index;
  drop_cause_e                 cause;
  logic                        early;
  logic        [   TIME_W-1:0] since_previous;
  logic        [QUEUE_PTR_W:0] queue_count_r;
  seq_num_t                    seq_r;
  timestamp_t                  previous_ts_r;
  line_len_t                   previous_len_r;
  logic                        previous_valid_r;
  line_ctx_t                   new_ctx;
  line_ctx_t                   tail_ctx_r;

  assign decide = intake_valid && fetch_valid_r;

  // Swaps are decided on the entry of the bank that is active now
  assign entry_active = entry_of(fetch_word_r[i_bank_active[TABLE_LINE]]);
  assign boundary_line  = (entry_active.comp_members_minus_one == '0)
      || (entry_active.comp_member == '0);
  assign boundary_frame = (walk_r == '0);

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      apply[t] = i_swap_pending[t]
          && ((i_swap_frame[t] ? boundary_frame : boundary_line) || !i_cfg.enable);
    end
  end

  assign banks = i_bank_active ^ apply;
  assign line_bank = banks[TABLE_LINE];
  assign entry_walk = entry_of(fetch_word_r[line_bank]);
  assign entry_zero = entry_of(i_seq_entry0[line_bank]);

  assign restart  = (walk_r != '0) && (head.desc == entry_zero.tx_desc)
      && (entry_walk.tx_desc != entry_zero.tx_desc);
  assign mismatch = (head.desc != entry_walk.tx_desc);
  assign aliased = (walk_r != '0) && (entry_walk.tx_desc == entry_zero.tx_desc);

  assign index = restart ? '0 : walk_r;
  assign entry_used = restart ? entry_zero : entry_walk;

  always_comb begin
    if (restart) begin
      cause = config_error(entry_used) ? DROP_CONFIG : DROP_NONE;
    end else if (mismatch) begin
      cause = DROP_SEQUENCE;
    end else if (aliased || config_error(entry_used)) begin
      cause = DROP_CONFIG;
    end else begin
      cause = DROP_NONE;
    end
  end

  always_comb begin
    if ((LINE_INDEX_W + 1)'(index) + 1'b1 >= i_cfg.frame_length) begin
      walk_nxt = '0;
    end else begin
      walk_nxt = index + 1'b1;
    end
  end

  // Firing-interval rule against the previous accepted line
  assign since_previous = head.timestamp - previous_ts_r;
  assign early = previous_valid_r && (since_previous < TIME_W'(previous_len_r) + SWITCH_CYCLES);

  assign queue_room = i_free_valid && (queue_count_r != (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));
  assign accept = decide && queue_room;
  assign reject = decide && !queue_room;

  always_comb begin
    new_ctx           = '0;
    new_ctx.seq       = seq_r;
    new_ctx.index     = index;
    new_ctx.tx_desc   = head.desc;
    new_ctx.timestamp = head.timestamp;
    new_ctx.banks     = banks;
    new_ctx.cause     = cause;
    new_ctx.adc_gaps  = head.gaps;
  end

  assign o_alloc      = accept;
  assign o_alloc_ctx  = accept ? new_ctx : tail_ctx_r;
  assign o_swap_apply = decide ? apply : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r           <= '0;
      seq_r            <= '0;
      previous_valid_r <= 1'b0;
      previous_ts_r    <= '0;
      previous_len_r   <= '0;
      tail_ctx_r       <= '0;
    end else begin
      if (i_walk_we) begin
        walk_r <= i_walk_wdata;
      end else if (decide) begin
        walk_r <= walk_nxt;
      end

      if (accept) begin
        seq_r      <= seq_r + 1'b1;
        tail_ctx_r <= new_ctx;
        if (cause == DROP_NONE) begin
          previous_valid_r <= 1'b1;
          previous_ts_r    <= head.timestamp;
          previous_len_r   <= entry_used.length;
        end
      end else if (reject && (queue_count_r != '0)) begin
        if (tail_ctx_r.rejects == '0) begin
          tail_ctx_r.reject_timestamp <= head.timestamp;
          tail_ctx_r.reject_index     <= index;
        end
        if (tail_ctx_r.rejects != REJECT_MAX) begin
          tail_ctx_r.rejects <= tail_ctx_r.rejects + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Early-trigger flag of the new line
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event         <= '0;
      o_early_trigger <= 1'b0;
      o_trigger_lost  <= 1'b0;
    end else begin
      o_event <= '0;
      o_event.valid <= accept && (cause == DROP_NONE) && early;
      o_event.tag <= i_free_tag;
      o_event.cause <= DROP_NONE;
      o_event.flags.early_trigger <= 1'b1;
      o_early_trigger <= accept && (cause == DROP_NONE) && early;
      o_trigger_lost              <= (i_tx_trigger && i_cfg.enable && intake_full)
          || (reject && (queue_count_r == '0));
    end
  end

  // --------------------------------------------------------------------------
  // Firing queue
  // --------------------------------------------------------------------------
  line_req_t                   queue_r    [QUEUE_DEPTH];
  logic      [QUEUE_PTR_W-1:0] queue_wr_r;
  logic      [QUEUE_PTR_W-1:0] queue_rd_r;
  logic                        queue_pop;

  assign o_req_valid = (queue_count_r != '0);
  assign o_req       = queue_r[queue_rd_r];
  assign queue_pop   = o_req_valid && i_req_ready;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      queue_r[queue_wr_r] <= '{
          tag: i_free_tag,
          index: index,
          banks: banks,
          timestamp: head.timestamp,
          adc_gaps: head.gaps,
          token: (cause != DROP_NONE)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else begin
      if (accept) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (QUEUE_PTR_W + 1)'(accept) - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  assign o_walk_pos    = walk_r;
  assign o_queue_count = queue_count_r;
  assign o_options     = {HAS_WAVE_TX, HAS_TAP, HAS_COMPOUND};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_intake_room;
    @(posedge i_clk) disable iff (!i_rst_n) (i_tx_trigger && i_cfg.enable) |-> !intake_full;
  endproperty
  a_intake_room :
  assert property (p_intake_room)
  else $error("mbf_seq: trigger lost, intake full");

  property p_busy_has_tail;
    @(posedge i_clk) disable iff (!i_rst_n) reject |-> (queue_count_r != '0);
  endproperty
  a_busy_has_tail :
  assert property (p_busy_has_tail)
  else $error("mbf_seq: BUSY with no queued line to hold the run");

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_req_valid && !i_req_ready) |=> (o_req_valid && $stable(
        o_req
    ));
  endproperty
  a_req_stable :
  assert property (p_req_stable)
  else $error("mbf_seq: firing queue head changed while waiting");

  property p_queue_bound;
    @(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);
  endproperty
  a_queue_bound :
  assert property (p_queue_bound)
  else $error("mbf_seq: firing queue overflow");

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_free_valid;
  endproperty
  a_alloc_free :
  assert property (p_alloc_free)
  else $error("mbf_seq: allocation without a free tag");

  property p_apply_pending;
    @(posedge i_clk) disable iff (!i_rst_n) (o_swap_apply & ~i_swap_pending) == '0;
  endproperty
  a_apply_pending :
  assert property (p_apply_pending)
  else $error("mbf_seq: swap applied with none pending");

  // Cover points
  c_seq_line_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && cause == DROP_NONE);
  c_seq_sequence_token :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && cause == DROP_SEQUENCE);
  c_seq_config_token :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && cause == DROP_CONFIG);
  c_seq_walk_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decide && restart);
  c_seq_busy_run_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      reject && queue_count_r != '0 && tail_ctx_r.rejects == '0);
  c_seq_early_trigger :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_early_trigger);
`endif

endmodule
