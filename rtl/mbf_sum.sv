// ============================================================================
// mbf_sum.sv : beam summation tree
// ============================================================================

module mbf_sum
  import mbf_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_valid,
    input  marker_t                                     i_marker,
    input  product_t  [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_prod_i,
    input  product_t  [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] i_prod_q,
    output logic                                        o_valid,
    output marker_t                                     o_marker,
    output beam_sum_t [   NUM_BEAMS-1:0]                o_sum_i,
    output beam_sum_t [   NUM_BEAMS-1:0]                o_sum_q
);

  // Registered every second level of log2(64) = 6
  localparam int LATENCY = (CHANNEL_W + 1) / 2;

  // --------------------------------------------------------------------------
  // Trees
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
    product_t [NUM_CHANNELS-1:0] column_i;
    product_t [NUM_CHANNELS-1:0] column_q;

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      assign column_i[c] = i_prod_i[c][b];
      assign column_q[c] = i_prod_q[c][b];
    end

    mbf_sum_tree u_tree_i (
        .i_clk (i_clk),
        .i_data(column_i),
        .o_sum (o_sum_i[b])
    );

    mbf_sum_tree u_tree_q (
        .i_clk (i_clk),
        .i_data(column_q),
        .o_sum (o_sum_q[b])
    );
  end

  // --------------------------------------------------------------------------
  // Valid and marker delay
  // --------------------------------------------------------------------------
  logic    [LATENCY-1:0] valid_r;
  marker_t [LATENCY-1:0] marker_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      marker_r <= '0;
    end else begin
      valid_r  <= {valid_r[LATENCY-2:0], i_valid};
      marker_r <= {marker_r[LATENCY-2:0], i_marker};
    end
  end

  assign o_valid  = valid_r[LATENCY-1];
  assign o_marker = marker_r[LATENCY-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_marker_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_marker));

  a_token_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_marker.token |-> o_marker.start && o_marker.last);
`endif

endmodule
