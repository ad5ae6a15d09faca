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

  localparam int PAIRS = DIV_STEPS / 2;
  localparam int SINGLE = DIV_STEPS % 2;
  localparam int TRIAL_W = DIV_W + 3;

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
    logic [ DIV_W-1:0] divisor;
    logic [ DIV_W-1:0] rem_nxt;
    logic [QUOT_W-2:0] quot_nxt;

    assign divisor = {distance[s], 1'b1, {DIV_FRAC{1'b0}}};

    // Restoring division, the remainder stays below the divisor. Two steps
    // at a time compare 4r with d, 2d and 3d side by side, which gives the
    // same bits and remainder as two single steps in half the depth.
    always_comb begin
      trial_t four;
      trial_t minus_one;
      trial_t minus_two;
      trial_t minus_three;
      logic [DIV_W:0] twice;
      logic [DIV_W+1:0] trial;
      rem_nxt  = rem[s];
      quot_nxt = quot[s];
      for (int i = 0; i < PAIRS; i++) begin
        four        = trial_t'({rem_nxt, 2'b00});
        minus_one   = four - trial_t'(divisor);
        minus_two   = four - trial_t'({divisor, 1'b0});
        minus_three = four - trial_t'(divisor) - trial_t'({divisor, 1'b0});
        if (!minus_three[TRIAL_W-1]) begin
          rem_nxt  = minus_three[DIV_W-1:0];
          quot_nxt = {quot_nxt[QUOT_W-4:0], 2'b11};
        end else if (!minus_two[TRIAL_W-1]) begin
          rem_nxt  = minus_two[DIV_W-1:0];
          quot_nxt = {quot_nxt[QUOT_W-4:0], 2'b10};
        end else if (!minus_one[TRIAL_W-1]) begin
          rem_nxt  = minus_one[DIV_W-1:0];
          quot_nxt = {quot_nxt[QUOT_W-4:0], 2'b01};
        end else begin
          rem_nxt  = four[DIV_W-1:0];
          quot_nxt = {quot_nxt[QUOT_W-4:0], 2'b00};
        end
      end
      for (int i = 0; i < SINGLE; i++) begin
        twice = {rem_nxt, 1'b0};
        trial = {1'b0, twice} - {2'b00, divisor};
        if (!trial[DIV_W+1]) begin
          rem_nxt  = trial[DIV_W-1:0];
          quot_nxt = {quot_nxt[QUOT_W-3:0], 1'b1};
        end else begin
          rem_nxt  = twice[DIV_W-1:0];
          quot_nxt = {quot_nxt[QUOT_W-3:0], 1'b0};
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        rem[s+1] <= rem_nxt;
        distance[s+1] <= distance[s];
        quot[s+1] <= quot_nxt;
      end
    end
  end

  // Last quotient bit from the registered remainder
  assign divisor_last = {distance[DIV_STAGES], 1'b1, {DIV_FRAC{1'b0}}};
  assign twice_last   = {rem[DIV_STAGES], 1'b0};
  assign o_dist       = distance[DIV_STAGES];
  assign o_quot       = {quot[DIV_STAGES], twice_last >= {1'b0, divisor_last}};

endmodule
