// ============================================================================
// mbf_cic.sv : fourth-order CIC decimator lane
// ============================================================================

module mbf_cic
  import mbf_pkg::*;
#(
    parameter  int IN_W    = SUM_W,
    parameter  int OUT_W   = 25,
    localparam int ORDER   = 4,
    localparam int GROWTH  = ORDER * DECIM_W,
    localparam int STATE_W = IN_W + GROWTH + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Input rate
    input  logic                      i_sample,
    input  logic                      i_start,
    input  logic                      i_strobe,
    input  logic                      i_first,
    input  logic        [DECIM_W-1:0] i_decim,
    input  logic signed [   IN_W-1:0] i_data,
    // Normalized output, two cycles after a strobe
    output logic signed [  OUT_W-1:0] o_value
);

  // --------------------------------------------------------------------------
  // Normalizing shift per decimation, floor(log2(R^4)) + 2
  // --------------------------------------------------------------------------
  function automatic logic [4:0] norm_shift(input logic [DECIM_W-1:0] decim);
    case (decim)
      4'd0:    norm_shift = 5'd2;
      4'd1:    norm_shift = 5'd6;
      4'd2:    norm_shift = 5'd8;
      4'd3:    norm_shift = 5'd10;
      4'd4:    norm_shift = 5'd11;
      4'd5:    norm_shift = 5'd12;
      4'd6:    norm_shift = 5'd13;
      4'd7:    norm_shift = 5'd14;
      4'd8:    norm_shift = 5'd14;
      4'd9:    norm_shift = 5'd15;
      4'd10:   norm_shift = 5'd15;
      4'd11:   norm_shift = 5'd16;
      4'd12:   norm_shift = 5'd16;
      4'd13:   norm_shift = 5'd17;
      4'd14:   norm_shift = 5'd17;
      default: norm_shift = 5'd18;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Integrators
  // --------------------------------------------------------------------------
  // All four sums are formed from the old state in one cycle so that the
  // integrators stay sample-exact across input holds. They wrap modulo
  // 2^STATE_W, one bit above the CIC growth so that the rounding offset added
  // in the comb cannot wrap.
  logic [STATE_W-1:0] integ_r  [ORDER];
  logic [STATE_W-1:0] integ_old[ORDER];
  logic [STATE_W-1:0] integ_nxt[ORDER];
  logic [STATE_W-1:0] data_ext;

  assign data_ext = STATE_W'(i_data);

  always_comb begin
    for (int k = 0; k < ORDER; k++) begin
      integ_old[k] = i_start ? '0 : integ_r[k];
    end
    integ_nxt[0] = integ_old[0] + data_ext;
    integ_nxt[1] = integ_old[1] + integ_old[0] + data_ext;
    integ_nxt[2] = integ_old[2] + integ_old[1] + integ_old[0] + data_ext;
    integ_nxt[3] = integ_old[3] + integ_old[2] + integ_old[1] + integ_old[0] + data_ext;
  end

  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      for (int k = 0; k < ORDER; k++) begin
        integ_r[k] <= integ_nxt[k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Comb section at the decimated rate
  // --------------------------------------------------------------------------
  logic                      comb_strobe_r;
  logic                      comb_first_r;
  logic        [DECIM_W-1:0] comb_decim_r;
  logic        [STATE_W-1:0] comb_delay_r  [ORDER];
  logic        [STATE_W-1:0] comb_old      [ORDER];
  logic        [STATE_W-1:0] comb_stage    [ORDER];
  logic        [STATE_W-1:0] comb_rounded;
  logic signed [STATE_W-1:0] comb_out_r;
  logic        [DECIM_W-1:0] norm_decim_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_strobe_r <= 1'b0;
      comb_first_r  <= 1'b0;
    end else begin
      comb_strobe_r <= i_sample && i_strobe;
      comb_first_r  <= i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    comb_decim_r <= i_decim;
  end

  always_comb begin
    for (int k = 0; k < ORDER; k++) begin
      comb_old[k] = comb_first_r ? '0 : comb_delay_r[k];
    end
    comb_stage[0] = integ_r[ORDER-1] - comb_old[0];
    comb_stage[1] = integ_r[ORDER-1] - comb_old[0] - comb_old[1];
    comb_stage[2] = integ_r[ORDER-1] - comb_old[0] - comb_old[1] - comb_old[2];
    comb_stage[3] = integ_r[ORDER-1] - comb_old[0] - comb_old[1] - comb_old[2] - comb_old[3];
    comb_rounded  = integ_r[ORDER-1] - comb_old[0] - comb_old[1] - comb_old[2] - comb_old[3]
        + (STATE_W'(1) << (norm_shift(comb_decim_r) - 5'd1));
  end

  always_ff @(posedge i_clk) begin
    if (comb_strobe_r) begin
      comb_delay_r[0] <= integ_r[ORDER-1];
      comb_delay_r[1] <= comb_stage[0];
      comb_delay_r[2] <= comb_stage[1];
      comb_delay_r[3] <= comb_stage[2];
      comb_out_r      <= comb_rounded;
      norm_decim_r    <= comb_decim_r;
    end
  end

  // --------------------------------------------------------------------------
  // Normalization, round half up
  // --------------------------------------------------------------------------
  // The comb output already carries the rounding offset 2^(shift-1).
  logic signed [STATE_W-1:0] normalized;

  assign normalized = comb_out_r >>> norm_shift(norm_decim_r);
  assign o_value    = OUT_W'(normalized);

`ifndef SYNTHESIS
  // The normalized value fits OUT_W for every decimation
  a_norm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      comb_strobe_r
  ) |-> (normalized == STATE_W'(o_value)));
`endif

endmodule
