// ============================================================================
// mbf_pkg.sv : shared types, widths and table formats
// ============================================================================

package mbf_pkg;

  // --------------------------------------------------------------------------
  // Block size
  // --------------------------------------------------------------------------
  // Layout builds the per-lane units at fewer channels through this define
`ifdef MBF_NUM_CHANNELS
  localparam int NUM_CHANNELS = `MBF_NUM_CHANNELS;
`else
  localparam int NUM_CHANNELS = 64;
`endif

  localparam int NUM_BEAMS = 4;
  localparam int NUM_ELEMENTS = 192;
  localparam int NUM_TAP_CHANNELS = 4;

  localparam int CHANNEL_W = $clog2(NUM_CHANNELS);
  localparam int BEAM_W = $clog2(NUM_BEAMS);
  localparam int ELEMENT_W = $clog2(NUM_ELEMENTS);

  // --------------------------------------------------------------------------
  // Samples and time
  // --------------------------------------------------------------------------
  localparam int ADC_W = 14;
  localparam int SAMPLE_W = 15;
  localparam int RING_SAMPLE_W = 16;
  localparam int RING_DEPTH = 2048;
  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int RING_WORD_SAMPLES = 4;
  localparam int RING_WORDS = RING_DEPTH / RING_WORD_SAMPLES;
  localparam int RING_WORD_ADDR_W = $clog2(RING_WORDS);
  localparam int RING_WORD_W = RING_WORD_SAMPLES * RING_SAMPLE_W;
  localparam int WINDOW_SAMPLES = 16;
  localparam int WINDOW_INDEX_W = $clog2(WINDOW_SAMPLES);

  localparam int TIME_W = 32;
  localparam int PTR_W = 16;
  localparam int FRAC_BITS = 5;
  localparam int FRAC_W = FRAC_BITS + 2;
  localparam int LINE_LEN_W = 16;
  localparam int DEPTH_INDEX_W = 16;

  typedef logic [ADC_W-1:0] adc_sample_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [TIME_W-1:0] timestamp_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic signed [FRAC_W-1:0] frac_t;
  typedef logic [LINE_LEN_W-1:0] line_len_t;
  typedef logic [DEPTH_INDEX_W-1:0] depth_index_t;

  typedef struct packed {
    logic    overrange;
    sample_t value;
  } ring_sample_t;

  // --------------------------------------------------------------------------
  // Geometry and direction formats
  // --------------------------------------------------------------------------
  localparam int COORD_W = 24;
  localparam int DIR_W = 25;
  localparam int DIR_FRAC = 23;
  localparam int NORMAL_W = 16;
  localparam int NORMAL_FRAC = 14;
  localparam int SCALE_W = 32;
  localparam int SCALE_FRAC = 36;
  localparam int TX_OFFSET_W = 24;
  localparam int TX_OFFSET_FRAC = 8;

  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic signed [DIR_W-1:0] dir_t;
  typedef logic signed [NORMAL_W-1:0] normal_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic signed [TX_OFFSET_W-1:0] tx_offset_t;

  typedef struct packed {
    coord_t x;
    coord_t z;
  } point_t;

  // Position scaled to sample-distance units, Q16.12
  localparam int SPOS_W = 28;
  localparam int SPOS_FRAC = 12;

  typedef logic signed [SPOS_W-1:0] spos_t;

  typedef struct packed {
    spos_t x;
    spos_t z;
  } spoint_t;

  typedef struct packed {
    dir_t sin_v;
    dir_t cos_v;
  } direction_t;

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  localparam int NUM_TABLES = 4;
  localparam int TABLE_LINE = 0;
  localparam int TABLE_GEOM = 1;
  localparam int TABLE_APOD = 2;
  localparam int TABLE_FILT = 3;

  localparam int LINE_ENTRIES = 256;
  localparam int LINE_INDEX_W = $clog2(LINE_ENTRIES);
  localparam int LINE_ENTRY_WORDS = 32;
  localparam int LINE_WORD_INDEX_W = $clog2(LINE_ENTRY_WORDS);

  localparam int APOD_ENTRIES = 128;
  localparam int APOD_INDEX_W = $clog2(APOD_ENTRIES);
  localparam int APOD_W = 12;

  localparam int FIR_TAPS = 32;
  localparam int FIR_COEF_W = 18;
  localparam int GAIN_ENTRIES = 64;
  localparam int GAIN_W = 16;
  localparam int NCO_PROFILES = 4;
  localparam int NCO_SEGMENTS = 8;
  localparam int NCO_FREQ_W = 24;
  localparam int NCO_SLOPE_W = 24;
  localparam int NCO_PHASE_W = 24;

  localparam int TX_DESC_W = 8;
  localparam int DECIM_W = 4;
  localparam int FNUM_W = 8;
  localparam int CUTOFF_W = 12;
  localparam int COMP_COUNT_W = 4;
  localparam int COMP_WEIGHT_W = 8;
  localparam int DEPTH_STEP_W = 14;
  localparam int LINE_WORDS64 = LINE_ENTRY_WORDS / 2;

  typedef logic [NUM_TABLES-1:0] bank_set_t;
  typedef logic [LINE_INDEX_W-1:0] line_index_t;
  typedef logic [TX_DESC_W-1:0] tx_desc_t;
  typedef logic [APOD_W-1:0] apod_weight_t;
  typedef logic signed [FIR_COEF_W-1:0] fir_coef_t;
  typedef logic [GAIN_W-1:0] gain_t;

  typedef enum logic [1:0] {
    TX_FOCUSED   = 2'd0,
    TX_PLANE     = 2'd1,
    TX_DIVERGING = 2'd2,
    TX_RESERVED  = 2'd3
  } tx_model_e;

  typedef enum logic {
    OUT_BEAM = 1'b0,
    OUT_TAP  = 1'b1
  } out_mode_e;

  // Per-beam part of a line-table entry
  typedef struct packed {
    point_t                          origin;
    direction_t                      direction;
    logic [$clog2(NCO_PROFILES)-1:0] nco_profile;
  } beam_entry_t;

  // Decoded line-table entry
  typedef struct packed {
    logic                                       valid;
    tx_desc_t                                   tx_desc;
    tx_model_e                                  tx_model;
    logic [BEAM_W-1:0]                          beams_minus_one;
    logic [ELEMENT_W-1:0]                       aperture_start;
    depth_index_t                               start_sample;
    line_len_t                                  length;
    logic [DEPTH_STEP_W-1:0]                    depth_step;
    logic [DECIM_W-1:0]                         decim_minus_one;
    logic [FNUM_W-1:0]                          f_number;
    logic [CUTOFF_W-1:0]                        accept_cos;
    logic [COMP_COUNT_W-1:0]                    comp_members_minus_one;
    logic [COMP_COUNT_W-1:0]                    comp_member;
    logic [COMP_WEIGHT_W-1:0]                   comp_weight;
    out_mode_e                                  out_mode;
    logic [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] tap_channels;
    direction_t                                 tx_direction;
    point_t                                     tx_source;
    tx_offset_t                                 tx_offset;
    beam_entry_t [NUM_BEAMS-1:0]                beam;
  } line_entry_t;

  // Geometry table element
  typedef struct packed {
    point_t  position;
    normal_t normal_sin;
    normal_t normal_cos;
    logic    dead;
  } element_t;

  // NCO profile segment
  typedef struct packed {
    depth_index_t                  start_sample;
    logic [NCO_FREQ_W-1:0]         freq;
    logic signed [NCO_SLOPE_W-1:0] slope;
  } nco_segment_t;


  // Filter-table bank as the units see it
  typedef struct packed {
    fir_coef_t [FIR_TAPS-1:0]                          fir;
    gain_t [GAIN_ENTRIES-1:0]                          gain;
    logic [4:0]                                        gain_shift;
    nco_segment_t [NCO_PROFILES-1:0][NCO_SEGMENTS-1:0] nco;
  } filter_bank_t;

  // Per-line settings the back end reads by tag
  typedef struct packed {
    logic [BEAM_W-1:0]                          beams_minus_one;
    logic [DECIM_W-1:0]                         decim_minus_one;
    line_len_t                                  length;
    out_mode_e                                  out_mode;
    logic [COMP_COUNT_W-1:0]                    comp_members_minus_one;
    logic [COMP_COUNT_W-1:0]                    comp_member;
    logic [COMP_WEIGHT_W-1:0]                   comp_weight;
    logic [NUM_TAP_CHANNELS-1:0][CHANNEL_W-1:0] tap_channels;
  } line_cfg_t;

  // Static settings from the register file
  typedef struct packed {
    logic                                   enable;
    logic                                   hp_bypass;
    logic [3:0]                             hp_shift;
    logic [NUM_CHANNELS-1:0][CHANNEL_W-1:0] lane_map;
    logic [NUM_CHANNELS-1:0]                dead_channels;
    logic [LINE_INDEX_W:0]                  frame_length;
    logic [31:0]                            ring_base;
    logic [31:0]                            slot_stride;
    logic [15:0]                            slot_count;
    logic [31:0]                            desc_base;
  } regs_cfg_t;


  // --------------------------------------------------------------------------
  // Line-table entry layout, 16 words of 64 bits
  // --------------------------------------------------------------------------
  typedef logic [LINE_WORDS64-1:0][63:0] line_words_t;

  function automatic line_entry_t decode_line_entry(line_words_t words);
    line_entry_t entry;
    entry.valid                  = words[0][0];
    entry.tx_desc                = words[0][8:1];
    entry.tx_model               = tx_model_e'(words[0][10:9]);
    entry.beams_minus_one        = words[0][12:11];
    entry.decim_minus_one        = words[0][16:13];
    entry.out_mode               = out_mode_e'(words[0][17]);
    entry.comp_members_minus_one = words[0][21:18];
    entry.comp_member            = words[0][25:22];
    entry.comp_weight            = words[0][33:26];
    entry.length                 = words[0][49:34];
    entry.depth_step             = words[0][63:50];
    entry.start_sample           = words[1][15:0];
    entry.aperture_start         = words[1][23:16];
    entry.f_number               = words[1][31:24];
    entry.accept_cos             = words[1][43:32];
    for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
      entry.tap_channels[t] = words[2][t*8+:CHANNEL_W];
    end
    entry.tx_offset          = words[2][55:32];
    entry.tx_direction.sin_v = words[3][24:0];
    entry.tx_direction.cos_v = words[3][56:32];
    entry.tx_source.x        = words[4][23:0];
    entry.tx_source.z        = words[4][55:32];
    for (int b = 0; b < NUM_BEAMS; b++) begin
      entry.beam[b].origin.x        = words[5+2*b][23:0];
      entry.beam[b].origin.z        = words[5+2*b][55:32];
      entry.beam[b].nco_profile     = words[5+2*b][25:24];
      entry.beam[b].direction.sin_v = words[6+2*b][24:0];
      entry.beam[b].direction.cos_v = words[6+2*b][56:32];
    end
    return entry;
  endfunction

  // --------------------------------------------------------------------------
  // Line contexts
  // --------------------------------------------------------------------------
  localparam int LINE_TAGS = 16;
  localparam int LINE_TAG_W = $clog2(LINE_TAGS);
  localparam int SEQ_W = 16;
  localparam int REJECT_COUNT_W = 16;
  localparam int OVR_COUNT_W = 16;
  // A line takes its last output sample at the front at most LINE_SPAN_MAX
  // sample periods after its trigger, and every gap start needs a valid
  // sample before it, so the gap count of a line never wraps.
  localparam int LINE_SPAN_MAX = 2 ** PTR_W + 2 ** 12 + LINE_TAGS * (2 ** LINE_LEN_W + 2 ** 8);
  localparam int GAP_COUNT_W = $clog2(LINE_SPAN_MAX + 2);

  typedef logic [LINE_TAG_W-1:0] line_tag_t;
  typedef logic [SEQ_W-1:0] seq_num_t;

  typedef enum logic [3:0] {
    DROP_NONE     = 4'd0,
    DROP_SEQUENCE = 4'd1,
    DROP_BUSY     = 4'd2,
    DROP_CONFIG   = 4'd3,
    DROP_OVERRUN  = 4'd4,
    DROP_WINDOW   = 4'd5,
    DROP_DELAY    = 4'd6,
    DROP_ADC      = 4'd7,
    DROP_OVERFLOW = 4'd8,
    DROP_AXI      = 4'd9,
    DROP_COMPOUND = 4'd10
  } drop_cause_e;

  // Line flags accumulated on the way to the DMA
  typedef struct packed {
    logic filter_saturated;
    logic compound_saturated;
    logic overrange;
    logic early_trigger;
  } line_flags_t;

  // Place of a line-table entry in a compounding group, from its word 0
  typedef struct packed {
    logic                    valid;
    logic [COMP_COUNT_W-1:0] members_minus_one;
    logic [COMP_COUNT_W-1:0] member;
    line_len_t               length;
    logic [DECIM_W-1:0]      decim_minus_one;
  } group_place_t;

  // Context fixed when the trigger is accepted. The BUSY run fields and the
  // group skip keep following the sequencer while the line is the newest.
  typedef struct packed {
    seq_num_t    seq;
    line_index_t index;
    tx_desc_t    tx_desc;
    timestamp_t  timestamp;
    bank_set_t   banks;
    drop_cause_e cause;
    logic [REJECT_COUNT_W-1:0] rejects;
    timestamp_t  reject_timestamp;
    line_index_t reject_index;
    logic [GAP_COUNT_W-1:0] adc_gaps;
    group_place_t place;
    logic [COMP_COUNT_W-1:0] group_skip;
  } line_ctx_t;

  // Status accumulated while the line is in flight
  typedef struct packed {
    drop_cause_e            cause;
    line_flags_t            flags;
    logic [OVR_COUNT_W-1:0] overrange_count;
  } line_status_t;

  // Drop or flag report of one unit for one line
  typedef struct packed {
    logic                   valid;
    line_tag_t              tag;
    drop_cause_e            cause;
    line_flags_t            flags;
    logic [OVR_COUNT_W-1:0] overrange_count;
  } line_event_t;

  // Head of the firing queue as the delay engine takes it
  typedef struct packed {
    line_tag_t              tag;
    line_index_t            index;
    bank_set_t              banks;
    timestamp_t             timestamp;
    logic [GAP_COUNT_W-1:0] adc_gaps;
    logic                   token;
  } line_req_t;

  // Descriptor outcome reported to the status registers
  typedef struct packed {
    logic        valid;
    drop_cause_e cause;
    logic        desc_error;
    line_flags_t flags;
  } desc_event_t;

  // --------------------------------------------------------------------------
  // Streams between units
  // --------------------------------------------------------------------------

  // Markers on every stream sample
  typedef struct packed {
    logic      start;
    logic      last;
    logic      token;
    line_tag_t tag;
  } marker_t;

  localparam int PRODUCT_W = 20;
  localparam int SUM_W = PRODUCT_W + CHANNEL_W;
  localparam int IQ_W = 16;
  localparam int COMP_ACC_W = 24;

  // Rotation: the input registers, the weighted sample, then CORDIC_STEPS
  // micro-rotations and the rounding with a register after every
  // CORDIC_STAGE_STEPS of them
  localparam int CORDIC_STEPS = 14;
  localparam int CORDIC_STAGE_STEPS = 1;
  localparam int CORDIC_LATENCY = (CORDIC_STEPS + CORDIC_STAGE_STEPS) / CORDIC_STAGE_STEPS;

  // Beam filter: CIC output after its strobe, FIR result after its sample
  localparam int CIC_LATENCY = 8;
  localparam int FIR_LATENCY = 7;

  // Fixed latencies of the back end, used to match the tap path
  localparam int ROT_LATENCY = 2 + CORDIC_LATENCY;
  localparam int SUM_LATENCY = 3;
  localparam int BFILT_LATENCY = 8 + CIC_LATENCY + FIR_LATENCY;
  localparam int COMP_LATENCY = 4;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] beam_sum_t;
  typedef logic signed [IQ_W-1:0] iq_t;

  typedef struct packed {
    iq_t i;
    iq_t q;
  } iq_pair_t;

  // --------------------------------------------------------------------------
  // AXI and APB
  // --------------------------------------------------------------------------
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_BURST_BEATS = 16;
  localparam int AXI_MAX_OUTSTANDING = 8;
  localparam int DESC_BYTES = 16;

  localparam int APB_ADDR_W = 18;
  localparam int APB_DATA_W = 32;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

endpackage
