// ============================================================================
// mbf_delay_mul.sv : two-stage split signed multiplier
// ============================================================================

module mbf_delay_mul #(
    parameter  int A_W    = 34,
    parameter  int B_W    = 33,
    parameter  int STAGES = 2,
    localparam int P_W    = A_W + B_W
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
  localparam int HALF = P_W / 2;

  logic signed [A_HI-1:0] a_hi;
  logic signed [A_LO:0] a_lo;
  logic signed [B_HI-1:0] b_hi;
  logic signed [B_LO:0] b_lo;

  logic signed [A_HI+B_HI-1:0] hh_r;
  logic signed [A_HI+B_LO:0] hl_r;
  logic signed [A_LO+B_HI:0] lh_r;
  logic signed [A_LO+B_LO+1:0] ll_r;

  logic [3:0][P_W-1:0] term;
  logic [1:0][P_W-1:0] save_sum;
  logic [1:0][P_W-1:0] save_carry;
  logic [HALF:0] low;
  logic [1:0][P_W-HALF-1:0] high;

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

  // Aligned partial products
  assign term[0] = P_W'(hh_r) <<< (A_LO + B_LO);
  assign term[1] = P_W'(hl_r) <<< A_LO;
  assign term[2] = P_W'(lh_r) <<< B_LO;
  assign term[3] = P_W'(ll_r);

  // Two carry-save levels
  assign save_sum[0] = term[0] ^ term[1] ^ term[2];
  assign save_carry[0] = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
  assign save_sum[1] = save_sum[0] ^ save_carry[0] ^ term[3];
  assign save_carry[1] = ((save_sum[0] & save_carry[0]) | (save_sum[0] & term[3])
                          | (save_carry[0] & term[3])) << 1;

  // Carry-save result, registered before the final carry chain when the
  // multiplier takes three stages
  logic [P_W-1:0] add_sum;
  logic [P_W-1:0] add_carry;

  if (STAGES == 3) begin : g_save_reg
    logic [P_W-1:0] sum_r;
    logic [P_W-1:0] carry_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        sum_r   <= save_sum[1];
        carry_r <= save_carry[1];
      end
    end

    assign add_sum   = sum_r;
    assign add_carry = carry_r;
  end else begin : g_save_wire
    assign add_sum   = save_sum[1];
    assign add_carry = save_carry[1];
  end

  // The final carry chain is split in two halves, and the upper half is
  // formed for both carries from the lower one, to halve its length
  assign low = {1'b0, add_sum[HALF-1:0]} + {1'b0, add_carry[HALF-1:0]};
  assign high[0] = add_sum[P_W-1:HALF] + add_carry[P_W-1:HALF];
  assign high[1] = add_sum[P_W-1:HALF] + add_carry[P_W-1:HALF] + (P_W - HALF)'(1);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_p <= {high[low[HALF]], low[HALF-1:0]};
    end
  end

`ifndef SYNTHESIS
  initial begin
    if (STAGES != 2 && STAGES != 3) $fatal(1, "mbf_delay_mul: STAGES must be 2 or 3");
  end
`endif

endmodule
