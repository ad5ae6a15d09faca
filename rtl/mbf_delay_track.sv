// ============================================================================
// mbf_delay_track.sv : square-root-free distance tracker of one pair
// ============================================================================

module mbf_delay_track
  import mbf_delay_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_en,
    input  logic   i_step,
    input  logic   i_load,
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

  res_t shadow_res_r;
  diff_t shadow_diff_r;
  dist_t shadow_dist_r;

  res_t res_r;
  diff_t diff_r;
  dist_t dist_r;

  res_t res_nxt;
  diff_t diff_nxt;
  dist_t dist_nxt;

  logic signed [EXT_W-1:0] sum;
  logic signed [EXT_W-1:0] over;
  logic signed [EXT_W-1:0] under;
  logic signed [EXT_W-1:0] odd_up;
  logic signed [EXT_W-1:0] odd_down;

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
  assign odd_up   = EXT_W'({dist_r, 1'b1}) <<< Q_FRAC;
  assign odd_down = (EXT_W'({dist_r, 1'b0}) - EXT_W'(1)) <<< Q_FRAC;
  assign sum      = EXT_W'({1'b0, res_r}) + EXT_W'(diff_r);
  assign over     = sum - odd_up;
  assign under    = sum + odd_down;

  always_comb begin
    if (!over[EXT_W-1]) begin
      res_nxt  = res_t'(over);
      dist_nxt = dist_r + dist_t'(1);
    end else if (sum[EXT_W-1]) begin
      res_nxt  = res_t'(under);
      dist_nxt = dist_r - dist_t'(1);
    end else begin
      res_nxt  = res_t'(sum);
      dist_nxt = dist_r;
    end
    diff_nxt = diff_r + diff_t'({1'b0, i_ddiff});
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      res_r  <= shadow_res_r;
      diff_r <= shadow_diff_r;
      dist_r <= shadow_dist_r;
    end else if (i_step) begin
      res_r  <= res_nxt;
      diff_r <= diff_nxt;
      dist_r <= dist_nxt;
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
  // The focus moves less than one sample per step, so one correction suffices
  a_one_correction :
  assert property (@(posedge i_clk) i_step && !i_load
                   |-> (under >= 0 || !sum[EXT_W-1]) && (over < odd_up + EXT_W'(2 << Q_FRAC)))
  else $error("mbf_delay_track: distance moved by more than one sample");

  a_residual_range :
  assert property (@(posedge i_clk) i_step |-> res_r < (RES_W'({dist_r, 1'b1}) << Q_FRAC))
  else $error("mbf_delay_track: residual outside the distance step");

  a_no_wrap_down :
  assert property (@(posedge i_clk) i_step && sum[EXT_W-1] |-> dist_r != '0)
  else $error("mbf_delay_track: distance below zero");
`endif

endmodule
