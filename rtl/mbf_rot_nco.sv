// ============================================================================
// mbf_rot_nco.sv : demodulation NCO of one beam
// ============================================================================

module mbf_rot_nco
  import mbf_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Shadow line setup
    input  logic                            i_setup,
    input  depth_index_t                    i_setup_start,
    input  nco_segment_t [NCO_SEGMENTS-1:0] i_shadow_segments,
    output logic                            o_setup_ready,
    // Front F0
    input  logic                            i_start,
    input  logic                            i_step,
    input  depth_index_t                    i_depth,
    input  nco_segment_t [NCO_SEGMENTS-1:0] i_line_segments,
    // F1
    output logic         [  NCO_FREQ_W-1:0] o_omega,
    output logic         [ NCO_PHASE_W-1:0] o_theta
);

  localparam int SLOPE_FRAC = 16;
  localparam int ACC_W = NCO_FREQ_W + SLOPE_FRAC;
  localparam int SEGMENT_W = $clog2(NCO_SEGMENTS);
  localparam int OFFSET_W = DEPTH_INDEX_W + 1;
  localparam int PRODUCT_ACC_W = NCO_SLOPE_W + OFFSET_W;
  localparam int LOW_W = PRODUCT_ACC_W / 2 + 1;
  localparam int HIGH_W = PRODUCT_ACC_W - LOW_W;
  localparam int COUNT_W = $clog2(OFFSET_W + 1);
  localparam logic [COUNT_W-1:0] SIGN_BIT = COUNT_W'(OFFSET_W - 1);

  typedef enum logic [1:0] {
    SETUP_IDLE,
    SETUP_SELECT,
    SETUP_FETCH,
    SETUP_MULTIPLY
  } setup_state_e;

  // --------------------------------------------------------------------------
  // Segment chains
  // --------------------------------------------------------------------------
  // A segment is in use while the start samples keep rising from segment 0
  function automatic logic [NCO_SEGMENTS-1:0] used_mask(nco_segment_t [NCO_SEGMENTS-1:0] segments);
    logic [NCO_SEGMENTS-1:0] mask;
    mask[0] = 1'b1;
    for (int j = 1; j < NCO_SEGMENTS; j++) begin
      mask[j] = mask[j-1] && (segments[j].start_sample > segments[j-1].start_sample);
    end
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // Setup: segment of the start depth and its frequency there
  // --------------------------------------------------------------------------
  setup_state_e                     setup_state_r;
  depth_index_t                     setup_start_r;
  logic         [    SEGMENT_W-1:0] setup_segment_r;
  logic         [ NCO_SEGMENTS-1:0] setup_used_r;
  logic signed  [PRODUCT_ACC_W-1:0] multiplicand_r;
  logic         [     OFFSET_W-1:0] multiplier_r;
  logic         [        LOW_W-1:0] product_low_r;
  logic         [       HIGH_W-1:0] product_high_r;
  logic                             low_carry_r;
  logic         [          LOW_W:0] low_sum;
  logic         [PRODUCT_ACC_W-1:0] product_start;
  logic         [      COUNT_W-1:0] bit_count_r;
  logic         [        ACC_W-1:0] shadow_freq_r;
  logic                             setup_ready_r;

  logic         [ NCO_SEGMENTS-1:0] shadow_used;
  logic         [    SEGMENT_W-1:0] shadow_segment;
  logic signed  [     OFFSET_W-1:0] shadow_offset;
  logic signed  [PRODUCT_ACC_W-1:0] step_r;
  logic                             step_carry_r;

  assign product_start = PRODUCT_ACC_W'({i_shadow_segments[setup_segment_r].freq, SLOPE_FRAC'(0)});
  assign low_sum = {1'b0, product_low_r} + {1'b0, step_r[LOW_W-1:0]} + (LOW_W + 1)'(step_carry_r);

  always_comb begin
    shadow_used    = used_mask(i_shadow_segments);
    shadow_segment = '0;
    for (int j = 1; j < NCO_SEGMENTS; j++) begin
      if (shadow_used[j] && i_shadow_segments[j].start_sample <= setup_start_r) begin
        shadow_segment = SEGMENT_W'(j);
      end
    end
    shadow_offset = $signed({1'b0, setup_start_r}) -
        $signed({1'b0, i_shadow_segments[setup_segment_r].start_sample});
  end

  // Shift-and-add over the offset bits, starting from the frequency of the
  // segment; the top bit carries negative weight. Its subtraction adds the
  // complement and a carry, so that no negation precedes the adder. The term
  // of each step is registered in the step before, and the sum is kept in two
  // halves whose carry reaches the upper half one step later, so that only a
  // short adder lies between two registers. The last count adds the final
  // carry.
  function automatic logic signed [PRODUCT_ACC_W-1:0] step_term(
      logic multiplier_bit, logic sign, logic signed [PRODUCT_ACC_W-1:0] multiplicand);
    if (!multiplier_bit) begin
      return '0;
    end
    return sign ? ~multiplicand : multiplicand;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_state_r   <= SETUP_IDLE;
      setup_ready_r   <= 1'b0;
      setup_start_r   <= '0;
      setup_segment_r <= '0;
      setup_used_r    <= '0;
      multiplicand_r  <= '0;
      multiplier_r    <= '0;
      product_low_r   <= '0;
      product_high_r  <= '0;
      low_carry_r     <= 1'b0;
      bit_count_r     <= '0;
      step_r          <= '0;
      step_carry_r    <= 1'b0;
      shadow_freq_r   <= '0;
    end else begin
      // A new setup restarts, since a tap line may start before the last one finished
      if (i_setup) begin
        setup_start_r <= i_setup_start;
        setup_ready_r <= 1'b0;
        setup_state_r <= SETUP_SELECT;
      end else begin
        case (setup_state_r)
          SETUP_IDLE: begin
          end

          // Segment search and operand fetch take a cycle each, so that
          // neither follows the table multiplexer in the same cycle
          SETUP_SELECT: begin
            setup_segment_r <= shadow_segment;
            setup_used_r    <= shadow_used;
            setup_state_r   <= SETUP_FETCH;
          end

          SETUP_FETCH: begin
            multiplicand_r <= PRODUCT_ACC_W'(i_shadow_segments[setup_segment_r].slope);
            multiplier_r <= shadow_offset;
            product_low_r <= product_start[LOW_W-1:0];
            product_high_r <= product_start[PRODUCT_ACC_W-1:LOW_W];
            low_carry_r <= 1'b0;
            bit_count_r <= '0;
            step_r <= step_term(
                shadow_offset[0],
                SIGN_BIT == '0,
                PRODUCT_ACC_W'(i_shadow_segments[setup_segment_r].slope)
            );
            step_carry_r <= shadow_offset[0] && (SIGN_BIT == '0);
            setup_state_r <= SETUP_MULTIPLY;
          end

          default: begin
            bit_count_r <= bit_count_r + 1'b1;
            if (bit_count_r <= SIGN_BIT) begin
              step_r <= step_term(
                  multiplier_r[1], bit_count_r == SIGN_BIT - 1'b1, multiplicand_r <<< 1
              );
              step_carry_r <= multiplier_r[1] && (bit_count_r == SIGN_BIT - 1'b1);
              product_low_r <= low_sum[LOW_W-1:0];
              low_carry_r <= low_sum[LOW_W];
              product_high_r <= product_high_r + step_r[PRODUCT_ACC_W-1:LOW_W] +
                  HIGH_W'(low_carry_r);
              multiplicand_r <= multiplicand_r <<< 1;
              multiplier_r <= multiplier_r >> 1;
            end else begin
              shadow_freq_r <= ACC_W'({product_high_r + HIGH_W'(low_carry_r), product_low_r});
              setup_ready_r <= 1'b1;
              setup_state_r <= SETUP_IDLE;
            end
          end
        endcase
      end
    end
  end

  // The start values of the running part follow the setup by two cycles
  logic [1:0] start_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r <= '0;
    end else begin
      start_valid_r <= {start_valid_r[0], setup_ready_r};
    end
  end

  assign o_setup_ready = setup_ready_r && (&start_valid_r);

  // --------------------------------------------------------------------------
  // Running frequency and phase
  // --------------------------------------------------------------------------
  // The next segment and the slope of the current one are registered with
  // the segment, and the start beat takes values formed from the setup, so
  // that a step holds one compare and one adder.
  typedef struct packed {
    logic                          used;
    depth_index_t                  start;
    logic [NCO_FREQ_W-1:0]         freq;
    logic signed [NCO_SLOPE_W-1:0] slope;
  } ahead_t;

  logic   [       ACC_W-1:0] freq_r;
  logic   [ NCO_PHASE_W-1:0] theta_r;
  logic   [   SEGMENT_W-1:0] segment_r;
  logic   [NCO_SEGMENTS-1:0] used_r;
  ahead_t                    ahead_r;
  ahead_t                    start_ahead_r;
  logic   [       ACC_W-1:0] start_stay_r;
  logic                      line_enter;
  logic                      start_enter;
  logic   [   SEGMENT_W-1:0] line_segment;
  logic   [   SEGMENT_W-1:0] start_segment;
  logic   [       ACC_W-1:0] line_freq;
  logic   [       ACC_W-1:0] slope_ext;
  logic   [    SLOPE_FRAC:0] fraction_sum;
  logic   [  NCO_FREQ_W-1:0] whole_sum;
  logic   [  NCO_FREQ_W-1:0] whole_sum_carry;
  logic   [       ACC_W-1:0] stay_freq;
  logic   [       ACC_W-1:0] start_freq;
  logic   [  NCO_FREQ_W-1:0] line_omega;
  logic   [  NCO_FREQ_W-1:0] start_omega;
  logic   [       ACC_W-1:0] start_slope_ext;
  logic   [    SLOPE_FRAC:0] start_fraction_sum;
  logic   [  NCO_FREQ_W-1:0] start_whole_sum;
  logic   [  NCO_FREQ_W-1:0] start_whole_sum_carry;

  // Next segment of a chain, which is entered while it is in use, and the
  // slope of the segment itself
  function automatic ahead_t look_ahead(logic [SEGMENT_W-1:0] segment,
                                        logic [NCO_SEGMENTS-1:0] used,
                                        nco_segment_t [NCO_SEGMENTS-1:0] segments);
    ahead_t                 result;
    logic   [SEGMENT_W-1:0] next;
    next         = segment + 1'b1;
    result.used  = (segment != SEGMENT_W'(NCO_SEGMENTS - 1)) && used[next];
    result.start = segments[next].start_sample;
    result.freq  = segments[next].freq;
    result.slope = segments[segment].slope;
    return result;
  endfunction

  // The segment after one sample at depth i_depth
  function automatic logic enters(logic used, depth_index_t start, depth_index_t depth);
    return used && ({1'b0, depth} + 1'b1 >= {1'b0, start});
  endfunction

  // The first step of the shadow line is split as the running step is, so
  // that no adder spans the 40 bits here either
  assign start_slope_ext = ACC_W'(start_ahead_r.slope);
  assign start_fraction_sum = {1'b0, shadow_freq_r[SLOPE_FRAC-1:0]} +
      {1'b0, start_slope_ext[SLOPE_FRAC-1:0]};
  assign start_whole_sum = shadow_freq_r[ACC_W-1:SLOPE_FRAC] + start_slope_ext[ACC_W-1:SLOPE_FRAC];
  assign start_whole_sum_carry = shadow_freq_r[ACC_W-1:SLOPE_FRAC] +
      start_slope_ext[ACC_W-1:SLOPE_FRAC] + 1'b1;

  always_ff @(posedge i_clk) begin
    start_ahead_r <= look_ahead(setup_segment_r, setup_used_r, i_shadow_segments);
    start_stay_r <= {
      start_fraction_sum[SLOPE_FRAC] ? start_whole_sum_carry : start_whole_sum,
      start_fraction_sum[SLOPE_FRAC-1:0]
    };
  end

  // Step within a segment. The fraction and the frequency word are added
  // apart, the word both with and without the carry of the fraction, so that
  // no adder spans the 40 bits.
  assign slope_ext = ACC_W'(ahead_r.slope);
  assign fraction_sum = {1'b0, freq_r[SLOPE_FRAC-1:0]} + {1'b0, slope_ext[SLOPE_FRAC-1:0]};
  assign whole_sum = freq_r[ACC_W-1:SLOPE_FRAC] + slope_ext[ACC_W-1:SLOPE_FRAC];
  assign whole_sum_carry = freq_r[ACC_W-1:SLOPE_FRAC] + slope_ext[ACC_W-1:SLOPE_FRAC] + 1'b1;
  assign stay_freq = {
    fraction_sum[SLOPE_FRAC] ? whole_sum_carry : whole_sum, fraction_sum[SLOPE_FRAC-1:0]
  };

  // The start beat of a line runs on the shadow values. Both cases are formed
  // in full and i_start, which arrives late from the front, picks one at the
  // registers.
  assign line_enter = enters(ahead_r.used, ahead_r.start, i_depth);
  assign start_enter = enters(start_ahead_r.used, start_ahead_r.start, i_depth);
  assign line_segment = line_enter ? segment_r + 1'b1 : segment_r;
  assign start_segment = start_enter ? setup_segment_r + 1'b1 : setup_segment_r;
  assign line_freq = line_enter ? {ahead_r.freq, SLOPE_FRAC'(0)} : stay_freq;
  assign start_freq = start_enter ? {start_ahead_r.freq, SLOPE_FRAC'(0)} : start_stay_r;
  assign line_omega = freq_r[ACC_W-1-:NCO_FREQ_W];
  assign start_omega = shadow_freq_r[ACC_W-1-:NCO_FREQ_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r    <= '0;
      theta_r   <= '0;
      segment_r <= '0;
      used_r    <= '0;
      ahead_r   <= '0;
      o_omega   <= '0;
      o_theta   <= '0;
    end else if (i_step) begin
      if (i_start) begin
        o_omega   <= start_omega;
        o_theta   <= '0;
        theta_r   <= start_omega;
        used_r    <= setup_used_r;
        segment_r <= start_segment;
        freq_r    <= start_freq;
        ahead_r   <= look_ahead(start_segment, setup_used_r, i_shadow_segments);
      end else begin
        o_omega   <= line_omega;
        o_theta   <= theta_r;
        theta_r   <= theta_r + line_omega;
        segment_r <= line_segment;
        freq_r    <= line_freq;
        ahead_r   <= look_ahead(line_segment, used_r, i_line_segments);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_setup_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(setup_state_r));
`endif

endmodule
