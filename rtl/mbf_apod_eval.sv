// ============================================================================
// mbf_apod_eval.sv : window weights of 32 channel-beam pairs per cycle
// ============================================================================

module mbf_apod_eval
  import mbf_pkg::*;
#(
    parameter int LANES   = 8,
    parameter int GATE_W  = 26,
    parameter int RECIP_W = 28,
    parameter int TAG_W   = 6,
    parameter int ZONE_W  = 13
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  apod_weight_t [        1:0][APOD_ENTRIES-1:0]               i_apod_table,
    // I0: issue
    input  logic                                                       i_issue,
    input  logic         [  TAG_W-1:0]                                 i_tag,
    input  logic                                                       i_bank,
    input  logic         [RECIP_W-1:0]                                 i_recip,
    input  logic         [ ZONE_W-1:0]                                 i_zone,
    // I1: gate values and accepted zones from the geometry stores
    input  logic         [  LANES-1:0][   NUM_BEAMS-1:0][  GATE_W-1:0] i_gate,
    input  logic         [  LANES-1:0][   NUM_BEAMS-1:0][2*ZONE_W-1:0] i_bounds,
    // I3: weights
    output logic                                                       o_write,
    output logic         [  TAG_W-1:0]                                 o_tag,
    output apod_weight_t [  LANES-1:0][   NUM_BEAMS-1:0]               o_weight
);

  localparam int MANTISSA_W = 16;
  localparam int SHIFT_W = $clog2(RECIP_W);
  localparam int GUARD = 3;
  localparam int WIDE_W = GATE_W + GUARD;
  localparam int PRODUCT_W_FULL = 2 * MANTISSA_W;

  // --------------------------------------------------------------------------
  // I0: normalize the reciprocal, y = m 2^(12 - n)
  // --------------------------------------------------------------------------
  logic [   SHIFT_W-1:0] leading_zeros;
  logic [MANTISSA_W-1:0] mantissa;

  always_comb begin
    leading_zeros = SHIFT_W'(RECIP_W - 1);
    for (int n = RECIP_W - 1; n >= 0; n--) begin
      if (i_recip[RECIP_W-1-n]) leading_zeros = SHIFT_W'(n);
    end
  end

  assign mantissa = MANTISSA_W'((i_recip << leading_zeros) >> (RECIP_W - MANTISSA_W));

  logic [           3:1]            valid_r;
  logic [           3:1][TAG_W-1:0] tag_r;
  logic [           3:1]            bank_r;
  logic [   SHIFT_W-1:0]            shift_r;
  logic [MANTISSA_W-1:0]            mantissa_r;
  logic [MANTISSA_W-1:0]            mantissa_2_r;
  logic [    ZONE_W-1:0]            zone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:1], i_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r        <= {tag_r[2:1], i_tag};
    bank_r       <= {bank_r[2:1], i_bank};
    shift_r      <= leading_zeros;
    mantissa_r   <= mantissa;
    mantissa_2_r <= mantissa_r;
    zone_r       <= i_zone;
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
      logic [        WIDE_W-1:0] shifted;
      logic [    MANTISSA_W-1:0] scaled_r;
      logic                      overflow_r;
      logic                      accepted_r;
      logic [PRODUCT_W_FULL-1:0] product;
      logic [  APOD_INDEX_W-1:0] index_r;
      logic                      inside_r;

      // I1: gate scaled so that 2^24 of the product is one table step
      assign shifted = {i_gate[l][b], GUARD'(0)} >> shift_r;

      always_ff @(posedge i_clk) begin
        scaled_r <= shifted[MANTISSA_W-1:0];
        overflow_r <= |shifted[WIDE_W-1:MANTISSA_W];
        accepted_r <= zone_r >= i_bounds[l][b][ZONE_W+:ZONE_W] && zone_r <= i_bounds[l][b][ZONE_W-1:0];
      end

      // I2: normalized lateral position times 128
      assign product = scaled_r * mantissa_2_r;

      always_ff @(posedge i_clk) begin
        index_r  <= product[PRODUCT_W_FULL-2-:APOD_INDEX_W];
        inside_r <= accepted_r && !overflow_r && !product[PRODUCT_W_FULL-1];
      end

      // I3: window table
      assign o_weight[l][b] = inside_r ? i_apod_table[bank_r[3]][index_r] : '0;
    end
  end

  assign o_write = valid_r[3];
  assign o_tag   = tag_r[3];

endmodule
