// ============================================================================
// mbf_apod_accept.sv : accepted zone interval of every element-beam pair
// ============================================================================

module mbf_apod_accept
  import mbf_pkg::*;
#(
    parameter int DIFF_W   = 23,
    parameter int SIN_W    = 13,
    parameter int OFFSET_W = 23,
    parameter int STEP_W   = 22,
    parameter int ZONE_W   = 13
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Line constants
    input  logic    [ CUTOFF_W-1:0]               i_cos,
    input  logic    [    SIN_W-1:0]               i_sin,
    input  logic    [NUM_BEAMS-1:0][OFFSET_W-1:0] i_offset_x,
    input  logic    [NUM_BEAMS-1:0][OFFSET_W-1:0] i_offset_z,
    input  logic    [NUM_BEAMS-1:0][  STEP_W-1:0] i_step_x,
    input  logic    [NUM_BEAMS-1:0][  STEP_W-1:0] i_step_z,
    // A0: element, offsets from the beam origins in Q.6
    input  logic                                  i_valid,
    input  logic    [CHANNEL_W-1:0]               i_channel,
    input  normal_t                               i_normal_sin,
    input  normal_t                               i_normal_cos,
    input  logic    [NUM_BEAMS-1:0][  DIFF_W-1:0] i_diff_x,
    input  logic    [NUM_BEAMS-1:0][  DIFF_W-1:0] i_diff_z,
    // A10: accepted zones, {first, last} per beam
    output logic                                  o_valid,
    output logic    [CHANNEL_W-1:0]               o_channel,
    output logic    [NUM_BEAMS-1:0][2*ZONE_W-1:0] o_bounds
);

  localparam int EDGES = 2;
  localparam int ROTATE_SHIFT = NORMAL_FRAC;
  localparam int PRODUCT_SHIFT = 12;
  localparam int FACTOR_W = SIN_W + 1;
  localparam int ROTATED_W = NORMAL_W + FACTOR_W + 1;
  localparam int EDGE_W = ROTATED_W - ROTATE_SHIFT;
  localparam int V_W = DIFF_W + 1;
  localparam int C_TERM_W = EDGE_W + V_W;
  localparam int A_TERM_W = EDGE_W + STEP_W;
  localparam int C_FULL_W = C_TERM_W + 1;
  localparam int A_FULL_W = A_TERM_W + 1;
  localparam int C_W = C_FULL_W - PRODUCT_SHIFT;
  localparam int A_W = A_FULL_W - PRODUCT_SHIFT;
  localparam int DIV_W = A_W - 1;
  localparam int EDGE_LOW_W = 8;
  localparam int EDGE_PART_W = EDGE_W - EDGE_LOW_W;
  localparam int STEP_LOW_W = STEP_W / 2;
  localparam int V_LOW_W = V_W / 2;
  localparam int A_PIECE_W = EDGE_PART_W + STEP_LOW_W + 2;
  localparam int C_PIECE_W = EDGE_PART_W + V_LOW_W + 2;
  localparam int REM_W = DIV_W + 1;
  localparam int TRIAL_W = DIV_W + 3;
  localparam int FEED_W = 3;
  localparam int DIGITS = (ZONE_W - 1) / 2;
  localparam int STAGE_DIGITS = 1;
  localparam int STAGES = DIGITS / STAGE_DIGITS;
  localparam int FIRST_STAGE = 4;
  localparam int LAST_STAGE = FIRST_STAGE + STAGES;
  localparam logic [ZONE_W-1:0] ZONE_LAST = '1;

  typedef logic signed [TRIAL_W-1:0] trial_t;

  typedef struct packed {
    logic [DIV_W-1:0]  remainder;
    logic [DIV_W-1:0]  divisor;
    logic [DIV_W+1:0]  triple;
    logic [ZONE_W-1:0] quotient;
    logic [FEED_W-1:0] feed;
    logic              a_pos;
    logic              a_neg;
    logic              c_neg;
    logic              saturated;
  } division_t;

  typedef division_t [NUM_BEAMS-1:0][EDGES-1:0] division_set_t;

  // --------------------------------------------------------------------------
  // A1: cone edges and offset of the zone-0 focus from the element
  // --------------------------------------------------------------------------
  // Edge 0 is the normal turned by +acos(c), edge 1 the negated normal turned
  // by -acos(c), so that F - E inside the cone has cross(edge, F - E) >= 0
  // on both.
  logic        [          3:1]                valid_r;
  logic        [          3:1][CHANNEL_W-1:0] channel_r;
  logic signed [   EDGE_W-1:0]                edge_x_r  [    EDGES];
  logic signed [   EDGE_W-1:0]                edge_z_r  [    EDGES];
  logic signed [      V_W-1:0]                focus_x_r [NUM_BEAMS];
  logic signed [      V_W-1:0]                focus_z_r [NUM_BEAMS];
  logic signed [ROTATED_W-1:0]                sin_c;
  logic signed [ROTATED_W-1:0]                cos_c;
  logic signed [ROTATED_W-1:0]                sin_s;
  logic signed [ROTATED_W-1:0]                cos_s;
  logic signed [ FACTOR_W-1:0]                factor_c;
  logic signed [ FACTOR_W-1:0]                factor_s;

  assign factor_c = $signed({2'b00, i_cos});
  assign factor_s = $signed({1'b0, i_sin});
  assign sin_c    = i_normal_sin * factor_c;
  assign cos_c    = i_normal_cos * factor_c;
  assign sin_s    = i_normal_sin * factor_s;
  assign cos_s    = i_normal_cos * factor_s;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    channel_r   <= {channel_r[2:1], i_channel};
    edge_x_r[0] <= EDGE_W'((sin_c + cos_s) >>> ROTATE_SHIFT);
    edge_z_r[0] <= EDGE_W'((cos_c - sin_s) >>> ROTATE_SHIFT);
    edge_x_r[1] <= EDGE_W'((cos_s - sin_c) >>> ROTATE_SHIFT);
    edge_z_r[1] <= EDGE_W'((-(cos_c + sin_s)) >>> ROTATE_SHIFT);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      focus_x_r[b] <= V_W'($signed(i_offset_x[b])) - V_W'($signed(i_diff_x[b]));
      focus_z_r[b] <= V_W'($signed(i_offset_z[b])) - V_W'($signed(i_diff_z[b]));
    end
  end

  // --------------------------------------------------------------------------
  // A2 and A3: cross products, z A + C 2^10 >= 0 accepts zone z on an edge
  // --------------------------------------------------------------------------
  // A2 forms the cross products of the upper and lower parts of edge and
  // operand separately, and A3 adds them up in their weights.
  logic signed [EDGE_PART_W-1:0] edge_x_high  [    EDGES];
  logic signed [EDGE_PART_W-1:0] edge_z_high  [    EDGES];
  logic signed [   EDGE_LOW_W:0] edge_x_low   [    EDGES];
  logic signed [   EDGE_LOW_W:0] edge_z_low   [    EDGES];
  logic signed [  A_PIECE_W-1:0] slope_part_r [NUM_BEAMS] [EDGES] [4];
  logic signed [  C_PIECE_W-1:0] offset_part_r[NUM_BEAMS] [EDGES] [4];
  logic signed [        A_W-1:0] slope_r      [NUM_BEAMS] [EDGES];
  logic signed [        C_W-1:0] offset_r     [NUM_BEAMS] [EDGES];

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      edge_x_high[e] = edge_x_r[e][EDGE_W-1:EDGE_LOW_W];
      edge_z_high[e] = edge_z_r[e][EDGE_W-1:EDGE_LOW_W];
      edge_x_low[e]  = $signed({1'b0, edge_x_r[e][EDGE_LOW_W-1:0]});
      edge_z_low[e]  = $signed({1'b0, edge_z_r[e][EDGE_LOW_W-1:0]});
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      logic signed [STEP_W-STEP_LOW_W-1:0] step_x_high;
      logic signed [STEP_W-STEP_LOW_W-1:0] step_z_high;
      logic signed [         STEP_LOW_W:0] step_x_low;
      logic signed [         STEP_LOW_W:0] step_z_low;
      logic signed [      V_W-V_LOW_W-1:0] focus_x_high;
      logic signed [      V_W-V_LOW_W-1:0] focus_z_high;
      logic signed [            V_LOW_W:0] focus_x_low;
      logic signed [            V_LOW_W:0] focus_z_low;
      step_x_high  = i_step_x[b][STEP_W-1:STEP_LOW_W];
      step_z_high  = i_step_z[b][STEP_W-1:STEP_LOW_W];
      step_x_low   = $signed({1'b0, i_step_x[b][STEP_LOW_W-1:0]});
      step_z_low   = $signed({1'b0, i_step_z[b][STEP_LOW_W-1:0]});
      focus_x_high = focus_x_r[b][V_W-1:V_LOW_W];
      focus_z_high = focus_z_r[b][V_W-1:V_LOW_W];
      focus_x_low  = $signed({1'b0, focus_x_r[b][V_LOW_W-1:0]});
      focus_z_low  = $signed({1'b0, focus_z_r[b][V_LOW_W-1:0]});
      for (int e = 0; e < EDGES; e++) begin
        logic signed [A_FULL_W-1:0] slope_full;
        logic signed [C_FULL_W-1:0] offset_full;

        // Parts of the edge by parts of the operand: high-high, high-low,
        // low-high and low-low
        slope_part_r[b][e][0]  <= A_PIECE_W'(edge_x_high[e]) * A_PIECE_W'(step_z_high)
                                - A_PIECE_W'(edge_z_high[e]) * A_PIECE_W'(step_x_high);
        slope_part_r[b][e][1]  <= A_PIECE_W'(edge_x_high[e]) * A_PIECE_W'(step_z_low)
                                - A_PIECE_W'(edge_z_high[e]) * A_PIECE_W'(step_x_low);
        slope_part_r[b][e][2]  <= A_PIECE_W'(edge_x_low[e]) * A_PIECE_W'(step_z_high)
                                - A_PIECE_W'(edge_z_low[e]) * A_PIECE_W'(step_x_high);
        slope_part_r[b][e][3]  <= A_PIECE_W'(edge_x_low[e]) * A_PIECE_W'(step_z_low)
                                - A_PIECE_W'(edge_z_low[e]) * A_PIECE_W'(step_x_low);
        offset_part_r[b][e][0] <= C_PIECE_W'(edge_x_high[e]) * C_PIECE_W'(focus_z_high)
                                - C_PIECE_W'(edge_z_high[e]) * C_PIECE_W'(focus_x_high);
        offset_part_r[b][e][1] <= C_PIECE_W'(edge_x_high[e]) * C_PIECE_W'(focus_z_low)
                                - C_PIECE_W'(edge_z_high[e]) * C_PIECE_W'(focus_x_low);
        offset_part_r[b][e][2] <= C_PIECE_W'(edge_x_low[e]) * C_PIECE_W'(focus_z_high)
                                - C_PIECE_W'(edge_z_low[e]) * C_PIECE_W'(focus_x_high);
        offset_part_r[b][e][3] <= C_PIECE_W'(edge_x_low[e]) * C_PIECE_W'(focus_z_low)
                                - C_PIECE_W'(edge_z_low[e]) * C_PIECE_W'(focus_x_low);

        slope_full  = (A_FULL_W'(slope_part_r[b][e][0]) <<< (EDGE_LOW_W + STEP_LOW_W))
                    + (A_FULL_W'(slope_part_r[b][e][1]) <<< EDGE_LOW_W)
                    + (A_FULL_W'(slope_part_r[b][e][2]) <<< STEP_LOW_W)
                    + A_FULL_W'(slope_part_r[b][e][3]);
        offset_full = (C_FULL_W'(offset_part_r[b][e][0]) <<< (EDGE_LOW_W + V_LOW_W))
                    + (C_FULL_W'(offset_part_r[b][e][1]) <<< EDGE_LOW_W)
                    + (C_FULL_W'(offset_part_r[b][e][2]) <<< V_LOW_W)
                    + C_FULL_W'(offset_part_r[b][e][3]);
        slope_r[b][e]  <= A_W'(slope_full >>> PRODUCT_SHIFT);
        offset_r[b][e] <= C_W'(offset_full >>> PRODUCT_SHIFT);
      end
    end
  end

  // --------------------------------------------------------------------------
  // A4: operands of |C| 2^10 / |A|
  // --------------------------------------------------------------------------
  logic          [LAST_STAGE:FIRST_STAGE]                stage_valid_r;
  logic          [LAST_STAGE:FIRST_STAGE][CHANNEL_W-1:0] stage_channel_r;
  division_set_t                                         division_r      [FIRST_STAGE:LAST_STAGE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LAST_STAGE-1:FIRST_STAGE], valid_r[3]};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_channel_r <= {stage_channel_r[LAST_STAGE-1:FIRST_STAGE], channel_r[3]};
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int e = 0; e < EDGES; e++) begin
        logic [A_W-1:0] slope_abs;
        logic [C_W-1:0] offset_abs;
        slope_abs  = slope_r[b][e][A_W-1] ? -slope_r[b][e] : slope_r[b][e];
        offset_abs = offset_r[b][e][C_W-1] ? -offset_r[b][e] : offset_r[b][e];
        division_r[FIRST_STAGE][b][e].divisor <= DIV_W'(slope_abs);
        division_r[FIRST_STAGE][b][e].triple <= (DIV_W + 2)'(DIV_W'(slope_abs))
                                              + ((DIV_W + 2)'(DIV_W'(slope_abs)) << 1);
        division_r[FIRST_STAGE][b][e].remainder <= DIV_W'(offset_abs >> FEED_W);
        division_r[FIRST_STAGE][b][e].feed <= offset_abs[FEED_W-1:0];
        division_r[FIRST_STAGE][b][e].quotient <= '0;
        division_r[FIRST_STAGE][b][e].a_pos <= !slope_r[b][e][A_W-1] && |slope_r[b][e];
        division_r[FIRST_STAGE][b][e].a_neg <= slope_r[b][e][A_W-1];
        division_r[FIRST_STAGE][b][e].c_neg <= offset_r[b][e][C_W-1];
        division_r[FIRST_STAGE][b][e].saturated <= (C_W + 4)'(offset_abs) >= ((C_W + 4)'(slope_abs) << FEED_W);
      end
    end

    // A5 on: two quotient bits per digit
    for (int s = FIRST_STAGE + 1; s <= LAST_STAGE; s++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        for (int e = 0; e < EDGES; e++) begin
          division_t value;
          value = division_r[s-1][b][e];
          for (int k = 0; k < STAGE_DIGITS; k++) begin
            value = divide_digit(value);
          end
          division_r[s][b][e] <= value;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Restoring division, two steps at once
  // --------------------------------------------------------------------------
  // 4r is compared with d, 2d and 3d side by side, which gives the bits and
  // remainder of two single steps in the depth of one subtraction. The
  // multiple 3d is formed once, with the operands.
  function automatic division_t divide_digit(division_t value);
    division_t       next;
    trial_t          four;
    trial_t          minus_one;
    trial_t          minus_two;
    trial_t          minus_three;
    logic      [1:0] digit;
    next        = value;
    four        = trial_t'({value.remainder, value.feed[FEED_W-1-:2]});
    minus_one   = four - trial_t'(value.divisor);
    minus_two   = four - trial_t'({value.divisor, 1'b0});
    minus_three = four - trial_t'(value.triple);
    next.feed   = value.feed << 2;
    if (!minus_three[TRIAL_W-1]) begin
      next.remainder = minus_three[DIV_W-1:0];
      digit          = 2'b11;
    end else if (!minus_two[TRIAL_W-1]) begin
      next.remainder = minus_two[DIV_W-1:0];
      digit          = 2'b10;
    end else if (!minus_one[TRIAL_W-1]) begin
      next.remainder = minus_one[DIV_W-1:0];
      digit          = 2'b01;
    end else begin
      next.remainder = four[DIV_W-1:0];
      digit          = 2'b00;
    end
    next.quotient = {value.quotient[ZONE_W-3:0], digit};
    return next;
  endfunction

  // --------------------------------------------------------------------------
  // Last quotient bit, bounds of each edge and of the pair
  // --------------------------------------------------------------------------
  // The last stage has no use for the multiple
  logic unused_triple;

  always_comb begin
    unused_triple = 1'b0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      logic [ZONE_W-1:0] first;
      logic [ZONE_W-1:0] last;
      first = '0;
      last  = ZONE_LAST;
      for (int e = 0; e < EDGES; e++) begin
        division_t              value;
        logic      [ REM_W-1:0] shifted;
        logic                   digit;
        logic      [ZONE_W-1:0] quotient;
        logic                   inexact;
        logic      [ZONE_W-1:0] edge_first;
        logic      [ZONE_W-1:0] edge_last;
        logic                   never;
        value = division_r[LAST_STAGE][b][e];
        unused_triple ^= ^value.triple;
        shifted    = {value.remainder[REM_W-2:0], value.feed[FEED_W-1]};
        digit      = shifted >= REM_W'(value.divisor);
        quotient   = {value.quotient[ZONE_W-2:0], digit};
        inexact    = digit ? shifted != REM_W'(value.divisor) : |shifted;
        edge_first = '0;
        edge_last  = ZONE_LAST;
        never      = 1'b0;
        if (value.a_pos) begin
          if (value.c_neg) begin
            if (value.saturated || (&quotient && inexact)) begin
              edge_first = ZONE_LAST;
            end else begin
              edge_first = quotient + ZONE_W'(inexact);
            end
          end
        end else if (value.a_neg) begin
          if (value.c_neg) begin
            never = 1'b1;
          end else if (!value.saturated) begin
            edge_last = quotient;
          end
        end else begin
          never = value.c_neg;
        end
        if (never) begin
          edge_first = ZONE_LAST;
          edge_last  = '0;
        end
        if (edge_first > first) first = edge_first;
        if (edge_last < last) last = edge_last;
      end
      o_bounds[b] = {first, last};
    end
  end

  assign o_valid   = stage_valid_r[LAST_STAGE];
  assign o_channel = stage_channel_r[LAST_STAGE];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (ZONE_W % 2 == 1 && DIGITS % STAGE_DIGITS == 0)
    else
      $error("mbf_apod_accept: %0d digits do not split into stages of %0d", DIGITS, STAGE_DIGITS);
  end

  // Six digits have shifted out the feed bits and left the top bit free
  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_check
    for (genvar e = 0; e < EDGES; e++) begin : g_edge
      a_division_drained :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          stage_valid_r[LAST_STAGE] |-> division_r[LAST_STAGE][b][e].feed[FEED_W-2:0] == '0
          && !division_r[LAST_STAGE][b][e].quotient[ZONE_W-1]);

      a_remainder_below_divisor :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          stage_valid_r[LAST_STAGE] && !division_r[LAST_STAGE][b][e].saturated |->
          division_r[LAST_STAGE][b][e].remainder < division_r[LAST_STAGE][b][e].divisor);
    end
  end
`endif

endmodule
