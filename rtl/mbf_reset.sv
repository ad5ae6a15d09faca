// ============================================================================
// mbf_reset.sv : registered reset, one copy per unit and port
// ============================================================================

module mbf_reset #(
    parameter int COPIES = 1,
    parameter int PORTS  = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic [COPIES-1:0] o_rst_n,
    output logic [ PORTS-1:0] o_port_rst_n
);

  // The copies are kept apart, so that synthesis does not join them and each
  // unit gets a buffer tree of its own. This register has no reset of its
  // own; it holds the port as sampled at the last edge.
  (* keep *) logic [COPIES-1:0] rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= {COPIES{i_rst_n}};
  end

  assign o_rst_n = rst_n_r;

  // The port copies gate the handshake outputs in the cycle after the port is
  // first sampled low, while the units still hold the state of normal
  // operation. They are kept apart from the unit copies for the same reason.
  (* keep *) logic [PORTS-1:0] port_rst_n_r;

  always_ff @(posedge i_clk) begin
    port_rst_n_r <= {PORTS{i_rst_n}};
  end

  assign o_port_rst_n = port_rst_n_r;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_one_stage :
  assert property (@(posedge i_clk) 1'b1 |=> o_rst_n == {COPIES{$past(i_rst_n)}})
  else $error("mbf_reset: a copy differs from the port sampled at the last edge");

  a_port_one_stage :
  assert property (@(posedge i_clk) 1'b1 |=> o_port_rst_n == {PORTS{$past(i_rst_n)}})
  else $error("mbf_reset: a port copy differs from the port sampled at the last edge");
`endif

endmodule
