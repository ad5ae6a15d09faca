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
  logic                        running_r;
  logic       [   COUNT_W-1:0] count_r;
  logic                        ready_r;
  logic       [   DEPTH_W-1:0] depth_r;
  logic       [RADICAND_W-1:0] radicand_r;
  logic       [     REM_W-1:0] remainder_r;
  logic       [    ROOT_W-1:0] root_r;
  logic       [     REM_W-1:0] remainder_a;
  logic       [     REM_W-1:0] remainder_b;
  logic       [    ROOT_W-1:0] root_a;
  logic       [    ROOT_W-1:0] root_b;
  logic       [     SIN_W-1:0] sin_r;
  logic                        compute_r;
  logic       [    BEAM_W-1:0] beam_r;
  direction_t                  direction_r;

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
      running_r   <= 1'b0;
      count_r     <= '0;
      ready_r     <= 1'b0;
      depth_r     <= '0;
      radicand_r  <= '0;
      remainder_r <= '0;
      root_r      <= '0;
      sin_r       <= '0;
      compute_r   <= 1'b0;
      beam_r      <= '0;
      direction_r <= '0;
    end else if (i_setup) begin
      running_r <= 1'b1;
      count_r   <= '0;
      ready_r   <= 1'b0;
      compute_r <= 1'b0;
    end else if (running_r) begin
      count_r <= count_r + 1'b1;
      if (count_r == '0) begin
        depth_r     <= i_start * i_step;
        radicand_r  <= (RADICAND_W'(1) << 24) - RADICAND_W'(i_cos) * RADICAND_W'(i_cos);
        remainder_r <= '0;
        root_r      <= '0;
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
  // The products of one beam are registered here and written into the output
  // registers a cycle later, because those outputs drive the pairs of the
  // acceptance unit across the block. The last beam is written at count 5,
  // two cycles before ready rises.
  logic signed [OFFSET_PRODUCT_W-1:0] offset_x;
  logic signed [OFFSET_PRODUCT_W-1:0] offset_z;
  logic signed [  STEP_PRODUCT_W-1:0] step_x;
  logic signed [  STEP_PRODUCT_W-1:0] step_z;
  logic        [        OFFSET_W-1:0] offset_x_r;
  logic        [        OFFSET_W-1:0] offset_z_r;
  logic        [          STEP_W-1:0] step_x_r;
  logic        [          STEP_W-1:0] step_z_r;
  logic                               write_r;
  logic        [          BEAM_W-1:0] write_beam_r;

  assign offset_x = $signed({1'b0, depth_r}) * direction_r.sin_v;
  assign offset_z = $signed({1'b0, depth_r}) * direction_r.cos_v;
  assign step_x   = $signed({1'b0, i_step}) * direction_r.sin_v;
  assign step_z   = $signed({1'b0, i_step}) * direction_r.cos_v;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r      <= 1'b0;
      write_beam_r <= '0;
    end else begin
      write_r      <= compute_r;
      write_beam_r <= beam_r;
    end
  end

  // Products
  always_ff @(posedge i_clk) begin
    offset_x_r <= OFFSET_W'(offset_x >>> OFFSET_SHIFT);
    offset_z_r <= OFFSET_W'(offset_z >>> OFFSET_SHIFT);
    step_x_r   <= STEP_W'(step_x >>> STEP_SHIFT);
    step_z_r   <= STEP_W'(step_z >>> STEP_SHIFT);
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (write_r) begin
      o_offset_x[write_beam_r] <= offset_x_r;
      o_offset_z[write_beam_r] <= offset_z_r;
      o_step_x[write_beam_r]   <= step_x_r;
      o_step_z[write_beam_r]   <= step_z_r;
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
      ready_r |-> !compute_r && !write_r && o_sin == root_r[SIN_W-1:0]);

  a_constants_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r && $past(
      ready_r
  ) |-> $stable(
      {o_sin, o_offset_x, o_offset_z, o_step_x, o_step_z}
  ));
`endif

endmodule
