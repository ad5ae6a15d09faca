// ============================================================================
// mbf_apod_recip.sv : reciprocal depth tracker for aperture zones
// ============================================================================

module mbf_apod_recip
  import mbf_pkg::*;
#(
    parameter int RECIP_W = 28,
    parameter int SEEDS   = 3
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Shadow line: seeds for its first zones
    input  logic                                         i_setup,
    input  depth_index_t                                 i_setup_start,
    input  logic         [DEPTH_STEP_W-1:0]              i_setup_step,
    output logic                                         o_seed_ready,
    output logic         [       SEEDS-1:0][RECIP_W-1:0] o_seed,
    // Running line
    input  logic                                         i_switch,
    input  logic                                         i_take,
    output logic                                         o_run_valid,
    output logic         [     RECIP_W-1:0]              o_run
);

  // Depth r in Q16.14; reciprocal y = floor(2^45 / max(r, 16))
  localparam int DEPTH_W = DEPTH_INDEX_W + DEPTH_STEP_W;
  localparam int ZONE_SHIFT = 4;
  localparam logic [DEPTH_W-1:0] DEPTH_FLOOR = DEPTH_W'(1) << 18;
  localparam int REM_W = DEPTH_W + 1;
  localparam int SEED_W = $clog2(SEEDS + 1);
  localparam int DIV_CYCLES = RECIP_W / 2;
  localparam int DIV_COUNT_W = $clog2(DIV_CYCLES);
  localparam logic [DIV_COUNT_W-1:0] DIV_LAST = DIV_COUNT_W'(DIV_CYCLES - 1);
  localparam int DIGIT_W = 8;
  localparam int DIGITS = 4;
  localparam int PRODUCT_W_FULL = RECIP_W + DIGIT_W * DIGITS;
  localparam int ERROR_SHIFT = 15;
  localparam int ERROR_W = 32;
  localparam int MULTIPLIER_W = DIGITS * DIGIT_W;
  localparam int RUN_CYCLES = 2 * DIGITS + 5;

  function automatic logic [DEPTH_W-1:0] depth_floor(logic [DEPTH_W-1:0] depth);
    return (depth < DEPTH_FLOOR) ? DEPTH_FLOOR : depth;
  endfunction

  // --------------------------------------------------------------------------
  // Seeds: restoring division, two quotient bits per cycle
  // --------------------------------------------------------------------------
  localparam int TRIAL_W = REM_W + 3;
  localparam int TRIPLE_W = DEPTH_W + 2;

  typedef logic signed [TRIAL_W-1:0] trial_t;

  typedef enum logic [1:0] {
    SEED_IDLE,
    SEED_DEPTH,
    SEED_FLOOR,
    SEED_DIVIDE
  } seed_state_e;

  seed_state_e                                  seed_state_r;
  depth_index_t                                 seed_start_r;
  logic         [DEPTH_STEP_W-1:0]              seed_step_r;
  logic         [     DEPTH_W-1:0]              seed_depth_r;
  logic         [      SEED_W-1:0]              seed_index_r;
  logic         [ DIV_COUNT_W-1:0]              div_count_r;
  logic         [       REM_W-1:0]              remainder_r;
  logic         [     RECIP_W-3:0]              quotient_r;
  logic         [       SEEDS-1:0][RECIP_W-1:0] seed_r;
  logic                                         seed_ready_r;
  logic         [     DEPTH_W-1:0]              divisor_r;
  logic         [    TRIPLE_W-1:0]              divisor_triple_r;
  logic         [     DEPTH_W-1:0]              next_divisor;
  logic         [    TRIPLE_W-1:0]              next_triple;
  logic         [     DEPTH_W-1:0]              zone_depth_step;

  logic         [       REM_W-1:0]              remainder_b;
  logic                                         digit_a;
  logic                                         digit_b;

  assign next_divisor    = depth_floor(seed_depth_r);
  assign next_triple     = TRIPLE_W'(next_divisor) + TRIPLE_W'({next_divisor, 1'b0});
  assign zone_depth_step = DEPTH_W'(seed_step_r) << ZONE_SHIFT;

  // 4r is compared with d, 2d and 3d side by side, which gives the bits and
  // remainder of two single steps in the depth of one subtraction. The
  // divisor and its triple are registered a cycle ahead of each seed, so
  // seed_depth_r already holds the depth of the next seed while one divides.
  always_comb begin
    trial_t four;
    trial_t minus_one;
    trial_t minus_two;
    trial_t minus_three;
    four        = trial_t'({remainder_r, 2'b00});
    minus_one   = four - trial_t'(divisor_r);
    minus_two   = four - trial_t'({divisor_r, 1'b0});
    minus_three = four - trial_t'(divisor_triple_r);
    if (!minus_three[TRIAL_W-1]) begin
      remainder_b = minus_three[REM_W-1:0];
      {digit_a, digit_b} = 2'b11;
    end else if (!minus_two[TRIAL_W-1]) begin
      remainder_b = minus_two[REM_W-1:0];
      {digit_a, digit_b} = 2'b10;
    end else if (!minus_one[TRIAL_W-1]) begin
      remainder_b = minus_one[REM_W-1:0];
      {digit_a, digit_b} = 2'b01;
    end else begin
      remainder_b = four[REM_W-1:0];
      {digit_a, digit_b} = 2'b00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_state_r     <= SEED_IDLE;
      seed_start_r     <= '0;
      seed_step_r      <= '0;
      seed_depth_r     <= '0;
      divisor_r        <= '0;
      divisor_triple_r <= '0;
      seed_index_r     <= '0;
      div_count_r      <= '0;
      remainder_r      <= '0;
      quotient_r       <= '0;
      seed_r           <= '0;
      seed_ready_r     <= 1'b0;
    end else begin
      // A new setup restarts the seeds, since a tap line may start before they finish
      if (i_setup) begin
        seed_start_r <= i_setup_start;
        seed_step_r  <= i_setup_step;
        seed_ready_r <= 1'b0;
        seed_state_r <= SEED_DEPTH;
      end else begin
        case (seed_state_r)
          SEED_IDLE: begin
          end

          SEED_DEPTH: begin
            seed_depth_r <= seed_start_r * seed_step_r;
            seed_index_r <= '0;
            seed_state_r <= SEED_FLOOR;
          end

          SEED_FLOOR: begin
            divisor_r        <= next_divisor;
            divisor_triple_r <= next_triple;
            seed_depth_r     <= seed_depth_r + zone_depth_step;
            div_count_r      <= '0;
            remainder_r      <= REM_W'(1) << 17;
            seed_state_r     <= SEED_DIVIDE;
          end

          default: begin
            remainder_r <= remainder_b;
            quotient_r  <= {quotient_r[RECIP_W-5:0], digit_a, digit_b};
            div_count_r <= div_count_r + 1'b1;
            if (div_count_r == DIV_LAST) begin
              seed_r[seed_index_r] <= {quotient_r, digit_a, digit_b};
              seed_index_r         <= seed_index_r + 1'b1;
              div_count_r          <= '0;
              remainder_r          <= REM_W'(1) << 17;
              if (seed_index_r == SEED_W'(SEEDS - 1)) begin
                seed_ready_r <= 1'b1;
                seed_state_r <= SEED_IDLE;
              end else begin
                divisor_r        <= next_divisor;
                divisor_triple_r <= next_triple;
                seed_depth_r     <= seed_depth_r + zone_depth_step;
              end
            end
          end
        endcase
      end
    end
  end

  assign o_seed_ready = seed_ready_r;
  assign o_seed       = seed_r;

  // --------------------------------------------------------------------------
  // Running line: one Newton step per zone, y' = y (2 - r y)
  // --------------------------------------------------------------------------
  // Each product is formed whole in three registered stages: the 14-by-8-bit
  // piece products, their sum in two halves at PRODUCT_LOW_W and the join.
  // The states still count four cycles a product, so a step takes 13 cycles
  // from i_take and the product is in product_r two cycles before it is read.
  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_PRODUCT,
    RUN_PRODUCT_SUM,
    RUN_ERROR,
    RUN_CORRECT,
    RUN_CORRECT_SUM,
    RUN_RESULT
  } run_state_e;

  localparam int RECIP_PIECE_W = RECIP_W / 2;
  localparam int RECIP_PIECES = RECIP_W / RECIP_PIECE_W;
  localparam int PIECES = RECIP_PIECES * DIGITS;
  localparam int PIECE_PRODUCT_W = RECIP_PIECE_W + DIGIT_W;
  localparam int PRODUCT_LOW_W = PRODUCT_W_FULL / 2;
  localparam int PRODUCT_HIGH_W = PRODUCT_W_FULL - PRODUCT_LOW_W;
  localparam int LOW_SUM_W = PRODUCT_LOW_W + $clog2(PIECES + 1);

  run_state_e                       run_state_r;
  logic       [   DEPTH_STEP_W-1:0] run_step_r;
  logic       [        DEPTH_W-1:0] run_depth_r;
  logic       [        RECIP_W-1:0] run_recip_r;
  logic       [        RECIP_W-1:0] run_copy_r;
  logic                             run_valid_r;
  logic       [ $clog2(DIGITS)-1:0] step_count_r;
  logic       [   MULTIPLIER_W-1:0] multiplier_r;
  logic       [PIECE_PRODUCT_W-1:0] piece_r         [PIECES];
  logic                             product_valid_r;
  logic       [      LOW_SUM_W-1:0] low_sum;
  logic       [ PRODUCT_HIGH_W-1:0] high_sum;
  logic       [      LOW_SUM_W-1:0] low_sum_r;
  logic       [ PRODUCT_HIGH_W-1:0] high_sum_r;
  logic                             sum_valid_r;
  logic       [ PRODUCT_W_FULL-1:0] product_r;
  logic       [        ERROR_W-1:0] correction;
  logic       [        RECIP_W-1:0] result;

  // r y is near 2^45, so 2^46 - r y carries the correction with 30 fraction bits
  assign correction = ERROR_W'((((PRODUCT_W_FULL + 1)'(1) << 46)
                    - (PRODUCT_W_FULL + 1)'(product_r)) >> ERROR_SHIFT);
  assign result = RECIP_W'(product_r >> (46 - ERROR_SHIFT - 1));

  // Piece products
  always_ff @(posedge i_clk) begin
    if (run_state_r == RUN_PRODUCT || run_state_r == RUN_CORRECT) begin
      for (int i = 0; i < RECIP_PIECES; i++) begin
        for (int j = 0; j < DIGITS; j++) begin
          piece_r[i*DIGITS+j] <= run_recip_r[i*RECIP_PIECE_W+:RECIP_PIECE_W]
                                 * multiplier_r[j*DIGIT_W+:DIGIT_W];
        end
      end
    end
  end

  // Sum in two halves
  always_comb begin
    logic [PRODUCT_W_FULL-1:0] term;
    low_sum  = '0;
    high_sum = '0;
    for (int i = 0; i < RECIP_PIECES; i++) begin
      for (int j = 0; j < DIGITS; j++) begin
        term     = PRODUCT_W_FULL'(piece_r[i*DIGITS+j]) << (i * RECIP_PIECE_W + j * DIGIT_W);
        low_sum  = low_sum + LOW_SUM_W'(term[PRODUCT_LOW_W-1:0]);
        high_sum = high_sum + term[PRODUCT_W_FULL-1:PRODUCT_LOW_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (product_valid_r) begin
      low_sum_r  <= low_sum;
      high_sum_r <= high_sum;
    end
  end

  // Join
  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      product_r <= {
        high_sum_r + PRODUCT_HIGH_W'(low_sum_r[LOW_SUM_W-1:PRODUCT_LOW_W]),
        low_sum_r[PRODUCT_LOW_W-1:0]
      };
    end
  end

  // run_depth_r holds the depth of the zone that the next step is for, so
  // i_take loads the multiplier without an adder in its path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_state_r     <= RUN_IDLE;
      run_step_r      <= '0;
      run_depth_r     <= '0;
      run_recip_r     <= '0;
      run_copy_r      <= '0;
      run_valid_r     <= 1'b0;
      step_count_r    <= '0;
      multiplier_r    <= '0;
      product_valid_r <= 1'b0;
      sum_valid_r     <= 1'b0;
    end else if (i_switch) begin
      run_state_r     <= RUN_IDLE;
      run_step_r      <= seed_step_r;
      run_depth_r     <= seed_depth_r;
      run_recip_r     <= seed_r[SEEDS-1];
      run_copy_r      <= seed_r[SEEDS-1];
      run_valid_r     <= 1'b1;
      product_valid_r <= 1'b0;
      sum_valid_r     <= 1'b0;
    end else begin
      product_valid_r <= run_state_r == RUN_PRODUCT || run_state_r == RUN_CORRECT;
      sum_valid_r     <= product_valid_r;

      case (run_state_r)
        RUN_IDLE: begin
          if (i_take) begin
            run_depth_r  <= run_depth_r + (DEPTH_W'(run_step_r) << ZONE_SHIFT);
            multiplier_r <= MULTIPLIER_W'(depth_floor(run_depth_r));
            step_count_r <= '0;
            run_valid_r  <= 1'b0;
            run_state_r  <= RUN_PRODUCT;
          end
        end

        RUN_PRODUCT, RUN_CORRECT: begin
          step_count_r <= step_count_r + 1'b1;
          if (&step_count_r) begin
            run_state_r <= (run_state_r == RUN_PRODUCT) ? RUN_PRODUCT_SUM : RUN_CORRECT_SUM;
          end
        end

        RUN_PRODUCT_SUM: begin
          run_state_r <= RUN_ERROR;
        end

        RUN_ERROR: begin
          multiplier_r <= correction;
          run_state_r  <= RUN_CORRECT;
        end

        RUN_CORRECT_SUM: begin
          run_state_r <= RUN_RESULT;
        end

        default: begin
          run_recip_r <= result;
          run_copy_r  <= result;
          run_valid_r <= 1'b1;
          run_state_r <= RUN_IDLE;
        end
      endcase
    end
  end

  // The copy drives the far logic, so that run_recip_r stays near its multiplier
  assign o_run_valid = run_valid_r;
  assign o_run       = run_copy_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> run_valid_r);

  // The next take can come 15 cycles after i_take, on the first zone of a line.
  // Reset at edge A + 1 ends the step of a take seen in the cycle that starts
  // at edge A. The disable condition misses that take after a reset of one
  // edge, so the sampled reset register leaves it out.
  a_run_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_take |-> ##[1:RUN_CYCLES] run_valid_r);

  a_run_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_valid_r |-> run_copy_r == run_recip_r);

  // While a seed divides, seed_depth_r is one zone ahead of its divisor
  a_seed_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seed_state_r == SEED_DIVIDE |-> divisor_r == depth_floor(
      seed_depth_r - zone_depth_step
  ) && divisor_triple_r == TRIPLE_W'(divisor_r) + TRIPLE_W'({divisor_r, 1'b0}));

  a_product_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_state_r == RUN_IDLE || run_state_r == RUN_ERROR || run_state_r == RUN_RESULT
      |-> !product_valid_r);

  // The error term and the result read a product of the operands they hold
  a_product_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_state_r == RUN_ERROR || run_state_r == RUN_RESULT
      |-> product_r == PRODUCT_W_FULL'(run_recip_r) * PRODUCT_W_FULL'(multiplier_r));
`endif

endmodule
