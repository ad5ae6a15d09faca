// ============================================================================
// mbf_cordic.sv : pipelined CORDIC rotation, two steps per cycle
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
  localparam int PAIRS = STEPS / 2;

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

  // --------------------------------------------------------------------------
  // Quadrant rotation
  // --------------------------------------------------------------------------
  logic        [     1:0] quadrant;
  logic signed [XY_W-1:0] value_ext;
  logic signed [XY_W-1:0] value_neg;
  logic signed [XY_W-1:0] x_r       [PAIRS+1];
  logic signed [XY_W-1:0] y_r       [PAIRS+1];
  logic signed [ Z_W-1:0] z_first_r;

  // Nearest quarter turn, leaving a residual within +/-45 degrees
  assign quadrant  = i_phase[PHASE_W-1-:2] + 2'(i_phase[PHASE_W-3]);
  assign value_ext = XY_W'(i_value);
  assign value_neg = -value_ext;

  always_ff @(posedge i_clk) begin
    z_first_r <= Z_W'($signed(i_phase[PHASE_W-3:0]));
    case (quadrant)
      2'd0: begin
        x_r[0] <= value_ext;
        y_r[0] <= '0;
      end
      2'd1: begin
        x_r[0] <= '0;
        y_r[0] <= value_ext;
      end
      2'd2: begin
        x_r[0] <= value_neg;
        y_r[0] <= '0;
      end
      default: begin
        x_r[0] <= '0;
        y_r[0] <= value_neg;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Micro-rotations
  // --------------------------------------------------------------------------
  // After step i the residual is within atan(2^-i), so the angle narrows by two
  // bits per pair
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    localparam int FIRST = 2 * p;
    localparam int SECOND = 2 * p + 1;
    localparam int ZIN_W = (p == 0) ? Z_W : PHASE_W + 1 - 2 * p;
    localparam int ZOUT_W = PHASE_W - 1 - 2 * p;
    localparam logic [ZIN_W-1:0] ANGLE_FIRST = ATAN[FIRST][ZIN_W-1:0];

    logic signed [ XY_W-1:0] x_mid;
    logic signed [ XY_W-1:0] y_mid;
    logic signed [ZIN_W-1:0] z_in;
    logic signed [ZIN_W-1:0] z_mid;
    logic signed [ XY_W-1:0] x_end;
    logic signed [ XY_W-1:0] y_end;

    if (p == 0) begin : g_first
      assign z_in = z_first_r;
    end else begin : g_next
      assign z_in = g_pair[p-1].g_angle.z_r;
    end

    always_comb begin
      if (!z_in[ZIN_W-1]) begin
        x_mid = x_r[p] - (y_r[p] >>> FIRST);
        y_mid = y_r[p] + (x_r[p] >>> FIRST);
        z_mid = z_in - ANGLE_FIRST;
      end else begin
        x_mid = x_r[p] + (y_r[p] >>> FIRST);
        y_mid = y_r[p] - (x_r[p] >>> FIRST);
        z_mid = z_in + ANGLE_FIRST;
      end

      if (!z_mid[ZIN_W-1]) begin
        x_end = x_mid - (y_mid >>> SECOND);
        y_end = y_mid + (x_mid >>> SECOND);
      end else begin
        x_end = x_mid + (y_mid >>> SECOND);
        y_end = y_mid - (x_mid >>> SECOND);
      end
    end

    always_ff @(posedge i_clk) begin
      x_r[p+1] <= x_end;
      y_r[p+1] <= y_end;
    end

    // The last residual angle is not needed
    if (p < PAIRS - 1) begin : g_angle
      localparam logic [ZOUT_W-1:0] ANGLE_SECOND = ATAN[SECOND][ZOUT_W-1:0];

      logic signed [ZOUT_W-1:0] z_low;
      logic signed [ZOUT_W-1:0] z_r;

      assign z_low = z_mid[ZOUT_W-1:0];

      always_ff @(posedge i_clk) begin
        z_r <= z_mid[ZIN_W-1] ? z_low + ANGLE_SECOND : z_low - ANGLE_SECOND;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Round half up to the product width
  // --------------------------------------------------------------------------
  localparam logic signed [XY_W:0] HALF = (XY_W + 1)'(1) <<< (SHIFT - 1);

  logic signed [XY_W:0] x_biased;
  logic signed [XY_W:0] y_biased;

  assign x_biased = (XY_W + 1)'(x_r[PAIRS]) + HALF;
  assign y_biased = (XY_W + 1)'(y_r[PAIRS]) + HALF;

  always_ff @(posedge i_clk) begin
    o_i <= OUT_W'(x_biased >>> SHIFT);
    o_q <= OUT_W'(y_biased >>> SHIFT);
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (PHASE_W == 29 && STEPS <= 14 && STEPS % 2 == 0)
    else $error("mbf_cordic: angle table is for PHASE_W = 29 and up to 14 even steps");
  end
`endif

endmodule
