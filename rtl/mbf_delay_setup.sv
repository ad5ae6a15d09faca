// ============================================================================
// mbf_delay_setup.sv : initial tracker state, one channel per cycle
// ============================================================================

module mbf_delay_setup
  import mbf_pkg::*;
  import mbf_delay_pkg::*;
#(
    parameter bit HAS_WAVE_TX = 1'b1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Slot in, the transmit source first, then the channels
    input  logic                               i_slot_valid,
    input  logic                               i_slot_source,
    input  logic     [CHANNEL_W-1:0]           i_slot_channel,
    input  element_t                           i_slot_elem,
    input  scale_t                             i_scale,
    // Line constants
    input  pos_t     [NUM_BEAMS-1:0]           i_focus_x,
    input  pos_t     [NUM_BEAMS-1:0]           i_focus_z,
    input  svec_t    [NUM_BEAMS-1:0]           i_svec_x,
    input  svec_t    [NUM_BEAMS-1:0]           i_svec_z,
    input  logic     [NUM_BEAMS-1:0][CQ_W-1:0] i_cq,
    input  ttx_t     [NUM_BEAMS-1:0]           i_t0,
    input  logic                               i_diverging,
    // Scaled element
    output logic                               o_elem_valid,
    output logic     [CHANNEL_W-1:0]           o_elem_channel,
    output element_t                           o_elem,
    output spoint_t                            o_elem_pos,
    // Initial state of every beam
    output logic                               o_res_valid,
    output logic                               o_res_source,
    output logic     [CHANNEL_W-1:0]           o_res_channel,
    output res_t     [NUM_BEAMS-1:0]           o_res_res,
    output diff_t    [NUM_BEAMS-1:0]           o_res_diff,
    output dist_t    [NUM_BEAMS-1:0]           o_res_dist,
    output ptr_t     [NUM_BEAMS-1:0]           o_res_ptr
);

  localparam int SCALE_LATENCY = 2;
  localparam int MUL_LATENCY = 3;
  localparam int ROOT_STAGES = DIST_W / 2;
  localparam int CODE_W = COORD_W;
  localparam int SCALED_W = CODE_W + SCALE_W + 1;
  localparam int SQ_W = 2 * POS_W;
  localparam int DOT_W = POS_W + SVEC_W;
  localparam int ADD_LATENCY = 2;

  // Squared distance sum, split at the middle
  localparam int Q_SHIFT = 2 * POS_FRAC - Q_FRAC;
  localparam int QFULL_W = SQ_W + 1;
  localparam int QSUM_LO_W = SQ_W / 2;
  localparam int QSUM_HI_W = QFULL_W - QSUM_LO_W;
  localparam int QSAT_LSB = Q0_W + Q_SHIFT - QSUM_LO_W;

  // Dot product sum, the bits that reach the first difference
  localparam int DOT_SHIFT = POS_FRAC + SVEC_FRAC - Q_FRAC;
  localparam int DSUM_W = DOT_SHIFT + DIFF_W - 1;
  localparam int DSUM_LO_W = DSUM_W / 2;
  localparam int DSUM_HI_W = DSUM_W - DSUM_LO_W;

  // Slot pipeline: scale (2), difference (1), products (3), sums (2),
  // root (8), divider input (1), fraction (3), total (1)
  localparam int DIFF_STAGE = SCALE_LATENCY + 1;
  localparam int SUM_STAGE = DIFF_STAGE + MUL_LATENCY + ADD_LATENCY;
  localparam int ROOT_STAGE = SUM_STAGE + ROOT_STAGES;
  localparam int DIV_STAGE = ROOT_STAGE + 1;
  localparam int FRAC_STAGE = DIV_STAGE + DIV_STAGES;
  localparam int LAST_STAGE = FRAC_STAGE;
  localparam int DIFF_DELAY = FRAC_STAGE - SUM_STAGE;
  localparam int ROOT_TO_OUT = LAST_STAGE + 1 - ROOT_STAGE;

  typedef struct packed {
    logic                 valid;
    logic                 source;
    logic [CHANNEL_W-1:0] channel;
  } slot_t;

  slot_t    [LAST_STAGE:0] slot_r;
  element_t [SCALE_LATENCY:0] elem_r;

  logic signed [SCALED_W-1:0] scaled_x;
  logic signed [SCALED_W-1:0] scaled_z;
  pos_t pos_x;
  pos_t pos_z;

  // --------------------------------------------------------------------------
  // Slot pipeline
  // --------------------------------------------------------------------------
  assign slot_r[0] = '{valid: i_slot_valid, source: i_slot_source, channel: i_slot_channel};
  assign elem_r[0] = i_slot_elem;

  for (genvar s = 1; s <= LAST_STAGE; s++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_r[s].valid <= 1'b0;
      end else begin
        slot_r[s].valid <= slot_r[s-1].valid;
      end
      slot_r[s].source  <= slot_r[s-1].source;
      slot_r[s].channel <= slot_r[s-1].channel;
    end
  end

  for (genvar s = 1; s <= SCALE_LATENCY; s++) begin : g_elem
    always_ff @(posedge i_clk) begin
      elem_r[s] <= elem_r[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Position in sample-distance units
  // --------------------------------------------------------------------------
  mbf_delay_mul #(
      .A_W(CODE_W),
      .B_W(SCALE_W + 1)
  ) u_scale_x (
      .i_clk(i_clk),
      .i_en (1'b1),
      .i_a  (i_slot_elem.position.x),
      .i_b  ($signed({1'b0, i_scale})),
      .o_p  (scaled_x)
  );

  mbf_delay_mul #(
      .A_W(CODE_W),
      .B_W(SCALE_W + 1)
  ) u_scale_z (
      .i_clk(i_clk),
      .i_en (1'b1),
      .i_a  (i_slot_elem.position.z),
      .i_b  ($signed({1'b0, i_scale})),
      .o_p  (scaled_z)
  );

  assign pos_x = pos_t'((scaled_x + SCALED_W'(1 <<< 19)) >>> 20);
  assign pos_z = pos_t'((scaled_z + SCALED_W'(1 <<< 19)) >>> 20);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_elem_valid <= 1'b0;
    end else begin
      o_elem_valid <= slot_r[SCALE_LATENCY].valid && !slot_r[SCALE_LATENCY].source;
    end
    o_elem_channel <= slot_r[SCALE_LATENCY].channel;
    o_elem         <= elem_r[SCALE_LATENCY];
    o_elem_pos.x   <= spos_t'((scaled_x + SCALED_W'(1 <<< 23)) >>> 24);
    o_elem_pos.z   <= spos_t'((scaled_z + SCALED_W'(1 <<< 23)) >>> 24);
  end

  // --------------------------------------------------------------------------
  // Per beam
  // --------------------------------------------------------------------------
  root_t [NUM_BEAMS-1:0] tx_root_r;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
    pos_t d_x_r;
    pos_t d_z_r;
    logic signed [SQ_W-1:0] sq_x;
    logic signed [SQ_W-1:0] sq_z;
    // Only the bits below the top of the first difference are summed
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [DOT_W-1:0] dot_x;
    logic signed [DOT_W-1:0] dot_z;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [QSUM_LO_W:0] q_lo;
    logic [1:0][QSUM_HI_W-1:0] q_hi;
    logic [QSUM_LO_W:0] q_lo_r;
    logic [1:0][QSUM_HI_W-1:0] q_hi_r;
    logic [1:0] q_sat_r;
    logic [DSUM_W-1:0] dot_term;
    logic [DSUM_W-1:0] dot_save_sum;
    logic [DSUM_W-1:0] dot_save_carry;
    logic [DSUM_LO_W:0] d_lo;
    logic [1:0][DSUM_HI_W-1:0] d_hi;
    logic [DSUM_LO_W:0] d_lo_r;
    logic [1:0][DSUM_HI_W-1:0] d_hi_r;
    logic [DIFF_W-2:0] dot_sum;
    logic cq_low_r;
    logic [Q0_W-1:0] q0_r;
    diff_t diff0_r;
    logic [ROOT_STAGES-1:0][Q_FRAC-1:0] q_frac_r;
    diff_t [DIFF_DELAY-1:0] diff_pipe_r;
    res_t [DIV_STAGES-1:0] res_pipe_r;
    dist_t root;
    logic [DIST_W:0] root_rem;
    dist_t root_r;
    res_t res_r;
    dist_t frac_dist;
    quot_t frac_quot;
    root_t own_root;

    // Focus to element at the first output sample
    always_ff @(posedge i_clk) begin
      d_x_r <= i_focus_x[b] - pos_x;
      d_z_r <= i_focus_z[b] - pos_z;
    end

    // Squared distance and its first difference
    mbf_delay_mul #(
        .A_W   (POS_W),
        .B_W   (POS_W),
        .STAGES(MUL_LATENCY)
    ) u_sq_x (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (d_x_r),
        .i_b  (d_x_r),
        .o_p  (sq_x)
    );

    mbf_delay_mul #(
        .A_W   (POS_W),
        .B_W   (POS_W),
        .STAGES(MUL_LATENCY)
    ) u_sq_z (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (d_z_r),
        .i_b  (d_z_r),
        .o_p  (sq_z)
    );

    mbf_delay_mul #(
        .A_W   (POS_W),
        .B_W   (SVEC_W),
        .STAGES(MUL_LATENCY)
    ) u_dot_x (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (d_x_r),
        .i_b  (i_svec_x[b]),
        .o_p  (dot_x)
    );

    mbf_delay_mul #(
        .A_W   (POS_W),
        .B_W   (SVEC_W),
        .STAGES(MUL_LATENCY)
    ) u_dot_z (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (d_z_r),
        .i_b  (i_svec_z[b]),
        .o_p  (dot_z)
    );

    // Q0 rounded to 2^-24, saturated to 32 integer bits. The sum is split
    // in two carry chains with the upper half formed for both carries and
    // tested for saturation, and the lower carry selects in the next cycle.
    assign q_lo = (QSUM_LO_W + 1)'(sq_x[QSUM_LO_W-1:0]) + (QSUM_LO_W + 1)'(sq_z[QSUM_LO_W-1:0])
                  + (QSUM_LO_W + 1)'(1 << (Q_SHIFT - 1));
    assign q_hi[0] = QSUM_HI_W'(sq_x[SQ_W-1:QSUM_LO_W]) + QSUM_HI_W'(sq_z[SQ_W-1:QSUM_LO_W]);
    assign q_hi[1] = QSUM_HI_W'(sq_x[SQ_W-1:QSUM_LO_W]) + QSUM_HI_W'(sq_z[SQ_W-1:QSUM_LO_W])
                     + QSUM_HI_W'(1);

    always_ff @(posedge i_clk) begin
      q_lo_r  <= q_lo;
      q_hi_r  <= q_hi;
      q_sat_r <= {|q_hi[1][QSUM_HI_W-1:QSAT_LSB], |q_hi[0][QSUM_HI_W-1:QSAT_LSB]};
    end

    always_ff @(posedge i_clk) begin
      if (q_sat_r[q_lo_r[QSUM_LO_W]]) begin
        q0_r <= '1;
      end else begin
        q0_r <= {q_hi_r[q_lo_r[QSUM_LO_W]][QSAT_LSB-1:0], q_lo_r[QSUM_LO_W-1:Q_SHIFT]};
      end
    end

    // First difference, twice the rounded dot product plus the curvature.
    // The upper bits of the curvature are added above the rounding point,
    // so the three terms share one carry-save level and one split chain.
    assign dot_term = DSUM_W'({i_cq[b][CQ_W-1:1], 1'b1, (DOT_SHIFT - 1)'(0)});
    assign dot_save_sum = DSUM_W'(dot_x) ^ DSUM_W'(dot_z) ^ dot_term;
    assign dot_save_carry = ((DSUM_W'(dot_x) & DSUM_W'(dot_z)) | (DSUM_W'(dot_x) & dot_term)
                             | (DSUM_W'(dot_z) & dot_term)) << 1;

    assign d_lo = (DSUM_LO_W + 1)'(dot_save_sum[DSUM_LO_W-1:0])
                  + (DSUM_LO_W + 1)'(dot_save_carry[DSUM_LO_W-1:0]);
    assign d_hi[0] = dot_save_sum[DSUM_W-1:DSUM_LO_W] + dot_save_carry[DSUM_W-1:DSUM_LO_W];
    assign d_hi[1] = dot_save_sum[DSUM_W-1:DSUM_LO_W] + dot_save_carry[DSUM_W-1:DSUM_LO_W]
                     + DSUM_HI_W'(1'b1);

    always_ff @(posedge i_clk) begin
      d_lo_r   <= d_lo;
      d_hi_r   <= d_hi;
      cq_low_r <= i_cq[b][0];
    end

    assign dot_sum = {d_hi_r[d_lo_r[DSUM_LO_W]], d_lo_r[DSUM_LO_W-1:DOT_SHIFT]};

    always_ff @(posedge i_clk) begin
      diff0_r <= {dot_sum, cq_low_r};
    end

    // Integer root and residual
    mbf_isqrt #(
        .ROOT_W        (DIST_W),
        .ITER_PER_STAGE(2)
    ) u_isqrt (
        .i_clk  (i_clk),
        .i_en   (1'b1),
        .i_value(q0_r[Q0_W-1:Q_FRAC]),
        .o_root (root),
        .o_rem  (root_rem)
    );

    always_ff @(posedge i_clk) begin
      q_frac_r    <= {q_frac_r[ROOT_STAGES-2:0], q0_r[Q_FRAC-1:0]};
      diff_pipe_r <= {diff_pipe_r[DIFF_DELAY-2:0], diff0_r};
      res_pipe_r  <= {res_pipe_r[DIV_STAGES-2:0], res_r};
    end

    // Root and residual are registered ahead of the divider. Its first stage
    // forms 2D + 1 and three quotient bits in one cycle and cannot also take
    // the wire from the last square-root stage.
    always_ff @(posedge i_clk) begin
      root_r <= root;
      res_r  <= {root_rem, q_frac_r[ROOT_STAGES-1]};
    end

    // Fraction, as the running tracker forms it
    mbf_delay_frac u_frac (
        .i_clk (i_clk),
        .i_en  (1'b1),
        .i_res (res_r),
        .i_dist(root_r),
        .o_dist(frac_dist),
        .o_quot(frac_quot)
    );

    assign own_root = root_of(frac_dist, frac_quot);

    // Transmit root of the source slot serves the channels after it
    always_ff @(posedge i_clk) begin
      if (slot_r[LAST_STAGE].valid && slot_r[LAST_STAGE].source) begin
        tx_root_r[b] <= (HAS_WAVE_TX && i_diverging) ? own_root : '0;
      end
    end

    always_ff @(posedge i_clk) begin
      o_res_res[b]  <= res_pipe_r[DIV_STAGES-1];
      o_res_diff[b] <= diff_pipe_r[DIFF_DELAY-1];
      o_res_dist[b] <= frac_dist;
      o_res_ptr[b]  <= ptr_of(delay_total(own_root, tx_root_r[b], lin_bias(i_t0[b])));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_valid <= 1'b0;
    end else begin
      o_res_valid <= slot_r[LAST_STAGE].valid;
    end
    o_res_source  <= slot_r[LAST_STAGE].source;
    o_res_channel <= slot_r[LAST_STAGE].channel;
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                 source;
    logic [CHANNEL_W-1:0] channel;
    dist_t                distance;
    res_t                 res;
    diff_t                diff;
  } result_t;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_check
    a_root_remainder :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     slot_r[ROOT_STAGE].valid
                     |-> g_beam[b].root_rem <= {g_beam[b].root, 1'b0})
    else $error("mbf_delay_setup: square-root remainder above 2D");

    a_divider_input :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     slot_r[DIV_STAGE].valid
                     |-> g_beam[b].res_r[RES_W-1-:DIV_W] < {g_beam[b].root_r, 1'b1, DIV_FRAC'(0)})
    else $error("mbf_delay_setup: divider input not below its divisor");

    // Every result leaves with the root of its own slot
    result_t at_root;
    result_t at_out;
    result_t [ROOT_TO_OUT:1] at_root_r;

    assign at_root = '{
            source: slot_r[ROOT_STAGE].source,
            channel: slot_r[ROOT_STAGE].channel,
            distance: g_beam[b].root,
            res: {g_beam[b].root_rem, g_beam[b].q_frac_r[ROOT_STAGES-1]},
            diff: g_beam[b].diff_pipe_r[ROOT_STAGES-1]
        };
    assign at_out = '{
            source: o_res_source,
            channel: o_res_channel,
            distance: o_res_dist[b],
            res: o_res_res[b],
            diff: o_res_diff[b]
        };

    always_ff @(posedge i_clk) begin
      at_root_r <= {at_root_r[ROOT_TO_OUT-1:1], at_root};
    end

    // A slot seen in the cycle that starts at edge A is cleared at the next
    // edge. The disable condition lets that cycle through after a reset of one
    // edge, so the sampled reset register must be high as well.
    a_result_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rst_n && slot_r[ROOT_STAGE].valid
                     |-> ##ROOT_TO_OUT o_res_valid && at_out == at_root_r[ROOT_TO_OUT])
    else $error("mbf_delay_setup: result of beam %0d out of step with its root", b);

    a_residual_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_res_valid |-> o_res_res[b] < (RES_W'({o_res_dist[b], 1'b1}) << Q_FRAC))
    else $error("mbf_delay_setup: initial residual outside the distance step");
  end

  a_source_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_slot_valid && i_slot_source |-> !slot_r[1].valid && !slot_r[2].valid)
  else $error("mbf_delay_setup: source slot behind a channel slot");
`endif

endmodule
