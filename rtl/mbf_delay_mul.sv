// ============================================================================
// mbf_delay_mul.sv : two-stage split signed multiplier
// ============================================================================

module mbf_delay_mul #(
    parameter  int A_W = 34,
    parameter  int B_W = 33,
    localparam int P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int A_LO = A_W / 2;
  localparam int B_LO = B_W / 2;
  localparam int A_HI = A_W - A_LO;
  localparam int B_HI = B_W - B_LO;

  logic signed [A_HI-1:0] a_hi;
  logic signed [A_LO:0] a_lo;
  logic signed [B_HI-1:0] b_hi;
  logic signed [B_LO:0] b_lo;

  logic signed [A_HI+B_HI-1:0] hh_r;
  logic signed [A_HI+B_LO:0] hl_r;
  logic signed [A_LO+B_HI:0] lh_r;
  logic signed [A_LO+B_LO+1:0] ll_r;

  // Operand halves, low halves zero-extended
  assign a_hi = i_a[A_W-1:A_LO];
  assign a_lo = $signed({1'b0, i_a[A_LO-1:0]});
  assign b_hi = i_b[B_W-1:B_LO];
  assign b_lo = $signed({1'b0, i_b[B_LO-1:0]});

  // Partial products
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      hh_r <= a_hi * b_hi;
      hl_r <= a_hi * b_lo;
      lh_r <= a_lo * b_hi;
      ll_r <= a_lo * b_lo;
    end
  end

  // Aligned sum
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_p <= (P_W'(hh_r) <<< (A_LO + B_LO)) + (P_W'(hl_r) <<< A_LO) + (P_W'(lh_r) <<< B_LO) + P_W'(ll_r);
    end
  end

endmodule
