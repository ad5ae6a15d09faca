// ============================================================================
// mbf_tap_delay_ram.sv : tap delay built as its RAM line
// ============================================================================

// The latencies of mbf_top and the default build the flop line, so the proof
// of a mutant on the RAM line takes the latency at which the unit test
// checks that line.
module mbf_tap_delay_ram
  import mbf_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  marker_t                             i_marker,
    input  ring_sample_t [NUM_TAP_CHANNELS-1:0] i_samples,
    output logic                                o_valid,
    output marker_t                             o_marker,
    output ring_sample_t [NUM_TAP_CHANNELS-1:0] o_samples
);

  localparam int LATENCY = 100;

  mbf_tap_delay #(
      .LATENCY(LATENCY)
  ) u_tap_delay (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_marker (i_marker),
      .i_samples(i_samples),
      .o_valid  (o_valid),
      .o_marker (o_marker),
      .o_samples(o_samples)
  );

endmodule
