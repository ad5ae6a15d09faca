// ============================================================================
// mbf_seq_intake.sv : trigger intake queue of the sequencer
// ============================================================================

module mbf_seq_intake
  import mbf_pkg::*;
  import mbf_seq_pkg::*;
#(
    // Covers the decisions lost to one line setup at a trigger per cycle
    parameter int INTAKE_DEPTH = 20
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    // Transmit sequencer and time base
    input  logic                         i_tx_trigger,
    input  tx_desc_t                     i_tx_desc,
    input  timestamp_t                   i_sample_count,
    input  logic       [GAP_COUNT_W-1:0] i_gap_count,
    input  logic                         i_adc_valid,
    // Oldest trigger to the decision
    input  logic                         i_decide,
    output logic                         o_valid,
    output trigger_t                     o_head,
    output overflow_t                    o_head_overflow,
    // Triggers that found the intake full
    output logic                         o_overflow,
    output logic                         o_overflow_lost
);

  localparam int INTAKE_PTR_W = $clog2(INTAKE_DEPTH);
  localparam logic [INTAKE_PTR_W-1:0] INTAKE_LAST = INTAKE_PTR_W'(INTAKE_DEPTH - 1);
  localparam logic [REJECT_COUNT_W-1:0] REJECT_MAX = '1;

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

  assign decide = i_decide;

  assign intake_full = (intake_count_r == (INTAKE_PTR_W + 1)'(INTAKE_DEPTH));
  assign intake_valid = (intake_count_r != '0);
  assign intake_push = i_tx_trigger && i_enable && !intake_full;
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
  assign overflow      = i_tx_trigger && i_enable && intake_full;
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

  assign o_valid         = intake_valid;
  assign o_head          = head;
  assign o_head_overflow = head_overflow;
  assign o_overflow      = overflow;
  assign o_overflow_lost = overflow_lost;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    if (INTAKE_DEPTH < 3) begin
      $error("mbf_seq_intake: INTAKE_DEPTH %0d, the head register needs at least 3", INTAKE_DEPTH);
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
  else $error("mbf_seq_intake: head register differs from intake entry %0d", intake_rd_r);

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
  else $error("mbf_seq_intake: intake holds %0d entries", intake_count_r);

  property p_intake_decide_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) decide |-> intake_valid;
  endproperty
  a_intake_decide_waiting :
  assert property (p_intake_decide_waiting)
  else $error("mbf_seq_intake: decision with the intake empty");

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
        "mbf_seq_intake: intake pointers %0d and %0d disagree with count %0d",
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
        "mbf_seq_intake: intake count %0d against %0d taken and %0d decided",
        intake_count_r,
        pushed_r,
        decided_r
    );

  property p_intake_order;
    @(posedge i_clk) disable iff (!i_rst_n) decide |-> (arrival_r[intake_rd_r] == decided_r);
  endproperty
  a_intake_order :
  assert property (p_intake_order)
  else
    $error("mbf_seq_intake: trigger %0d decided as number %0d", arrival_r[intake_rd_r], decided_r);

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
  else $error("mbf_seq_intake: undecided trigger not counted behind the newest entry");

  // Cover points
  c_seq_intake_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) intake_full && decide);
  c_seq_undecided :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) overflow);
`endif

endmodule
