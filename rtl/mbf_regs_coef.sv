// ============================================================================
// mbf_regs_coef.sv : apodization and filter tables in flops
// ============================================================================

module mbf_regs_coef
  import mbf_pkg::*;
(
    input  logic                                            i_clk,
    // Address of the setup cycle, for the error check
    input  logic         [           8:0]                   i_map_addr,
    // Captured transfer, for writes and read data
    input  logic                                            i_we,
    input  logic                                            i_apod,
    input  logic         [           9:0]                   i_word_addr,
    input  logic         [APB_DATA_W-1:0]                   i_wdata,
    input  logic         [           3:0]                   i_strb,
    output logic                                            o_mapped,
    output logic         [APB_DATA_W-1:0]                   o_rdata,
    // Tables
    output apod_weight_t [           1:0][APOD_ENTRIES-1:0] o_apod_table,
    output filter_bank_t [           1:0]                   o_filter_bank
);

  localparam int NCO_PROFILE_W = $clog2(NCO_PROFILES);
  localparam int NCO_SEGMENT_W = $clog2(NCO_SEGMENTS);
  localparam int SHIFT_W = 5;

  typedef enum logic [2:0] {
    FIELD_NONE,
    FIELD_FIR,
    FIELD_GAIN,
    FIELD_SHIFT,
    FIELD_NCO_START,
    FIELD_NCO_FREQ,
    FIELD_NCO_SLOPE
  } field_e;

  function automatic field_e decode_field(logic [10:0] byte_offset);
    decode_field = FIELD_NONE;
    if (byte_offset < 11'h080) begin
      decode_field = FIELD_FIR;
    end else if (byte_offset < 11'h180) begin
      decode_field = FIELD_GAIN;
    end else if (byte_offset[10:2] == 9'h060) begin
      decode_field = FIELD_SHIFT;
    end else if ((byte_offset >= 11'h200) && (byte_offset < 11'h400)) begin
      case (byte_offset[3:2])
        2'd0:    decode_field = FIELD_NCO_START;
        2'd1:    decode_field = FIELD_NCO_FREQ;
        2'd2:    decode_field = FIELD_NCO_SLOPE;
        default: decode_field = FIELD_NONE;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  logic                              apod_bank;
  logic   [        APOD_INDEX_W-1:0] apod_index;
  logic                              filter_bank;
  logic   [                    10:0] offset;
  field_e                            field;
  logic   [    $clog2(FIR_TAPS)-1:0] fir_index;
  logic   [$clog2(GAIN_ENTRIES)-1:0] gain_index;
  logic   [       NCO_PROFILE_W-1:0] profile;
  logic   [       NCO_SEGMENT_W-1:0] segment;
  logic   [                    31:0] mask;
  field_e                            map_field;

  assign apod_bank   = i_word_addr[7];
  assign apod_index  = i_word_addr[6:0];
  assign filter_bank = i_word_addr[9];
  assign offset      = {i_word_addr[8:0], 2'b00};
  assign fir_index   = offset[6:2];
  assign gain_index  = 6'(offset[8:2] - 7'd32);
  assign profile     = offset[8:7];
  assign segment     = offset[6:4];

  assign field       = decode_field(offset);

  // Setup-cycle check
  assign map_field   = decode_field({i_map_addr, 2'b00});
  assign o_mapped    = (map_field != FIELD_NONE);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      mask[b*8+:8] = {8{i_strb[b]}};
    end
  end

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] byte_mask);
    return (old_value & ~byte_mask) | (new_value & byte_mask);
  endfunction

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  apod_weight_t [1:0][APOD_ENTRIES-1:0] apod_r;
  filter_bank_t [1:0]                   filter_r;

  always_ff @(posedge i_clk) begin
    if (i_we && i_apod) begin
      apod_r[apod_bank][apod_index] <=
          APOD_W'(merge(32'(apod_r[apod_bank][apod_index]), i_wdata, mask));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_we && !i_apod) begin
      case (field)
        FIELD_FIR: begin
          filter_r[filter_bank].fir[fir_index] <=
              FIR_COEF_W'(merge(32'(filter_r[filter_bank].fir[fir_index]), i_wdata, mask));
        end
        FIELD_GAIN: begin
          filter_r[filter_bank].gain[gain_index] <=
              GAIN_W'(merge(32'(filter_r[filter_bank].gain[gain_index]), i_wdata, mask));
        end
        FIELD_SHIFT: begin
          filter_r[filter_bank].gain_shift <=
              SHIFT_W'(merge(32'(filter_r[filter_bank].gain_shift), i_wdata, mask));
        end
        FIELD_NCO_START: begin
          filter_r[filter_bank].nco[profile][segment].start_sample <= DEPTH_INDEX_W'(
              merge(32'(filter_r[filter_bank].nco[profile][segment].start_sample), i_wdata, mask));
        end
        FIELD_NCO_FREQ: begin
          filter_r[filter_bank].nco[profile][segment].freq <= NCO_FREQ_W
              '(merge(32'(filter_r[filter_bank].nco[profile][segment].freq), i_wdata, mask));
        end
        FIELD_NCO_SLOPE: begin
          filter_r[filter_bank].nco[profile][segment].slope <= NCO_SLOPE_W
              '(merge(32'(filter_r[filter_bank].nco[profile][segment].slope), i_wdata, mask));
        end
        default: begin
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Read mux, signed fields are sign-extended
  // --------------------------------------------------------------------------
  always_comb begin
    o_rdata = '0;
    if (i_apod) begin
      o_rdata = 32'(apod_r[apod_bank][apod_index]);
    end else begin
      case (field)
        FIELD_FIR: o_rdata = 32'(signed'(filter_r[filter_bank].fir[fir_index]));
        FIELD_GAIN: o_rdata = 32'(filter_r[filter_bank].gain[gain_index]);
        FIELD_SHIFT: o_rdata = 32'(filter_r[filter_bank].gain_shift);
        FIELD_NCO_START: o_rdata = 32'(filter_r[filter_bank].nco[profile][segment].start_sample);
        FIELD_NCO_FREQ: o_rdata = 32'(filter_r[filter_bank].nco[profile][segment].freq);
        FIELD_NCO_SLOPE: o_rdata = 32'(filter_r[filter_bank].nco[profile][segment].slope);
        default: o_rdata = '0;
      endcase
    end
  end

  assign o_apod_table  = apod_r;
  assign o_filter_bank = filter_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_write_mapped;
    @(posedge i_clk) i_we |-> (i_apod || (field != FIELD_NONE));
  endproperty
  a_write_mapped :
  assert property (p_write_mapped)
  else $error("mbf_regs_coef: write to unmapped filter offset %h", offset);
`endif

endmodule
