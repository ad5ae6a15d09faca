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
    input  logic                      i_start_ahead,
    input  logic                      i_strobe,
    input  logic                      i_first,
    input  logic        [DECIM_W-1:0] i_decim,
    input  logic signed [   IN_W-1:0] i_data,
    // Normalized output, CIC_LATENCY cycles after a strobe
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
  // Flags of a sample
  // --------------------------------------------------------------------------
  // Integrator k takes a sample k cycles after integrator 0, and comb stage k
  // ORDER + k cycles after it, so that a cycle holds one adder. The flags of
  // the sample travel along, which keeps every sum sample-exact across input
  // holds.
  localparam int LAST = 2 * ORDER - 1;

  // The start flag comes a cycle ahead of its sample. It and the first flag
  // of each comb stage are held once per group of CLEAR_GROUP_W bits, so that
  // each copy clears a few bits of an old sum. The copies are equal and must
  // not be merged.
  localparam int CLEAR_GROUP_W = 8;
  localparam int CLEAR_COPIES = (STATE_W + CLEAR_GROUP_W - 1) / CLEAR_GROUP_W;

  logic [ORDER-1:1] sample_r;
  (* keep *) logic [ORDER-1:0][CLEAR_COPIES-1:0] start_r;
  logic [LAST:1] strobe_r;
  logic [ORDER-1:1] first_r;
  (* keep *) logic [ORDER-1:0][CLEAR_COPIES-1:0] comb_first_r;
  logic [DECIM_W-1:0] decim_r[1:LAST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r     <= '0;
      start_r      <= '0;
      strobe_r     <= '0;
      first_r      <= '0;
      comb_first_r <= '0;
    end else begin
      sample_r     <= {sample_r[ORDER-2:1], i_sample};
      start_r      <= {start_r[ORDER-2:0], {CLEAR_COPIES{i_start_ahead}}};
      strobe_r     <= {strobe_r[LAST-1:1], i_sample && i_strobe};
      first_r      <= {first_r[ORDER-2:1], i_first};
      comb_first_r <= {comb_first_r[ORDER-2:0], {CLEAR_COPIES{first_r[ORDER-1]}}};
    end
  end

  always_ff @(posedge i_clk) begin
    decim_r[1] <= i_decim;
    for (int k = 2; k <= LAST; k++) begin
      decim_r[k] <= decim_r[k-1];
    end
  end

  // --------------------------------------------------------------------------
  // Integrators
  // --------------------------------------------------------------------------
  // The sums wrap modulo 2^STATE_W, one bit above the CIC growth so that the
  // rounding offset added in the comb cannot wrap.
  logic [ORDER-1:0] integ_sample;
  logic [STATE_W-1:0] integ_r[ORDER];
  logic [STATE_W-1:0] integ_in[ORDER];
  logic [STATE_W-1:0] integ_old[ORDER];

  assign integ_sample = {sample_r, i_sample};

  always_comb begin
    integ_in[0] = STATE_W'(i_data);
    for (int k = 1; k < ORDER; k++) begin
      integ_in[k] = integ_r[k-1];
    end
    for (int k = 0; k < ORDER; k++) begin
      for (int i = 0; i < STATE_W; i++) begin
        integ_old[k][i] = integ_r[k][i] && !start_r[k][i/CLEAR_GROUP_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ORDER; k++) begin
      if (integ_sample[k]) begin
        integ_r[k] <= integ_old[k] + integ_in[k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Comb section at the decimated rate
  // --------------------------------------------------------------------------
  // The last stage also adds the rounding offset 2^(shift-1) of the
  // normalization. The offset is formed a cycle ahead from the decimation of
  // the stage before, which equals decim_r[LAST] in the cycle that uses it.
  logic [STATE_W-1:0] comb_delay_r [ORDER];
  logic [STATE_W-1:0] comb_diff_r  [ORDER];
  logic [STATE_W-1:0] comb_in      [ORDER];
  logic [STATE_W-1:0] comb_old     [ORDER];
  logic [STATE_W-1:0] comb_offset_r;
  logic [DECIM_W-1:0] norm_decim_r;

  always_ff @(posedge i_clk) begin
    comb_offset_r <= STATE_W'(1) << (norm_shift(decim_r[LAST-1]) - 5'd1);
  end

  always_comb begin
    comb_in[0] = integ_r[ORDER-1];
    for (int k = 1; k < ORDER; k++) begin
      comb_in[k] = comb_diff_r[k-1];
    end
    for (int k = 0; k < ORDER; k++) begin
      for (int i = 0; i < STATE_W; i++) begin
        comb_old[k][i] = comb_delay_r[k][i] && !comb_first_r[k][i/CLEAR_GROUP_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ORDER; k++) begin
      if (strobe_r[ORDER+k]) begin
        comb_delay_r[k] <= comb_in[k];
        comb_diff_r[k]  <= comb_in[k] - comb_old[k] + ((k == ORDER - 1) ? comb_offset_r : '0);
      end
    end
    if (strobe_r[LAST]) begin
      norm_decim_r <= decim_r[LAST];
    end
  end

  // --------------------------------------------------------------------------
  // Normalization, round half up
  // --------------------------------------------------------------------------
  logic signed [STATE_W-1:0] normalized;

  assign normalized = $signed(comb_diff_r[ORDER-1]) >>> norm_shift(norm_decim_r);
  assign o_value    = OUT_W'(normalized);

`ifndef SYNTHESIS
  initial begin
    assert (CIC_LATENCY == 2 * ORDER)
    else $error("mbf_cic: CIC_LATENCY is %0d, the stages take %0d", CIC_LATENCY, 2 * ORDER);
  end

  // The copies of each flag are equal
  for (genvar k = 0; k < ORDER; k++) begin : g_check
    a_start_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (start_r[k] == '0) || (start_r[k] == '1));

    a_first_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (comb_first_r[k] == '0) || (comb_first_r[k] == '1));
  end

  a_comb_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comb_offset_r == STATE_W'(1) << (norm_shift(decim_r[LAST]) - 5'd1));

  // The normalized value fits OUT_W for every decimation
  a_norm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      strobe_r[LAST]
  ) |-> (normalized == STATE_W'(o_value)));
`endif

endmodule
