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
    localparam int PROD_W   = DATA_W + FIR_COEF_W,
    localparam int SUM1_W   = PROD_W + 2,
    localparam int SUM2_W   = PROD_W + 4,
    localparam int ACC_W    = PROD_W + 5,
    localparam int COEF_FRAC = FIR_COEF_W - 2,
    localparam int COEF_SPLIT = FIR_COEF_W / 2,
    localparam int LOW_PROD_W = DATA_W + COEF_SPLIT + 1,
    localparam int HIGH_PROD_W = DATA_W + FIR_COEF_W - COEF_SPLIT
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
  typedef logic signed [PROD_W-1:0] prod_t;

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
  // Every multiplier forms two partial products, one for each half of the
  // coefficient, and the adder tree adds them in. This keeps a short final
  // adder behind each multiplier.
  typedef logic signed [LOW_PROD_W-1:0] low_prod_t;
  typedef logic signed [HIGH_PROD_W-1:0] high_prod_t;

  low_prod_t  product_low_r [LANES][COMPS][FIR_TAPS];
  high_prod_t product_high_r[LANES][COMPS][FIR_TAPS];
  logic       borrow_r;

  always_ff @(posedge i_clk) begin
    borrow_r <= operand_borrow_r;
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        for (int t = 0; t < FIR_TAPS; t++) begin
          product_low_r[l][c][t] <= LOW_PROD_W'(operand_r[l][c][t]) * $signed(
              {1'b0, coef_r[t][COEF_SPLIT-1:0]}
          );
          product_high_r[l][c][t] <= HIGH_PROD_W'(operand_r[l][c][t]) * HIGH_PROD_W'($signed(
              coef_r[t][FIR_COEF_W-1:COEF_SPLIT]
          ));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Adder tree
  // --------------------------------------------------------------------------
  logic signed [  SUM1_W-1:0] sum1_r    [LANES][COMPS] [GROUPS];
  logic signed [  SUM2_W-1:0] sum2_r    [LANES][COMPS] [     2];
  logic signed [RESULT_W-1:0] tree_r    [LANES][COMPS];
  logic signed [RESULT_W-1:0] tree_low_r[LANES][COMPS];

  logic signed [  SUM1_W-1:0] group_sum [LANES][COMPS] [GROUPS];
  logic signed [  SUM1_W-1:0] last_term [LANES][COMPS];

  // A borrowed cycle leaves the tap-31 product out of the tree
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        for (int g = 0; g < GROUPS; g++) begin
          group_sum[l][c][g] = '0;
          for (int k = 0; k < 4; k++) begin
            if (!(borrow_r && (4 * g + k == FIR_TAPS - 1))) begin
              group_sum[l][c][g] += (SUM1_W'(product_high_r[l][c][4*g+k]) <<< COEF_SPLIT)
                  + SUM1_W'(product_low_r[l][c][4*g+k]);
            end
          end
        end
        last_term[l][c] = (SUM1_W'(product_high_r[l][c][FIR_TAPS-1]) <<< COEF_SPLIT)
            + SUM1_W'(product_low_r[l][c][FIR_TAPS-1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        sum1_r[l][c] <= group_sum[l][c];
        for (int h = 0; h < 2; h++) begin
          sum2_r[l][c][h] <= SUM2_W'(sum1_r[l][c][4*h]) + SUM2_W'(sum1_r[l][c][4*h+1])
              + SUM2_W'(sum1_r[l][c][4*h+2]) + SUM2_W'(sum1_r[l][c][4*h+3]);
        end
        tree_r[l][c]     <= RESULT_W'((ACC_W'(sum2_r[l][c][0]) + ACC_W'(sum2_r[l][c][1])
            + ACC_W'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC);
        tree_low_r[l][c] <= tree_r[l][c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // First-sample path on the borrowed multipliers
  // --------------------------------------------------------------------------
  prod_t                      first_prod1_r [LANES][COMPS];
  prod_t                      first_prod2_r [LANES][COMPS];
  logic signed [RESULT_W-1:0] first_result_r[LANES][COMPS];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < COMPS; c++) begin
        first_prod1_r[l][c] <= PROD_W'(last_term[l][c]);
        first_prod2_r[l][c] <= first_prod1_r[l][c];
        first_result_r[l][c] <= RESULT_W'((ACC_W'(first_prod2_r[l][c])
            + ACC_W'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC);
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
