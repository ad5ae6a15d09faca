// ============================================================================
// mbf_delay_mul.sv : pipelined signed multiplier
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

  localparam int PIECE_W = 12;
  localparam int A_PIECES = (A_W + PIECE_W - 1) / PIECE_W;
  localparam int B_PIECES = (B_W + PIECE_W - 1) / PIECE_W;
  localparam int TERMS = A_PIECES * B_PIECES;
  localparam int PART_W = 2 * PIECE_W + 2;
  localparam int LOW_W = P_W / 2;
  localparam int HIGH_W = P_W - LOW_W;
  localparam int LOW_SUM_W = LOW_W + $clog2(TERMS);

  logic signed [   A_W-1:0] a;
  logic signed [   B_W-1:0] b;
  logic signed [ PIECE_W:0] a_piece[A_PIECES];
  logic signed [ PIECE_W:0] b_piece[B_PIECES];
  logic signed [PART_W-1:0] part_r [   TERMS];
  logic        [   P_W-1:0] term   [   TERMS];

  // --------------------------------------------------------------------------
  // Operand pieces
  // --------------------------------------------------------------------------
  // With four stages the operands are registered at the ports, because even
  // short products miss the clock behind a port that arrives late.
  if (STAGES == 4) begin : g_operand_reg
    logic signed [A_W-1:0] a_r;
    logic signed [B_W-1:0] b_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        a_r <= i_a;
        b_r <= i_b;
      end
    end

    assign a = a_r;
    assign b = b_r;
  end else begin : g_operand_wire
    assign a = i_a;
    assign b = i_b;
  end

  // The top piece keeps the sign and the lower pieces are zero-extended.
  always_comb begin
    for (int i = 0; i < A_PIECES; i++) begin
      if (i == A_PIECES - 1) begin
        a_piece[i] = (PIECE_W + 1)'(a >>> (i * PIECE_W));
      end else begin
        a_piece[i] = $signed({1'b0, a[i*PIECE_W+:PIECE_W]});
      end
    end
    for (int j = 0; j < B_PIECES; j++) begin
      if (j == B_PIECES - 1) begin
        b_piece[j] = (PIECE_W + 1)'(b >>> (j * PIECE_W));
      end else begin
        b_piece[j] = $signed({1'b0, b[j*PIECE_W+:PIECE_W]});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int i = 0; i < A_PIECES; i++) begin
        for (int j = 0; j < B_PIECES; j++) begin
          part_r[i*B_PIECES+j] <= a_piece[i] * b_piece[j];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < A_PIECES; i++) begin
      for (int j = 0; j < B_PIECES; j++) begin
        term[i*B_PIECES+j] = P_W'(part_r[i*B_PIECES+j]) << ((i + j) * PIECE_W);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sum of the partial products
  // --------------------------------------------------------------------------
  if (STAGES >= 3) begin : g_split
    // The sum is split at LOW_W over two stages, so that neither stage holds
    // a carry chain across the whole product
    logic [LOW_SUM_W-1:0] low_sum;
    logic [   HIGH_W-1:0] high_sum;
    logic [LOW_SUM_W-1:0] low_r;
    logic [   HIGH_W-1:0] high_r;

    always_comb begin
      low_sum  = '0;
      high_sum = '0;
      for (int t = 0; t < TERMS; t++) begin
        low_sum  = low_sum + LOW_SUM_W'(term[t][LOW_W-1:0]);
        high_sum = high_sum + term[t][P_W-1:LOW_W];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        low_r  <= low_sum;
        high_r <= high_sum;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        o_p <= {high_r + HIGH_W'(low_r[LOW_SUM_W-1:LOW_W]), low_r[LOW_W-1:0]};
      end
    end
  end else begin : g_whole
    logic [P_W-1:0] sum;

    always_comb begin
      sum = '0;
      for (int t = 0; t < TERMS; t++) begin
        sum = sum + term[t];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        o_p <= sum;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    if (STAGES < 2 || STAGES > 4) $fatal(1, "mbf_delay_mul: STAGES must be 2, 3 or 4");
  end
`endif

endmodule
