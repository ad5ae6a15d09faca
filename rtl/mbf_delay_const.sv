// ============================================================================
// mbf_delay_const.sv : per-beam constants of a line setup
// ============================================================================

module mbf_delay_const
  import mbf_pkg::*;
  import mbf_delay_pkg::*;
#(
    parameter bit HAS_WAVE_TX = 1'b1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_start,
    // Only the geometry and transmit fields of the entry are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_entry_t                           i_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scale_t                                i_scale,
    output logic                                  o_focus_ready,
    output logic                                  o_ready,
    output pos_t        [NUM_BEAMS-1:0]           o_focus_x,
    output pos_t        [NUM_BEAMS-1:0]           o_focus_z,
    output svec_t       [NUM_BEAMS-1:0]           o_svec_x,
    output svec_t       [NUM_BEAMS-1:0]           o_svec_z,
    output logic        [NUM_BEAMS-1:0][CQ_W-1:0] o_cq,
    output spoint_t     [NUM_BEAMS-1:0]           o_origin,
    output ttx_t        [NUM_BEAMS-1:0]           o_t0,
    output ttx_t        [NUM_BEAMS-1:0]           o_tstep
);

  localparam int A_W = 34;
  localparam int B_W = 33;
  localparam int P_W = A_W + B_W;
  localparam int DOT_W = P_W + 1;
  localparam int OP_KINDS = 5;
  localparam int OPS = OP_KINDS * NUM_BEAMS;
  localparam int OP_W = $clog2(OPS);
  localparam int MUL_LATENCY = 2;
  localparam int PIECE_W = 12;
  localparam int A_PIECES = (A_W + PIECE_W - 1) / PIECE_W;
  localparam int B_PIECES = (B_W + PIECE_W - 1) / PIECE_W;
  localparam int TERMS = A_PIECES * B_PIECES;
  localparam int PART_W = 2 * PIECE_W + 2;
  localparam int LOW_W = DOT_W / 2;
  localparam int ORIGIN_HIGH_W = P_W - LOW_W;
  localparam int MID_W = (DOT_W - LOW_W) / 2;
  localparam int HIGH_W = DOT_W - LOW_W - MID_W;
  localparam int CARRY_W = $clog2(2 * TERMS + 2);
  localparam int LOW_SUM_W = LOW_W + CARRY_W;
  localparam int MID_SUM_W = MID_W + CARRY_W;
  localparam int ORIGIN_LOW_SUM_W = LOW_W + $clog2(TERMS + 1);
  localparam int R0_W = DEPTH_INDEX_W + DEPTH_STEP_W;
  localparam int STEP_LOW_W = DEPTH_STEP_W / 2;
  localparam int STEP_HIGH_W = DEPTH_STEP_W - STEP_LOW_W;
  localparam int R0_PART_W = DEPTH_INDEX_W + STEP_HIGH_W;
  localparam int STEP_W = DEPTH_STEP_W + 1;
  localparam int DIR_LOW_W = PIECE_W;
  localparam int DIR_HIGH_W = DIR_W - DIR_LOW_W;
  localparam int SCALED_PART_W = STEP_W + DIR_HIGH_W;
  localparam int SCALED_W = STEP_W + DIR_W;

  typedef enum logic [2:0] {
    OP_FOCUS_X = 3'd0,
    OP_FOCUS_Z = 3'd1,
    OP_CURVE   = 3'd2,
    OP_TX_BASE = 3'd3,
    OP_TX_STEP = 3'd4
  } op_kind_e;

  logic                                    running_r;
  logic        [       OP_W-1:0]           op_r;
  logic        [MUL_LATENCY-1:0]           pipe_valid_r;
  logic        [MUL_LATENCY-1:0][OP_W-1:0] pipe_op_r;

  logic                                    sum_valid_r;
  op_kind_e                                sum_kind_r;
  logic        [     BEAM_W-1:0]           sum_beam_r;
  logic                                    focus_stored_r;
  logic                                    all_stored_r;

  logic        [  R0_PART_W-1:0]           r0_low_r;
  logic        [  R0_PART_W-1:0]           r0_high_r;
  logic        [       R0_W-1:0]           r0;
  svec_t       [  NUM_BEAMS-1:0]           svec_x_r;
  svec_t       [  NUM_BEAMS-1:0]           svec_z_r;
  pos_t        [  NUM_BEAMS-1:0]           focus_x_r;
  pos_t        [  NUM_BEAMS-1:0]           focus_z_r;
  spoint_t     [  NUM_BEAMS-1:0]           origin_r;
  logic        [  NUM_BEAMS-1:0][CQ_W-1:0] cq_r;
  ttx_t        [  NUM_BEAMS-1:0]           plane_t0_r;
  ttx_t        [  NUM_BEAMS-1:0]           plane_step_r;
  ttx_t        [  NUM_BEAMS-1:0]           t0;
  ttx_t        [  NUM_BEAMS-1:0]           tstep;

  op_kind_e                                kind;
  logic        [     BEAM_W-1:0]           beam;
  logic signed [        A_W-1:0]           a_x;
  logic signed [        A_W-1:0]           a_z;
  logic signed [        B_W-1:0]           b_x;
  logic signed [        B_W-1:0]           b_z;
  logic signed [        A_W-1:0]           a_x_r;
  logic signed [        A_W-1:0]           a_z_r;
  logic signed [        B_W-1:0]           b_x_r;
  logic signed [        B_W-1:0]           b_z_r;
  logic signed [      DOT_W-1:0]           dot;
  logic signed [        P_W-1:0]           origin_sum;
  op_kind_e                                out_kind;
  logic        [     BEAM_W-1:0]           out_beam;

  // --------------------------------------------------------------------------
  // Sequencing, one operation per cycle
  // --------------------------------------------------------------------------
  // The ready flags rise one cycle after the last result is stored, when its
  // output copy is written, and fall with the start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r      <= 1'b0;
      op_r           <= '0;
      pipe_valid_r   <= '0;
      sum_valid_r    <= 1'b0;
      focus_stored_r <= 1'b0;
      all_stored_r   <= 1'b0;
      o_focus_ready  <= 1'b0;
      o_ready        <= 1'b0;
    end else begin
      if (i_start) begin
        running_r      <= 1'b1;
        op_r           <= '0;
        focus_stored_r <= 1'b0;
        all_stored_r   <= 1'b0;
        o_focus_ready  <= 1'b0;
        o_ready        <= 1'b0;
      end else begin
        if (running_r) begin
          op_r <= op_r + OP_W'(1);
          if (op_r == OP_W'(OPS - 1)) begin
            running_r <= 1'b0;
          end
        end
        if (sum_valid_r && sum_kind_r == OP_CURVE && sum_beam_r == BEAM_W'(NUM_BEAMS - 1)) begin
          focus_stored_r <= 1'b1;
        end
        if (sum_valid_r && sum_kind_r == OP_TX_STEP && sum_beam_r == BEAM_W'(NUM_BEAMS - 1)) begin
          all_stored_r <= 1'b1;
        end
        o_focus_ready <= focus_stored_r;
        o_ready       <= all_stored_r;
      end
      pipe_valid_r <= {pipe_valid_r[MUL_LATENCY-2:0], running_r && !i_start};
      sum_valid_r  <= pipe_valid_r[MUL_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_op_r <= {pipe_op_r[MUL_LATENCY-2:0], op_r};
  end

  // --------------------------------------------------------------------------
  // Start depth
  // --------------------------------------------------------------------------
  // The start depth is read in the first cycle after the start, so only its
  // two half products come straight from the line entry, and their sum is
  // formed ahead of the operand registers.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      r0_low_r <= R0_PART_W'(i_entry.start_sample) * R0_PART_W'(i_entry.depth_step[STEP_LOW_W-1:0]);
      r0_high_r <= R0_PART_W'(i_entry.start_sample)
                   * R0_PART_W'(i_entry.depth_step[DEPTH_STEP_W-1:STEP_LOW_W]);
    end
  end

  assign r0 = R0_W'(r0_low_r) + (R0_W'(r0_high_r) << STEP_LOW_W);

  // --------------------------------------------------------------------------
  // Scaled directions
  // --------------------------------------------------------------------------
  // The step and the directions are copied at the start, because the line
  // entry lies at the far end of the block. The scaled directions are ready
  // three cycles after the start and are first read by the curvature
  // operations, nine cycles after it.
  logic signed [       STEP_W-1:0] step_r;
  dir_t        [    NUM_BEAMS-1:0] sin_r;
  dir_t        [    NUM_BEAMS-1:0] cos_r;
  logic signed [SCALED_PART_W-1:0] sin_low_r [NUM_BEAMS];
  logic signed [SCALED_PART_W-1:0] sin_high_r[NUM_BEAMS];
  logic signed [SCALED_PART_W-1:0] cos_low_r [NUM_BEAMS];
  logic signed [SCALED_PART_W-1:0] cos_high_r[NUM_BEAMS];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      step_r <= $signed({1'b0, i_entry.depth_step});
      for (int b = 0; b < NUM_BEAMS; b++) begin
        sin_r[b] <= i_entry.beam[b].direction.sin_v;
        cos_r[b] <= i_entry.beam[b].direction.cos_v;
      end
    end
  end

  // Low piece zero-extended, high piece signed
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      sin_low_r[b]  <= step_r * $signed({1'b0, sin_r[b][DIR_LOW_W-1:0]});
      sin_high_r[b] <= step_r * $signed(sin_r[b][DIR_W-1:DIR_LOW_W]);
      cos_low_r[b]  <= step_r * $signed({1'b0, cos_r[b][DIR_LOW_W-1:0]});
      cos_high_r[b] <= step_r * $signed(cos_r[b][DIR_W-1:DIR_LOW_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      svec_x_r[b] <= svec_t'((SCALED_W'(sin_low_r[b]) + (SCALED_W'(sin_high_r[b]) <<< DIR_LOW_W)
                             + SCALED_W'(64)) >>> 7);
      svec_z_r[b] <= svec_t'((SCALED_W'(cos_low_r[b]) + (SCALED_W'(cos_high_r[b]) <<< DIR_LOW_W)
                             + SCALED_W'(64)) >>> 7);
    end
  end

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  assign kind = op_kind_e'(op_r[OP_W-1:BEAM_W]);
  assign beam = op_r[BEAM_W-1:0];

  always_comb begin
    a_x = '0;
    a_z = '0;
    b_x = '0;
    b_z = '0;
    case (kind)
      OP_FOCUS_X: begin
        a_x = A_W'($signed({i_entry.beam[beam].origin.x, 1'b0}));
        b_x = $signed({1'b0, i_scale});
        a_z = A_W'($signed({1'b0, r0}));
        b_z = B_W'(i_entry.beam[beam].direction.sin_v);
      end
      OP_FOCUS_Z: begin
        a_x = A_W'($signed({i_entry.beam[beam].origin.z, 1'b0}));
        b_x = $signed({1'b0, i_scale});
        a_z = A_W'($signed({1'b0, r0}));
        b_z = B_W'(i_entry.beam[beam].direction.cos_v);
      end
      OP_CURVE: begin
        a_x = A_W'(svec_x_r[beam]);
        b_x = B_W'(svec_x_r[beam]);
        a_z = A_W'(svec_z_r[beam]);
        b_z = B_W'(svec_z_r[beam]);
      end
      OP_TX_BASE: begin
        a_x = A_W'(focus_x_r[beam]);
        b_x = B_W'(i_entry.tx_direction.sin_v);
        a_z = A_W'(focus_z_r[beam]);
        b_z = B_W'(i_entry.tx_direction.cos_v);
      end
      OP_TX_STEP: begin
        a_x = A_W'(svec_x_r[beam]);
        b_x = B_W'(i_entry.tx_direction.sin_v);
        a_z = A_W'(svec_z_r[beam]);
        b_z = B_W'(i_entry.tx_direction.cos_v);
      end
      default: ;
    endcase
  end

  // The operands are registered after the choice, so the products start
  // from registers
  always_ff @(posedge i_clk) begin
    a_x_r <= a_x;
    b_x_r <= b_x;
    a_z_r <= a_z;
    b_z_r <= b_z;
  end

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  // Both products are cut into pieces of 12 bits, the top piece signed and
  // the others zero-extended, so that each piece's product is short.
  function automatic logic signed [PIECE_W:0] a_piece(logic signed [A_W-1:0] value, int index);
    if (index == A_PIECES - 1) begin
      return (PIECE_W + 1)'(value >>> (index * PIECE_W));
    end
    return $signed({1'b0, value[index*PIECE_W+:PIECE_W]});
  endfunction

  function automatic logic signed [PIECE_W:0] b_piece(logic signed [B_W-1:0] value, int index);
    if (index == B_PIECES - 1) begin
      return (PIECE_W + 1)'(value >>> (index * PIECE_W));
    end
    return $signed({1'b0, value[index*PIECE_W+:PIECE_W]});
  endfunction

  logic signed [PIECE_W:0] a_x_piece[A_PIECES];
  logic signed [PIECE_W:0] a_z_piece[A_PIECES];
  logic signed [PIECE_W:0] b_x_piece[B_PIECES];
  logic signed [PIECE_W:0] b_z_piece[B_PIECES];

  always_comb begin
    for (int i = 0; i < A_PIECES; i++) begin
      a_x_piece[i] = a_piece(a_x_r, i);
      a_z_piece[i] = a_piece(a_z_r, i);
    end
    for (int j = 0; j < B_PIECES; j++) begin
      b_x_piece[j] = b_piece(b_x_r, j);
      b_z_piece[j] = b_piece(b_z_r, j);
    end
  end

  logic signed [PART_W-1:0] part_x_r[TERMS];
  logic signed [PART_W-1:0] part_z_r[TERMS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < A_PIECES; i++) begin
      for (int j = 0; j < B_PIECES; j++) begin
        part_x_r[i*B_PIECES+j] <= a_x_piece[i] * b_x_piece[j];
        part_z_r[i*B_PIECES+j] <= a_z_piece[i] * b_z_piece[j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sum register
  // --------------------------------------------------------------------------
  // The dot product is summed in three fields (LOW_W, MID_W and HIGH_W bits),
  // the lower two with their own carry bits, and the next stage adds both
  // carries in one sum, as long as the join of two halves. The product of x
  // is summed in two halves at LOW_W.
  //
  // Each piece product enters the dot product with its sign bit inverted,
  // which makes it a positive number of PART_W bits with no sign extension.
  // DOT_BIAS takes the added weights off again, so the upper fields sum a
  // few short terms in place of eighteen full-width ones.
  function automatic logic [DOT_W-1:0] dot_bias();
    logic [DOT_W-1:0] bias;
    bias = '0;
    for (int i = 0; i < A_PIECES; i++) begin
      for (int j = 0; j < B_PIECES; j++) begin
        bias = bias - (DOT_W'(2) << ((i + j) * PIECE_W + PART_W - 1));
      end
    end
    return bias;
  endfunction

  function automatic logic [DOT_W-1:0] round_term(op_kind_e op_kind);
    case (op_kind)
      OP_CURVE:   return DOT_W'(64'sd1 <<< 35);
      OP_TX_BASE: return DOT_W'(1 <<< 6);
      default:    return DOT_W'(1 <<< 20);
    endcase
  endfunction

  localparam logic [DOT_W-1:0] DOT_BIAS = dot_bias();

  logic [           DOT_W-1:0] dot_offset_r;
  logic [           DOT_W-1:0] dot_term      [2*TERMS];
  logic [             P_W-1:0] origin_term   [  TERMS];
  logic [       LOW_SUM_W-1:0] dot_low;
  logic [       MID_SUM_W-1:0] dot_mid;
  logic [          HIGH_W-1:0] dot_high;
  logic [ORIGIN_LOW_SUM_W-1:0] origin_low;
  logic [   ORIGIN_HIGH_W-1:0] origin_high;
  logic [       LOW_SUM_W-1:0] dot_low_r;
  logic [       MID_SUM_W-1:0] dot_mid_r;
  logic [          HIGH_W-1:0] dot_high_r;
  logic [ORIGIN_LOW_SUM_W-1:0] origin_low_r;
  logic [   ORIGIN_HIGH_W-1:0] origin_high_r;

  assign out_kind = op_kind_e'(pipe_op_r[MUL_LATENCY-1][OP_W-1:BEAM_W]);
  assign out_beam = pipe_op_r[MUL_LATENCY-1][BEAM_W-1:0];

  // The offset is chosen a cycle ahead, with the piece products, to keep the
  // decode of the kind out of the sum
  always_ff @(posedge i_clk) begin
    dot_offset_r <= round_term(op_kind_e'(pipe_op_r[MUL_LATENCY-2][OP_W-1:BEAM_W])) + DOT_BIAS;
  end

  always_comb begin
    for (int i = 0; i < A_PIECES; i++) begin
      for (int j = 0; j < B_PIECES; j++) begin
        dot_term[i*B_PIECES+j] = DOT_W'({~part_x_r[i*B_PIECES+j][PART_W-1],
                                         part_x_r[i*B_PIECES+j][PART_W-2:0]})
                                 << ((i + j) * PIECE_W);
        dot_term[TERMS+i*B_PIECES+j] = DOT_W'({~part_z_r[i*B_PIECES+j][PART_W-1],
                                               part_z_r[i*B_PIECES+j][PART_W-2:0]})
                                       << ((i + j) * PIECE_W);
        origin_term[i*B_PIECES+j] = P_W'(part_x_r[i*B_PIECES+j]) << ((i + j) * PIECE_W);
      end
    end

    dot_low  = LOW_SUM_W'(dot_offset_r[LOW_W-1:0]);
    dot_mid  = MID_SUM_W'(dot_offset_r[LOW_W+:MID_W]);
    dot_high = dot_offset_r[DOT_W-1-:HIGH_W];
    for (int t = 0; t < 2 * TERMS; t++) begin
      dot_low  = dot_low + LOW_SUM_W'(dot_term[t][LOW_W-1:0]);
      dot_mid  = dot_mid + MID_SUM_W'(dot_term[t][LOW_W+:MID_W]);
      dot_high = dot_high + dot_term[t][DOT_W-1-:HIGH_W];
    end

    origin_low  = ORIGIN_LOW_SUM_W'(1 <<< 24);
    origin_high = '0;
    for (int t = 0; t < TERMS; t++) begin
      origin_low  = origin_low + ORIGIN_LOW_SUM_W'(origin_term[t][LOW_W-1:0]);
      origin_high = origin_high + origin_term[t][P_W-1:LOW_W];
    end
  end

  always_ff @(posedge i_clk) begin
    sum_kind_r    <= out_kind;
    sum_beam_r    <= out_beam;
    dot_low_r     <= dot_low;
    dot_mid_r     <= dot_mid;
    dot_high_r    <= dot_high;
    origin_low_r  <= origin_low;
    origin_high_r <= origin_high;
  end

  // The two carries sit in separate bits of one word, since CARRY_W < MID_W
  assign dot = {dot_high_r, dot_mid_r[MID_W-1:0], dot_low_r[LOW_W-1:0]} + DOT_W'({
    dot_mid_r[MID_SUM_W-1:MID_W],
    (MID_W - CARRY_W)'(0),
    dot_low_r[LOW_SUM_W-1:LOW_W],
    LOW_W'(0)
  });

  assign origin_sum = {
    origin_high_r + ORIGIN_HIGH_W'(origin_low_r[ORIGIN_LOW_SUM_W-1:LOW_W]), origin_low_r[LOW_W-1:0]
  };

  // --------------------------------------------------------------------------
  // Rounded results
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      case (sum_kind_r)
        OP_FOCUS_X: begin
          focus_x_r[sum_beam_r]  <= pos_t'(dot >>> 21);
          origin_r[sum_beam_r].x <= spos_t'(origin_sum >>> 25);
        end
        OP_FOCUS_Z: begin
          focus_z_r[sum_beam_r]  <= pos_t'(dot >>> 21);
          origin_r[sum_beam_r].z <= spos_t'(origin_sum >>> 25);
        end
        OP_CURVE: begin
          cq_r[sum_beam_r] <= CQ_W'(dot >>> 36);
        end
        OP_TX_BASE: begin
          plane_t0_r[sum_beam_r] <= ttx_t'(dot >>> 7);
        end
        OP_TX_STEP: begin
          plane_step_r[sum_beam_r] <= ttx_t'(dot >>> 21);
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Linear transmit time of each model
  // --------------------------------------------------------------------------
  always_comb begin
    ttx_t offset;
    offset = ttx_t'(i_entry.tx_offset) <<< (TTX_FRAC - TX_OFFSET_FRAC);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (HAS_WAVE_TX && i_entry.tx_model == TX_PLANE) begin
        t0[b]    = plane_t0_r[b] + offset;
        tstep[b] = plane_step_r[b];
      end else if (HAS_WAVE_TX && i_entry.tx_model == TX_DIVERGING) begin
        t0[b]    = offset;
        tstep[b] = '0;
      end else begin
        t0[b]    = (ttx_t'(r0) <<< (TTX_FRAC - DEPTH_STEP_W)) + offset;
        tstep[b] = ttx_t'(i_entry.depth_step) <<< (TTX_FRAC - DEPTH_STEP_W);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output copies
  // --------------------------------------------------------------------------
  // The results stay next to the multipliers and feed the transmit terms,
  // while these copies drive the channel setup and the trackers across the
  // block, so no multiplier path carries the long wires.
  always_ff @(posedge i_clk) begin
    o_focus_x <= focus_x_r;
    o_focus_z <= focus_z_r;
    o_origin  <= origin_r;
    o_cq      <= cq_r;
    o_t0      <= t0;
    o_tstep   <= tstep;
  end

  assign o_svec_x = svec_x_r;
  assign o_svec_z = svec_z_r;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r)
  else $error("mbf_delay_const: start while busy");

  a_sum_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> pipe_valid_r == '0 && !sum_valid_r)
  else $error("mbf_delay_const: start with a result in flight");

  a_focus_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_focus_ready |-> o_focus_x == focus_x_r && o_focus_z == focus_z_r
                                     && o_cq == cq_r)
  else $error("mbf_delay_const: focus ready before its copies");

  a_all_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ready && !i_start
                   |-> !running_r && pipe_valid_r == '0 && !sum_valid_r
                       && o_origin == origin_r && o_t0 == t0 && o_tstep == tstep)
  else $error("mbf_delay_const: ready before its copies");

  a_scaled_before_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |=> (kind != OP_CURVE && kind != OP_TX_STEP) [* 2])
  else $error("mbf_delay_const: scaled directions read before they are formed");

  // The sum stage gives the whole dot product of the operands two cycles
  // after they are registered
  logic signed [DOT_W-1:0] dot_expected;

  assign dot_expected = DOT_W'(a_x_r) * DOT_W'(b_x_r) + DOT_W'(a_z_r) * DOT_W'(b_z_r);

  a_dot_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid_r |-> dot == $past(
      dot_expected, 2
  ) + round_term(
      sum_kind_r
  ))
  else $error("mbf_delay_const: dot product out of step with its operands");

  a_focus_before_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> o_focus_ready)
  else $error("mbf_delay_const: ready without focus ready");
`endif

endmodule
