// ============================================================================
// mbf_cordic.sv : pipelined CORDIC rotation
// ============================================================================

module mbf_cordic
  import mbf_pkg::*;
#(
    parameter int VALUE_W     = 24,
    parameter int PHASE_W     = 29,
    parameter int STEPS       = 14,
    parameter int STAGE_STEPS = 1,
    parameter int SHIFT       = 5,
    parameter int OUT_W       = PRODUCT_W
) (
    input  logic                      i_clk,
    input  logic signed [VALUE_W-1:0] i_value,
    input  logic        [PHASE_W-1:0] i_phase,
    output logic signed [  OUT_W-1:0] o_i,
    output logic signed [  OUT_W-1:0] o_q
);

  // Gain of 1.6468 needs one bit above the input
  localparam int XY_W = VALUE_W + 1;
  localparam int Z_W = PHASE_W - 1;

  // atan(2^-i) in units of 2^-PHASE_W of the full circle, for PHASE_W = 29
  localparam logic [Z_W-1:0] ATAN[14] = '{
      Z_W'(67108864),
      Z_W'(39616676),
      Z_W'(20932363),
      Z_W'(10625595),
      Z_W'(5333416),
      Z_W'(2669308),
      Z_W'(1334980),
      Z_W'(667531),
      Z_W'(333770),
      Z_W'(166886),
      Z_W'(83443),
      Z_W'(41722),
      Z_W'(20861),
      Z_W'(10430)
  };

  // Residual width ahead of step i. From step 1 on the residual is within
  // atan(2^-(i-1)) < 0.64 * 2^(28-i), so 29 - i bits hold it with margin.
  function automatic int angle_width(int step);
    return (PHASE_W - step < Z_W) ? PHASE_W - step : Z_W;
  endfunction

  // Rounding counts as one more step. A register follows every STAGE_STEPS
  // steps and the last one.
  function automatic bit registered(int step);
    return ((step + 1) % STAGE_STEPS == 0) || (step == STEPS);
  endfunction

  // --------------------------------------------------------------------------
  // Quadrant rotation and step 0
  // --------------------------------------------------------------------------
  // One of x0 and y0 is zero, so step 0 only picks the sign of w for the
  // other component.
  logic        [     1:0] quadrant;
  logic                   turn_up;
  logic signed [ Z_W-1:0] z_start;
  logic signed [ Z_W-1:0] z_step0;
  logic signed [XY_W-1:0] value_ext;
  logic signed [XY_W-1:0] value_neg;
  logic signed [XY_W-1:0] value_turn;
  logic signed [XY_W-1:0] value_back;
  logic signed [XY_W-1:0] x_step0;
  logic signed [XY_W-1:0] y_step0;

  // Nearest quarter turn, leaving a residual within +/-45 degrees
  assign quadrant   = i_phase[PHASE_W-1-:2] + 2'(i_phase[PHASE_W-3]);
  assign z_start    = Z_W'($signed(i_phase[PHASE_W-3:0]));
  assign turn_up    = !z_start[Z_W-1];
  assign z_step0    = turn_up ? z_start - ATAN[0] : z_start + ATAN[0];
  assign value_ext  = XY_W'(i_value);
  assign value_neg  = -value_ext;
  assign value_turn = turn_up ? value_ext : value_neg;
  assign value_back = turn_up ? value_neg : value_ext;

  always_comb begin
    case (quadrant)
      2'd0: begin
        x_step0 = value_ext;
        y_step0 = value_turn;
      end
      2'd1: begin
        x_step0 = value_back;
        y_step0 = value_ext;
      end
      2'd2: begin
        x_step0 = value_neg;
        y_step0 = value_back;
      end
      default: begin
        x_step0 = value_turn;
        y_step0 = value_neg;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Micro-rotations
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < STEPS; i++) begin : g_step
    localparam int ZOUT_W = angle_width(i + 1);

    logic signed [XY_W-1:0] x_nxt;
    logic signed [XY_W-1:0] y_nxt;
    logic signed [XY_W-1:0] x_out;
    logic signed [XY_W-1:0] y_out;

    if (i == 0) begin : g_quadrant
      assign x_nxt = x_step0;
      assign y_nxt = y_step0;
    end else begin : g_rotate
      localparam int ZIN_W = angle_width(i);

      logic signed [XY_W-1:0] x_in;
      logic signed [XY_W-1:0] y_in;
      logic signed [ZIN_W-1:0] z_in;
      logic up;

      assign x_in = g_step[i-1].x_out;
      assign y_in = g_step[i-1].y_out;
      assign z_in = g_step[i-1].g_angle.z_out;
      assign up   = !z_in[ZIN_W-1];

      always_comb begin
        if (up) begin
          x_nxt = x_in - (y_in >>> i);
          y_nxt = y_in + (x_in >>> i);
        end else begin
          x_nxt = x_in + (y_in >>> i);
          y_nxt = y_in - (x_in >>> i);
        end
      end
    end

    if (registered(i)) begin : g_register
      always_ff @(posedge i_clk) begin
        x_out <= x_nxt;
        y_out <= y_nxt;
      end
    end else begin : g_pass
      assign x_out = x_nxt;
      assign y_out = y_nxt;
    end

    // The last residual angle is not needed
    if (i < STEPS - 1) begin : g_angle
      logic signed [ZOUT_W-1:0] z_nxt;
      logic signed [ZOUT_W-1:0] z_out;

      if (i == 0) begin : g_first
        assign z_nxt = z_step0;
      end else begin : g_next
        localparam logic signed [ZOUT_W-1:0] ANGLE = ATAN[i][ZOUT_W-1:0];

        logic signed [ZOUT_W-1:0] z_low;

        assign z_low = g_step[i].g_rotate.z_in[ZOUT_W-1:0];
        assign z_nxt = g_step[i].g_rotate.up ? z_low - ANGLE : z_low + ANGLE;
      end

      if (registered(i)) begin : g_angle_register
        always_ff @(posedge i_clk) begin
          z_out <= z_nxt;
        end
      end else begin : g_angle_pass
        assign z_out = z_nxt;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Round half up to the product width
  // --------------------------------------------------------------------------
  localparam logic signed [XY_W:0] HALF = (XY_W + 1)'(1) <<< (SHIFT - 1);

  logic signed [XY_W:0] x_biased;
  logic signed [XY_W:0] y_biased;

  assign x_biased = (XY_W + 1)'(g_step[STEPS-1].x_out) + HALF;
  assign y_biased = (XY_W + 1)'(g_step[STEPS-1].y_out) + HALF;

  always_ff @(posedge i_clk) begin
    o_i <= OUT_W'(x_biased >>> SHIFT);
    o_q <= OUT_W'(y_biased >>> SHIFT);
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (PHASE_W == 29 && STEPS >= 2 && STEPS <= 14)
    else $error("mbf_cordic: angle table is for PHASE_W = 29 and 2 to 14 steps");
    assert (STAGE_STEPS >= 1)
    else $error("mbf_cordic: %0d steps per stage", STAGE_STEPS);
  end
`endif

endmodule
