// ============================================================================
// mbf_rot_lane.sv : weight, phase and rotation of one channel-beam pair
// ============================================================================

module mbf_rot_lane
  import mbf_pkg::*;
(
    input  logic                           i_clk,
    // F2
    input  apod_weight_t                   i_weight,
    input  sample_t                        i_sample,
    input  frac_t                          i_frac,
    input  logic         [ NCO_FREQ_W-1:0] i_omega,
    input  logic         [NCO_PHASE_W-1:0] i_theta,
    output product_t                       o_prod_i,
    output product_t                       o_prod_q
);

  // One model of the lane serves all 256 instances in the C++ simulation, which
  // keeps its build time down
  /* verilator no_inline_module */

  localparam int SCALED_W = APOD_W + SAMPLE_W;
  localparam int PHASE_W = NCO_PHASE_W + FRAC_BITS;
  localparam int VALUE_SHIFT = 3;
  localparam int VALUE_W = SCALED_W - VALUE_SHIFT;

  // --------------------------------------------------------------------------
  // C1: weighted sample and rotation angle, modulo one turn
  // --------------------------------------------------------------------------
  // The angle is registered in every lane, so that the NCO phase, which a
  // copy takes to a group of lanes, does not lead into the first CORDIC stage.
  logic signed [SCALED_W-1:0] scaled_r;
  logic        [ PHASE_W-1:0] phase_r;
  logic signed [ VALUE_W-1:0] value;

  always_ff @(posedge i_clk) begin
    scaled_r <= $signed({1'b0, i_weight}) * i_sample;
    phase_r  <= PHASE_W'($signed({1'b0, i_omega}) * i_frac) - {i_theta, FRAC_BITS'(0)};
  end

  assign value = VALUE_W'(scaled_r >>> VALUE_SHIFT);

  // --------------------------------------------------------------------------
  // C2 on: rotation
  // --------------------------------------------------------------------------
  mbf_cordic #(
      .VALUE_W    (VALUE_W),
      .PHASE_W    (PHASE_W),
      .STEPS      (CORDIC_STEPS),
      .STAGE_STEPS(CORDIC_STAGE_STEPS),
      .SHIFT      (5),
      .OUT_W      (PRODUCT_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_value(value),
      .i_phase(phase_r),
      .o_i    (o_prod_i),
      .o_q    (o_prod_q)
  );

endmodule
