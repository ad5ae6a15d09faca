// ============================================================================
// mbf_apod_line.sv : per-line constants of the acceptance cutoff
// ============================================================================

module mbf_apod_line
  import mbf_pkg::*;
#(
    parameter int SIN_W    = 13,
    parameter int OFFSET_W = 23,
    parameter int STEP_W   = 22
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_setup,
    // Valid from the cycle after i_setup until the next setup
    input  depth_index_t                                  i_start,
    input  logic         [DEPTH_STEP_W-1:0]               i_step,
    input  logic         [    CUTOFF_W-1:0]               i_cos,
    input  direction_t   [   NUM_BEAMS-1:0]               i_direction,
    // Constants, valid while o_ready is high
    output logic                                          o_ready,
    output logic         [       SIN_W-1:0]               o_sin,
    output logic         [   NUM_BEAMS-1:0][OFFSET_W-1:0] o_offset_x,
    output logic         [   NUM_BEAMS-1:0][OFFSET_W-1:0] o_offset_z,
    output logic         [   NUM_BEAMS-1:0][  STEP_W-1:0] o_step_x,
    output logic         [   NUM_BEAMS-1:0][  STEP_W-1:0] o_step_z
);

  localparam int DEPTH_W = DEPTH_INDEX_W + DEPTH_STEP_W;
  localparam int ROOT_CYCLES = (SIN_W + 1) / 2;
  localparam int ROOT_W = 2 * ROOT_CYCLES;
  localparam int RADICAND_W = 2 * ROOT_W;
  localparam int REM_W = ROOT_W + 2;
  localparam int COUNT_W = 4;
  localparam int OFFSET_PRODUCT_W = DEPTH_W + 1 + DIR_W;
  localparam int STEP_PRODUCT_W = DEPTH_STEP_W + 1 + DIR_W;
  localparam int OFFSET_SHIFT = 31;
  localparam int STEP_SHIFT = 17;
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(ROOT_CYCLES);

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Cycle 0 squares the cosine and forms the start depth, the next seven take
  // two root digits each, and the first four of those scale one beam each.
  logic                          running_r;
  logic       [     COUNT_W-1:0] count_r;
  logic                          ready_r;
  logic       [     DEPTH_W-1:0] depth_r;
  logic       [DEPTH_STEP_W-1:0] depth_step_r;
  logic       [  RADICAND_W-1:0] radicand_r;
  logic       [       REM_W-1:0] remainder_r;
  logic       [      ROOT_W-1:0] root_r;
  logic       [       REM_W-1:0] remainder_a;
  logic       [       REM_W-1:0] remainder_b;
  logic       [      ROOT_W-1:0] root_a;
  logic       [      ROOT_W-1:0] root_b;
  logic       [       SIN_W-1:0] sin_r;
  logic                          compute_r;
  logic       [      BEAM_W-1:0] beam_r;
  direction_t                    direction_r;

  // Two digits of the restoring square root
  always_comb begin
    logic [REM_W-1:0] trial;
    remainder_a = {remainder_r[REM_W-3:0], radicand_r[RADICAND_W-1-:2]};
    trial       = {root_r, 2'b01};
    root_a      = {root_r[ROOT_W-2:0], 1'b0};
    if (remainder_a >= trial) begin
      remainder_a = remainder_a - trial;
      root_a[0]   = 1'b1;
    end
    remainder_b = {remainder_a[REM_W-3:0], radicand_r[RADICAND_W-3-:2]};
    trial       = {root_a, 2'b01};
    root_b      = {root_a[ROOT_W-2:0], 1'b0};
    if (remainder_b >= trial) begin
      remainder_b = remainder_b - trial;
      root_b[0]   = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r    <= 1'b0;
      count_r      <= '0;
      ready_r      <= 1'b0;
      depth_r      <= '0;
      depth_step_r <= '0;
      radicand_r   <= '0;
      remainder_r  <= '0;
      root_r       <= '0;
      sin_r        <= '0;
      compute_r    <= 1'b0;
      beam_r       <= '0;
      direction_r  <= '0;
    end else if (i_setup) begin
      running_r <= 1'b1;
      count_r   <= '0;
      ready_r   <= 1'b0;
      compute_r <= 1'b0;
    end else if (running_r) begin
      count_r <= count_r + 1'b1;
      if (count_r == '0) begin
        depth_r      <= i_start * i_step;
        depth_step_r <= i_step;
        radicand_r   <= (RADICAND_W'(1) << 24) - RADICAND_W'(i_cos) * RADICAND_W'(i_cos);
        remainder_r  <= '0;
        root_r       <= '0;
      end else begin
        radicand_r  <= radicand_r << 4;
        remainder_r <= remainder_b;
        root_r      <= root_b;
      end
      if (count_r == LAST_COUNT) begin
        running_r <= 1'b0;
        ready_r   <= 1'b1;
        sin_r     <= root_b[SIN_W-1:0];
      end

      // Beam of the next product
      if (count_r == '0) begin
        compute_r   <= 1'b1;
        beam_r      <= '0;
        direction_r <= i_direction[0];
      end else if (compute_r) begin
        compute_r   <= beam_r != BEAM_W'(NUM_BEAMS - 1);
        beam_r      <= beam_r + 1'b1;
        direction_r <= i_direction[beam_r+1'b1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Zone-0 focus offset and focus step per zone, one beam per cycle
  // --------------------------------------------------------------------------
  // Each product is formed as unsigned piece products, registered, and summed
  // with its shift in the next cycle. The depth and the step are cut into
  // pieces of PIECE_W bits and each direction below its sign bit into pieces
  // of DIR_PIECE_W bits, and the sign bit subtracts the depth at its weight.
  // The sum is
  // written into the output registers a cycle later, because those outputs
  // drive the pairs of the acceptance unit across the block. The last beam is
  // written at count 6, a cycle before ready rises.
  localparam int PIECE_W = 6;
  localparam int PIECES = DEPTH_W / PIECE_W;
  localparam int STEP_PIECES = (DEPTH_STEP_W + PIECE_W - 1) / PIECE_W;
  localparam int DIR_PIECE_W = 12;
  localparam int DIR_PIECES = (DIR_W - 1) / DIR_PIECE_W;
  localparam int PIECE_PRODUCT_W = PIECE_W + DIR_PIECE_W;
  localparam int AXES = 2;

  logic        [              DIR_W-1:0] dir           [AXES];
  logic        [STEP_PIECES*PIECE_W-1:0] step_pieces;
  logic        [    PIECE_PRODUCT_W-1:0] offset_piece_r[AXES] [     PIECES][DIR_PIECES];
  logic        [    PIECE_PRODUCT_W-1:0] step_piece_r  [AXES] [STEP_PIECES][DIR_PIECES];
  logic        [            DEPTH_W-1:0] offset_sign_r [AXES];
  logic        [       DEPTH_STEP_W-1:0] step_sign_r   [AXES];
  logic signed [   OFFSET_PRODUCT_W-1:0] offset        [AXES];
  logic signed [     STEP_PRODUCT_W-1:0] step          [AXES];
  logic        [           OFFSET_W-1:0] offset_r      [AXES];
  logic        [             STEP_W-1:0] step_r        [AXES];
  logic                                  sum_r;
  logic        [             BEAM_W-1:0] sum_beam_r;
  logic                                  write_r;
  logic        [             BEAM_W-1:0] write_beam_r;

  assign step_pieces = (STEP_PIECES * PIECE_W)'(depth_step_r);
  assign dir[0]      = direction_r.sin_v;
  assign dir[1]      = direction_r.cos_v;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r        <= 1'b0;
      sum_beam_r   <= '0;
      write_r      <= 1'b0;
      write_beam_r <= '0;
    end else begin
      sum_r        <= compute_r;
      sum_beam_r   <= beam_r;
      write_r      <= sum_r;
      write_beam_r <= sum_beam_r;
    end
  end

  // Piece products
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < AXES; a++) begin
      for (int d = 0; d < DIR_PIECES; d++) begin
        for (int p = 0; p < PIECES; p++) begin
          offset_piece_r[a][p][d] <= depth_r[p*PIECE_W+:PIECE_W]
                                   * dir[a][d*DIR_PIECE_W+:DIR_PIECE_W];
        end
        for (int p = 0; p < STEP_PIECES; p++) begin
          step_piece_r[a][p][d] <= step_pieces[p*PIECE_W+:PIECE_W]
                                 * dir[a][d*DIR_PIECE_W+:DIR_PIECE_W];
        end
      end
      offset_sign_r[a] <= dir[a][DIR_W-1] ? depth_r : '0;
      step_sign_r[a]   <= dir[a][DIR_W-1] ? depth_step_r : '0;
    end
  end

  // Sums of the pieces
  always_comb begin
    for (int a = 0; a < AXES; a++) begin
      offset[a] = -(OFFSET_PRODUCT_W'(offset_sign_r[a]) << (DIR_W - 1));
      step[a]   = -(STEP_PRODUCT_W'(step_sign_r[a]) << (DIR_W - 1));
      for (int d = 0; d < DIR_PIECES; d++) begin
        for (int p = 0; p < PIECES; p++) begin
          offset[a] = offset[a]
                    + (OFFSET_PRODUCT_W'(offset_piece_r[a][p][d]) << (p * PIECE_W + d * DIR_PIECE_W));
        end
        for (int p = 0; p < STEP_PIECES; p++) begin
          step[a] = step[a]
                  + (STEP_PRODUCT_W'(step_piece_r[a][p][d]) << (p * PIECE_W + d * DIR_PIECE_W));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < AXES; a++) begin
      offset_r[a] <= OFFSET_W'(offset[a] >>> OFFSET_SHIFT);
      step_r[a]   <= STEP_W'(step[a] >>> STEP_SHIFT);
    end
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (write_r) begin
      o_offset_x[write_beam_r] <= offset_r[0];
      o_offset_z[write_beam_r] <= offset_r[1];
      o_step_x[write_beam_r]   <= step_r[0];
      o_step_z[write_beam_r]   <= step_r[1];
    end
  end

  assign o_ready = ready_r;
  assign o_sin   = sin_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The root of 2^24 - c^2 is at most 4096, so the remainder keeps two bits free
  a_root_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      remainder_r[REM_W-1-:2] == '0 && root_r[ROOT_W-1] == 1'b0);

  // The registered beam follows the counter, one product per count 1 to 4
  a_beam_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compute_r |-> running_r && count_r == COUNT_W'(beam_r) + 1'b1);

  a_beam_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compute_r |-> direction_r == i_direction[beam_r]);

  a_beam_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running_r && !i_setup && count_r != '0 && count_r <= COUNT_W'(NUM_BEAMS) |-> compute_r);

  // Every beam is written and the copy of the root is in when ready rises
  a_written_before_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r |-> !compute_r && !sum_r && !write_r && o_sin == root_r[SIN_W-1:0]);

  a_constants_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r && $past(
      ready_r
  ) |-> $stable(
      {o_sin, o_offset_x, o_offset_z, o_step_x, o_step_z}
  ));
`endif

endmodule
