// ============================================================================
// mbf_cordic.sv : pipelined CORDIC rotation, one step per cycle
// ============================================================================

module mbf_cordic
  import mbf_pkg::*;
#(
    parameter int VALUE_W = 24,
    parameter int PHASE_W = 29,
    parameter int STEPS   = 14,
    parameter int SHIFT   = 5,
    parameter int OUT_W   = PRODUCT_W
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

  logic signed [XY_W-1:0] x_r        [1:STEPS];
  logic signed [XY_W-1:0] y_r        [1:STEPS];

  // --------------------------------------------------------------------------
  // Quadrant rotation and step 0
  // --------------------------------------------------------------------------
  // One of x0 and y0 is zero, so step 0 only picks the sign of w for the
  // other component and shares the cycle with the quadrant.
  logic        [     1:0] quadrant;
  logic                   turn_up;
  logic signed [ Z_W-1:0] z_start;
  logic signed [ Z_W-1:0] z_step0;
  logic signed [XY_W-1:0] value_ext;
  logic signed [XY_W-1:0] value_neg;
  logic signed [XY_W-1:0] value_turn;
  logic signed [XY_W-1:0] value_back;
  logic signed [ Z_W-1:0] z_first_r;

  // Nearest quarter turn, leaving a residual within +/-45 degrees
  assign quadrant   = i_phase[PHASE_W-1-:2] + 2'(i_phase[PHASE_W-3]);
  assign z_start    = Z_W'($signed(i_phase[PHASE_W-3:0]));
  assign turn_up    = !z_start[Z_W-1];
  assign z_step0    = turn_up ? z_start - ATAN[0] : z_start + ATAN[0];
  assign value_ext  = XY_W'(i_value);
  assign value_neg  = -value_ext;
  assign value_turn = turn_up ? value_ext : value_neg;
  assign value_back = turn_up ? value_neg : value_ext;

  always_ff @(posedge i_clk) begin
    z_first_r <= z_step0;
    case (quadrant)
      2'd0: begin
        x_r[1] <= value_ext;
        y_r[1] <= value_turn;
      end
      2'd1: begin
        x_r[1] <= value_back;
        y_r[1] <= value_ext;
      end
      2'd2: begin
        x_r[1] <= value_neg;
        y_r[1] <= value_back;
      end
      default: begin
        x_r[1] <= value_turn;
        y_r[1] <= value_neg;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Micro-rotations 1 to STEPS-1
  // --------------------------------------------------------------------------
  for (genvar i = 1; i < STEPS; i++) begin : g_step
    localparam int ZIN_W = angle_width(i);
    localparam int ZOUT_W = angle_width(i + 1);

    logic signed [ZIN_W-1:0] z_in;
    logic                    up;

    if (i == 1) begin : g_first
      assign z_in = z_first_r;
    end else begin : g_next
      assign z_in = g_step[i-1].g_angle.z_r;
    end

    assign up = !z_in[ZIN_W-1];

    always_ff @(posedge i_clk) begin
      if (up) begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
      end else begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
      end
    end

    // The last residual angle is not needed
    if (i < STEPS - 1) begin : g_angle
      localparam logic signed [ZOUT_W-1:0] ANGLE = ATAN[i][ZOUT_W-1:0];

      logic signed [ZOUT_W-1:0] z_low;
      logic signed [ZOUT_W-1:0] z_r;

      assign z_low = z_in[ZOUT_W-1:0];

      always_ff @(posedge i_clk) begin
        z_r <= up ? z_low - ANGLE : z_low + ANGLE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Round half up to the product width
  // --------------------------------------------------------------------------
  localparam logic signed [XY_W:0] HALF = (XY_W + 1)'(1) <<< (SHIFT - 1);

  logic signed [XY_W:0] x_biased;
  logic signed [XY_W:0] y_biased;

  assign x_biased = (XY_W + 1)'(x_r[STEPS]) + HALF;
  assign y_biased = (XY_W + 1)'(y_r[STEPS]) + HALF;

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
  end
`endif

endmodule
