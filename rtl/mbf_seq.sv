// ============================================================================
// mbf_seq.sv : scan sequencer, trigger intake and firing queue
// ============================================================================

module mbf_seq
  import mbf_pkg::*;
#(
    parameter bit HAS_COMPOUND = 1'b1,
    parameter bit HAS_TAP      = 1'b1,
    parameter bit HAS_WAVE_TX  = 1'b1,
    // Covers the decisions lost to one line setup at a trigger per cycle
    parameter int INTAKE_DEPTH = 20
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
    input  logic                                i_adc_valid,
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
    // Line-table word 0 of both banks, data two cycles after the grant
    output logic                                o_seq_lt_req,
    output line_index_t                         o_seq_lt_index,
    input  logic                                i_seq_lt_gnt,
    input  logic                                i_seq_yield,
    input  logic        [            1:0][63:0] i_seq_lt_rdata,
    input  logic                                i_seq_lt_written,
    input  line_index_t                         i_seq_lt_written_index,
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
    output logic        [            2:0]       o_options,
    output logic                                o_trigger_waiting
);

  localparam int INTAKE_PTR_W = $clog2(INTAKE_DEPTH);
  localparam logic [INTAKE_PTR_W-1:0] INTAKE_LAST = INTAKE_PTR_W'(INTAKE_DEPTH - 1);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam logic [TIME_W-1:0] SWITCH_CYCLES = 16;
  localparam logic [TIME_W-1:0] INTERVAL_MIN = 144;
  localparam logic [DEPTH_STEP_W-1:0] DEPTH_STEP_MIN = 14'h2000;
  localparam int COMP_SAMPLES_LOG2 = 12;
  localparam logic [REJECT_COUNT_W-1:0] REJECT_MAX = '1;
  localparam int RUN_SUM_W = REJECT_COUNT_W + 1;

  typedef struct packed {
    tx_desc_t               desc;
    timestamp_t             timestamp;
    logic [GAP_COUNT_W-1:0] gaps;
  } trigger_t;

  // Undecided triggers recorded behind an intake entry
  typedef struct packed {
    logic [REJECT_COUNT_W-1:0] count;
    timestamp_t                timestamp;
  } overflow_t;

  // BUSY run: count and first trigger
  typedef struct packed {
    logic [REJECT_COUNT_W-1:0] count;
    timestamp_t                timestamp;
    line_index_t               index;
    logic [GAP_COUNT_W-1:0]    gaps;
  } run_t;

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
  // Trigger intake
  // --------------------------------------------------------------------------
  trigger_t                       intake_r        [INTAKE_DEPTH];
  overflow_t                      overflow_r      [INTAKE_DEPTH];
  logic      [  INTAKE_PTR_W-1:0] intake_wr_r;
  logic      [  INTAKE_PTR_W-1:0] intake_rd_r;
  logic      [  INTAKE_PTR_W-1:0] intake_newest;
  logic      [    INTAKE_PTR_W:0] intake_count_r;
  logic                           intake_push;
  logic                           intake_full;
  logic                           intake_valid;
  logic                           overflow;
  logic                           overflow_lost;
  logic      [REJECT_COUNT_W-1:0] newest_overflow;
  trigger_t                       head;
  overflow_t                      head_overflow;
  trigger_t                       head_r;
  overflow_t                      head_overflow_r;
  trigger_t                       second;
  overflow_t                      second_overflow;
  logic      [    INTAKE_PTR_W:0] intake_left;
  logic                           decide;

  // Gap count of a trigger. In the first low cycle of a gap the counter still
  // shows the count before the gap, and from the second on it includes the
  // gap, so a trigger in a gap takes the count of the last valid cycle. The
  // register resets to one below the counter's reset value, because the low
  // cycles before the first valid sample after reset are not counted as a gap.
  logic      [   GAP_COUNT_W-1:0] gaps_before_r;
  logic      [   GAP_COUNT_W-1:0] trigger_gaps;
  trigger_t                       trigger_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gaps_before_r <= '1;
    end else if (i_adc_valid) begin
      gaps_before_r <= i_gap_count;
    end
  end

  assign trigger_gaps = i_adc_valid ? i_gap_count : gaps_before_r;
  assign trigger_in = '{desc: i_tx_desc, timestamp: i_sample_count, gaps: trigger_gaps};

  assign intake_full = (intake_count_r == (INTAKE_PTR_W + 1)'(INTAKE_DEPTH));
  assign intake_valid = (intake_count_r != '0);
  assign intake_push = i_tx_trigger && i_cfg.enable && !intake_full;
  assign intake_newest = (intake_wr_r == '0) ? INTAKE_LAST : intake_wr_r - 1'b1;

  // Entries selected by constant index, because the pointers never reach the
  // unused codes of their width
  always_comb begin
    second          = intake_r[0];
    second_overflow = overflow_r[0];
    newest_overflow = overflow_r[0].count;
    for (int e = 0; e < INTAKE_DEPTH; e++) begin
      if (intake_rd_r == ((e == 0) ? INTAKE_LAST : INTAKE_PTR_W'(e - 1))) begin
        second          = intake_r[e];
        second_overflow = overflow_r[e];
      end
      if ((e != 0) && (intake_newest == INTAKE_PTR_W'(e))) begin
        newest_overflow = overflow_r[e].count;
      end
    end
  end

  // The decision reads the head from a register of its own, loaded with the
  // entry behind it or with the trigger that finds the intake empty, so the
  // entry multiplexer stays off the decision path. The run recorded behind
  // the head or the entry after it never grows, because the intake holds at
  // least three entries when it is full.
  assign intake_left = intake_count_r - (INTAKE_PTR_W + 1)'(decide);

  always_ff @(posedge i_clk) begin
    if (intake_push && (intake_left == '0)) begin
      head_r                <= trigger_in;
      head_overflow_r.count <= '0;
    end else if (decide) begin
      head_r          <= second;
      head_overflow_r <= second_overflow;
    end
  end

  assign head          = head_r;
  assign head_overflow = head_overflow_r;

  // A trigger that finds the intake full waits behind the newest entry
  assign overflow      = i_tx_trigger && i_cfg.enable && intake_full;
  assign overflow_lost = overflow && (newest_overflow == REJECT_MAX);

  always_ff @(posedge i_clk) begin
    if (intake_push) begin
      intake_r[intake_wr_r] <= trigger_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (intake_push) begin
      overflow_r[intake_wr_r].count <= '0;
    end
    if (overflow && !overflow_lost) begin
      overflow_r[intake_newest].count <= newest_overflow + 1'b1;
      if (newest_overflow == '0) begin
        overflow_r[intake_newest].timestamp <= i_sample_count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_wr_r    <= '0;
      intake_rd_r    <= '0;
      intake_count_r <= '0;
    end else begin
      if (intake_push) begin
        intake_wr_r <= (intake_wr_r == INTAKE_LAST) ? '0 : intake_wr_r + 1'b1;
      end
      if (decide) begin
        intake_rd_r <= (intake_rd_r == INTAKE_LAST) ? '0 : intake_rd_r + 1'b1;
      end
      intake_count_r <= intake_count_r + (INTAKE_PTR_W + 1)'(intake_push)
          - (INTAKE_PTR_W + 1)'(decide);
    end
  end

  // --------------------------------------------------------------------------
  // Word 0 of the walk entry
  // --------------------------------------------------------------------------
  function automatic line_index_t following(line_index_t position,
                                            logic [LINE_INDEX_W:0] frame_length);
    if ((LINE_INDEX_W + 1)'(position) + 1'b1 >= frame_length) begin
      following = '0;
    end else begin
      following = position + 1'b1;
    end
  endfunction

  localparam int STREAM_WORDS = 2;

  line_index_t                                walk_r;
  line_index_t                                walk_nxt;
  line_index_t                                walk_ahead;
  line_index_t                                restart_position;
  line_index_t                                restart_second;
  logic                                       restart;
  logic        [STREAM_WORDS-1:0]             buffer_valid_r;
  line_index_t [STREAM_WORDS-1:0]             buffer_index_r;
  logic        [STREAM_WORDS-1:0][ 1:0][63:0] buffer_word_r;
  logic        [STREAM_WORDS-1:0]             flight_valid_r;
  line_index_t [STREAM_WORDS-1:0]             flight_index_r;
  line_index_t                                fetch_r;
  logic        [STREAM_WORDS-1:0]             restart_valid_r;
  line_index_t [STREAM_WORDS-1:0]             restart_index_r;
  logic        [STREAM_WORDS-1:0][ 1:0][63:0] restart_word_r;
  logic                                       arrival;
  logic                                       written_hit;
  logic                                       head_valid;
  line_index_t                                head_index;
  logic        [             2:0]             owned;
  logic                                       stream_flush;
  logic                                       frame_changed;
  logic        [  LINE_INDEX_W:0]             frame_length_r;
  logic                                       fetch;
  line_index_t                                fetch_index;
  logic        [             1:0][63:0]       walk_word;
  logic                                       word_ready;
  line_index_t [STREAM_WORDS-1:0]             restart_target;
  logic        [STREAM_WORDS-1:0]             restart_kept;
  logic        [STREAM_WORDS-1:0]             restart_ready;
  logic        [STREAM_WORDS-1:0][ 1:0][63:0] restart_word;
  logic                                       restart_first_ready;
  logic                                       restart_second_ready;

  // The word of the walk entry arrives two cycles after its read, so the
  // sequencer keeps a stream of the next two entries of the walk, read or
  // in flight, and reads the entry after them as it decides. Read addresses
  // never depend on read data. A restart needs the words of next(0) and
  // next(next(0)), which are kept from the last decisions made there until a
  // write to word 0 of their entry is reported.
  assign walk_ahead       = following(walk_r, i_cfg.frame_length);
  assign restart_position = following('0, i_cfg.frame_length);
  assign restart_second   = following(restart_position, i_cfg.frame_length);
  assign restart_target   = {restart_second, restart_position};

  // Stream head
  assign arrival          = flight_valid_r[STREAM_WORDS-1];

  always_comb begin
    written_hit = 1'b0;
    for (int w = 0; w < STREAM_WORDS; w++) begin
      if (buffer_valid_r[w] && (buffer_index_r[w] == i_seq_lt_written_index)) begin
        written_hit = i_seq_lt_written;
      end
    end
  end

  assign head_valid = buffer_valid_r[0] || arrival;
  assign head_index = buffer_valid_r[0] ? buffer_index_r[0] : flight_index_r[STREAM_WORDS-1];
  assign walk_word = buffer_valid_r[0] ? buffer_word_r[0] : i_seq_lt_rdata;

  // A held word older than a write to its entry, a new frame length or a
  // head that is not the walk entry empties the stream, which then reads
  // again from the walk position.
  assign frame_changed = (i_cfg.frame_length != frame_length_r);
  assign stream_flush = written_hit || frame_changed || (head_valid && (head_index != walk_r));
  assign word_ready = head_valid && !stream_flush;

  always_comb begin
    owned = '0;
    for (int w = 0; w < STREAM_WORDS; w++) begin
      owned = owned + 3'(buffer_valid_r[w]) + 3'(flight_valid_r[w]);
    end
  end

  // Restart targets, also from a decision made there now
  for (genvar w = 0; w < STREAM_WORDS; w++) begin : g_restart
    assign restart_kept[w] = restart_valid_r[w]
        && (restart_index_r[w] == restart_target[w])
        && !(i_seq_lt_written && (i_seq_lt_written_index == restart_target[w]));
    assign restart_ready[w] = (walk_r == restart_target[w]) || restart_kept[w];
    assign restart_word[w] = (walk_r == restart_target[w]) ? walk_word : restart_word_r[w];
  end

  assign restart_first_ready = restart_ready[0];
  assign restart_second_ready = restart_ready[0] && restart_ready[1];

  // Read ahead
  assign fetch = decide || (!i_seq_yield && (stream_flush || (owned < 3'(STREAM_WORDS))));
  assign fetch_index = stream_flush ? walk_r : fetch_r;
  assign o_seq_lt_req = fetch;
  assign o_seq_lt_index = fetch_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_valid_r  <= '0;
      buffer_index_r  <= '0;
      flight_valid_r  <= '0;
      flight_index_r  <= '0;
      fetch_r         <= '0;
      restart_valid_r <= '0;
      restart_index_r <= '0;
    end else if (i_walk_we) begin
      buffer_valid_r  <= '0;
      flight_valid_r  <= '0;
      fetch_r         <= i_walk_wdata;
      restart_valid_r <= '0;
    end else begin
      // In flight
      flight_valid_r[0] <= fetch && i_seq_lt_gnt && !(decide && restart);
      flight_index_r[0] <= fetch_index;
      flight_valid_r[1] <= flight_valid_r[0] && !stream_flush && !(decide && restart);
      flight_index_r[1] <= flight_index_r[0];
      if (fetch && i_seq_lt_gnt) begin
        fetch_r <= following(fetch_index, i_cfg.frame_length);
      end else begin
        fetch_r <= fetch_index;
      end

      // Held words, oldest first
      if (stream_flush) begin
        buffer_valid_r <= '0;
      end else if (decide && restart) begin
        buffer_valid_r[0] <= restart_first_ready;
        buffer_index_r[0] <= restart_position;
        buffer_valid_r[1] <= restart_second_ready;
        buffer_index_r[1] <= restart_second;
        if (!restart_first_ready) begin
          fetch_r <= restart_position;
        end else if (!restart_second_ready) begin
          fetch_r <= restart_second;
        end else begin
          fetch_r <= following(restart_second, i_cfg.frame_length);
        end
      end else if (buffer_valid_r[0]) begin
        if (decide) begin
          buffer_valid_r[0] <= buffer_valid_r[1] || arrival;
          buffer_index_r[0] <= buffer_valid_r[1] ? buffer_index_r[1] : flight_index_r[1];
          buffer_valid_r[1] <= buffer_valid_r[1] && arrival;
          buffer_index_r[1] <= flight_index_r[1];
        end else if (arrival) begin
          buffer_valid_r[1] <= 1'b1;
          buffer_index_r[1] <= flight_index_r[1];
        end
      end else begin
        buffer_valid_r[0] <= arrival && !decide;
        buffer_index_r[0] <= flight_index_r[1];
      end

      // Restart targets
      for (int w = 0; w < STREAM_WORDS; w++) begin
        if (decide && (walk_r == restart_target[w])) begin
          restart_valid_r[w] <= 1'b1;
          restart_index_r[w] <= walk_r;
        end else if (i_seq_lt_written && (i_seq_lt_written_index == restart_index_r[w])) begin
          restart_valid_r[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_length_r <= '0;
    end else begin
      frame_length_r <= i_cfg.frame_length;
    end
  end

  // Word storage needs no reset, the valid bits guard it
  always_ff @(posedge i_clk) begin
    if (!stream_flush) begin
      if (decide && restart) begin
        buffer_word_r[0] <= restart_word[0];
        buffer_word_r[1] <= restart_word[1];
      end else if (buffer_valid_r[0]) begin
        if (decide) begin
          buffer_word_r[0] <= buffer_valid_r[1] ? buffer_word_r[1] : i_seq_lt_rdata;
        end
        if (arrival) begin
          buffer_word_r[1] <= i_seq_lt_rdata;
        end
      end else begin
        buffer_word_r[0] <= i_seq_lt_rdata;
      end
    end
    for (int w = 0; w < STREAM_WORDS; w++) begin
      if (decide && (walk_r == restart_target[w])) begin
        restart_word_r[w] <= walk_word;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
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
  logic         [     QUEUE_PTR_W:0] queue_count_r;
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
  assign run_push = (own_r.count != '0) && queue_room;
  assign decide = intake_valid && word_ready && !run_push && !i_seq_yield;

  // Swaps are decided on the entry of the bank that is active now
  assign entry_active = entry_of(walk_word[i_bank_active[TABLE_LINE]]);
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
  assign entry_walk = entry_of(walk_word[line_bank]);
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

  assign walk_nxt = restart ? restart_position : walk_ahead;

  // Firing-interval rule against the previous accepted line
  assign since_previous = head.timestamp - previous_ts_r;
  assign early = previous_valid_r && (since_previous < previous_interval_r);

  // Setup time bounds the interval of short lines
  assign interval_nxt = (TIME_W'(entry_used.length) + SWITCH_CYCLES > INTERVAL_MIN)
                        ? TIME_W'(entry_used.length) + SWITCH_CYCLES : INTERVAL_MIN;

  assign queue_room = i_free_valid && (queue_count_r != (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));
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
  assign to_own = reject && ((own_r.count != '0) || (queue_count_r == '0));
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
      new_ctx.reject_index     = walk_nxt;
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
      walk_r              <= '0;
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
      if (i_walk_we) begin
        walk_r <= i_walk_wdata;
      end else if (decide) begin
        walk_r <= walk_nxt;
      end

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
      o_trigger_lost  <= overflow_lost || own_lost || item_lost || tail_lost || carry_lost;
    end
  end

  // --------------------------------------------------------------------------
  // Firing queue
  // --------------------------------------------------------------------------
  line_req_t                   queue_r      [QUEUE_DEPTH];
  logic      [QUEUE_PTR_W-1:0] queue_wr_r;
  logic      [QUEUE_PTR_W-1:0] queue_rd_r;
  logic                        queue_pop;
  line_req_t                   queue_in;
  line_req_t                   queue_second;
  logic      [  QUEUE_PTR_W:0] queue_left;
  line_req_t                   req_r;
  logic                        req_valid_r;

  assign queue_pop = req_valid_r && i_req_ready;
  assign queue_left = queue_count_r - (QUEUE_PTR_W + 1)'(queue_pop);
  assign queue_second = queue_r[queue_rd_r+1'b1];

  assign queue_in = run_push ? run_req : line_req_t'{
          tag: i_free_tag,
          index: index,
          banks: banks,
          timestamp: head.timestamp,
          adc_gaps: head.gaps,
          token: (cause != DROP_NONE)
      };

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      queue_r[queue_wr_r] <= queue_in;
    end
  end

  // Queue head to the delay engine from a register of its own, loaded like
  // the intake head
  always_ff @(posedge i_clk) begin
    if (alloc && (queue_left == '0)) begin
      req_r <= queue_in;
    end else if (queue_pop) begin
      req_r <= queue_second;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
      req_valid_r   <= 1'b0;
    end else begin
      if (alloc) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      queue_count_r <= queue_left + (QUEUE_PTR_W + 1)'(alloc);
      req_valid_r   <= alloc || (queue_left != '0);
    end
  end

  assign o_req_valid       = req_valid_r;
  assign o_req             = req_r;

  assign o_walk_pos        = walk_r;
  assign o_queue_count     = queue_count_r;
  assign o_options         = {HAS_WAVE_TX, HAS_TAP, HAS_COMPOUND};
  assign o_trigger_waiting = intake_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_trigger_recorded;
    @(posedge i_clk) disable iff (!i_rst_n) !o_trigger_lost;
  endproperty
  a_trigger_recorded :
  assert property (p_trigger_recorded)
  else $error("mbf_seq: trigger lost, its BUSY run is full");

  // A run held by the sequencer means that the queue is empty and no tag is
  // free, or that the run is being queued
  property p_own_run_waits;
    @(posedge i_clk) disable iff (!i_rst_n)
    (own_r.count != '0) |-> ((queue_count_r == '0) && (!i_free_valid || run_push));
  endproperty
  a_own_run_waits :
  assert property (p_own_run_waits)
  else $error("mbf_seq: own BUSY run held while it could be queued");

  property p_run_push_alone;
    @(posedge i_clk) disable iff (!i_rst_n) run_push |-> !decide;
  endproperty
  a_run_push_alone :
  assert property (p_run_push_alone)
  else $error("mbf_seq: run item queued in a decision cycle");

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

  initial begin
    if (INTAKE_DEPTH < 3) begin
      $error("mbf_seq: INTAKE_DEPTH %0d, the head register needs at least 3", INTAKE_DEPTH);
    end
  end

  property p_head_entry;
    @(posedge i_clk) disable iff (!i_rst_n)
    intake_valid |-> ((head_r == intake_r[intake_rd_r])
        && (head_overflow_r.count == overflow_r[intake_rd_r].count)
        && ((head_overflow_r.count == '0)
            || (head_overflow_r.timestamp == overflow_r[intake_rd_r].timestamp)));
  endproperty
  a_head_entry :
  assert property (p_head_entry)
  else $error("mbf_seq: head register differs from intake entry %0d", intake_rd_r);

  property p_req_entry;
    @(posedge i_clk) disable iff (!i_rst_n)
    (req_valid_r == (queue_count_r != '0))
        && (!req_valid_r || (req_r == queue_r[queue_rd_r]));
  endproperty
  a_req_entry :
  assert property (p_req_entry)
  else $error("mbf_seq: queue head register differs from entry %0d", queue_rd_r);

  // --------------------------------------------------------------------------
  // Trigger intake
  // --------------------------------------------------------------------------
  logic [INTAKE_PTR_W:0] intake_wrapped;
  logic [          31:0] arrival_r      [INTAKE_DEPTH];
  logic [          31:0] pushed_r;
  logic [          31:0] decided_r;

  // Arrival number of every entry, for the order check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r  <= '0;
      decided_r <= '0;
    end else begin
      if (intake_push) begin
        arrival_r[intake_wr_r] <= pushed_r;
        pushed_r               <= pushed_r + 1'b1;
      end
      if (decide) begin
        decided_r <= decided_r + 1'b1;
      end
    end
  end

  assign intake_wrapped = ((INTAKE_PTR_W + 1)'(intake_rd_r) + intake_count_r
                           >= (INTAKE_PTR_W + 1)'(INTAKE_DEPTH))
      ? (INTAKE_PTR_W + 1)'(intake_rd_r) + intake_count_r - (INTAKE_PTR_W + 1)'(INTAKE_DEPTH)
      : (INTAKE_PTR_W + 1)'(intake_rd_r) + intake_count_r;

  property p_intake_bound;
    @(posedge i_clk) disable iff (!i_rst_n) intake_count_r <= (INTAKE_PTR_W + 1)'(INTAKE_DEPTH);
  endproperty
  a_intake_bound :
  assert property (p_intake_bound)
  else $error("mbf_seq: intake holds %0d entries", intake_count_r);

  property p_intake_decide_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) decide |-> intake_valid;
  endproperty
  a_intake_decide_waiting :
  assert property (p_intake_decide_waiting)
  else $error("mbf_seq: decision with the intake empty");

  // The pointers never reach the unused codes, which the entry selection
  // relies on
  property p_intake_pointers;
    @(posedge i_clk) disable iff (!i_rst_n)
    (intake_wr_r <= INTAKE_LAST) && (intake_rd_r <= INTAKE_LAST)
        && (intake_wrapped == (INTAKE_PTR_W + 1)'(intake_wr_r));
  endproperty
  a_intake_pointers :
  assert property (p_intake_pointers)
  else
    $error(
        "mbf_seq: intake pointers %0d and %0d disagree with count %0d",
        intake_wr_r,
        intake_rd_r,
        intake_count_r
    );

  property p_intake_count;
    @(posedge i_clk) disable iff (!i_rst_n) (pushed_r - decided_r) == 32'(intake_count_r);
  endproperty
  a_intake_count :
  assert property (p_intake_count)
  else
    $error(
        "mbf_seq: intake count %0d against %0d taken and %0d decided",
        intake_count_r,
        pushed_r,
        decided_r
    );

  property p_intake_order;
    @(posedge i_clk) disable iff (!i_rst_n) decide |-> (arrival_r[intake_rd_r] == decided_r);
  endproperty
  a_intake_order :
  assert property (p_intake_order)
  else $error("mbf_seq: trigger %0d decided as number %0d", arrival_r[intake_rd_r], decided_r);

  // An undecided trigger is recorded behind the newest entry
  property p_intake_overflow_recorded;
    @(posedge i_clk) disable iff (!i_rst_n) (overflow && !overflow_lost) |=> (overflow_r[$past(
        intake_newest
    )].count == $past(
        newest_overflow
    ) + 1'b1);
  endproperty
  a_intake_overflow_recorded :
  assert property (p_intake_overflow_recorded)
  else $error("mbf_seq: undecided trigger not counted behind the newest entry");

  // Cover points
  c_seq_intake_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) intake_full && decide);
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
  c_seq_run_item :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_push);
  c_seq_undecided :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) overflow);
`endif

endmodule
