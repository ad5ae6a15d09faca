// ============================================================================
// mbf_delay_track.sv : square-root-free distance tracker of one pair
// ============================================================================

module mbf_delay_track
  import mbf_delay_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_en,
    input  logic   i_step,
    input  logic   i_load,
    // Shadow state is the next state, known ahead of i_load
    input  logic   i_load_sel,
    // Shadow write from setup
    input  logic   i_shadow_we,
    input  res_t   i_shadow_res,
    input  diff_t  i_shadow_diff,
    input  dist_t  i_shadow_dist,
    // Second difference of the beam
    input  ddiff_t i_ddiff,
    // Distance and fraction, three enables after the state
    output dist_t  o_dist,
    output quot_t  o_quot
);

  localparam int EXT_W = DIFF_W + 2;
  localparam int WHOLE_W = EXT_W - Q_FRAC;
  localparam int AHEAD_W = Q_FRAC + 2;

  typedef logic signed [EXT_W-1:0] ext_t;
  typedef logic signed [WHOLE_W-1:0] whole_t;
  typedef logic signed [DIFF_W-Q_FRAC-1:0] high_t;

  res_t shadow_res_r;
  diff_t shadow_diff_r;
  dist_t shadow_dist_r;

  res_t res_r;
  diff_t diff_r;
  dist_t dist_r;
  logic carry_r;
  logic diff_carry_r;

  res_t res_nxt;
  diff_t diff_nxt;
  dist_t dist_nxt;
  logic carry_nxt;
  logic diff_carry_nxt;
  logic shadow_carry;

  logic [Q_FRAC:0] frac_sum;
  logic [Q_FRAC:0] shadow_frac_sum;
  // Only the carries above Q_FRAC are read, and the second one is zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AHEAD_W-1:0] frac_ahead;
  logic [1:0] ahead_carries;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Q_FRAC:0] diff_frac_sum;
  high_t diff_high;
  whole_t res_whole;
  whole_t diff_whole;
  whole_t sum;
  whole_t over;
  whole_t under;
  dist_t dist_up;
  dist_t dist_down;

  // --------------------------------------------------------------------------
  // Shadow state of the next line
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_shadow_we) begin
      shadow_res_r  <= i_shadow_res;
      shadow_diff_r <= i_shadow_diff;
      shadow_dist_r <= i_shadow_dist;
    end
  end

  // --------------------------------------------------------------------------
  // One output sample of the recurrence
  // --------------------------------------------------------------------------
  // The distance steps are whole multiples of 2^Q_FRAC, so the fractional
  // bits of the residual only pass a carry into the whole part. That carry
  // is formed one step ahead in carry_r, so the loop holds only the sum of
  // the whole parts and its two compares. The first difference keeps the
  // carry of its own fractional sum pending in diff_carry_r for the same
  // reason, and the whole sum takes it in.

  // Fractional sums
  assign frac_sum = {1'b0, res_r[Q_FRAC-1:0]} + {1'b0, diff_r[Q_FRAC-1:0]};
  assign diff_frac_sum = {1'b0, diff_r[Q_FRAC-1:0]} + {1'b0, i_ddiff[Q_FRAC-1:0]};
  assign shadow_frac_sum = {1'b0, shadow_res_r[Q_FRAC-1:0]} + {1'b0, shadow_diff_r[Q_FRAC-1:0]};
  assign shadow_carry = shadow_frac_sum[Q_FRAC];

  // Carry of the next state. The next fractional sum is formed from the
  // present terms in one adder, and the carries that the two truncated
  // sums drop are taken off its top bits.
  assign frac_ahead    = AHEAD_W'(res_r[Q_FRAC-1:0]) + AHEAD_W'({diff_r[Q_FRAC-1:0], 1'b0})
                         + AHEAD_W'(i_ddiff[Q_FRAC-1:0]);
  assign ahead_carries = frac_ahead[AHEAD_W-1:Q_FRAC] - 2'(frac_sum[Q_FRAC]) - 2'(diff_frac_sum[Q_FRAC]);
  assign carry_nxt = ahead_carries[0];

  // First difference
  assign diff_high = $signed(
      diff_r[DIFF_W-1:Q_FRAC]
  ) + high_t'(i_ddiff[DDIFF_W-1:Q_FRAC]) + high_t'(diff_carry_r);
  assign diff_nxt = {diff_high, diff_frac_sum[Q_FRAC-1:0]};
  assign diff_carry_nxt = diff_frac_sum[Q_FRAC];

  // Whole parts and the distance steps
  assign res_whole = whole_t'({1'b0, res_r[RES_W-1:Q_FRAC]});
  assign diff_whole = whole_t'($signed(diff_r[DIFF_W-1:Q_FRAC]));
  assign dist_up = dist_r + dist_t'(1);
  assign dist_down = dist_r - dist_t'(1);

  // Candidates
  assign sum = res_whole + diff_whole + whole_t'(diff_carry_r) + whole_t'(carry_r);
  assign over  = res_whole + diff_whole + whole_t'(diff_carry_r) + whole_t'(carry_r)
                 - whole_t'({dist_r, 1'b1});
  assign under = res_whole + diff_whole + whole_t'(diff_carry_r) + whole_t'(carry_r)
                 + whole_t'({dist_r, 1'b0}) - whole_t'(1);

  always_comb begin
    if (!over[WHOLE_W-1]) begin
      res_nxt  = res_t'({over, frac_sum[Q_FRAC-1:0]});
      dist_nxt = dist_up;
    end else if (sum[WHOLE_W-1]) begin
      res_nxt  = res_t'({under, frac_sum[Q_FRAC-1:0]});
      dist_nxt = dist_down;
    end else begin
      res_nxt  = res_t'({sum, frac_sum[Q_FRAC-1:0]});
      dist_nxt = dist_r;
    end
  end

  // The enables carry the late i_advance, the data select does not
  always_ff @(posedge i_clk) begin
    if (i_load || i_step) begin
      if (i_load_sel) begin
        res_r        <= shadow_res_r;
        diff_r       <= shadow_diff_r;
        dist_r       <= shadow_dist_r;
        carry_r      <= shadow_carry;
        diff_carry_r <= 1'b0;
      end else begin
        res_r        <= res_nxt;
        diff_r       <= diff_nxt;
        dist_r       <= dist_nxt;
        carry_r      <= carry_nxt;
        diff_carry_r <= diff_carry_nxt;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fraction of the distance
  // --------------------------------------------------------------------------
  mbf_delay_frac u_frac (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_res (res_r),
      .i_dist(dist_r),
      .o_dist(o_dist),
      .o_quot(o_quot)
  );

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  ext_t full_sum;
  ext_t full_step;

  ext_t full_diff;

  assign full_diff = EXT_W'(diff_r) + (EXT_W'(diff_carry_r) <<< Q_FRAC);
  assign full_sum  = EXT_W'({1'b0, res_r}) + full_diff;

  always_comb begin
    if (dist_nxt == dist_r) begin
      full_step = '0;
    end else if (dist_nxt == dist_r + dist_t'(1)) begin
      full_step = EXT_W'({dist_r, 1'b1}) <<< Q_FRAC;
    end else begin
      full_step = -(EXT_W'({dist_r - dist_t'(1), 1'b1}) <<< Q_FRAC);
    end
  end

  a_load_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_load_sel)
  else $error("mbf_delay_track: load without the shadow selected");

  a_step_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> !i_load_sel)
  else $error("mbf_delay_track: step with the shadow selected");

  // The focus moves less than one sample per step, so one correction suffices
  a_one_correction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step && !i_load
                   |-> (under >= 0 || !sum[WHOLE_W-1]) && (over < whole_t'({dist_r, 1'b1}) + whole_t'(2)))
  else $error("mbf_delay_track: distance moved by more than one sample");

  a_residual_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> res_r < (RES_W'({dist_r, 1'b1}) << Q_FRAC))
  else $error("mbf_delay_track: residual outside the distance step");

  a_no_wrap_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step && sum[WHOLE_W-1] |-> dist_r != '0)
  else $error("mbf_delay_track: distance below zero");

  a_carry_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> carry_r == full_sum[Q_FRAC] ^ res_r[Q_FRAC] ^ full_diff[Q_FRAC])
  else $error("mbf_delay_track: registered carry differs from the fractional sum");

  a_diff_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step && !i_load
                   |-> EXT_W'(diff_nxt) + (EXT_W'(diff_carry_nxt) <<< Q_FRAC) == full_diff + EXT_W'({1'b0, i_ddiff}))
  else $error("mbf_delay_track: next difference differs from the full sum");

  // Residual and distance of the next state leave the reference sum together
  a_step_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step && !i_load
                   |-> EXT_W'({1'b0, res_nxt}) == full_sum - full_step)
  else $error("mbf_delay_track: next residual differs from the full sum");
`endif

endmodule
