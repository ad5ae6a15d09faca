// ============================================================================
// mbf_fir.sv : shared 32-tap FIR for four IQ beams
// ============================================================================

module mbf_fir
  import mbf_pkg::*;
#(
    parameter  int DATA_W   = 25,
    parameter  int RESULT_W = 32,
    localparam int LANES    = 2,
    localparam int COMPS    = 2,
    localparam int GROUPS   = FIR_TAPS / 4,
    localparam int PIECES   = 4,
    localparam int PROD_W   = DATA_W + FIR_COEF_W,
    localparam int ACC_W    = PROD_W + 5,
    localparam int COEF_FRAC = FIR_COEF_W - 2,
    localparam int COEF_SPLIT = FIR_COEF_W / 2,
    localparam int OPERAND_SPLIT = 12,
    localparam int FIELD_SPLIT = OPERAND_SPLIT + COEF_SPLIT,
    localparam int OPERAND_PART_W = DATA_W - OPERAND_SPLIT,
    localparam int COEF_PART_W = COEF_SPLIT + 1,
    localparam int PIECE_W = OPERAND_PART_W + COEF_SPLIT,
    localparam int LOW1_W = FIELD_SPLIT + 4,
    localparam int HIGH1_W = PIECE_W + 2,
    localparam int LOW2_W = LOW1_W + 3,
    localparam int HIGH2_W = ACC_W - FIELD_SPLIT
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    // New decimated sample of every beam
    input  logic                                                    i_sample,
    input  logic                                                    i_first,
    input  logic                                                    i_two_slot,
    input  logic                                                    i_bank,
    input  logic signed [NUM_BEAMS-1:0][   COMPS-1:0][  DATA_W-1:0] i_value,
    // Coefficients of both filter banks
    input  fir_coef_t   [          1:0][FIR_TAPS-1:0]               i_coef,
    // Filter output, FIR_LATENCY cycles after i_sample
    output logic signed [NUM_BEAMS-1:0][   COMPS-1:0][RESULT_W-1:0] o_result
);

  typedef logic signed [DATA_W-1:0] data_t;

  // --------------------------------------------------------------------------
  // Sample histories
  // --------------------------------------------------------------------------
  // Beams 2 and 3 run one cycle behind beams 0 and 1, so the second
  // multiplier slot of a sample reads its own history even when the next
  // line's first sample follows at once.
  data_t history_low_r   [LANES][COMPS] [FIR_TAPS];
  data_t history_high_r  [LANES][COMPS] [FIR_TAPS];
  data_t high_value_r    [LANES][COMPS];
  data_t first_value_r   [LANES][COMPS];

  logic  stage6_sample_r;
  logic  stage6_first_r;
  logic  stage6_two_r;
  logic  stage6_bank_r;
  logic  stage7_sample_r;
  logic  stage7_first_r;
  logic  stage7_two_r;
  logic  stage7_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage6_sample_r <= 1'b0;
      stage7_sample_r <= 1'b0;
    end else begin
      stage6_sample_r <= i_sample;
      stage7_sample_r <= stage6_sample_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage6_first_r <= i_first;
    stage6_two_r   <= i_two_slot;
    stage6_bank_r  <= i_bank;
    stage7_first_r <= stage6_first_r;
    stage7_two_r   <= stage6_two_r;
    stage7_bank_r  <= stage6_bank_r;
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        if (i_sample) begin
          history_low_r[l][c][0] <= i_value[l][c];
          for (int t = 1; t < FIR_TAPS; t++) begin
            history_low_r[l][c][t] <= i_first ? '0 : history_low_r[l][c][t-1];
          end
          high_value_r[l][c] <= i_value[LANES+l][c];
        end
        if (stage6_sample_r) begin
          history_high_r[l][c][0] <= high_value_r[l][c];
          for (int t = 1; t < FIR_TAPS; t++) begin
            history_high_r[l][c][t] <= stage6_first_r ? '0 : history_high_r[l][c][t-1];
          end
        end
        if (stage6_sample_r && stage6_first_r) begin
          first_value_r[l][c] <= history_low_r[l][c][0];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot allocation
  // --------------------------------------------------------------------------
  // Slot A serves beams 0 and 1 in the cycle after their sample, slot B beams
  // 2 and 3 one cycle later. The first sample of a line has only tap 0, so
  // its beams 0 and 1 move to the following cycle on the tap-31 multipliers,
  // which are idle there because no history reaches tap 31 yet.
  logic slot_a;
  logic slot_b;
  logic first_borrow;
  logic coef_bank;

  assign slot_a       = stage6_sample_r && !stage6_first_r;
  assign slot_b       = stage7_sample_r && stage7_two_r;
  assign first_borrow = stage7_sample_r && stage7_first_r;
  assign coef_bank    = (slot_b || first_borrow) ? stage7_bank_r : stage6_bank_r;

  data_t     operand[   LANES] [COMPS][FIR_TAPS];
  fir_coef_t coef   [FIR_TAPS];

  always_comb begin
    for (int t = 0; t < FIR_TAPS; t++) begin
      coef[t] = i_coef[coef_bank][t];
    end
    if (first_borrow) begin
      coef[FIR_TAPS-1] = i_coef[coef_bank][0];
    end
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        for (int t = 0; t < FIR_TAPS; t++) begin
          operand[l][c][t] = slot_b ? history_high_r[l][c][t] : history_low_r[l][c][t];
        end
        if (first_borrow) begin
          operand[l][c][FIR_TAPS-1] = first_value_r[l][c];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operand registers
  // --------------------------------------------------------------------------
  // The multipliers start from registers of their own, so that neither the
  // coefficient banks, which come from the register file, nor the slot
  // multiplexers lead into them.
  data_t     operand_r        [   LANES] [COMPS][FIR_TAPS];
  fir_coef_t coef_r           [FIR_TAPS];
  logic      operand_borrow_r;

  always_ff @(posedge i_clk) begin
    operand_borrow_r <= first_borrow;
    coef_r           <= coef;
    operand_r        <= operand;
  end

  // --------------------------------------------------------------------------
  // Multipliers, 128 in all
  // --------------------------------------------------------------------------
  // Operand and coefficient are both cut in two, and every multiplier forms
  // the four piece products. Each piece has a short final adder, and the
  // adder tree adds the pieces at their offsets.
  typedef logic signed [OPERAND_PART_W-1:0] operand_part_t;
  typedef logic signed [COEF_PART_W-1:0] coef_part_t;
  typedef logic signed [PIECE_W-1:0] piece_t;

  operand_part_t operand_part[LANES][COMPS][FIR_TAPS][2];
  coef_part_t    coef_part   [FIR_TAPS][2];

  always_comb begin
    for (int t = 0; t < FIR_TAPS; t++) begin
      coef_part[t][0] = $signed({1'b0, coef_r[t][COEF_SPLIT-1:0]});
      coef_part[t][1] = COEF_PART_W'($signed(coef_r[t][FIR_COEF_W-1:COEF_SPLIT]));
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < COMPS; c++) begin
          operand_part[l][c][t][0] = $signed({1'b0, operand_r[l][c][t][OPERAND_SPLIT-1:0]});
          operand_part[l][c][t][1] = $signed(operand_r[l][c][t][DATA_W-1:OPERAND_SPLIT]);
        end
      end
    end
  end

  // Piece 2h+k is operand half h times coefficient half k
  piece_t product_r[LANES][COMPS][FIR_TAPS][PIECES];
  logic   borrow_r;

  always_ff @(posedge i_clk) begin
    borrow_r <= operand_borrow_r;
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        for (int t = 0; t < FIR_TAPS; t++) begin
          for (int h = 0; h < 2; h++) begin
            for (int k = 0; k < 2; k++) begin
              product_r[l][c][t][2*h+k] <= PIECE_W'(operand_part[l][c][t][h])
                  * PIECE_W'(coef_part[t][k]);
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Adder tree
  // --------------------------------------------------------------------------
  // Sums are kept in two fields split at bit FIELD_SPLIT. The low field is
  // unsigned and carries into the high field only in the last stage, so no
  // stage has a carry chain over the whole product width.
  typedef logic [LOW1_W-1:0] low1_t;
  typedef logic signed [HIGH1_W-1:0] high1_t;

  localparam low1_t ROUND = LOW1_W'(1) << (COEF_FRAC - 1);

  // Piece 0 lies wholly in the low field, piece 3 wholly in the high field
  function automatic low1_t low_field(input logic [FIELD_SPLIT-1:0] low_low,
                                      input logic [OPERAND_SPLIT-1:0] low_high,
                                      input logic [COEF_SPLIT-1:0] high_low);
    low_field = LOW1_W'(low_low) + (LOW1_W'(low_high) << COEF_SPLIT)
        + (LOW1_W'(high_low) << OPERAND_SPLIT);
  endfunction

  function automatic high1_t high_field(input piece_t low_high, input piece_t high_low,
                                        input piece_t high_high);
    high_field = HIGH1_W'(high_high) + HIGH1_W'(low_high >>> OPERAND_SPLIT)
        + HIGH1_W'(high_low >>> COEF_SPLIT);
  endfunction

  low1_t                      low1_r    [LANES][COMPS] [GROUPS];
  high1_t                     high1_r   [LANES][COMPS] [GROUPS];
  logic        [  LOW2_W-1:0] low2_r    [LANES][COMPS];
  logic signed [ HIGH2_W-1:0] high2_r   [LANES][COMPS];
  logic signed [RESULT_W-1:0] tree_r    [LANES][COMPS];
  logic signed [RESULT_W-1:0] tree_low_r[LANES][COMPS];

  low1_t                      group_low [LANES][COMPS] [GROUPS];
  high1_t                     group_high[LANES][COMPS] [GROUPS];

  // A borrowed cycle leaves the tap-31 product out of the tree
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        for (int g = 0; g < GROUPS; g++) begin
          group_low[l][c][g]  = '0;
          group_high[l][c][g] = '0;
          for (int k = 0; k < 4; k++) begin
            if (!(borrow_r && (4 * g + k == FIR_TAPS - 1))) begin
              group_low[l][c][g] += low_field(
                  product_r[l][c][4*g+k][0][FIELD_SPLIT-1:0],
                  product_r[l][c][4*g+k][1][OPERAND_SPLIT-1:0],
                  product_r[l][c][4*g+k][2][COEF_SPLIT-1:0]
              );
              group_high[l][c][g] += high_field(
                  product_r[l][c][4*g+k][1], product_r[l][c][4*g+k][2], product_r[l][c][4*g+k][3]
              );
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        low1_r[l][c] <= group_low[l][c];
        high1_r[l][c] <= group_high[l][c];

        low2_r[l][c]  <= LOW2_W'(low1_r[l][c][0]) + LOW2_W'(low1_r[l][c][1])
            + LOW2_W'(low1_r[l][c][2]) + LOW2_W'(low1_r[l][c][3])
            + LOW2_W'(low1_r[l][c][4]) + LOW2_W'(low1_r[l][c][5])
            + LOW2_W'(low1_r[l][c][6]) + LOW2_W'(low1_r[l][c][7]) + LOW2_W'(ROUND);
        high2_r[l][c] <= HIGH2_W'(high1_r[l][c][0]) + HIGH2_W'(high1_r[l][c][1])
            + HIGH2_W'(high1_r[l][c][2]) + HIGH2_W'(high1_r[l][c][3])
            + HIGH2_W'(high1_r[l][c][4]) + HIGH2_W'(high1_r[l][c][5])
            + HIGH2_W'(high1_r[l][c][6]) + HIGH2_W'(high1_r[l][c][7]);

        tree_r[l][c] <= $signed(
            {
              high2_r[l][c] + HIGH2_W'($signed({1'b0, low2_r[l][c][LOW2_W-1:FIELD_SPLIT]})),
              low2_r[l][c][FIELD_SPLIT-1:COEF_FRAC]
            }
        );
        tree_low_r[l][c] <= tree_r[l][c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // First-sample path on the borrowed multipliers
  // --------------------------------------------------------------------------
  low1_t                                   first_low_r     [LANES][COMPS];
  high1_t                                  first_high_r    [LANES][COMPS];
  high1_t                                  first_upper_r   [LANES][COMPS];
  logic        [FIELD_SPLIT-COEF_FRAC-1:0] first_fraction_r[LANES][COMPS];
  logic signed [             RESULT_W-1:0] first_result_r  [LANES][COMPS];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        first_low_r[l][c] <= low_field(
            product_r[l][c][FIR_TAPS-1][0][FIELD_SPLIT-1:0],
            product_r[l][c][FIR_TAPS-1][1][OPERAND_SPLIT-1:0],
            product_r[l][c][FIR_TAPS-1][2][COEF_SPLIT-1:0]
        ) + ROUND;
        first_high_r[l][c] <= high_field(
            product_r[l][c][FIR_TAPS-1][1],
            product_r[l][c][FIR_TAPS-1][2],
            product_r[l][c][FIR_TAPS-1][3]
        );

        first_upper_r[l][c] <= first_high_r[l][c] + HIGH1_W'($signed(
            {1'b0, first_low_r[l][c][LOW1_W-1:FIELD_SPLIT]}
        ));
        first_fraction_r[l][c] <= first_low_r[l][c][FIELD_SPLIT-1:COEF_FRAC];

        first_result_r[l][c] <= RESULT_W'($signed({first_upper_r[l][c], first_fraction_r[l][c]}));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result assembly
  // --------------------------------------------------------------------------
  localparam int ALIGN = FIR_LATENCY - 2;

  logic [ALIGN-1:0] align_first_r;
  logic [ALIGN-1:0] align_two_r;

  always_ff @(posedge i_clk) begin
    align_first_r <= {align_first_r[ALIGN-2:0], stage7_first_r};
    align_two_r   <= {align_two_r[ALIGN-2:0], stage7_two_r};
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        o_result[l][c]       = align_first_r[ALIGN-1] ? first_result_r[l][c] : tree_low_r[l][c];
        o_result[LANES+l][c] = align_two_r[ALIGN-1] ? tree_r[l][c] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  // Both slots can never claim the multipliers in one cycle
  a_slot_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_a && slot_b));

  // A borrowed cycle carries at most a line's second sample in slot A
  a_borrow_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_borrow && slot_a |-> !stage7_two_r && (stage6_bank_r == stage7_bank_r));

  // The tap-31 history is still empty when its multipliers are borrowed
  a_borrow_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_borrow |-> (slot_b ? history_high_r[0][0][FIR_TAPS-1] == '0
                               : history_low_r[0][0][FIR_TAPS-1] == '0));
`endif

endmodule
