// ============================================================================
// mbf_tap_delay.sv : fixed delay line for the tap stream
// ============================================================================

module mbf_tap_delay
  import mbf_pkg::*;
#(
    parameter int LATENCY = ROT_LATENCY + SUM_LATENCY + BFILT_LATENCY + COMP_LATENCY
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  marker_t                             i_marker,
    input  ring_sample_t [NUM_TAP_CHANNELS-1:0] i_samples,
    output logic                                o_valid,
    output marker_t                             o_marker,
    output ring_sample_t [NUM_TAP_CHANNELS-1:0] o_samples
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int DATA_W = $bits(marker_t) + NUM_TAP_CHANNELS * RING_SAMPLE_W;
  localparam int FLOP_BITS = 4096;
  localparam int RAM_DEPTH = 256;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int SLICE_W = 32;
  localparam int RAM_W = ((DATA_W + SLICE_W - 1) / SLICE_W) * SLICE_W;
  localparam bit USE_RAM = (LATENCY * DATA_W) > FLOP_BITS;

  typedef struct packed {
    marker_t                             marker;
    ring_sample_t [NUM_TAP_CHANNELS-1:0] samples;
  } beat_t;

  beat_t in_beat;
  beat_t out_beat;

  assign in_beat.marker  = i_marker;
  assign in_beat.samples = i_samples;
  assign o_marker        = out_beat.marker;
  assign o_samples       = out_beat.samples;

  // Valid flags run in flops with reset, so no stale data leaves after reset
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r[0] <= i_valid;
      for (int i = 1; i < LATENCY; i++) begin
        valid_r[i] <= valid_r[i-1];
      end
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  if (!USE_RAM) begin : g_flops
    beat_t [LATENCY-1:0] beat_r;

    always_ff @(posedge i_clk) begin
      beat_r[0] <= in_beat;
      for (int i = 1; i < LATENCY; i++) begin
        beat_r[i] <= beat_r[i-1];
      end
    end

    assign out_beat = beat_r[LATENCY-1];

  end else begin : g_ram
    // The read address trails the write address by LATENCY - 1, and the RAM
    // adds the last cycle.
    localparam int READ_STAGE = LATENCY - 2;

    logic [RAM_ADDR_W-1:0] write_addr_r;
    logic [RAM_ADDR_W-1:0] read_addr;
    // The padding above DATA_W fills the RAM width and is never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     RAM_W-1:0] read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_addr_r <= '0;
      end else begin
        write_addr_r <= write_addr_r + 1'b1;
      end
    end

    assign read_addr = write_addr_r - RAM_ADDR_W'(LATENCY - 1);

    mbf_ram_tp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (i_valid),
        .i_wr_addr(write_addr_r),
        .i_wr_data(RAM_W'(in_beat)),
        .i_rd_en  (valid_r[READ_STAGE]),
        .i_rd_addr(read_addr),
        .o_rd_data(read_data)
    );

    assign out_beat = read_data[DATA_W-1:0];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    if ((LATENCY < 1) || (USE_RAM && (LATENCY > RAM_DEPTH))) begin
      $error("mbf_tap_delay: LATENCY %0d does not fit the RAM", LATENCY);
    end
  end

  // A beat offered in the cycle that starts at edge A is cleared by the reset
  // at the next edge. After a reset of one edge the disable condition no
  // longer covers edge A + 1, so the sampled reset register leaves it out.
  a_valid_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> ##LATENCY o_valid);
`endif

endmodule
