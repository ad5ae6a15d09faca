// ============================================================================
// mbf_delay_frac.sv : pipelined fraction of the tracked distance
// ============================================================================

module mbf_delay_frac
  import mbf_delay_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_en,
    // Residual bits below DIV_FRAC are dropped on purpose
    /* verilator lint_off UNUSEDSIGNAL */
    input  res_t  i_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dist_t i_dist,
    output dist_t o_dist,
    output quot_t o_quot
);

  localparam int RADIX = 1 << DIV_STEPS;
  localparam int TRIAL_W = DIV_W + DIV_STEPS + 1;

  typedef logic signed [TRIAL_W-1:0] trial_t;

  logic [DIV_STAGES:0][DIV_W-1:0] rem;
  logic [DIV_STAGES:0][DIST_W-1:0] distance;
  logic [DIV_STAGES:0][QUOT_W-2:0] quot;
  logic [DIV_W-1:0] divisor_last;
  logic [DIV_W:0] twice_last;

  // Residual truncated to DIV_FRAC fractional bits
  assign rem[0] = i_res[RES_W-1-:DIV_W];
  assign distance[0] = i_dist;
  assign quot[0] = '0;

  for (genvar s = 0; s < DIV_STAGES; s++) begin : g_stage
    logic [DIV_W-1:0] divisor;
    logic [DIV_W-1:0] rem_nxt;
    logic [DIV_STEPS-1:0] digit;

    assign divisor = {distance[s], 1'b1, {DIV_FRAC{1'b0}}};

    // One digit of DIV_STEPS quotient bits per stage. The remainder stays
    // below the divisor, so the digit is the largest multiple that the
    // shifted remainder covers, and every multiple is tried side by side.
    // This gives the bits and remainder of DIV_STEPS restoring steps with
    // one carry chain in the stage instead of one per step.
    always_comb begin
      trial_t shifted;
      trial_t trial;
      shifted = trial_t'({rem[s], DIV_STEPS'(0)});
      rem_nxt = shifted[DIV_W-1:0];
      digit   = '0;
      for (int k = 1; k < RADIX; k++) begin
        trial = shifted - trial_t'(k) * trial_t'(divisor);
        if (!trial[TRIAL_W-1]) begin
          rem_nxt = trial[DIV_W-1:0];
          digit   = DIV_STEPS'(k);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        rem[s+1] <= rem_nxt;
        distance[s+1] <= distance[s];
        quot[s+1] <= {quot[s][QUOT_W-2-DIV_STEPS:0], digit};
      end
    end
  end

  // Last quotient bit from the registered remainder
  assign divisor_last = {distance[DIV_STAGES], 1'b1, {DIV_FRAC{1'b0}}};
  assign twice_last   = {rem[DIV_STAGES], 1'b0};
  assign o_dist       = distance[DIV_STAGES];
  assign o_quot       = {quot[DIV_STAGES], twice_last >= {1'b0, divisor_last}};

endmodule
