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
  // Each sum is split into a low and a high half, and the carry of the low
  // half is registered, so that no carry chain spans more than LOW_W bits.
  // The high half of a stage runs a cycle after its low half. The low half of
  // integrator k takes a sample k cycles after integrator 0, and the low half
  // of comb stage s ORDER + s cycles after it. The first comb stage is of
  // second order, which leaves ORDER - 1 comb stages, so the output still
  // follows the strobe by 2 * ORDER cycles. The flags of the sample travel
  // along, which keeps every sum sample-exact across input holds.
  localparam int LAST = 2 * ORDER - 1;
  localparam int COMBS = ORDER - 1;
  localparam int LOW_W = (STATE_W + 1) / 2;
  localparam int HIGH_W = STATE_W - LOW_W;
  localparam int LOW_SUM_W = LOW_W + 2;
  localparam int DATA_HIGH_W = (IN_W > LOW_W) ? IN_W - LOW_W : 1;

  // The start flag comes a cycle ahead of its sample. It and the first flag
  // of each comb stage are held once per group of CLEAR_GROUP_W bits, so that
  // each copy clears a few bits of an old sum. The copies are equal and must
  // not be merged.
  localparam int CLEAR_GROUP_W = 8;
  localparam int CLEAR_COPIES = (STATE_W + CLEAR_GROUP_W - 1) / CLEAR_GROUP_W;

  logic [ORDER:1] sample_r;
  (* keep *) logic [ORDER:0][CLEAR_COPIES-1:0] start_r;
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
      sample_r     <= {sample_r[ORDER-1:1], i_sample};
      start_r      <= {start_r[ORDER-1:0], {CLEAR_COPIES{i_start_ahead}}};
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
  // rounding offset added in the comb cannot wrap. Because of the wrap, the
  // split sum equals the full one. The high half of integrator k takes its
  // enable and start clear from flag k + 1.
  logic [ORDER:0] integ_sample;
  logic [STATE_W-1:0] data_wide;
  logic signed [DATA_HIGH_W-1:0] data_high_r;
  logic [LOW_W-1:0] integ_low_r[ORDER];
  logic [HIGH_W-1:0] integ_high_r[ORDER];
  logic [ORDER-1:0] integ_carry_r;
  logic [LOW_W-1:0] integ_low_in[ORDER];
  logic [HIGH_W-1:0] integ_high_in[ORDER];
  logic [LOW_W-1:0] integ_low_old[ORDER];
  logic [HIGH_W-1:0] integ_high_old[ORDER];
  logic [LOW_W:0] integ_low_sum[ORDER];

  assign integ_sample = {sample_r, i_sample};
  assign data_wide    = STATE_W'(i_data);

  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      data_high_r <= data_wide[LOW_W+:DATA_HIGH_W];
    end
  end

  always_comb begin
    integ_low_in[0]  = data_wide[LOW_W-1:0];
    integ_high_in[0] = HIGH_W'(data_high_r);
    for (int k = 1; k < ORDER; k++) begin
      integ_low_in[k]  = integ_low_r[k-1];
      integ_high_in[k] = integ_high_r[k-1];
    end

    for (int k = 0; k < ORDER; k++) begin
      for (int i = 0; i < LOW_W; i++) begin
        integ_low_old[k][i] = integ_low_r[k][i] && !start_r[k][i/CLEAR_GROUP_W];
      end
      for (int i = 0; i < HIGH_W; i++) begin
        integ_high_old[k][i] = integ_high_r[k][i] && !start_r[k+1][(LOW_W+i)/CLEAR_GROUP_W];
      end
      integ_low_sum[k] = {1'b0, integ_low_old[k]} + {1'b0, integ_low_in[k]};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ORDER; k++) begin
      if (integ_sample[k]) begin
        integ_low_r[k]   <= integ_low_sum[k][LOW_W-1:0];
        integ_carry_r[k] <= integ_low_sum[k][LOW_W];
      end
      if (integ_sample[k+1]) begin
        integ_high_r[k] <= integ_high_old[k] + integ_high_in[k] + HIGH_W'(integ_carry_r[k]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Comb section at the decimated rate
  // --------------------------------------------------------------------------
  // Stage 0 forms x - 2 x' + x'' of the last integrator, which is the first
  // two combs in one, and keeps the cleared view of x' as x''. The low half
  // of a stage passes a signed carry of -2 to 1 to its high half. The last
  // stage also adds the rounding offset 2^(shift-1) of the normalization,
  // which lies in the low half. The offset is formed a cycle ahead from the
  // decimation of the stage before, which equals decim_r[LAST-1] in the cycle
  // that uses it.
  logic [LOW_W-1:0] comb_delay_low_r[COMBS];
  logic [HIGH_W-1:0] comb_delay_high_r[COMBS];
  logic [LOW_W-1:0] comb_past_low_r;
  logic [HIGH_W-1:0] comb_past_high_r;
  logic [LOW_W-1:0] comb_diff_low_r[COMBS];
  logic [HIGH_W-1:0] comb_diff_high_r[COMBS];
  logic signed [1:0] comb_carry_r[COMBS];
  logic [LOW_W-1:0] comb_low_in[COMBS];
  logic [HIGH_W-1:0] comb_high_in[COMBS];
  logic [LOW_W-1:0] comb_low_old[COMBS];
  logic [HIGH_W-1:0] comb_high_old[COMBS];
  logic [LOW_W-1:0] comb_past_low_old;
  logic [HIGH_W-1:0] comb_past_high_old;
  logic [LOW_SUM_W-1:0] comb_low_sum[COMBS];
  logic [HIGH_W-1:0] comb_high_sum[COMBS];
  logic [LOW_W-1:0] comb_offset_r;
  logic [LOW_W-1:0] out_low_r;
  logic [DECIM_W-1:0] norm_decim_r;

  always_ff @(posedge i_clk) begin
    comb_offset_r <= LOW_W'(1) << (norm_shift(decim_r[LAST-2]) - 5'd1);
  end

  always_comb begin
    comb_low_in[0]  = integ_low_r[ORDER-1];
    comb_high_in[0] = integ_high_r[ORDER-1];
    for (int s = 1; s < COMBS; s++) begin
      comb_low_in[s]  = comb_diff_low_r[s-1];
      comb_high_in[s] = comb_diff_high_r[s-1];
    end

    for (int s = 0; s < COMBS; s++) begin
      for (int i = 0; i < LOW_W; i++) begin
        comb_low_old[s][i] = comb_delay_low_r[s][i] && !comb_first_r[s][i/CLEAR_GROUP_W];
      end
      for (int i = 0; i < HIGH_W; i++) begin
        comb_high_old[s][i] = comb_delay_high_r[s][i] && !comb_first_r[s+1][(LOW_W+i)/CLEAR_GROUP_W];
      end
    end
    for (int i = 0; i < LOW_W; i++) begin
      comb_past_low_old[i] = comb_past_low_r[i] && !comb_first_r[0][i/CLEAR_GROUP_W];
    end
    for (int i = 0; i < HIGH_W; i++) begin
      comb_past_high_old[i] = comb_past_high_r[i] && !comb_first_r[1][(LOW_W+i)/CLEAR_GROUP_W];
    end

    // second-order stage
    comb_low_sum[0] = LOW_SUM_W'(comb_low_in[0]) - (LOW_SUM_W'(comb_low_old[0]) << 1)
        + LOW_SUM_W'(comb_past_low_old);
    comb_high_sum[0] = comb_high_in[0] - (comb_high_old[0] << 1) + comb_past_high_old
        + HIGH_W'(comb_carry_r[0]);

    // first-order stages
    for (int s = 1; s < COMBS; s++) begin
      comb_low_sum[s] = LOW_SUM_W'(comb_low_in[s]) - LOW_SUM_W'(comb_low_old[s])
          + ((s == COMBS - 1) ? LOW_SUM_W'(comb_offset_r) : '0);
      comb_high_sum[s] = comb_high_in[s] - comb_high_old[s] + HIGH_W'(comb_carry_r[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < COMBS; s++) begin
      if (strobe_r[ORDER+s]) begin
        comb_delay_low_r[s] <= comb_low_in[s];
        comb_diff_low_r[s]  <= comb_low_sum[s][LOW_W-1:0];
        comb_carry_r[s]     <= comb_low_sum[s][LOW_SUM_W-1:LOW_W];
      end
      if (strobe_r[ORDER+s+1]) begin
        comb_delay_high_r[s] <= comb_high_in[s];
        comb_diff_high_r[s]  <= comb_high_sum[s];
      end
    end

    if (strobe_r[ORDER]) begin
      comb_past_low_r <= comb_low_old[0];
    end
    if (strobe_r[ORDER+1]) begin
      comb_past_high_r <= comb_high_old[0];
    end

    // The low half of the result waits for its high half, so the output
    // changes in the same cycle as a full-width sum would.
    if (strobe_r[LAST]) begin
      out_low_r    <= comb_diff_low_r[COMBS-1];
      norm_decim_r <= decim_r[LAST];
    end
  end

  // --------------------------------------------------------------------------
  // Normalization, round half up
  // --------------------------------------------------------------------------
  logic signed [STATE_W-1:0] normalized;

  assign normalized = $signed({comb_diff_high_r[COMBS-1], out_low_r}) >>> norm_shift(norm_decim_r);
  assign o_value    = OUT_W'(normalized);

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Full-width reference
  // --------------------------------------------------------------------------
  // Integrators and combs of one full-width adder each, on the same flags.
  // A stage is compared once a start or first flag has cleared it.
  logic [STATE_W-1:0] ref_integ_r[ORDER];
  logic [STATE_W-1:0] ref_comb_delay_r[ORDER];
  logic [STATE_W-1:0] ref_comb_diff_r[ORDER];
  logic [STATE_W-1:0] ref_integ_in[ORDER];
  logic [STATE_W-1:0] ref_comb_in[ORDER];
  logic [STATE_W-1:0] ref_comb_old[ORDER];
  logic [HIGH_W-1:0] ref_integ_high_r[ORDER];
  logic [ORDER:0] ref_started_r;
  logic ref_first_r;

  always_comb begin
    ref_integ_in[0] = data_wide;
    ref_comb_in[0]  = ref_integ_r[ORDER-1];
    for (int k = 1; k < ORDER; k++) begin
      ref_integ_in[k] = ref_integ_r[k-1];
      ref_comb_in[k]  = ref_comb_diff_r[k-1];
    end
    for (int k = 0; k < ORDER; k++) begin
      ref_comb_old[k] = comb_first_r[k][0] ? '0 : ref_comb_delay_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ORDER; k++) begin
      ref_integ_high_r[k] <= ref_integ_r[k][STATE_W-1:LOW_W];
      if (integ_sample[k]) begin
        ref_integ_r[k] <= (start_r[k][0] ? '0 : ref_integ_r[k]) + ref_integ_in[k];
      end
      if (strobe_r[ORDER+k]) begin
        ref_comb_delay_r[k] <= ref_comb_in[k];
        ref_comb_diff_r[k]  <= ref_comb_in[k] - ref_comb_old[k]
            + ((k == ORDER - 1) ? STATE_W'(1) << (norm_shift(
            decim_r[LAST]
        ) - 5'd1) : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_started_r <= '0;
      ref_first_r   <= 1'b0;
    end else begin
      for (int k = 0; k <= ORDER; k++) begin
        ref_started_r[k] <= ref_started_r[k] || (integ_sample[k] && start_r[k][0]);
      end
      ref_first_r <= ref_first_r || (strobe_r[LAST] && comb_first_r[ORDER-1][0]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  initial begin
    assert (CIC_LATENCY == 2 * ORDER)
    else $error("mbf_cic: CIC_LATENCY is %0d, the stages take %0d", CIC_LATENCY, 2 * ORDER);

    assert (int'(norm_shift('1)) <= LOW_W)
    else $error("mbf_cic: the rounding offset must lie in the low half of %0d bits", LOW_W);
  end

  // The copies of each flag are equal
  for (genvar k = 0; k <= ORDER; k++) begin : g_start_check
    a_start_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (start_r[k] == '0) || (start_r[k] == '1));
  end

  for (genvar k = 0; k < ORDER; k++) begin : g_check
    a_first_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (comb_first_r[k] == '0) || (comb_first_r[k] == '1));

    // The low half of an integrator matches the reference, the high half
    // matches it a cycle later
    a_integ_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ref_started_r[k] |-> integ_low_r[k] == ref_integ_r[k][LOW_W-1:0]);

    a_integ_high :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ref_started_r[k+1] |-> integ_high_r[k] == ref_integ_high_r[k]);
  end

  a_comb_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_first_r |-> {comb_diff_high_r[COMBS-1], out_low_r} == ref_comb_diff_r[ORDER-1]);

  a_comb_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comb_offset_r == LOW_W'(1) << (norm_shift(
      decim_r[LAST-1]
  ) - 5'd1));

  // The normalized value fits OUT_W for every decimation. Its registers have
  // no reset and can load on a strobe in the cycle that starts at edge A. The
  // check at edge A + 2 still sees that strobe after a reset of one edge, so
  // the sampled reset register must be high beside it.
  a_norm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && strobe_r[LAST]
  ) |-> (normalized == STATE_W'(o_value)));
`endif

endmodule
