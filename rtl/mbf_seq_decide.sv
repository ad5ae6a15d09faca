// ============================================================================
// mbf_seq_decide.sv : decision, BUSY runs and line contexts
// ============================================================================

module mbf_seq_decide
  import mbf_pkg::*;
  import mbf_seq_pkg::*;
#(
    parameter bit HAS_COMPOUND = 1'b1,
    parameter bit HAS_TAP      = 1'b1,
    parameter bit HAS_WAVE_TX  = 1'b1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_enable,
    // Oldest trigger of the intake
    input  logic                              i_intake_valid,
    input  trigger_t                          i_head,
    input  overflow_t                         i_head_overflow,
    input  logic                              i_overflow_lost,
    // Walk entry and entry 0
    input  line_index_t                       i_walk_pos,
    input  line_index_t                       i_walk_next,
    input  logic        [          1:0][63:0] i_word,
    input  logic                              i_word_ready,
    input  logic        [          1:0][63:0] i_seq_entry0,
    input  logic                              i_seq_yield,
    output logic                              o_decide,
    output logic                              o_restart,
    // Banks
    input  bank_set_t                         i_bank_active,
    input  bank_set_t                         i_swap_pending,
    input  bank_set_t                         i_swap_frame,
    output bank_set_t                         o_swap_apply,
    // Firing queue and tags
    input  logic        [QUEUE_PTR_W:0]       i_queue_count,
    input  logic                              i_free_valid,
    input  line_tag_t                         i_free_tag,
    output logic                              o_alloc,
    output line_ctx_t                         o_alloc_ctx,
    output line_req_t                         o_queue_entry,
    output run_t                              o_own_run,
    // Line events and status
    output line_event_t                       o_event,
    output logic                              o_early_trigger,
    output logic                              o_trigger_lost
);

  localparam logic [TIME_W-1:0] SWITCH_CYCLES = 16;
  localparam logic [TIME_W-1:0] INTERVAL_MIN = 144;
  localparam logic [DEPTH_STEP_W-1:0] DEPTH_STEP_MIN = 14'h2000;
  localparam int COMP_SAMPLES_LOG2 = 12;
  localparam logic [REJECT_COUNT_W-1:0] REJECT_MAX = '1;
  localparam int RUN_SUM_W = REJECT_COUNT_W + 1;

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
  // Compounding group places
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_place_t place_of(line_entry_t entry);
    /* verilator lint_on UNUSEDSIGNAL */
    group_place_t place;
    place.valid = HAS_COMPOUND && (entry.out_mode == OUT_BEAM)
        && (entry.comp_members_minus_one != '0);
    place.members_minus_one = entry.comp_members_minus_one;
    place.member = entry.comp_member;
    place.length = entry.length;
    place.decim_minus_one = entry.decim_minus_one;
    return place;
  endfunction

  // The place follows member m of its group once s places after m were taken
  function automatic logic place_follows(group_place_t place, group_place_t previous,
                                         logic [COMP_COUNT_W-1:0] skip);
    place_follows = place.valid && previous.valid
        && (place.members_minus_one == previous.members_minus_one)
        && (place.length == previous.length)
        && (place.decim_minus_one == previous.decim_minus_one)
        && ((COMP_COUNT_W + 2)'(place.member) == (COMP_COUNT_W + 2)'(previous.member)
            + (COMP_COUNT_W + 2)'(skip) + 1'b1);
  endfunction

  // Member m closes its group once s places after it were taken
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic place_closes(group_place_t place, logic [COMP_COUNT_W-1:0] skip);
    /* verilator lint_on UNUSEDSIGNAL */
    place_closes = (COMP_COUNT_W + 1)'(place.member) + (COMP_COUNT_W + 1)'(skip)
        == (COMP_COUNT_W + 1)'(place.members_minus_one);
  endfunction

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  trigger_t                          head;
  overflow_t                         head_overflow;
  logic                              decide;
  logic                              restart;
  logic                              queue_room;
  logic                              accept;
  logic                              reject;
  logic                              boundary_line;
  logic                              boundary_frame;
  bank_set_t                         apply;
  bank_set_t                         banks;
  logic                              line_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  line_entry_t                       entry_active;
  /* verilator lint_on UNUSEDSIGNAL */
  line_entry_t                       entry_walk;
  line_entry_t                       entry_zero;
  line_entry_t                       entry_used;
  logic                              mismatch;
  logic                              aliased;
  line_index_t                       index;
  drop_cause_e                       cause;
  logic                              early;
  logic         [        TIME_W-1:0] since_previous;
  logic         [        TIME_W-1:0] interval_nxt;
  seq_num_t                          seq_r;
  timestamp_t                        previous_ts_r;
  logic         [        TIME_W-1:0] previous_interval_r;
  logic                              previous_valid_r;
  line_ctx_t                         new_ctx;
  line_ctx_t                         tail_ctx_r;
  line_ctx_t                         tail_run_ctx;
  logic                              tail_skip_open_r;
  group_place_t                      used_place;
  logic                              tail_open;
  logic                              carry;
  logic                              skip_next;
  logic                              run_push;
  logic                              alloc;
  logic         [     RUN_SUM_W-1:0] step_count;
  run_t                              step_first;
  logic                              to_own;
  logic                              to_item;
  logic                              to_tail;
  run_t                              own_r;
  run_t                              own_nxt;
  logic                              own_lost;
  logic         [     RUN_SUM_W-1:0] own_sum;
  line_tag_t                         tail_tag_r;
  logic                              tail_item_r;
  logic         [REJECT_COUNT_W-1:0] item_count_r;
  logic         [     RUN_SUM_W-1:0] item_sum;
  logic         [REJECT_COUNT_W-1:0] item_added;
  logic                              item_lost;
  logic         [     RUN_SUM_W-1:0] tail_sum;
  logic                              tail_lost;
  logic         [     RUN_SUM_W-1:0] carry_sum;
  logic                              carry_lost;
  line_ctx_t                         run_ctx;
  line_req_t                         run_req;

  // A run held by the sequencer is queued as soon as a tag is free, ahead of
  // the next decision, so that it stays in firing order.
  assign head = i_head;
  assign head_overflow = i_head_overflow;

  assign run_push = (own_r.count != '0) && queue_room;
  assign decide = i_intake_valid && i_word_ready && !run_push && !i_seq_yield;

  // Swaps are decided on the entry of the bank that is active now
  assign entry_active = entry_of(i_word[i_bank_active[TABLE_LINE]]);
  assign boundary_line  = (entry_active.comp_members_minus_one == '0)
      || (entry_active.comp_member == '0);
  assign boundary_frame = (i_walk_pos == '0);

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      apply[t] = i_swap_pending[t]
          && ((i_swap_frame[t] ? boundary_frame : boundary_line) || !i_enable);
    end
  end

  assign banks = i_bank_active ^ apply;
  assign line_bank = banks[TABLE_LINE];
  assign entry_walk = entry_of(i_word[line_bank]);
  assign entry_zero = entry_of(i_seq_entry0[line_bank]);

  assign restart  = (i_walk_pos != '0) && (head.desc == entry_zero.tx_desc)
      && (entry_walk.tx_desc != entry_zero.tx_desc);
  assign mismatch = (head.desc != entry_walk.tx_desc);
  assign aliased = (i_walk_pos != '0) && (entry_walk.tx_desc == entry_zero.tx_desc);

  assign index = restart ? '0 : i_walk_pos;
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

  // Firing-interval rule against the previous accepted line
  assign since_previous = head.timestamp - previous_ts_r;
  assign early = previous_valid_r && (since_previous < previous_interval_r);

  // Setup time bounds the interval of short lines
  assign interval_nxt = (TIME_W'(entry_used.length) + SWITCH_CYCLES > INTERVAL_MIN)
                        ? TIME_W'(entry_used.length) + SWITCH_CYCLES : INTERVAL_MIN;

  assign queue_room = i_free_valid && (i_queue_count != (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));
  assign accept = decide && queue_room;
  assign reject = decide && !queue_room;

  // A line that continues the group of the newest line takes over its BUSY
  // run, because the newest line will be absorbed without a descriptor.
  assign used_place = place_of(entry_used);
  assign tail_open = tail_ctx_r.place.valid && !place_closes(
      tail_ctx_r.place, tail_ctx_r.group_skip
  );
  assign carry = tail_open && place_follows(used_place, tail_ctx_r.place, tail_ctx_r.group_skip);
  assign skip_next = tail_open && tail_skip_open_r && place_follows(
      used_place, tail_ctx_r.place, tail_ctx_r.group_skip
  );

  // --------------------------------------------------------------------------
  // BUSY runs
  // --------------------------------------------------------------------------
  // A reject counts the rejected trigger, then the undecided triggers
  // recorded behind it. After an accepted trigger they start the new
  // line's run instead.
  assign step_count = (RUN_SUM_W)'(1) + (RUN_SUM_W)'(head_overflow.count);
  assign step_first = '{count: '0, timestamp: head.timestamp, index: index, gaps: head.gaps};

  // The sequencer keeps the run while the queue is empty or its run waits
  assign to_own = reject && ((own_r.count != '0) || (i_queue_count == '0));
  assign to_item = reject && !to_own && tail_item_r;
  assign to_tail = reject && !to_own && !tail_item_r;

  assign own_sum = (RUN_SUM_W)'(own_r.count) + step_count;
  assign own_lost = to_own && own_sum[REJECT_COUNT_W];

  always_comb begin
    own_nxt = own_r;
    if (to_own) begin
      if (own_r.count == '0) begin
        own_nxt = step_first;
      end
      own_nxt.count = own_lost ? REJECT_MAX : own_sum[REJECT_COUNT_W-1:0];
    end
  end

  assign item_sum = (RUN_SUM_W)'(item_count_r) + step_count;
  assign item_lost = to_item && item_sum[REJECT_COUNT_W];
  assign item_added = item_lost ? REJECT_MAX - item_count_r : step_count[REJECT_COUNT_W-1:0];

  assign tail_sum = (RUN_SUM_W)'(tail_ctx_r.rejects) + step_count;
  assign tail_lost = to_tail && tail_sum[REJECT_COUNT_W];

  assign carry_sum  = (RUN_SUM_W)'(carry ? tail_ctx_r.rejects : '0)
      + (RUN_SUM_W)'(head_overflow.count);
  assign carry_lost = accept && carry_sum[REJECT_COUNT_W];

  // --------------------------------------------------------------------------
  // New line or token, and the run item
  // --------------------------------------------------------------------------
  always_comb begin
    new_ctx           = '0;
    new_ctx.seq       = seq_r;
    new_ctx.index     = index;
    new_ctx.tx_desc   = head.desc;
    new_ctx.timestamp = head.timestamp;
    new_ctx.banks     = banks;
    new_ctx.cause     = cause;
    new_ctx.adc_gaps  = head.gaps;
    new_ctx.place     = used_place;
    new_ctx.rejects   = carry_lost ? REJECT_MAX : carry_sum[REJECT_COUNT_W-1:0];
    if (carry && (tail_ctx_r.rejects != '0)) begin
      new_ctx.reject_timestamp = tail_ctx_r.reject_timestamp;
      new_ctx.reject_index     = tail_ctx_r.reject_index;
    end else if (head_overflow.count != '0) begin
      new_ctx.reject_timestamp = head_overflow.timestamp;
      new_ctx.reject_index     = i_walk_next;
    end
  end

  always_comb begin
    run_ctx           = '0;
    run_ctx.seq       = seq_r;
    run_ctx.index     = own_r.index;
    run_ctx.timestamp = own_r.timestamp;
    run_ctx.banks     = i_bank_active;
    run_ctx.cause     = DROP_BUSY;
    run_ctx.adc_gaps  = own_r.gaps;
  end

  assign run_req = '{
          tag: i_free_tag,
          index: own_r.index,
          banks: i_bank_active,
          timestamp: own_r.timestamp,
          adc_gaps: own_r.gaps,
          token: 1'b1
      };

  // The newest context with this cycle's rejects. The context store copies
  // it in the same cycle, so a reject right before an allocation still
  // reaches the context it belongs to.
  always_comb begin
    tail_run_ctx = tail_ctx_r;
    if (to_tail) begin
      if (tail_ctx_r.rejects == '0) begin
        tail_run_ctx.reject_timestamp = step_first.timestamp;
        tail_run_ctx.reject_index     = step_first.index;
      end
      tail_run_ctx.rejects = tail_lost ? REJECT_MAX : tail_sum[REJECT_COUNT_W-1:0];

      // Group places taken by the run, in order from the newest line
      if (skip_next) begin
        tail_run_ctx.group_skip = tail_ctx_r.group_skip + 1'b1;
      end
    end
  end

  assign alloc = accept || run_push;
  assign o_alloc = alloc;
  assign o_alloc_ctx = run_push ? run_ctx : (accept ? new_ctx : tail_run_ctx);
  assign o_swap_apply = decide ? apply : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r               <= '0;
      previous_valid_r    <= 1'b0;
      previous_ts_r       <= '0;
      previous_interval_r <= '0;
      tail_ctx_r          <= '0;
      tail_skip_open_r    <= 1'b0;
      tail_tag_r          <= '0;
      tail_item_r         <= 1'b0;
      item_count_r        <= '0;
      own_r               <= '0;
    end else begin
      own_r <= own_nxt;

      if (run_push) begin
        seq_r            <= seq_r + 1'b1;
        tail_ctx_r       <= run_ctx;
        tail_skip_open_r <= 1'b0;
        tail_tag_r       <= i_free_tag;
        tail_item_r      <= 1'b1;
        item_count_r     <= own_r.count;
        own_r            <= '0;
      end else if (accept) begin
        seq_r            <= seq_r + 1'b1;
        tail_ctx_r       <= new_ctx;
        tail_skip_open_r <= (head_overflow.count == '0);
        tail_tag_r       <= i_free_tag;
        tail_item_r      <= 1'b0;
        if (cause == DROP_NONE) begin
          previous_valid_r    <= 1'b1;
          previous_ts_r       <= head.timestamp;
          previous_interval_r <= interval_nxt;
        end
      end else if (to_item) begin
        item_count_r <= item_count_r + item_added;
      end else if (to_tail) begin
        tail_ctx_r <= tail_run_ctx;

        // An undecided trigger takes no place and ends the count
        tail_skip_open_r <= skip_next && (head_overflow.count == '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Line events: early flag of a new line, count of a run item
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event         <= '0;
      o_early_trigger <= 1'b0;
      o_trigger_lost  <= 1'b0;
    end else begin
      o_event <= '0;
      if (run_push) begin
        o_event.valid           <= 1'b1;
        o_event.tag             <= i_free_tag;
        o_event.overrange_count <= own_r.count;
      end else if (to_item) begin
        o_event.valid           <= (item_added != '0);
        o_event.tag             <= tail_tag_r;
        o_event.overrange_count <= item_added;
      end else begin
        o_event.valid               <= accept && (cause == DROP_NONE) && early;
        o_event.tag                 <= i_free_tag;
        o_event.flags.early_trigger <= 1'b1;
      end
      o_early_trigger <= accept && (cause == DROP_NONE) && early;
      o_trigger_lost  <= i_overflow_lost || own_lost || item_lost || tail_lost || carry_lost;
    end
  end

  // --------------------------------------------------------------------------
  // Firing queue entry
  // --------------------------------------------------------------------------
  assign o_queue_entry = run_push ? run_req : line_req_t'{
          tag: i_free_tag,
          index: index,
          banks: banks,
          timestamp: head.timestamp,
          adc_gaps: head.gaps,
          token: (cause != DROP_NONE)
      };

  assign o_decide = decide;
  assign o_restart = restart;
  assign o_own_run = own_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_trigger_recorded;
    @(posedge i_clk) disable iff (!i_rst_n) !o_trigger_lost;
  endproperty
  a_trigger_recorded :
  assert property (p_trigger_recorded)
  else $error("mbf_seq_decide: trigger lost, its BUSY run is full");

  // A run held by the sequencer means that the queue is empty and no tag is
  // free, or that the run is being queued
  property p_own_run_waits;
    @(posedge i_clk) disable iff (!i_rst_n)
    (own_r.count != '0) |-> ((i_queue_count == '0) && (!i_free_valid || run_push));
  endproperty
  a_own_run_waits :
  assert property (p_own_run_waits)
  else $error("mbf_seq_decide: own BUSY run held while it could be queued");

  property p_run_push_alone;
    @(posedge i_clk) disable iff (!i_rst_n) run_push |-> !decide;
  endproperty
  a_run_push_alone :
  assert property (p_run_push_alone)
  else $error("mbf_seq_decide: run item queued in a decision cycle");

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_free_valid;
  endproperty
  a_alloc_free :
  assert property (p_alloc_free)
  else $error("mbf_seq_decide: allocation without a free tag");

  property p_apply_pending;
    @(posedge i_clk) disable iff (!i_rst_n) (o_swap_apply & ~i_swap_pending) == '0;
  endproperty
  a_apply_pending :
  assert property (p_apply_pending)
  else $error("mbf_seq_decide: swap applied with none pending");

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
      reject && i_queue_count != '0 && tail_ctx_r.rejects == '0);
  c_seq_early_trigger :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_early_trigger);
  c_seq_run_item :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_push);
`endif

endmodule
