// ============================================================================
// mbf_delay_pair.sv : pointer and fraction of one channel and beam
// ============================================================================

module mbf_delay_pair
  import mbf_pkg::*;
  import mbf_delay_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_en,
    input  logic         i_step,
    input  logic         i_load,
    input  logic         i_load_sel,
    // Shadow write from setup
    input  logic         i_shadow_we,
    input  res_t         i_shadow_res,
    input  diff_t        i_shadow_diff,
    input  dist_t        i_shadow_dist,
    input  ddiff_t       i_ddiff,
    // Transmit terms of the beam, aligned with the fraction
    input  root_t        i_tx_root,
    input  total_t       i_lin_bias,
    // Beat entering F0
    input  logic         i_front_load,
    input  logic         i_front_start,
    input  logic         i_front_tap,
    input  logic         i_front_token,
    input  depth_index_t i_front_depth,
    // F0
    output ptr_t         o_ptr,
    output frac_t        o_frac,
    output logic         o_outside,
    // Pointer that the next load of a line beat writes
    output ptr_t         o_ptr_ahead
);

  localparam int FRAC_FULL_W = T32_W + 1;
  localparam int FRAC_MAX = (1 << (FRAC_W - 1)) - 1;
  localparam int FRAC_MIN = -(1 << FRAC_BITS);

  dist_t distance;
  quot_t quot;
  t32_t total_r;

  ptr_t cand;
  ptr_t ptr_nxt;
  logic signed [FRAC_FULL_W-1:0] frac_full;
  logic below;
  logic above;

  // --------------------------------------------------------------------------
  // Receive distance
  // --------------------------------------------------------------------------
  mbf_delay_track u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_en         (i_en),
      .i_step       (i_step),
      .i_load       (i_load),
      .i_load_sel   (i_load_sel),
      .i_shadow_we  (i_shadow_we),
      .i_shadow_res (i_shadow_res),
      .i_shadow_diff(i_shadow_diff),
      .i_shadow_dist(i_shadow_dist),
      .i_ddiff      (i_ddiff),
      .o_dist       (distance),
      .o_quot       (quot)
  );

  // --------------------------------------------------------------------------
  // Total delay
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      total_r <= delay_total(root_of(distance, quot), i_tx_root, i_lin_bias);
    end
  end

  // --------------------------------------------------------------------------
  // Pointer never moves back and steps at most one sample
  // --------------------------------------------------------------------------
  assign cand = ptr_of(total_r);

  always_comb begin
    if (i_front_start) begin
      ptr_nxt = cand;
    end else if (cand > o_ptr && o_ptr != '1) begin
      ptr_nxt = o_ptr + ptr_t'(1);
    end else begin
      ptr_nxt = o_ptr;
    end
    frac_full = FRAC_FULL_W'(total_r) - FRAC_FULL_W'($signed({1'b0, ptr_nxt, {FRAC_BITS{1'b0}}}));
  end

  assign o_ptr_ahead = i_front_tap ? ptr_t'(i_front_depth) : ptr_nxt;

  // Applied range
  assign below = frac_full < FRAC_FULL_W'(FRAC_MIN);
  assign above = frac_full > FRAC_FULL_W'(FRAC_MAX);

  always_ff @(posedge i_clk) begin
    if (i_front_load && !i_front_token) begin
      if (i_front_tap) begin
        o_ptr     <= ptr_t'(i_front_depth);
        o_frac    <= '0;
        o_outside <= 1'b0;
      end else begin
        o_ptr     <= ptr_nxt;
        o_outside <= below || above;
        if (below) begin
          o_frac <= frac_t'(FRAC_MIN);
        end else if (above) begin
          o_frac <= frac_t'(FRAC_MAX);
        end else begin
          o_frac <= frac_t'(frac_full);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_ptr_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_front_load && !i_front_start && !i_front_tap && !i_front_token
                   |-> ptr_nxt == o_ptr || ptr_nxt == o_ptr + ptr_t'(1))
  else $error("mbf_delay_pair: pointer step outside 0 or 1");

`endif

endmodule
