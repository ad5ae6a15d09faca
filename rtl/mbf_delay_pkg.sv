// ============================================================================
// mbf_delay_pkg.sv : delay engine widths and shared arithmetic
// ============================================================================

package mbf_delay_pkg;

  import mbf_pkg::*;

  // --------------------------------------------------------------------------
  // Receive and transmit path tracking
  // --------------------------------------------------------------------------
  localparam int DIST_W = 16;
  localparam int Q_FRAC = 24;
  localparam int RES_W = DIST_W + 1 + Q_FRAC;
  localparam int DIFF_W = DIST_W + 2 + Q_FRAC;
  localparam int DDIFF_W = 2 + Q_FRAC;
  localparam int Q0_W = 2 * DIST_W + Q_FRAC;

  // --------------------------------------------------------------------------
  // Fraction of the distance
  // --------------------------------------------------------------------------
  localparam int DIV_FRAC = 6;
  localparam int DIV_W = DIST_W + 1 + DIV_FRAC;
  localparam int DIV_STAGES = 3;
  localparam int DIV_STEPS = 3;
  localparam int QUOT_W = DIV_STAGES * DIV_STEPS + 1;
  localparam int ROOT_W = DIST_W + QUOT_W + 2;

  // --------------------------------------------------------------------------
  // Setup geometry
  // --------------------------------------------------------------------------
  localparam int POS_W = 34;
  localparam int POS_FRAC = 16;
  localparam int SVEC_W = 32;
  localparam int SVEC_FRAC = 30;
  localparam int CQ_W = DDIFF_W - 1;

  // --------------------------------------------------------------------------
  // Delay sum, linear transmit time in 2^-32 sample
  // --------------------------------------------------------------------------
  localparam int TTX_W = 50;
  localparam int TTX_FRAC = 32;
  localparam int TOTAL_FRAC = 12;
  localparam int TOTAL_W = 32;
  localparam int ROUND_SHIFT = TOTAL_FRAC - FRAC_BITS;
  localparam int T32_W = TOTAL_W - ROUND_SHIFT;
  localparam int PTR_MAX = (1 << PTR_W) - 1;

  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [RES_W-1:0] res_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [DDIFF_W-1:0] ddiff_t;
  typedef logic [QUOT_W-1:0] quot_t;
  typedef logic [ROOT_W-1:0] root_t;
  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic signed [SVEC_W-1:0] svec_t;
  typedef logic signed [TTX_W-1:0] ttx_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [T32_W-1:0] t32_t;

  // Linear transmit time as it enters the delay sum, with the rounding half
  function automatic total_t lin_bias(ttx_t t);
    total_t biased;
    biased = total_t'(t >>> (TTX_FRAC - TOTAL_FRAC));
    return biased + total_t'(1 << (ROUND_SHIFT - 1));
  endfunction

  // Root in 2^-12 sample, distance and quotient side by side
  function automatic root_t root_of(dist_t distance, quot_t quot);
    return {distance, quot, 2'b00};
  endfunction

  // Total delay rounded once to 1/32 sample
  function automatic t32_t delay_total(root_t rx, root_t tx, total_t bias);
    total_t sum;
    sum = total_t'({1'b0, rx}) + total_t'({1'b0, tx}) + bias;
    return t32_t'(sum >>> ROUND_SHIFT);
  endfunction

  // Integer part, held inside the pointer range
  function automatic ptr_t ptr_of(t32_t t32);
    logic signed [T32_W-FRAC_BITS-1:0] whole;
    whole = (T32_W - FRAC_BITS)'(t32 >>> FRAC_BITS);
    if (whole < 0) begin
      return '0;
    end else if (whole > (T32_W - FRAC_BITS)'(PTR_MAX)) begin
      return '1;
    end
    return ptr_t'(whole);
  endfunction

endpackage
