// ============================================================================
// mbf_bfilt.sv : beam filter, CIC, FIR and depth gain
// ============================================================================

module mbf_bfilt
  import mbf_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  filter_bank_t [          1:0] i_filter_bank,
    input  line_ctx_t    [LINE_TAGS-1:0] i_line_ctx,
    input  line_cfg_t    [LINE_TAGS-1:0] i_line_cfg,
    input  logic                         i_valid,
    input  marker_t                      i_marker,
    input  beam_sum_t    [NUM_BEAMS-1:0] i_sum_i,
    input  beam_sum_t    [NUM_BEAMS-1:0] i_sum_q,
    output logic                         o_valid,
    output marker_t                      o_marker,
    output iq_pair_t     [NUM_BEAMS-1:0] o_iq,
    output line_event_t                  o_event
);

  // --------------------------------------------------------------------------
  // Widths and stages
  // --------------------------------------------------------------------------
  localparam int COMPS = 2;
  localparam int CIC_OUT_W = 25;
  localparam int FIR_OUT_W = 32;
  localparam int RECIP_W = 21;
  localparam int RECIP_FRAC = 20;
  localparam int RESIDUAL_W = 16;
  localparam int RESIDUAL_FRAC = 15;
  localparam logic [RESIDUAL_W+GAIN_W-1:0] RESIDUAL_HALF = 1 << (RESIDUAL_FRAC - 1);
  localparam int GAIN_FRAC = 16;
  localparam int GAIN_PROD_W = FIR_OUT_W + GAIN_W + 1;
  localparam int FIR_SPLIT = FIR_OUT_W / 2;
  localparam int GAIN_DIGIT_W = 4;
  localparam int GAIN_DIGITS = GAIN_W / GAIN_DIGIT_W;
  localparam int PIECE_W = FIR_OUT_W - FIR_SPLIT + GAIN_DIGIT_W + 1;
  localparam int FIELD_SPLIT = 24;
  localparam int FIELD_LOW_W = FIELD_SPLIT + 4;
  localparam int FIELD_HIGH_W = GAIN_PROD_W - FIELD_SPLIT;
  localparam int OUT_SHIFT = 20;
  localparam int GAIN_INDEX_W = $clog2(GAIN_ENTRIES);
  localparam int GAIN_STEP_W = GAIN_W + GAIN_FRAC + 2;

  // Decision at stage 4, records 5 to 22, output registers at 23
  localparam int CTRL_STAGE = 4;
  localparam int REC_FIRST = 5;
  localparam int FIR_STAGE = CTRL_STAGE + CIC_LATENCY;
  localparam int GAIN_STAGE = REC_FIRST + 4;
  localparam int GAIN_MUL_STAGE = FIR_STAGE + FIR_LATENCY;
  localparam int REC_LAST = GAIN_MUL_STAGE + 3;
  localparam int LATENCY = REC_LAST + 1;

  localparam logic [IQ_W-1:0] IQ_MAX = {1'b0, {(IQ_W - 1) {1'b1}}};
  localparam logic [IQ_W-1:0] IQ_MIN = {1'b1, {(IQ_W - 1) {1'b0}}};

  // ceil(2^20 / R), exact quotient for every 16-bit dividend
  function automatic logic [RECIP_W-1:0] reciprocal(input logic [DECIM_W-1:0] decim);
    case (decim)
      4'd0:    reciprocal = 21'd1048576;
      4'd1:    reciprocal = 21'd524288;
      4'd2:    reciprocal = 21'd349526;
      4'd3:    reciprocal = 21'd262144;
      4'd4:    reciprocal = 21'd209716;
      4'd5:    reciprocal = 21'd174763;
      4'd6:    reciprocal = 21'd149797;
      4'd7:    reciprocal = 21'd131072;
      4'd8:    reciprocal = 21'd116509;
      4'd9:    reciprocal = 21'd104858;
      4'd10:   reciprocal = 21'd95326;
      4'd11:   reciprocal = 21'd87382;
      4'd12:   reciprocal = 21'd80660;
      4'd13:   reciprocal = 21'd74899;
      4'd14:   reciprocal = 21'd69906;
      default: reciprocal = 21'd65536;
    endcase
  endfunction

  // round(2^15 * 2^S / R^4), the CIC gain left over after the shift
  function automatic logic [RESIDUAL_W-1:0] residual(input logic [DECIM_W-1:0] decim);
    case (decim)
      4'd2, 4'd5, 4'd11: residual = 16'd25891;
      4'd4, 4'd9:        residual = 16'd26844;
      4'd6, 4'd13:       residual = 16'd27950;
      4'd8:              residual = 16'd20457;
      4'd10:             residual = 16'd18335;
      4'd12:             residual = 16'd18797;
      4'd14:             residual = 16'd21210;
      default:           residual = 16'd32768;
    endcase
  endfunction

  typedef struct packed {
    logic                     valid;
    logic sample;
    logic                     token;
    logic                     start;
    logic                     last;
    line_tag_t                tag;
    logic [NUM_BEAMS-1:0]     mask;
    logic                     two_slot;
    logic [DECIM_W-1:0]       decim;
    logic                     bank;
    logic [DEPTH_INDEX_W-1:0] index;
  } record_t;

  // --------------------------------------------------------------------------
  // Input registers and line phase
  // --------------------------------------------------------------------------
  // The output grid is aligned to the line end, so the first group holds
  // ((N - 1) mod R) + 1 samples. The remainder is formed by a reciprocal
  // multiply while the first sample waits three cycles.
  logic                               in_valid_r [1:CTRL_STAGE];
  marker_t                            in_marker_r[1:CTRL_STAGE];
  beam_sum_t [         NUM_BEAMS-1:0] in_sum_i_r [1:CTRL_STAGE];
  beam_sum_t [         NUM_BEAMS-1:0] in_sum_q_r [1:CTRL_STAGE];

  logic      [        LINE_LEN_W-1:0] count2_r;
  logic      [           DECIM_W-1:0] decim2_r;
  logic      [            BEAM_W-1:0] beams2_r;
  logic                               bank2_r;
  logic      [        LINE_LEN_W-1:0] count3_r;
  logic      [LINE_LEN_W+RECIP_W-1:0] product3_r;
  logic      [           DECIM_W-1:0] decim3_r;
  logic      [            BEAM_W-1:0] beams3_r;
  logic                               bank3_r;
  logic      [           DECIM_W-1:0] phase4_r;
  logic      [           DECIM_W-1:0] decim4_r;
  logic      [            BEAM_W-1:0] beams4_r;
  logic                               bank4_r;

  line_tag_t                          lookup_tag;
  logic      [        LINE_LEN_W-1:0] quotient3;
  logic      [        LINE_LEN_W-1:0] remainder3;

  assign lookup_tag = in_marker_r[1].tag;
  assign quotient3  = LINE_LEN_W'(product3_r >> RECIP_FRAC);
  assign remainder3 = count3_r - quotient3 * (LINE_LEN_W'(decim3_r) + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= CTRL_STAGE; s++) begin
        in_valid_r[s] <= 1'b0;
      end
    end else begin
      in_valid_r[1] <= i_valid;
      for (int s = 2; s <= CTRL_STAGE; s++) begin
        in_valid_r[s] <= in_valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    in_marker_r[1] <= i_marker;
    in_sum_i_r[1]  <= i_sum_i;
    in_sum_q_r[1]  <= i_sum_q;
    for (int s = 2; s <= CTRL_STAGE; s++) begin
      in_marker_r[s] <= in_marker_r[s-1];
      in_sum_i_r[s]  <= in_sum_i_r[s-1];
      in_sum_q_r[s]  <= in_sum_q_r[s-1];
    end

    // stage 2, line settings
    // A token takes zero settings, because the delay engine never writes the
    // settings of a rejected line and its tag may hold none.
    if (in_marker_r[1].token) begin
      count2_r <= '0;
      decim2_r <= '0;
      beams2_r <= '0;
      bank2_r  <= 1'b0;
    end else begin
      count2_r <= i_line_cfg[lookup_tag].length - LINE_LEN_W'(1);
      decim2_r <= i_line_cfg[lookup_tag].decim_minus_one;
      beams2_r <= i_line_cfg[lookup_tag].beams_minus_one;
      bank2_r  <= i_line_ctx[lookup_tag].banks[TABLE_FILT];
    end

    // stage 3, quotient by reciprocal
    count3_r   <= count2_r;
    product3_r <= count2_r * reciprocal(decim2_r);
    decim3_r   <= decim2_r;
    beams3_r   <= beams2_r;
    bank3_r    <= bank2_r;

    // stage 4, remainder
    phase4_r   <= DECIM_W'(remainder3);
    decim4_r   <= decim3_r;
    beams4_r   <= beams3_r;
    bank4_r    <= bank3_r;
  end

  // --------------------------------------------------------------------------
  // Decimation control
  // --------------------------------------------------------------------------
  logic                     control_valid;
  logic                     sample;
  logic                     line_start;
  logic [      DECIM_W-1:0] phase;
  logic                     strobe;
  logic                     first;
  logic                     first_pending_r;
  logic [      DECIM_W-1:0] phase_r;
  logic [DEPTH_INDEX_W-1:0] index_r;
  logic [DEPTH_INDEX_W-1:0] index;
  logic                     two_slot;
  logic [    NUM_BEAMS-1:0] mask;

  assign control_valid = in_valid_r[CTRL_STAGE];
  assign sample        = control_valid && !in_marker_r[CTRL_STAGE].token;
  assign line_start    = in_marker_r[CTRL_STAGE].start;
  assign phase         = line_start ? phase4_r : phase_r;
  assign strobe        = sample && ((phase == '0) || in_marker_r[CTRL_STAGE].last);
  assign first         = strobe && (line_start || first_pending_r);
  assign index         = first ? '0 : index_r;
  assign two_slot      = (decim4_r != '0) && (beams4_r >= BEAM_W'(2));

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      mask[b] = (BEAM_W'(b) <= beams4_r) && ((decim4_r != '0) || (b < 2));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_pending_r <= 1'b0;
      phase_r         <= '0;
      index_r         <= '0;
    end else if (sample) begin
      first_pending_r <= (line_start || first_pending_r) && !strobe;
      phase_r         <= strobe ? decim4_r : phase - 1'b1;
      if (strobe) begin
        index_r <= index + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Record pipeline
  // --------------------------------------------------------------------------
  record_t record_r  [REC_FIRST:REC_LAST];
  record_t record_in;

  always_comb begin
    record_in          = '0;
    record_in.valid    = strobe || (in_valid_r[CTRL_STAGE] && in_marker_r[CTRL_STAGE].token);
    record_in.sample   = strobe;
    record_in.token    = in_marker_r[CTRL_STAGE].token;
    record_in.start    = first || in_marker_r[CTRL_STAGE].token;
    record_in.last     = in_marker_r[CTRL_STAGE].last;
    record_in.tag      = in_marker_r[CTRL_STAGE].tag;
    record_in.mask     = mask;
    record_in.two_slot = two_slot;
    record_in.decim    = decim4_r;
    record_in.bank     = bank4_r;
    record_in.index    = index;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = REC_FIRST; s <= REC_LAST; s++) begin
        record_r[s] <= '0;
      end
    end else begin
      record_r[REC_FIRST] <= record_in;
      for (int s = REC_FIRST + 1; s <= REC_LAST; s++) begin
        record_r[s] <= record_r[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // CIC lanes
  // --------------------------------------------------------------------------
  logic signed [NUM_BEAMS-1:0][COMPS-1:0][CIC_OUT_W-1:0] cic_value;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
    for (genvar c = 0; c < COMPS; c++) begin : g_comp
      mbf_cic #(
          .IN_W (SUM_W),
          .OUT_W(CIC_OUT_W)
      ) u_cic (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_sample(sample),
          .i_start_ahead(in_marker_r[CTRL_STAGE-1].start),
          .i_strobe(strobe),
          .i_first(first),
          .i_decim(decim4_r),
          .i_data((c == 0) ? in_sum_i_r[CTRL_STAGE][b] : in_sum_q_r[CTRL_STAGE][b]),
          .o_value(cic_value[b][c])
      );
    end
  end

  // --------------------------------------------------------------------------
  // FIR
  // --------------------------------------------------------------------------
  fir_coef_t [1:0][FIR_TAPS-1:0] coef;
  logic signed [NUM_BEAMS-1:0][COMPS-1:0][FIR_OUT_W-1:0] fir_result;

  assign coef[0] = i_filter_bank[0].fir;
  assign coef[1] = i_filter_bank[1].fir;

  mbf_fir #(
      .DATA_W  (CIC_OUT_W),
      .RESULT_W(FIR_OUT_W)
  ) u_fir (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_sample  (record_r[FIR_STAGE].sample),
      .i_first   (record_r[FIR_STAGE].start),
      .i_two_slot(record_r[FIR_STAGE].two_slot),
      .i_bank    (record_r[FIR_STAGE].bank),
      .i_value   (cic_value),
      .i_coef    (coef),
      .o_result  (fir_result)
  );

  // --------------------------------------------------------------------------
  // Depth gain
  // --------------------------------------------------------------------------
  // Entry spacing is 2^gain_shift output samples, so the position in entries
  // is index / 2^gain_shift with 16 fraction bits.
  gain_t       [     GAIN_ENTRIES-1:0] gain_table;
  logic        [                  4:0] gain_shift;
  logic        [  2*DEPTH_INDEX_W-1:0] gain_position;
  logic        [    DEPTH_INDEX_W-1:0] gain_entry;
  logic        [     GAIN_INDEX_W-1:0] gain_index;
  logic                                gain_clamp;

  gain_t                               gain_low_r;
  gain_t                               gain_high_r;
  logic        [        GAIN_FRAC-1:0] gain_fraction_r;
  gain_t                               gain_base_r;
  logic signed [      GAIN_STEP_W-1:0] gain_step_r;
  gain_t                               gain_interp_r;
  gain_t                               gain_eff_r      [GAIN_STAGE:GAIN_MUL_STAGE];
  logic        [RESIDUAL_W+GAIN_W-1:0] gain_scaled;

  assign gain_table = i_filter_bank[record_r[REC_FIRST].bank].gain;
  assign gain_shift = i_filter_bank[record_r[REC_FIRST].bank].gain_shift;
  assign gain_position = {record_r[REC_FIRST].index, {DEPTH_INDEX_W{1'b0}}} >> gain_shift;
  assign gain_entry = gain_position[2*DEPTH_INDEX_W-1:DEPTH_INDEX_W];
  assign gain_clamp = gain_entry >= DEPTH_INDEX_W'(GAIN_ENTRIES - 1);
  assign gain_index = gain_clamp ? GAIN_INDEX_W'(GAIN_ENTRIES - 1) : GAIN_INDEX_W'(gain_entry);
  assign gain_scaled = gain_interp_r * residual(record_r[GAIN_STAGE-1].decim) + RESIDUAL_HALF;

  always_ff @(posedge i_clk) begin
    // first gain stage
    gain_low_r <= gain_table[gain_index];
    gain_high_r <= gain_table[gain_clamp?gain_index : gain_index+1'b1];
    gain_fraction_r <= gain_clamp ? '0 : gain_position[GAIN_FRAC-1:0];

    gain_base_r <= gain_low_r;
    gain_step_r <= (GAIN_STEP_W'($signed(
        {1'b0, gain_high_r}
    )) - GAIN_STEP_W'($signed(
        {1'b0, gain_low_r}
    ))) * GAIN_STEP_W'($signed(
        {1'b0, gain_fraction_r}
    ));

    gain_interp_r <= gain_t'(GAIN_STEP_W'($signed(
        {1'b0, gain_base_r}
    )) + ((gain_step_r + GAIN_STEP_W'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC));

    // scaled by the CIC residual, then on to the multiplier
    gain_eff_r[GAIN_STAGE] <= gain_t'(gain_scaled >> RESIDUAL_FRAC);
    for (int s = GAIN_STAGE + 1; s <= GAIN_MUL_STAGE; s++) begin
      gain_eff_r[s] <= gain_eff_r[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Gain multiply, rounding and saturation
  // --------------------------------------------------------------------------
  // Each half of the registered filter result is multiplied by every 4-bit
  // digit of the gain. The next stage adds the pieces in two fields split at
  // bit FIELD_SPLIT, and the low field carries into the high one only at the
  // output, so neither stage has a carry chain over the whole product.
  localparam logic [FIELD_LOW_W-1:0] OUT_HALF = FIELD_LOW_W'(1) << (OUT_SHIFT - 1);

  typedef logic signed [PIECE_W-1:0] gain_piece_t;

  logic signed [FIR_OUT_W-1:0] fir_result_r[NUM_BEAMS][COMPS];
  gain_t gain_mul_r;
  logic signed [FIR_OUT_W-FIR_SPLIT:0] fir_part[NUM_BEAMS][COMPS][2];
  logic signed [GAIN_DIGIT_W:0] gain_digit[GAIN_DIGITS];
  gain_piece_t gain_piece_r[NUM_BEAMS][COMPS][2][GAIN_DIGITS];
  logic [FIELD_LOW_W-1:0] field_low[NUM_BEAMS][COMPS];
  logic signed [FIELD_HIGH_W-1:0] field_high[NUM_BEAMS][COMPS];
  logic [FIELD_LOW_W-1:0] field_low_r[NUM_BEAMS][COMPS];
  logic signed [FIELD_HIGH_W-1:0] field_high_r[NUM_BEAMS][COMPS];
  logic signed [FIELD_HIGH_W-1:0] upper[NUM_BEAMS][COMPS];
  logic signed [GAIN_PROD_W-OUT_SHIFT:0] scaled[NUM_BEAMS][COMPS];
  logic [NUM_BEAMS-1:0][COMPS-1:0][IQ_W-1:0] saturated;
  logic [NUM_BEAMS-1:0][COMPS-1:0] clipped;

  always_comb begin
    for (int d = 0; d < GAIN_DIGITS; d++) begin
      gain_digit[d] = $signed({1'b0, gain_mul_r[d*GAIN_DIGIT_W+:GAIN_DIGIT_W]});
    end
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int c = 0; c < COMPS; c++) begin
        fir_part[b][c][0] = $signed({1'b0, fir_result_r[b][c][FIR_SPLIT-1:0]});
        fir_part[b][c][1] = (FIR_OUT_W - FIR_SPLIT + 1)
            '($signed(fir_result_r[b][c][FIR_OUT_W-1:FIR_SPLIT]));
      end
    end
  end

  // Pieces of the low half that end below the split add nothing to the high
  // field, and those of the high half that start at or above it nothing to
  // the low field.
  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int c = 0; c < COMPS; c++) begin
        field_low[b][c]  = OUT_HALF;
        field_high[b][c] = '0;
        for (int h = 0; h < 2; h++) begin
          for (int d = 0; d < GAIN_DIGITS; d++) begin
            if (h * FIR_SPLIT + d * GAIN_DIGIT_W >= FIELD_SPLIT) begin
              field_high[b][c] += FIELD_HIGH_W'(gain_piece_r[b][c][h][d])
                  <<< (h * FIR_SPLIT + d * GAIN_DIGIT_W - FIELD_SPLIT);
            end else begin
              field_low[b][c] += (FIELD_LOW_W'(gain_piece_r[b][c][h][d])
                  & ((FIELD_LOW_W'(1) << (FIELD_SPLIT - h * FIR_SPLIT - d * GAIN_DIGIT_W)) - 1'b1))
                  << (h * FIR_SPLIT + d * GAIN_DIGIT_W);
              if (h == 1 || FIR_SPLIT + (d + 1) * GAIN_DIGIT_W > FIELD_SPLIT) begin
                field_high[b][c] += FIELD_HIGH_W'(gain_piece_r[b][c][h][d]
                    >>> (FIELD_SPLIT - h * FIR_SPLIT - d * GAIN_DIGIT_W));
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    gain_mul_r <= gain_eff_r[GAIN_MUL_STAGE];
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int c = 0; c < COMPS; c++) begin
        fir_result_r[b][c] <= fir_result[b][c];
        for (int h = 0; h < 2; h++) begin
          for (int d = 0; d < GAIN_DIGITS; d++) begin
            gain_piece_r[b][c][h][d] <= PIECE_W'(fir_part[b][c][h]) * PIECE_W'(gain_digit[d]);
          end
        end
        field_low_r[b][c]  <= field_low[b][c];
        field_high_r[b][c] <= field_high[b][c];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int c = 0; c < COMPS; c++) begin
        upper[b][c] = field_high_r[b][c] +
            FIELD_HIGH_W'($signed({1'b0, field_low_r[b][c][FIELD_LOW_W-1:FIELD_SPLIT]}));
        scaled[b][c] = (GAIN_PROD_W - OUT_SHIFT + 1)
            '($signed({upper[b][c], field_low_r[b][c][FIELD_SPLIT-1:OUT_SHIFT]}));
        if (scaled[b][c] > $signed({{(GAIN_PROD_W - OUT_SHIFT + 1 - IQ_W) {1'b0}}, IQ_MAX})) begin
          saturated[b][c] = IQ_MAX;
          clipped[b][c]   = 1'b1;
        end else if (scaled[b][c] < $signed(
                {{(GAIN_PROD_W - OUT_SHIFT + 1 - IQ_W) {1'b1}}, IQ_MIN}
            )) begin
          saturated[b][c] = IQ_MIN;
          clipped[b][c]   = 1'b1;
        end else begin
          saturated[b][c] = scaled[b][c][IQ_W-1:0];
          clipped[b][c]   = 1'b0;
        end
        if (!record_r[REC_LAST].sample || !record_r[REC_LAST].mask[b]) begin
          saturated[b][c] = '0;
          clipped[b][c]   = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs and saturation event
  // --------------------------------------------------------------------------
  logic line_clipped_r;
  logic beat_clipped;
  logic line_clipped;

  assign beat_clipped = |clipped;
  assign line_clipped = beat_clipped || (line_clipped_r && !record_r[REC_LAST].start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid        <= 1'b0;
      o_event        <= '0;
      line_clipped_r <= 1'b0;
    end else begin
      o_valid <= record_r[REC_LAST].valid;
      o_event <= '0;
      if (record_r[REC_LAST].sample) begin
        line_clipped_r <= line_clipped;
        if (record_r[REC_LAST].last && line_clipped) begin
          o_event.valid                  <= 1'b1;
          o_event.tag                    <= record_r[REC_LAST].tag;
          o_event.cause                  <= DROP_NONE;
          o_event.flags.filter_saturated <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_marker.start <= record_r[REC_LAST].start;
    o_marker.last  <= record_r[REC_LAST].last;
    o_marker.token <= record_r[REC_LAST].token;
    o_marker.tag   <= record_r[REC_LAST].tag;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      o_iq[b].i <= saturated[b][0];
      o_iq[b].q <= saturated[b][1];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == BFILT_LATENCY)
    else $error("mbf_bfilt: BFILT_LATENCY is %0d, the stages take %0d", BFILT_LATENCY, LATENCY);
  end

  // Line length in the context matches the samples that arrive
  a_length_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample && in_marker_r[CTRL_STAGE].last |-> phase == '0);

  // Reciprocal quotient is exact
  a_remainder_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r[3] |-> remainder3 <= LINE_LEN_W'(decim3_r));

  // A two-slot line leaves a free cycle after every output sample
  a_two_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_r[REC_FIRST].sample && record_r[REC_FIRST].two_slot |-> !record_in.sample
      || record_in.start);

  // Markers are well formed at the output
  a_token_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_marker.token |-> o_marker.start && o_marker.last);

  // Pipeline depth matches the stated latency
  logic [LATENCY-CTRL_STAGE-1:0] past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= '0;
    end else begin
      past_valid_r <= {past_valid_r[LATENCY-CTRL_STAGE-2:0], control_valid};
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> past_valid_r[LATENCY-CTRL_STAGE-1]);

  // Cover points
  c_bfilt_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_event.valid && o_event.flags.filter_saturated);
  c_bfilt_line_r1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first && decim4_r == DECIM_W'(0));
  c_bfilt_line_r16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) first && decim4_r == DECIM_W'(15));
`endif

endmodule
