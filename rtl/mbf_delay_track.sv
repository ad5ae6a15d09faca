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
  localparam int ONES_W = WHOLE_W - DIST_W - 1;

  typedef logic signed [WHOLE_W-1:0] whole_t;

  res_t shadow_res_r;
  diff_t shadow_diff_r;
  dist_t shadow_dist_r;

  res_t res_r;
  diff_t diff_r;
  dist_t dist_r;

  res_t res_nxt;
  diff_t diff_nxt;
  dist_t dist_nxt;

  logic [Q_FRAC:0] frac_sum;
  logic carry;
  whole_t res_whole;
  whole_t diff_whole;
  whole_t odd_up_neg;
  whole_t odd_down;
  whole_t sum;
  whole_t over;
  whole_t under;
  dist_t dist_up;
  logic signed [DIST_W:0] dist_down;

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
  // The corrections are whole multiples of 2^Q_FRAC, so the fractional bits
  // of the residual only pass a carry into the whole part. The three
  // candidates and the distance steps are formed side by side from the
  // registered state, and the two sign bits pick one of them.

  // Fractional part and its carry
  assign frac_sum   = {1'b0, res_r[Q_FRAC-1:0]} + {1'b0, diff_r[Q_FRAC-1:0]};
  assign carry      = frac_sum[Q_FRAC];

  // Whole parts and correction terms
  assign res_whole  = whole_t'({1'b0, res_r[RES_W-1:Q_FRAC]});
  assign diff_whole = whole_t'($signed(diff_r[DIFF_W-1:Q_FRAC]));
  assign dist_up    = dist_r + dist_t'(1);
  assign dist_down  = $signed({1'b0, dist_r}) - (DIST_W + 1)'(1);
  assign odd_up_neg = {{ONES_W{1'b1}}, ~dist_r, 1'b1};
  assign odd_down   = whole_t'($signed({dist_down, 1'b1}));

  // Candidates
  assign sum        = res_whole + diff_whole + whole_t'(carry);
  assign over       = res_whole + diff_whole + odd_up_neg + whole_t'(carry);
  assign under      = res_whole + diff_whole + odd_down + whole_t'(carry);

  always_comb begin
    if (!over[WHOLE_W-1]) begin
      res_nxt  = res_t'({over, frac_sum[Q_FRAC-1:0]});
      dist_nxt = dist_up;
    end else if (sum[WHOLE_W-1]) begin
      res_nxt  = res_t'({under, frac_sum[Q_FRAC-1:0]});
      dist_nxt = dist_down[DIST_W-1:0];
    end else begin
      res_nxt  = res_t'({sum, frac_sum[Q_FRAC-1:0]});
      dist_nxt = dist_r;
    end
    diff_nxt = diff_r + diff_t'({1'b0, i_ddiff});
  end

  // The enables carry the late i_advance, the data select does not
  always_ff @(posedge i_clk) begin
    if (i_load || i_step) begin
      if (i_load_sel) begin
        res_r  <= shadow_res_r;
        diff_r <= shadow_diff_r;
        dist_r <= shadow_dist_r;
      end else begin
        res_r  <= res_nxt;
        diff_r <= diff_nxt;
        dist_r <= dist_nxt;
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
  logic signed [EXT_W-1:0] full_sum;
  logic signed [EXT_W-1:0] full_over;

  assign full_sum  = EXT_W'({1'b0, res_r}) + EXT_W'(diff_r);
  assign full_over = full_sum - (EXT_W'({dist_r, 1'b1}) <<< Q_FRAC);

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

  a_split_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step
                   |-> full_sum == {sum, frac_sum[Q_FRAC-1:0]}
                       && full_over == {over, frac_sum[Q_FRAC-1:0]})
  else $error("mbf_delay_track: split residual differs from the full sum");
`endif

endmodule
